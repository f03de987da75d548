// Depthwise tile sequencer

module chw_dw_seq
  import chw_pkg::*;
  import chw_dw_pkg::*;
#(
    parameter int N = ARRAY_DIM
) (
    input logic i_clk,
    input logic i_rst_n,

    // Layer control
    input  layer_cfg_t i_cfg,
    input  logic       i_start,
    input  logic       i_abort,
    input  mode_e      i_mode,
    input  logic       i_issue_hold,
    output logic       o_idle,

    // Tile commands to the fetch unit
    output logic     o_tile_valid,
    output dw_tile_t o_tile,
    input  logic     i_tile_ready,

    // Credits and retire from the drain checker
    input logic i_credit_return,
    input logic i_retire,
    input logic i_rewind
);

  localparam int ADDR_W = SPAD_BYTE_ADDR_W;
  localparam int LOG_N = $clog2(N);
  localparam int GROUPS = 4;
  localparam int GROUP_CH = N / GROUPS;
  localparam int GROUP_W = $clog2(GROUPS);
  localparam int TAG_CNT_W = 6;
  localparam int CREDIT_W = $clog2(HOLD_SLOTS + 1);
  localparam int SLOT_W = (HOLD_SLOTS > 1) ? $clog2(HOLD_SLOTS) : 1;

  // Band cursor with one restart walker per channel group
  typedef struct packed {
    logic [CH_W-1:0]              base;
    logic [ADDR_W-1:0]            wgt_addr;
    logic [GROUPS-1:0]            live;
    dw_walk_t [GROUPS-1:0]        pos;
  } cursor_t;

  // Layer constants
  mode_e                        mode_r;
  logic                         stride2_r;
  logic        [    CH_W-1:0]   channels_r;
  logic        [   DIM_W-1:0]   out_w_r;
  logic        [   DIM_W-1:0]   out_h_m1_r;
  logic signed [DW_POS_W-1:0]   x_origin_r;
  logic signed [DW_POS_W-1:0]   y_origin_r;
  logic        [  ADDR_W-1:0]   in_run_full_r;
  logic        [  ADDR_W-1:0]   in_run_half_r;
  logic        [  ADDR_W-1:0]   out_run_full_r;
  logic        [  ADDR_W-1:0]   out_run_half_r;
  logic        [  ADDR_W-1:0]   in_row_step_r;
  logic        [  ADDR_W-1:0]   left_offset_r;
  logic        [  ADDR_W-1:0]   top_offset_r;
  logic        [  ADDR_W-1:0]   row_first_r;
  logic        [  ADDR_W-1:0]   in_row_origin_r;
  logic        [  ADDR_W-1:0]   wgt_band_step_r;
  logic        [  ADDR_W-1:0]   wgt_group_step_r [GROUPS];

  // Control state
  logic                         active_r;
  logic                         active_nxt;
  logic        [           1:0] setup_r;
  logic        [           1:0] setup_nxt;
  logic                         issue_done_r;
  logic                         issue_done_nxt;
  logic                         cold_r;
  logic                         cold_nxt;

  // Issue cursor and tile output
  cursor_t                      cur_r;
  cursor_t                      cur_nxt;
  cursor_t                      band_next;
  dw_walk_t                     walk_origin;
  logic        [ GROUP_W-1:0]   first_group;
  logic        [  GROUPS-1:0]   block;
  dw_walk_t                     walk;
  dw_walk_t                     walk_next;
  logic        [TAG_CNT_W-1:0]  run_max;
  logic        [TAG_CNT_W-1:0]  band_groups;
  logic        [TAG_CNT_W-1:0]  run;
  logic        [    CH_W-1:0]   tile_base;
  logic        [    CH_W-1:0]   tile_left;
  logic        [TAG_CNT_W-1:0]  tile_channels;
  logic                         row_end;
  logic                         block_end;
  logic                         layer_last;
  dw_tile_t                     tile;
  logic                         has_work;
  logic                         compute;

  dw_tile_t                     out_r;
  logic                         out_full_r;
  logic                         out_full_nxt;
  logic        [  GROUPS-1:0]   out_block_r;
  logic                         out_block_end_r;
  dw_walk_t                     out_next_r;
  logic                         take;

  // Tag counters and credits
  logic        [ EPOCH_W-1:0]   epoch_r;
  logic        [   SEQ_W-1:0]   seq_r;
  logic        [CREDIT_W-1:0]   credit_r;
  logic        [CREDIT_W-1:0]   credit_nxt;
  logic                         credit_ok_r;

  // History of issued tiles not yet retired
  cursor_t                      hist_r           [HOLD_SLOTS];
  logic        [  SLOT_W-1:0]   hist_rd_r;
  logic        [  SLOT_W-1:0]   hist_rd_nxt;
  logic        [  SLOT_W-1:0]   hist_wr_r;
  logic        [  SLOT_W-1:0]   hist_wr_nxt;
  logic        [CREDIT_W-1:0]   hist_count_r;
  logic        [CREDIT_W-1:0]   hist_count_nxt;
  logic                         hist_pop;
  logic                         hist_push;
  logic        [  SLOT_W-1:0]   hist_second;
  cursor_t                      rewind_target;
  logic                         rewind_load;

  // Events
  logic                         start;
  logic                         abort;
  logic                         rewind;
  logic                         rise;

  // Advance a history pointer with wrap at HOLD_SLOTS
  function automatic logic [SLOT_W-1:0] next_slot(input logic [SLOT_W-1:0] slot);
    return (slot == SLOT_W'(HOLD_SLOTS - 1)) ? '0 : slot + 1'b1;
  endfunction

  // Mark the channel groups that hold channels of the layer from a band base
  function automatic logic [GROUPS-1:0] live_groups(input logic [CH_W-1:0] base,
                                                    input logic [CH_W-1:0] channels);
    logic [GROUPS-1:0] live;
    for (int g = 0; g < GROUPS; g++) begin
      live[g] = ({1'b0, channels} > {1'b0, base} + (CH_W + 1)'(g * GROUP_CH));
    end
    return live;
  endfunction

  assign start  = i_start && !active_r;
  assign abort  = i_abort && active_r;
  assign rewind = i_rewind && active_r && !i_abort;
  assign rise   = active_r && !i_abort && (i_mode > mode_r);
  assign take   = o_tile_valid && i_tile_ready;

  // Follow mode rises inside the layer and take the mode afresh at start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r <= MODE_PERF;
    end else if (start || rise) begin
      mode_r <= i_mode;
    end
  end

  // Capture layer constants at start
  always_ff @(posedge i_clk) begin
    if (start) begin
      stride2_r <= i_cfg.stride2;
      channels_r <= i_cfg.c_out;
      out_w_r <= i_cfg.out_w;
      out_h_m1_r <= i_cfg.out_h - 1'b1;
      x_origin_r <= -DW_POS_W'(i_cfg.pad_left);
      y_origin_r <= -DW_POS_W'(i_cfg.pad_top);
      in_run_full_r <= ADDR_W'(i_cfg.in_pitch) << (LOG_N + 32'(i_cfg.stride2));
      in_run_half_r <= ADDR_W'(i_cfg.in_pitch) << (LOG_N - 1 + 32'(i_cfg.stride2));
      out_run_full_r <= ADDR_W'(i_cfg.out_pitch) << LOG_N;
      out_run_half_r <= ADDR_W'(i_cfg.out_pitch) << (LOG_N - 1);
      in_row_step_r <= i_cfg.stride2 ? i_cfg.in_row_pitch << 1 : i_cfg.in_row_pitch;
      left_offset_r  <= (i_cfg.pad_left[1] ? ADDR_W'({i_cfg.in_pitch, 1'b0}) : '0)
                      + (i_cfg.pad_left[0] ? ADDR_W'(i_cfg.in_pitch) : '0);
      top_offset_r   <= (i_cfg.pad_top[1] ? i_cfg.in_row_pitch << 1 : '0)
                      + (i_cfg.pad_top[0] ? i_cfg.in_row_pitch : '0);
      wgt_band_step_r <= i_cfg.wgt_pitch << LOG_N;
      wgt_group_step_r[0] <= '0;
      wgt_group_step_r[1] <= i_cfg.wgt_pitch << (LOG_N - 2);
      wgt_group_step_r[2] <= i_cfg.wgt_pitch << (LOG_N - 1);
      wgt_group_step_r[3] <= (i_cfg.wgt_pitch << (LOG_N - 1)) + (i_cfg.wgt_pitch << (LOG_N - 2));
    end
  end

  // Derive the row start offsets during setup
  always_ff @(posedge i_clk) begin
    if (setup_r == 2'd1) begin
      in_row_origin_r <= i_cfg.in_base - top_offset_r;
      row_first_r     <= in_row_step_r - left_offset_r;
    end
  end

  // Walker at the first pixel of a band
  always_comb begin
    walk_origin              = '0;
    walk_origin.cols_left    = out_w_r;
    walk_origin.row_last     = (out_h_m1_r == '0);
    walk_origin.y0           = y_origin_r;
    walk_origin.xs           = x_origin_r;
    walk_origin.in_row_addr  = in_row_origin_r;
    walk_origin.in_addr      = in_row_origin_r - left_offset_r;
    walk_origin.out_row_addr = i_cfg.out_base;
    walk_origin.out_addr     = i_cfg.out_base;
  end

  // Pick the lowest live group and the block of groups the mode covers
  always_comb begin
    first_group = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (cur_r.live[g]) begin
        first_group = GROUP_W'(g);
      end
    end
    case (mode_r)
      MODE_PERF: band_groups = TAG_CNT_W'(GROUPS);
      MODE_DUAL: band_groups = TAG_CNT_W'(GROUPS / 2);
      default:   band_groups = TAG_CNT_W'(1);
    endcase
    block = '0;
    for (int g = 0; g < GROUPS; g++) begin
      if ((GROUP_W + 1)'(g) >= {1'b0, first_group}
          && (TAG_CNT_W)'(g) < (TAG_CNT_W)'(first_group) + band_groups) begin
        block[g] = 1'b1;
      end
    end
  end

  // Form the next tile from the issue cursor
  always_comb begin
    walk          = cur_r.pos[first_group];
    run_max       = (mode_r == MODE_TRIPLE) ? TAG_CNT_W'(N / 2) : TAG_CNT_W'(N);
    run           = ({2'b0, walk.cols_left} < (DIM_W + 2)'(run_max)) ? TAG_CNT_W'(walk.cols_left) : run_max;
    tile_base     = cur_r.base + CH_W'(first_group) * CH_W'(GROUP_CH);
    tile_left     = channels_r - tile_base;
    tile_channels = (tile_left < CH_W'(band_groups) * CH_W'(GROUP_CH))
        ? TAG_CNT_W'(tile_left) : band_groups * TAG_CNT_W'(GROUP_CH);
    row_end       = ({2'b0, walk.cols_left} <= (DIM_W + 2)'(run_max));
    block_end     = row_end && walk.row_last;
    layer_last    = block_end && ((cur_r.live & ~block) == '0)
        && ({1'b0, cur_r.base} + (CH_W + 1)'(N) >= {1'b0, channels_r});

    tile                  = '0;
    tile.tag.pos.oy       = walk.oy;
    tile.tag.pos.ox       = walk.ox;
    tile.tag.pos.out_addr = walk.out_addr;
    tile.tag.epoch        = '0;
    tile.tag.seq          = '0;
    tile.tag.mode         = mode_r;
    tile.tag.band_base    = tile_base;
    tile.tag.band_width   = band_groups * TAG_CNT_W'(GROUP_CH);
    tile.tag.pixel_base   = walk.pixel;
    tile.tag.pixels       = run;
    tile.tag.channels     = tile_channels;
    tile.tag.layer_last   = layer_last;
    tile.cold             = cold_r;
    tile.row_end          = row_end;
    tile.y0               = walk.y0;
    tile.xs               = walk.xs;
    tile.act_addr         = walk.in_addr + ADDR_W'(tile_base);
    tile.wgt_addr         = cur_r.wgt_addr + wgt_group_step_r[first_group];
  end

  // Step the walker past the tile
  always_comb begin
    walk_next       = walk;
    walk_next.pixel = walk.pixel + PIX_W'(run);
    if (row_end) begin
      walk_next.oy           = walk.oy + 1'b1;
      walk_next.ox           = '0;
      walk_next.cols_left    = out_w_r;
      walk_next.row_last     = (walk.oy + 1'b1 == out_h_m1_r);
      walk_next.y0           = walk.y0 + (stride2_r ? DW_POS_W'(2) : DW_POS_W'(1));
      walk_next.xs           = x_origin_r;
      walk_next.in_row_addr  = walk.in_row_addr + in_row_step_r;
      walk_next.in_addr      = walk.in_row_addr + row_first_r;
      walk_next.out_row_addr = walk.out_row_addr + i_cfg.out_row_pitch;
      walk_next.out_addr     = walk.out_row_addr + i_cfg.out_row_pitch;
    end else begin
      walk_next.ox        = walk.ox + DIM_W'(run_max);
      walk_next.cols_left = walk.cols_left - DIM_W'(run_max);
      walk_next.xs        = walk.xs + (DW_POS_W'(run_max) << stride2_r);
      walk_next.in_addr   = walk.in_addr + ((mode_r == MODE_TRIPLE) ? in_run_half_r : in_run_full_r);
      walk_next.out_addr  = walk.out_addr + ((mode_r == MODE_TRIPLE) ? out_run_half_r : out_run_full_r);
    end
  end

  // Open the next band once every group of this one has ended
  always_comb begin
    band_next          = cur_r;
    band_next.base     = cur_r.base + CH_W'(N);
    band_next.wgt_addr = cur_r.wgt_addr + wgt_band_step_r;
    band_next.live     = live_groups(cur_r.base + CH_W'(N), channels_r);
    for (int g = 0; g < GROUPS; g++) begin
      band_next.pos[g] = walk_origin;
    end
  end

  // Find the rewind target, the oldest tile left after this cycle's retire
  assign hist_pop      = i_retire && (hist_count_r != '0);
  assign hist_second   = next_slot(hist_rd_r);
  assign rewind_target = i_retire ? hist_r[hist_second] : hist_r[hist_rd_r];
  assign rewind_load   = rewind && (hist_count_r > CREDIT_W'(hist_pop));
  assign hist_push     = take && !rewind && !abort;

  assign has_work      = active_r && (setup_r == 2'd0) && (cur_r.live != '0);
  assign compute       = has_work && !out_full_r && !rise && !rewind_load;

  // Sequence the layer
  always_comb begin
    active_nxt     = active_r;
    setup_nxt      = setup_r;
    issue_done_nxt = issue_done_r;
    cold_nxt       = cold_r;
    cur_nxt        = cur_r;
    out_full_nxt   = out_full_r;
    hist_rd_nxt    = hist_rd_r;
    hist_wr_nxt    = hist_wr_r;
    hist_count_nxt = hist_count_r;

    // Load a tile, then advance the cursor when it is taken
    if (compute) begin
      out_full_nxt = 1'b1;
    end
    if (take) begin
      out_full_nxt = 1'b0;
      cold_nxt     = 1'b0;
      for (int g = 0; g < GROUPS; g++) begin
        if (out_block_r[g]) begin
          cur_nxt.pos[g] = out_next_r;
        end
      end
      if (out_block_end_r) begin
        cur_nxt.live = cur_r.live & ~out_block_r;
        if ((cur_r.live & ~out_block_r) == '0) begin
          cur_nxt = band_next;
        end
      end
      if (out_r.tag.layer_last) begin
        issue_done_nxt = 1'b1;
      end
    end
    if (hist_pop) begin
      hist_rd_nxt = hist_second;
    end
    if (hist_push) begin
      hist_wr_nxt = next_slot(hist_wr_r);
    end
    hist_count_nxt = hist_count_r + CREDIT_W'(hist_push) - CREDIT_W'(hist_pop);

    // Form the next tile again in the current mode after a rise
    if (rise) begin
      out_full_nxt = 1'b0;
    end

    // Regenerate from the oldest tile not retired
    if (rewind_load) begin
      cur_nxt        = rewind_target;
      out_full_nxt   = 1'b0;
      cold_nxt       = 1'b1;
      issue_done_nxt = 1'b0;
      hist_rd_nxt    = '0;
      hist_wr_nxt    = '0;
      hist_count_nxt = '0;
    end

    // Walk the setup steps, then start at band 0 pixel 0
    if (setup_r != 2'd0) begin
      setup_nxt = setup_r + 1'b1;
    end
    if (setup_r == 2'd2) begin
      setup_nxt        = 2'd0;
      cur_nxt.base     = '0;
      cur_nxt.wgt_addr = i_cfg.wgt_base;
      cur_nxt.live     = live_groups('0, channels_r);
      for (int g = 0; g < GROUPS; g++) begin
        cur_nxt.pos[g] = walk_origin;
      end
    end

    // Leave the layer once every tile has retired
    if (issue_done_nxt && (hist_count_nxt == '0)) begin
      active_nxt = 1'b0;
    end

    // Drop everything not yet taken on abort
    if (abort) begin
      active_nxt     = 1'b0;
      setup_nxt      = 2'd0;
      issue_done_nxt = 1'b1;
      out_full_nxt   = 1'b0;
      cur_nxt.live   = '0;
      hist_rd_nxt    = '0;
      hist_wr_nxt    = '0;
      hist_count_nxt = '0;
    end

    // Open a new layer
    if (start) begin
      active_nxt     = 1'b1;
      setup_nxt      = 2'd1;
      issue_done_nxt = 1'b0;
      cold_nxt       = 1'b1;
      out_full_nxt   = 1'b0;
      cur_nxt.live   = '0;
      hist_rd_nxt    = '0;
      hist_wr_nxt    = '0;
      hist_count_nxt = '0;
    end
  end

  // Count credits
  assign credit_nxt = credit_r - CREDIT_W'(take) + CREDIT_W'(i_credit_return);

  // Control registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r     <= 1'b0;
      setup_r      <= 2'd0;
      issue_done_r <= 1'b0;
      cold_r       <= 1'b1;
      out_full_r   <= 1'b0;
      cur_r.live   <= '0;
      hist_rd_r    <= '0;
      hist_wr_r    <= '0;
      hist_count_r <= '0;
      epoch_r      <= '0;
      seq_r        <= '0;
      credit_r     <= CREDIT_W'(HOLD_SLOTS);
      credit_ok_r  <= 1'b1;
    end else begin
      active_r     <= active_nxt;
      setup_r      <= setup_nxt;
      issue_done_r <= issue_done_nxt;
      cold_r       <= cold_nxt;
      out_full_r   <= out_full_nxt;
      cur_r.live   <= cur_nxt.live;
      hist_rd_r    <= hist_rd_nxt;
      hist_wr_r    <= hist_wr_nxt;
      hist_count_r <= hist_count_nxt;
      // Refill the credits at each layer start, when every unit downstream is idle
      if (start) begin
        credit_r    <= CREDIT_W'(HOLD_SLOTS);
        credit_ok_r <= 1'b1;
      end else begin
        credit_r    <= credit_nxt;
        credit_ok_r <= (credit_nxt != '0);
      end
      if (rewind) begin
        epoch_r <= epoch_r + 1'b1;
      end
      if (start) begin
        seq_r <= '0;
      end else if (take) begin
        seq_r <= seq_r + 1'b1;
      end
    end
  end

  // Cursor position fields
  always_ff @(posedge i_clk) begin
    cur_r.base     <= cur_nxt.base;
    cur_r.wgt_addr <= cur_nxt.wgt_addr;
    cur_r.pos      <= cur_nxt.pos;
  end

  // Hold the formed tile until it is taken
  always_ff @(posedge i_clk) begin
    if (compute) begin
      out_r           <= tile;
      out_block_r     <= block;
      out_block_end_r <= block_end;
      out_next_r      <= walk_next;
    end
  end

  // Record the cursor of each issued tile
  always_ff @(posedge i_clk) begin
    if (hist_push) begin
      hist_r[hist_wr_r] <= cur_r;
    end
  end

  // Drive the tile command
  assign o_tile_valid = out_full_r && credit_ok_r && !i_issue_hold && active_r;

  always_comb begin
    o_tile           = out_r;
    o_tile.tag.epoch = epoch_r;
    o_tile.tag.seq   = seq_r;
  end

  assign o_idle = !active_r;

  // Fields the sequencer does not use
  logic unused_cfg;
  assign unused_cfg = ^{i_cfg.depthwise, i_cfg.int4, i_cfg.min_mode, i_cfg.layer_id, i_cfg.in_h,
                        i_cfg.in_w, i_cfg.c_in, i_cfg.kh, i_cfg.kw, i_cfg.pad_bottom,
                        i_cfg.pad_right, i_cfg.pad_value, i_cfg.param_base, i_cfg.out_zp,
                        i_cfg.clamp_lo, i_cfg.clamp_hi, i_cfg.out_fmt, i_cfg.pool, i_cfg.pool3,
                        i_cfg.pool_stride2, i_cfg.res_en, i_cfg.out_h};

`ifndef SYNTHESIS
  // Credits never exceed the pool
  a_credit_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_r <= CREDIT_W'(HOLD_SLOTS));

  // Issue only with a credit
  a_take_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> credit_r != '0);

  // Command holds until taken, unless dropped by abort, rewind or a rise
  a_tile_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tile_valid && !i_tile_ready && !i_abort && !i_rewind && !rise && !i_issue_hold
        |=> out_full_r && $stable(o_tile));

  // History never overflows, because each entry holds a credit
  a_hist_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hist_count_r <= CREDIT_W'(HOLD_SLOTS));

  // Retire only tiles that were issued in this layer
  a_retire_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_retire && active_r && !i_abort |-> hist_count_r != '0);

  // Rewind names a tile still waiting to retire
  a_rewind_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rewind |-> rewind_load);

  // Start only when idle
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !active_r);

  // Tile geometry stays inside the mode's tile
  a_tile_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tile_valid |-> (o_tile.tag.pixels != '0) && (o_tile.tag.channels != '0)
        && (o_tile.tag.channels <= o_tile.tag.band_width));

  // Mode never falls inside a layer
  a_mode_rise_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active_r && !start |=> mode_r >= $past(
      mode_r
  ));
`endif

endmodule
