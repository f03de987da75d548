// Post-processing and writeback

module chw_post
  import chw_pkg::*;
#(
    parameter int N = ARRAY_DIM
) (
    input logic i_clk,
    input logic i_rst_n,

    // Layer control, valid in the start cycle only
    input  layer_cfg_t                  i_cfg,
    input  logic                        i_start,
    input  ctx_t                        i_start_ctx,
    input  logic                        i_abort,
    output logic                        o_layer_done,
    output ctx_t                        o_layer_done_ctx,
    output logic                        o_idle,
    output logic                        o_poison,
    output logic       [LAYER_CTXS-1:0] o_poison_ctx,

    // Tiles written and pooled rows still to write, per context
    output logic                                        o_tile_written,
    output ctx_t                                        o_tile_written_ctx,
    output logic [LAYER_CTXS-1:0]                       o_pool_pending_valid,
    output logic [LAYER_CTXS-1:0][SPAD_BYTE_ADDR_W-1:0] o_pool_pending_lo,

    // Checked pixels from the drain checker
    input  logic                        i_pix_valid,
    input  pix_hdr_t                    i_pix,
    input  logic     [N-1:0][ACC_W-1:0] i_pix_acc,
    output logic                        o_pix_ready,

    // Scratchpad write lanes
    output logic      [SPAD_POST_WR_LANES-1:0] o_wr_req_valid,
    output spad_req_t [SPAD_POST_WR_LANES-1:0] o_wr_req,
    input  logic      [SPAD_POST_WR_LANES-1:0] i_wr_req_ready,

    // Scratchpad read lanes for parameters and residuals
    output logic      [SPAD_POST_RD_LANES-1:0] o_rd_req_valid,
    output spad_req_t [SPAD_POST_RD_LANES-1:0] o_rd_req,
    input  logic      [SPAD_POST_RD_LANES-1:0] i_rd_req_ready,
    input  logic      [SPAD_POST_RD_LANES-1:0] i_rd_rsp_valid,
    input  spad_rsp_t [SPAD_POST_RD_LANES-1:0] i_rd_rsp,
    input  logic                               i_wr_lanes_empty,
    input  logic      [SPAD_POST_WR_LANES-1:0] i_wr_grant
);

  localparam int POS_W = (N > 1) ? $clog2(N) : 1;
  localparam int ROT_STEPS = (N >= 4) ? 4 : 1;
  localparam int ROT_STEP = N / ROT_STEPS;
  localparam int RES_WORDS = (N + 7) / 8;
  localparam int WR_LANES = SPAD_POST_WR_LANES;
  localparam int GROUPS = (N + 7) / 8;
  localparam int USE_W = WR_LANES * GROUPS;
  localparam int GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int STAGES = 19;
  localparam int LAST = STAGES - 1;
  localparam int SHIFT_STAGE = 5;
  localparam int RES_STAGE = 9;
  localparam int READ_STAGE = 13;
  localparam int WRITE_STAGE = 14;
  localparam int WORD_STAGE = 3;
  localparam int MAX_COLS = 256;
  localparam int COL_W = $clog2(MAX_COLS);
  localparam int AW = SPAD_BYTE_ADDR_W;
  localparam int WAW = SPAD_WORD_ADDR_W;
  localparam int LOW_W = 4;

  typedef enum logic [1:0] {
    ST_IDLE  = 2'd0,
    ST_SETUP = 2'd1,
    ST_RUN   = 2'd2
  } state_e;

  typedef enum logic [1:0] {
    PH_OUT_STEP = 2'd0,
    PH_HEADER   = 2'd1,
    PH_RES_STEP = 2'd2,
    PH_LOAD     = 2'd3
  } phase_e;

  // Input buffer, whose ready is a register
  logic                        head_valid;
  pix_hdr_t                    head;
  logic     [N-1:0][ACC_W-1:0] head_acc;
  logic                        take;
  logic                        input_empty;

  chw_post_input #(
      .N(N)
  ) u_input (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_abort     (i_abort),
      .o_empty     (input_empty),
      .i_pix_valid (i_pix_valid),
      .i_pix       (i_pix),
      .i_pix_acc   (i_pix_acc),
      .o_pix_ready (o_pix_ready),
      .o_head_valid(head_valid),
      .o_head      (head),
      .o_head_acc  (head_acc),
      .i_head_take (take)
  );

  state_e                      state_r;
  phase_e                      phase_r;
  logic                        mul_started_r;
  logic                        last_seen_r;

  // Layer contexts, of which only the output and parameter fields are read here
  /* verilator lint_off UNUSEDSIGNAL */
  layer_cfg_t [LAYER_CTXS-1:0] ctx_cfg;
  layer_cfg_t                  cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [LAYER_CTXS-1:0] fresh;
  ctx_t                        active_ctx;
  logic                        int4;
  logic                        int32;
  logic                        pool_en;
  logic                        average;
  logic                        res_en;
  logic                        pool3;
  logic                        pool_stride2;
  logic       [           7:0] out_zp;
  logic       [     DIM_W-1:0] out_w_m1;
  logic       [        AW-1:0] pool_origin;
  logic       [           7:0] clamp_lo;
  logic       [           7:0] clamp_hi;
  logic                        reader_poison;
  logic                        want_switch;
  logic                        switch_ok;
  logic                        switch_ctx;
  logic                        record_room;
  logic                        resync;
  logic                        track_busy;
  logic                        exit_tile;
  logic       [  WR_LANES-1:0] writer_push;

  chw_post_ctx u_ctx (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_abort       (i_abort),
      .i_start       (i_start),
      .i_start_ctx   (i_start_ctx),
      .i_cfg         (i_cfg),
      .i_switch      (switch_ctx),
      .i_switch_ctx  (head.tag.ctx),
      .o_ctx_cfg     (ctx_cfg),
      .o_cfg         (cfg),
      .o_active_ctx  (active_ctx),
      .o_fresh       (fresh),
      .i_poison      (reader_poison),
      .o_poison      (o_poison),
      .o_poison_ctx  (o_poison_ctx),
      .o_int4        (int4),
      .o_int32       (int32),
      .o_pool_en     (pool_en),
      .o_average     (average),
      .o_res_en      (res_en),
      .o_pool3       (pool3),
      .o_pool_stride2(pool_stride2),
      .o_out_zp      (out_zp),
      .o_out_w_m1    (out_w_m1),
      .o_pool_origin (pool_origin),
      .o_clamp_lo    (clamp_lo),
      .o_clamp_hi    (clamp_hi)
  );

  // Reader and its header
  logic                                 header_valid;
  logic      [         31:0]            res_mult;
  logic      [          5:0]            res_shift;
  logic      [          7:0]            res_zp;
  logic      [       AW-1:0]            res_base;
  logic      [         15:0]            res_pitch;
  logic      [       AW-1:0]            res_row_pitch;
  logic                                 load_r;
  logic                                 load_slot_r;
  logic      [     CH_W-1:0]            load_block_r;
  logic                                 load_busy;
  logic      [          1:0]            slot_valid;
  logic      [          1:0][ CH_W-1:0] slot_block;
  logic      [        N-1:0][     31:0] bias;
  logic      [        N-1:0][     31:0] mult;
  logic      [        N-1:0][      5:0] shift;
  logic                                 res_push;
  logic                                 res_push_ready;
  logic                                 res_pop;
  logic                                 res_pop_ready;
  logic      [        N-1:0][      7:0] res_bytes;
  logic                                 reader_busy;
  logic                                 header_load;

  // Sequential multiplier
  logic                                 mul_start;
  logic      [       AW-1:0]            mul_init;
  logic      [    DIM_W-1:0]            mul_a0;
  logic      [       AW-1:0]            mul_b0;
  logic      [    DIM_W-1:0]            mul_a1;
  logic      [       AW-1:0]            mul_b1;
  logic                                 mul_busy;
  logic                                 mul_done;
  logic      [       AW-1:0]            mul_result;

  // Pipeline control
  logic                                 adv;
  logic                                 hold;
  logic                                 hold_nxt;
  logic                                 hold_r;
  logic                                 stall_entry;
  logic                                 stall_res;
  logic      [RES_WORDS-1:0]            res_room_nxt;
  logic      [RES_WORDS-1:0]            res_data_nxt;
  logic                                 writer_stall;
  logic                                 writer_busy;
  logic                                 accept;
  logic      [   STAGES-1:0]            valid_r;

  // Stage 0 state
  logic      [        N-1:0][ACC_W-1:0] acc_s0;
  logic      [        N-1:0]            mask_r         [       STAGES];
  logic                                 sel_r          [SHIFT_STAGE+1];
  logic      [RES_WORDS-1:0]            res_words_r    [  RES_STAGE+1];
  logic      [    COL_W-1:0]            col_r          [WRITE_STAGE+1];
  logic                                 write_r        [       STAGES];
  logic                                 tlast_r        [       STAGES];
  logic      [      WAW-1:0]            word_r         [       STAGES];
  logic      [    DIM_W-1:0]            oy_s0;
  logic      [    DIM_W-1:0]            ox_s0;
  logic      [       AW-1:0]            addr_s0;
  logic      [       AW-1:0]            res_addr_s0;
  logic                                 jump_s0;
  logic      [     CH_W-1:0]            block_s0;
  logic      [    LOW_W-1:0]            block_low_r    [       STAGES];
  logic      [       AW-1:0]            pool_diff_s1;
  logic      [       AW-1:0]            pool_addr_s2;
  logic      [       AW-1:0]            pool_offset_s1;
  logic      [       AW-1:0]            pool_offset_s2;

  // Locate the head pixel, whose mode, sequence and parity fields are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  tile_tag_t                            tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                 first;
  logic      [    DIM_W-1:0]            cur_oy;
  logic      [    DIM_W-1:0]            cur_ox;
  logic      [       AW-1:0]            cur_addr;
  logic                                 ox_last;
  logic                                 jump;
  logic      [       AW-1:0]            cur_res;
  logic      [     CH_W-1:0]            head_block;
  logic      [    POS_W-1:0]            head_offset;
  logic      [          1:0]            hit;

  assign tag = head.tag;
  assign first = (head.index == '0);
  assign head_offset = POS_W'(tag.band_base);
  assign head_block = tag.band_base - CH_W'(head_offset);

  assign take = (state_r == ST_RUN) && adv && (hit != '0) && !i_abort && !want_switch && record_room;
  assign accept = head_valid && take;

  // Parameter slot control
  logic [SHIFT_STAGE:0] stage_valid;
  logic [SHIFT_STAGE:0] stage_slot;
  always_comb begin
    for (int k = 0; k <= SHIFT_STAGE; k++) begin
      stage_valid[k] = valid_r[k];
      stage_slot[k]  = sel_r[k];
    end
  end

  chw_post_slots #(
      .N         (N),
      .USE_STAGES(SHIFT_STAGE + 1)
  ) u_slots (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_abort      (i_abort),
      .i_start      (switch_ctx),
      .i_run        (state_r == ST_RUN),
      .i_last_seen  (last_seen_r),
      .i_c_out      (cfg.c_out),
      .i_pix_valid  (head_valid && !want_switch),
      .i_band_base  (tag.band_base),
      .i_accept     (accept),
      .o_hit        (hit),
      .i_stage_valid(stage_valid),
      .i_stage_slot (stage_slot),
      .i_slot_valid (slot_valid),
      .i_slot_block (slot_block),
      .i_load_busy  (load_busy),
      .o_load       (load_r),
      .o_load_slot  (load_slot_r),
      .o_load_block (load_block_r)
  );

  // Switch the pipeline to the head pixel's context once the other context's pixels have left
  // A layer started into the active context also needs a switch, to run its setup steps. So does
  // a restarted layer's first tile, because its first pixel can read the line buffer column that
  // the last pixel ahead of it writes in the same cycle.
  logic head_first_tile;
  logic since_switch_r;
  assign head_first_tile = first && (tag.pixel_base == '0) && (tag.band_base == '0);
  assign want_switch = head_valid && ((state_r == ST_IDLE) || (tag.ctx != active_ctx)
                                    || fresh[tag.ctx] || (head_first_tile && since_switch_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || switch_ctx) begin
      since_switch_r <= 1'b0;
    end else if (accept) begin
      since_switch_r <= 1'b1;
    end
  end
  assign switch_ok = (state_r != ST_SETUP) && (valid_r == '0) && !mul_busy && !mul_started_r
                  && !load_busy && !load_r && !resync;
  assign switch_ctx = want_switch && switch_ok && !i_abort;

  // Layer state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      state_r       <= ST_IDLE;
      phase_r       <= PH_OUT_STEP;
      mul_started_r <= 1'b0;
      last_seen_r   <= 1'b0;
    end else if (switch_ctx) begin
      state_r       <= ST_SETUP;
      phase_r       <= PH_LOAD;
      mul_started_r <= 1'b0;
      last_seen_r   <= 1'b0;
    end else begin
      case (state_r)
        ST_IDLE: ;
        ST_SETUP: begin
          case (phase_r)
            PH_LOAD: begin
              phase_r       <= PH_OUT_STEP;
              mul_started_r <= 1'b1;
            end
            PH_OUT_STEP: begin
              if (mul_done) begin
                mul_started_r <= 1'b0;
                phase_r       <= cfg.res_en ? PH_HEADER : PH_OUT_STEP;
                state_r       <= cfg.res_en ? ST_SETUP : ST_RUN;
              end
            end
            PH_HEADER: begin
              if (header_valid) begin
                phase_r       <= PH_RES_STEP;
                mul_started_r <= 1'b1;
              end
            end
            default: begin
              if (mul_done) begin
                mul_started_r <= 1'b0;
                state_r       <= ST_RUN;
              end
            end
          endcase
        end
        default: begin
          if (accept && head.tile_last && tag.layer_last) begin
            last_seen_r <= 1'b1;
          end
          if (mul_done) begin
            mul_started_r <= 1'b0;
          end else if (valid_r[0] && jump_s0 && !mul_busy) begin
            mul_started_r <= 1'b1;
          end
        end
      endcase
    end
  end

  // Start each multiply once. In a layer the multiplier recomputes the residual position of a
  // sub-band that restarts at an earlier pixel, since no stepped position is left for it.
  always_comb begin
    mul_start = 1'b0;
    mul_init  = cfg.out_row_pitch;
    mul_a0    = out_w_m1;
    mul_b0    = -AW'(cfg.out_pitch);
    mul_a1    = '0;
    mul_b1    = '0;
    if ((state_r == ST_SETUP) && (phase_r == PH_LOAD)) begin
      mul_start = !i_abort;
      mul_a0    = cfg.out_w - 1'b1;
    end else if ((state_r == ST_SETUP) && (phase_r == PH_HEADER) && header_valid) begin
      mul_start = 1'b1;
      mul_init  = res_row_pitch;
      mul_b0    = -AW'(res_pitch);
    end else if ((state_r == ST_RUN) && valid_r[0] && jump_s0 && !mul_busy && !mul_started_r) begin
      mul_start = 1'b1;
      mul_init  = res_base;
      mul_a0    = oy_s0;
      mul_b0    = res_row_pitch;
      mul_a1    = ox_s0;
      mul_b1    = AW'(res_pitch);
    end
  end

  assign header_load = (state_r == ST_SETUP) && (phase_r == PH_LOAD) && cfg.res_en && !i_abort;

  chw_post_mulseq #(
      .A_W(DIM_W),
      .B_W(AW)
  ) u_mulseq (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_clear (i_abort),
      .i_start (mul_start),
      .i_init  (mul_init),
      .i_a0    (mul_a0),
      .i_b0    (mul_b0),
      .i_a1    (mul_a1),
      .i_b1    (mul_b1),
      .o_busy  (mul_busy),
      .o_done  (mul_done),
      .o_result(mul_result)
  );

  // Entry steppers
  chw_post_step u_step (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_accept           (accept),
      .i_first            (first),
      .i_index            (head.index),
      .i_pixel_base       (tag.pixel_base),
      .i_oy               (tag.pos.oy),
      .i_ox               (tag.pos.ox),
      .i_out_addr         (tag.pos.out_addr),
      .i_out_w_m1         (out_w_m1),
      .i_out_pitch        (cfg.out_pitch),
      .i_res_en           (res_en),
      .i_res_base         (res_base),
      .i_res_pitch        (res_pitch),
      .i_row_step_load    ((state_r == ST_SETUP) && mul_done && (phase_r == PH_OUT_STEP)),
      .i_res_row_step_load((state_r == ST_SETUP) && mul_done && (phase_r != PH_OUT_STEP)),
      .i_reposition       ((state_r == ST_RUN) && mul_done),
      .i_reposition_ox    (ox_s0),
      .i_product          (mul_result),
      .o_oy               (cur_oy),
      .o_ox               (cur_ox),
      .o_addr             (cur_addr),
      .o_res              (cur_res),
      .o_ox_last          (ox_last),
      .o_jump             (jump)
  );

  // Rotate the band into its positions and register stage 0
  logic [        N-1:0][ACC_W-1:0] acc_rotated;
  logic [        N-1:0]            head_mask;
  logic [RES_WORDS-1:0]            head_words;
  always_comb begin
    acc_rotated = head_acc;
    for (int k = 1; k < ROT_STEPS; k++) begin
      if (32'(head_offset) == k * ROT_STEP) begin
        for (int p = 0; p < N; p++) begin
          acc_rotated[p] = head_acc[(p+N-k*ROT_STEP)%N];
        end
      end
    end
    head_mask = '0;
    for (int k = 0; k < ROT_STEPS; k++) begin
      if (32'(head_offset) == k * ROT_STEP) begin
        for (int p = k * ROT_STEP; p < N; p++) begin
          head_mask[p] = (p - k * ROT_STEP) < 32'(tag.channels);
        end
      end
    end
    head_words = '0;
    for (int p = 0; p < N; p++) begin
      if (head_mask[p]) begin
        head_words[p/8] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (adv) begin
      acc_s0      <= acc_rotated;
      oy_s0       <= cur_oy;
      ox_s0       <= cur_ox;
      addr_s0     <= cur_addr;
      res_addr_s0 <= cur_res;
      jump_s0     <= jump;
      block_s0    <= head_block;
    end else if ((state_r == ST_RUN) && mul_done) begin
      res_addr_s0 <= mul_result;
      jump_s0     <= 1'b0;
    end
  end

  // Stall sources. One enable holds the whole pipeline. It comes from two registers, the hold
  // and the writer's stall, each formed a cycle ahead, so that no queue count reaches the
  // enable's fan-out tree. The hold decoded from the current stages and queues is kept for its
  // check.
  assign stall_entry = valid_r[0] && (jump_s0 || (res_en && !res_push_ready));
  assign stall_res   = valid_r[RES_STAGE] && res_en && !res_pop_ready;

  // Form the next cycle's hold from the next stage registers and residual queue counts. The
  // residual option is read from the active context, a cycle ahead of its own register.
  logic                 valid_s0_nxt;
  logic                 valid_res_nxt;
  logic                 jump_s0_nxt;
  logic [RES_WORDS-1:0] words_s0_nxt;
  logic [RES_WORDS-1:0] words_res_nxt;
  logic                 entry_wait_nxt;
  logic                 res_wait_nxt;
  always_comb begin
    valid_s0_nxt = adv ? accept : valid_r[0];
    valid_res_nxt = adv ? valid_r[RES_STAGE-1] : valid_r[RES_STAGE];
    jump_s0_nxt = adv ? jump : (jump_s0 && !((state_r == ST_RUN) && mul_done));
    words_s0_nxt = adv ? head_words : res_words_r[0];
    words_res_nxt = adv ? res_words_r[RES_STAGE-1] : res_words_r[RES_STAGE];
    entry_wait_nxt = jump_s0_nxt || (cfg.res_en && ((words_s0_nxt & ~res_room_nxt) != '0));
    res_wait_nxt = cfg.res_en && ((words_res_nxt & ~res_data_nxt) != '0);
    hold_nxt = (valid_s0_nxt && entry_wait_nxt) || (valid_res_nxt && res_wait_nxt);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      hold_r <= 1'b0;
    end else begin
      hold_r <= hold_nxt;
    end
  end

  assign hold     = hold_r;
  assign adv      = !hold && !writer_stall;
  assign res_push = adv && valid_r[0] && res_en;
  assign res_pop  = adv && valid_r[RES_STAGE] && res_en;

  // Stage valids, a raw layer leaves after stage 1
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      valid_r <= '0;
    end else if (adv) begin
      valid_r[0] <= accept;
      valid_r[1] <= valid_r[0];
      valid_r[2] <= valid_r[1] && !int32;
      for (int k = 3; k < STAGES; k++) begin
        valid_r[k] <= valid_r[k-1];
      end
    end
  end

  // Full-window test and pooled address
  logic [DIM_W-1:0] window_last;
  logic             fire_s0;
  logic [   AW-1:0] block_offset_s0;
  assign window_last = pool3 ? DIM_W'(2) : DIM_W'(1);
  assign fire_s0 = (oy_s0 >= window_last) && (ox_s0 >= window_last) &&
                   (!pool_stride2 || ((oy_s0[0] == window_last[0]) && (ox_s0[0] == window_last[0])));
  always_comb begin
    block_offset_s0 = AW'(block_s0);
    if (int32) begin
      block_offset_s0 = AW'({block_s0, 2'b00});
    end else if (int4) begin
      block_offset_s0 = AW'(block_s0[CH_W-1:1]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (adv) begin
      mask_r[0] <= head_mask;
      block_low_r[0] <= (N < 16) ? head_block[LOW_W-1:0] : '0;
      sel_r[0] <= hit[1];
      col_r[0] <= COL_W'(cur_ox);
      res_words_r[0] <= head_words;
      tlast_r[0] <= head.tile_last;
      write_r[1] <= !pool_en || fire_s0;
      word_r[1] <= WAW'((addr_s0 + block_offset_s0) >> 3);
      pool_diff_s1 <= addr_s0 - pool_origin;
      pool_offset_s1 <= block_offset_s0;
      pool_addr_s2 <= cfg.out_base + (pool_stride2 ? {1'b0, pool_diff_s1[AW-1:1]} : pool_diff_s1);
      pool_offset_s2 <= pool_offset_s1;
      tlast_r[1] <= tlast_r[0];
      for (int k = 2; k < STAGES; k++) begin
        write_r[k] <= write_r[k-1];
        tlast_r[k] <= tlast_r[k-1];
        if (k == WORD_STAGE) begin
          word_r[k] <= pool_en ? WAW'((pool_addr_s2 + pool_offset_s2) >> 3) : word_r[k-1];
        end else begin
          word_r[k] <= word_r[k-1];
        end
      end
      for (int k = 1; k < STAGES; k++) begin
        mask_r[k] <= mask_r[k-1];
        block_low_r[k] <= block_low_r[k-1];
      end
      for (int k = 1; k <= SHIFT_STAGE; k++) begin
        sel_r[k] <= sel_r[k-1];
      end
      for (int k = 1; k <= RES_STAGE; k++) begin
        res_words_r[k] <= res_words_r[k-1];
      end
      for (int k = 1; k <= WRITE_STAGE; k++) begin
        col_r[k] <= col_r[k-1];
      end
    end
  end

  chw_post_reader #(
      .N(N)
  ) u_reader (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_abort         (i_abort),
      .i_start         (switch_ctx),
      .i_param_word    (cfg.param_base[AW-1:3]),
      .i_c_out         (cfg.c_out),
      .i_header_load   (header_load),
      .o_header_valid  (header_valid),
      .o_res_mult      (res_mult),
      .o_res_shift     (res_shift),
      .o_res_zp        (res_zp),
      .o_res_base      (res_base),
      .o_res_pitch     (res_pitch),
      .o_res_row_pitch (res_row_pitch),
      .i_load          (load_r),
      .i_load_slot     (load_slot_r),
      .i_load_block    (load_block_r),
      .o_load_busy     (load_busy),
      .o_slot_valid    (slot_valid),
      .o_slot_block    (slot_block),
      .i_bias_slot     (sel_r[0]),
      .o_bias          (bias),
      .o_mult          (mult),
      .i_shift_slot    (sel_r[SHIFT_STAGE-1]),
      .o_shift         (shift),
      .i_res_push      (res_push),
      .i_res_push_words(res_words_r[0]),
      .i_res_addr      (WAW'((res_addr_s0 + AW'(block_s0)) >> 3)),
      .o_res_push_ready(res_push_ready),
      .i_res_pop       (res_pop),
      .i_res_pop_words (res_words_r[RES_STAGE]),
      .o_res_pop_ready (res_pop_ready),
      .o_res_room_nxt  (res_room_nxt),
      .o_res_data_nxt  (res_data_nxt),
      .i_res_lead      (block_low_r[RES_STAGE][2:0]),
      .o_res_bytes     (res_bytes),
      .o_rd_req_valid  (o_rd_req_valid),
      .o_rd_req        (o_rd_req),
      .i_rd_req_ready  (i_rd_req_ready),
      .i_rd_rsp_valid  (i_rd_rsp_valid),
      .i_rd_rsp        (i_rd_rsp),
      .o_busy          (reader_busy),
      .o_poison        (reader_poison)
  );

  // Lanes and line buffer
  logic [N-1:0][31:0] sums;
  logic [N-1:0][ 7:0] results;

  chw_post_lanes #(
      .N   (N),
      .COLS(MAX_COLS)
  ) u_lanes (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_adv        (adv),
      .i_res_en     (res_en),
      .i_out_zp     (out_zp),
      .i_clamp_lo   (clamp_lo),
      .i_clamp_hi   (clamp_hi),
      .i_res_mult   (res_mult),
      .i_res_shift  (res_shift),
      .i_res_zp     (res_zp),
      .i_pool_en    (pool_en),
      .i_average    (average),
      .i_pool3      (pool3),
      .i_acc        (acc_s0),
      .i_bias       (bias),
      .i_mult       (mult),
      .i_shift      (shift),
      .i_res_bytes  (res_bytes),
      .i_read       (adv && valid_r[READ_STAGE] && pool_en),
      .i_read_col   (col_r[READ_STAGE]),
      .i_read_lanes (mask_r[READ_STAGE]),
      .i_write      (adv && valid_r[WRITE_STAGE] && pool_en),
      .i_write_col  (col_r[WRITE_STAGE]),
      .i_write_lanes(mask_r[WRITE_STAGE]),
      .o_sums       (sums),
      .o_results    (results)
  );

  // Writer
  logic [WAW-1:0] writer_word;
  logic [  N-1:0] writer_mask;
  logic [    2:0] writer_lead;
  assign writer_word = int32 ? word_r[1] : word_r[LAST];
  assign writer_mask = int32 ? mask_r[1] : mask_r[LAST];
  assign writer_lead = int32 ? 3'd0 : (int4 ? block_low_r[LAST][3:1] : block_low_r[LAST][2:0]);

  // Writer tap
  logic                writer_valid;
  logic [   USE_W-1:0] writer_used;
  logic [WR_LANES-1:0] writer_first_used;
  logic                writer_first_last;
  logic                writer_valid_nxt;
  logic [WR_LANES-1:0] writer_first_used_nxt;
  logic                writer_first_last_nxt;
  logic [ GROUP_W-1:0] writer_group_first;
  logic [ GROUP_W-1:0] writer_group_final;

  chw_post_tap #(
      .N(N)
  ) u_tap (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_abort         (i_abort),
      .i_adv           (adv),
      .i_int4          (int4),
      .i_int32         (int32),
      .i_raw_valid     (valid_r[0]),
      .i_raw_mask      (mask_r[0]),
      .i_tap_valid     (valid_r[LAST-1] && write_r[LAST-1]),
      .i_tap_mask      (mask_r[LAST-1]),
      .i_writer_valid  (int32 ? valid_r[1] : (valid_r[LAST] && write_r[LAST])),
      .i_writer_mask   (writer_mask),
      .o_valid         (writer_valid),
      .o_used          (writer_used),
      .o_first_used    (writer_first_used),
      .o_first_last    (writer_first_last),
      .o_group_first   (writer_group_first),
      .o_group_final   (writer_group_final),
      .o_valid_nxt     (writer_valid_nxt),
      .o_first_used_nxt(writer_first_used_nxt),
      .o_first_last_nxt(writer_first_last_nxt)
  );

  chw_post_writer #(
      .N(N)
  ) u_writer (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_abort         (i_abort),
      .i_int4          (int4),
      .i_int32         (int32),
      .i_valid         (writer_valid),
      .i_hold          (hold),
      .i_word_addr     (writer_word),
      .i_lead          (writer_lead),
      .i_mask          (writer_mask),
      .i_word_used     (writer_used),
      .i_group_first   (writer_group_first),
      .i_group_final   (writer_group_final),
      .i_first_used    (writer_first_used),
      .i_first_last    (writer_first_last),
      .i_valid_nxt     (writer_valid_nxt),
      .i_first_used_nxt(writer_first_used_nxt),
      .i_first_last_nxt(writer_first_last_nxt),
      .i_values        (results),
      .i_sums          (sums),
      .o_stall         (writer_stall),
      .o_wr_req_valid  (o_wr_req_valid),
      .o_wr_req        (o_wr_req),
      .i_wr_req_ready  (i_wr_req_ready),
      .o_busy          (writer_busy),
      .o_push          (writer_push)
  );

  // Find the cycle in which a tile's last pixel leaves the pipeline
  assign exit_tile = adv && (int32 ? (valid_r[1] && tlast_r[1]) : (valid_r[LAST] && tlast_r[LAST]));

  // Write tracking
  chw_post_track u_track (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_abort             (i_abort),
      .i_start             (i_start),
      .i_start_ctx         (i_start_ctx),
      .i_cfg               (i_cfg),
      .i_ctx_cfg           (ctx_cfg),
      .i_pix_accept        (accept),
      .i_pix_tile_last     (head.tile_last),
      .i_pix_first_tile    (head_first_tile),
      .i_pix_ctx           (tag.ctx),
      .i_pix_layer_last    (tag.layer_last),
      .i_pix_band_base     (tag.band_base),
      .i_pix_band_width    (tag.band_width),
      .i_pix_oy            (cur_oy),
      .i_pix_ox_last       (ox_last),
      .i_c_out             (cfg.c_out),
      .i_tile_exit         (exit_tile),
      .i_writer_push       (writer_push),
      .i_writer_busy       (writer_busy),
      .i_wr_lanes_empty    (i_wr_lanes_empty),
      .i_wr_grant          (i_wr_grant),
      .o_record_room       (record_room),
      .o_resync            (resync),
      .o_busy              (track_busy),
      .o_tile_written      (o_tile_written),
      .o_tile_written_ctx  (o_tile_written_ctx),
      .o_layer_done        (o_layer_done),
      .o_layer_done_ctx    (o_layer_done_ctx),
      .o_pool_pending_valid(o_pool_pending_valid),
      .o_pool_pending_lo   (o_pool_pending_lo)
  );

  // Completion
  logic drained;
  assign drained = (valid_r == '0) && !writer_busy && !reader_busy && i_wr_lanes_empty;
  assign o_idle  = (state_r != ST_SETUP) && drained && !mul_busy && !track_busy && input_empty;

`ifndef SYNTHESIS
  a_band_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept |-> (32'(head_offset) % ROT_STEP) == 0 && 32'(head_offset) + 32'(tag.channels) <= N);
  a_columns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept && pool_en |-> 32'(cfg.out_w) <= MAX_COLS);
  a_residual_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) res_push |-> res_addr_s0[2:0] == 3'd0);
  a_abort_drops_poison :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abort |=> !o_poison [* 2]);
  // The reader's busy leaves out a residual push, so the unit must not be idle at one
  a_push_not_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) res_push |-> !o_idle);
  a_hold_registers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_r == (stall_entry || stall_res));
  a_format_still :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && valid_r != '0 |=> $stable(
      int32
  ));
`endif

endmodule
