// Self-test pattern generator

module chw_safety_gen
  import chw_pkg::*;
  import chw_safety_pkg::*;
#(
    parameter int N = ARRAY_DIM,
    parameter bit ENABLE_TRIPLE = 1'b1,
    parameter bit ENABLE_INT4 = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Pass control
    input  logic i_clear,
    input  logic i_flush,
    input  logic i_go,
    input  logic i_clear_go,
    input  logic i_stop,
    output logic o_tile_start,
    output logic o_at_break,
    output logic o_at_trial,
    output logic o_done,
    output logic o_test,

    // Chain lanes into the array
    output act_lane_t [N-1:0][CHAIN_PAR-1:0]      o_act,
    output logic      [N-1:0][CHAIN_PAR-1:0][7:0] o_wgt,

    // Tags to the drain checker
    output logic      o_tag_valid,
    output tile_tag_t o_tag
);

  localparam int SKEW = N / 2;
  localparam int TILES = ENABLE_TRIPLE ? ST_TILES : ST_TILES / 2;
  localparam int SLOT_W = $clog2(ST_SLOTS);

  // Operand counters and generators
  logic        [   ST_TILE_W-1:0]                     tile_r;
  logic        [      SLOT_W-1:0]                     slot_r;
  logic                                               hold;
  logic                                               in_tile_r;
  logic                                               clear_tile_r;
  logic                                               clear_tile;
  logic        [       SIG_W-1:0]                     act_state_r;
  logic        [       SIG_W-1:0]                     wgt_state_r;
  logic                                               feed;
  logic        [ST_SUBPASS_W-1:0]                     subpass;
  logic        [             3:0]                     local_tile;
  logic        [             1:0]                     odd_copy;

  // Operand history for the skew
  st_operand_t                                        operand;
  st_operand_t [        SKEW-1:0]                     hist;
  st_operand_t [        SKEW-1:1]                     hist_r;

  // Output registers
  act_lane_t   [           N-1:0][CHAIN_PAR-1:0]      act_r;
  logic        [           N-1:0][CHAIN_PAR-1:0][7:0] wgt_r;
  logic                                               tag_valid_r;
  logic                                               test_r;
  tile_tag_t                                          tag_r;

  // Pick the copy of sub-pass 4 that gets different data
  function automatic logic [1:0] third_of(input logic [3:0] index);
    case (index)
      4'd0, 4'd3, 4'd6, 4'd9, 4'd12, 4'd15: return 2'd0;
      4'd1, 4'd4, 4'd7, 4'd10, 4'd13: return 2'd1;
      default: return 2'd2;
    endcase
  endfunction

  // Walk tiles and operand slots
  // A tile starts only with i_go, which carries the issue credit, and then runs its slots back to
  // back so that its last operand is never delayed. The hold slot in the middle of every tile
  // carries the next operand's bytes with valid low, which a PE must not accumulate. The clear
  // tile starts with i_clear_go instead, spends no credit, has no tag and leaves the tile count.
  assign feed = !i_stop && (in_tile_r || i_clear_go || (i_go && (tile_r < ST_TILE_W'(TILES))));
  assign hold = (slot_r == SLOT_W'(ST_HOLD_AT));
  assign subpass = tile_r[6:4];
  assign local_tile = tile_r[3:0];
  assign odd_copy = third_of(local_tile);
  assign clear_tile = clear_tile_r || (i_clear_go && !in_tile_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      tile_r       <= '0;
      slot_r       <= '0;
      in_tile_r    <= 1'b0;
      clear_tile_r <= 1'b0;
      act_state_r  <= GEN_SEED_ACT;
      wgt_state_r  <= GEN_SEED_WGT;
    end else if (feed) begin
      if (!hold) begin
        act_state_r <= sig_step(act_state_r, '0);
        wgt_state_r <= sig_step(wgt_state_r, '0);
      end
      in_tile_r    <= (slot_r != SLOT_W'(ST_SLOTS - 1));
      clear_tile_r <= clear_tile && (slot_r != SLOT_W'(ST_SLOTS - 1));
      if (slot_r == SLOT_W'(ST_SLOTS - 1)) begin
        slot_r <= '0;
        if (!clear_tile) begin
          tile_r <= tile_r + 1'b1;
        end
      end else begin
        slot_r <= slot_r + 1'b1;
      end
    end else if (i_stop) begin
      in_tile_r    <= 1'b0;
      clear_tile_r <= 1'b0;
    end
  end

  assign o_tile_start = feed && (slot_r == '0) && !clear_tile;
  assign o_at_break = (tile_r == ST_TILE_W'(ST_CLEAR_AFTER)) && !in_tile_r;
  assign o_at_trial = (tile_r == ST_TILE_W'(ST_TRIAL_FIRST)) && !in_tile_r;
  assign o_done = (tile_r == ST_TILE_W'(TILES)) && !in_tile_r;

  // Describe the operand entering unskewed
  always_comb begin
    operand.live = feed;
    operand.valid = feed && !hold;
    operand.first = feed && (hold || slot_r == '0);
    operand.last = feed && (hold || slot_r == SLOT_W'(ST_SLOTS - 1));
    operand.int4 = ENABLE_INT4 && feed && tile_r[0] && !clear_tile;
    operand.tile_low = clear_tile ? 3'd0 : tile_r[2:0];
    operand.mode = clear_tile ? MODE_PERF : subpass_mode(subpass);
    operand.data_index = '0;
    if (clear_tile) begin
      operand.data_index = '0;
    end else if (subpass == 3'd2 || subpass == 3'd5) begin
      operand.data_index = {2'd2, 2'd1, 2'd0};
    end else if (subpass == 3'd4) begin
      operand.data_index[odd_copy] = 2'd1;
    end
    operand.act_state = act_state_r;
    operand.wgt_state = wgt_state_r;
  end

  // Keep the last operands for the skewed rows and columns
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_flush) begin
      for (int d = 1; d < SKEW; d++) begin
        hist_r[d] <= '0;
      end
    end else begin
      hist_r[1] <= operand;
      for (int d = 2; d < SKEW; d++) begin
        hist_r[d] <= hist_r[d-1];
      end
    end
  end

  assign hist[0] = operand;
  for (genvar d = 1; d < SKEW; d++) begin : g_hist
    assign hist[d] = hist_r[d];
  end

  // Drive the activation lanes
  for (genvar i = 0; i < N; i++) begin : g_act_row
    for (genvar p = 0; p < CHAIN_PAR; p++) begin : g_par
      operand_ctrl_t                      flags;
      logic                               live;
      mode_e                              mode;
      logic          [ST_COPIES-1:0][1:0] data_index;
      logic          [    SIG_W-1:0]      state;
      logic                               idle;
      logic          [          1:0]      copy;
      logic          [          1:0]      index;
      logic          [          7:0]      byte_value;

      assign flags = '{
              valid: hist[i/2].valid,
              first: hist[i/2].first,
              last: hist[i/2].last,
              int4: hist[i/2].int4
          };
      assign live = hist[i/2].live;
      assign mode = hist[i/2].mode;
      assign data_index = hist[i/2].data_index;
      assign state = hist[i/2].act_state;

      // Map the lane to its copy and pixel
      always_comb begin
        idle = 1'b0;
        copy = 2'd0;
        case (mode)
          MODE_DUAL: copy = 2'(p);
          MODE_TRIPLE: begin
            idle = (i % 2 == 1) && (p == 1);
            copy = (i % 2 == 1) ? 2'd2 : 2'(p);
          end
          default:   copy = 2'd0;
        endcase
        index = data_index[copy];
      end

      // Select the byte of the lane's pixel for the copy's data index, or the tile's corner byte
      localparam int PIXEL_PERF = i;
      localparam int PIXEL_TRIPLE = i / 2;

      always_comb begin
        if (flags.valid && flags.last) begin
          byte_value = corner_act(hist[i/2].tile_low);
        end else if (mode == MODE_TRIPLE) begin
          byte_value = (index == 2'd2) ?
              rot_byte(state, PIXEL_TRIPLE + 2 * COPY_SHIFT) : (index == 2'd1) ?
              rot_byte(state, PIXEL_TRIPLE + COPY_SHIFT) : rot_byte(state, PIXEL_TRIPLE);
        end else begin
          byte_value = (index == 2'd2) ?
              rot_byte(state, PIXEL_PERF + 2 * COPY_SHIFT) : (index == 2'd1) ?
              rot_byte(state, PIXEL_PERF + COPY_SHIFT) : rot_byte(state, PIXEL_PERF);
        end
      end

      always_ff @(posedge i_clk) begin
        if (!i_rst_n || i_clear || i_flush) begin
          act_r[i][p].ctrl <= '0;
        end else begin
          act_r[i][p].ctrl <= idle ? '0 : flags;
        end
      end

      always_ff @(posedge i_clk) begin
        act_r[i][p].data <= (live && !idle) ? byte_value : '0;
      end
    end
  end

  // Drive the weight lanes
  for (genvar j = 0; j < N; j++) begin : g_wgt_col
    for (genvar p = 0; p < CHAIN_PAR; p++) begin : g_par
      logic                       live;
      mode_e                      mode;
      logic  [ST_COPIES-1:0][1:0] data_index;
      logic  [    SIG_W-1:0]      state;
      logic                       idle;
      logic  [          1:0]      copy;
      logic  [          1:0]      index;
      logic  [          7:0]      byte_value;

      assign live       = hist[j/2].live;
      assign mode       = hist[j/2].mode;
      assign data_index = hist[j/2].data_index;
      assign state      = hist[j/2].wgt_state;

      // Map the lane to its copy and channel
      always_comb begin
        idle = 1'b0;
        copy = 2'd0;
        case (mode)
          MODE_DUAL: copy = 2'(j % 2);
          MODE_TRIPLE: begin
            idle = (j % 2 == 1) && (p == 1);
            copy = (p == 1) ? 2'd2 : 2'(j % 2);
          end
          default:   copy = 2'd0;
        endcase
        index = data_index[copy];
      end

      // Select the byte of the lane's channel for the copy's data index, or the tile's corner byte
      localparam int CHANNEL_PERF = j;
      localparam int CHANNEL_PAIR = j / 2;

      always_comb begin
        if (hist[j/2].valid && hist[j/2].last) begin
          byte_value = corner_wgt(hist[j/2].tile_low);
        end else if (mode == MODE_PERF) begin
          byte_value = rot_byte(state, CHANNEL_PERF);
        end else begin
          byte_value = (index == 2'd2) ?
              rot_byte(state, CHANNEL_PAIR + 2 * COPY_SHIFT) : (index == 2'd1) ?
              rot_byte(state, CHANNEL_PAIR + COPY_SHIFT) : rot_byte(state, CHANNEL_PAIR);
        end
      end

      always_ff @(posedge i_clk) begin
        wgt_r[j][p] <= (live && !idle) ? byte_value : '0;
      end
    end
  end

  assign o_act = act_r;
  assign o_wgt = wgt_r;

  // Raise the preload level with the first tile of sub-pass 1
  // The first products of sub-pass 0 and of the clear tile see the level low, so a preload stuck
  // on shows. The level rises after the clear step, when nothing is left in the array.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      test_r <= 1'b0;
    end else if (operand.valid && operand.first && !clear_tile
                 && tile_r >= ST_TILE_W'(ST_TILES_PER_SUBPASS)) begin
      test_r <= 1'b1;
    end
  end

  assign o_test = test_r;

  // Tag each tile as its first operand enters row 0
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_valid_r <= 1'b0;
    end else begin
      tag_valid_r <= operand.valid && operand.first && !clear_tile;
    end
  end

  always_ff @(posedge i_clk) begin
    if (operand.valid && operand.first && !clear_tile) begin
      tag_r            <= '0;
      tag_r.epoch      <= tile_r[EPOCH_W-1:0];
      tag_r.seq        <= SEQ_W'(tile_r);
      tag_r.mode       <= operand.mode;
      tag_r.band_width <= (operand.mode == MODE_PERF) ? 6'(N) : 6'(N / 2);
      tag_r.channels   <= (operand.mode == MODE_PERF) ? 6'(N) : 6'(N / 2);
      tag_r.pixels     <= (operand.mode == MODE_TRIPLE) ? 6'(N / 2) : 6'(N);
      tag_r.pixel_base <= PIX_W'(tile_r) << 6;
    end
  end

  assign o_tag_valid = tag_valid_r;
  assign o_tag = tag_r;

`ifndef SYNTHESIS
  a_tile_runs_through :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    in_tile_r && !i_stop |-> feed);
  a_tag_with_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tile_start |-> operand.valid && operand.first);
  a_clear_tile_at_break :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear_go |-> o_at_break && !i_go);
  a_tiles_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tile_r <= ST_TILE_W'(TILES));
  a_triple_built :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    operand.valid |-> (ENABLE_TRIPLE || operand.mode != MODE_TRIPLE));
`endif

endmodule
