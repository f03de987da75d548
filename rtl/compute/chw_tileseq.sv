// Tile sequencer

module chw_tileseq
  import chw_pkg::*;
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
    output logic       o_issue_done,
    output logic       o_idle,

    // Tile commands to the feeders
    output logic              o_tile_valid,
    output tile_cmd_t         o_tile,
    output row_base_t [N-1:0] o_tile_rows,
    input  logic              i_tile_ready,

    // Credits and retire from the drain checker
    input logic i_credit_return,
    input logic i_retire,
    input logic i_rewind
);

  localparam int ADDR_W = SPAD_BYTE_ADDR_W;
  localparam int POS_W = DIM_W + 2;
  localparam int LOG_N = $clog2(N);
  localparam int ROW_W = (N > 1) ? LOG_N : 1;
  localparam int TAG_CNT_W = 6;
  localparam int SLOT_W = (HOLD_SLOTS > 1) ? $clog2(HOLD_SLOTS) : 1;

  // Walker state at one output pixel
  typedef struct packed {
    logic [PIX_W-1:0]        pixel;
    logic [DIM_W-1:0]        oy;
    logic [DIM_W-1:0]        ox;
    logic signed [POS_W-1:0] y;
    logic signed [POS_W-1:0] x;
    logic [ADDR_W-1:0]       in_row_addr;
    logic [ADDR_W-1:0]       in_addr;
    logic [ADDR_W-1:0]       out_row_addr;
    logic [ADDR_W-1:0]       out_addr;
    logic                    col_last;
    logic                    row_last;
  } walker_t;

  // Position of a tile or of the next row to generate. A band split by a mode rise keeps the
  // restart pixel of its upper half while the lower half is walked.
  typedef struct packed {
    logic [CH_W-1:0]   base;
    logic [CH_W-1:0]   left;
    logic [ADDR_W-1:0] wgt_addr;
    logic              narrow;
    logic              pending;
    walker_t           restart;
    walker_t           walk;
  } cursor_t;

  // Layer constants
  mode_e                       mode_r;
  mode_e                       mode_nxt;
  logic        [    ROW_W-1:0] row_end_r;
  logic signed [    POS_W-1:0] stride_r;
  logic signed [    POS_W-1:0] x_origin_r;
  logic signed [    POS_W-1:0] y_origin_r;
  logic        [   ADDR_W-1:0] in_col_step_r;
  logic        [   ADDR_W-1:0] in_row_step_r;
  logic        [   ADDR_W-1:0] out_col_step_r;
  logic        [   ADDR_W-1:0] out_row_step_r;
  logic        [   ADDR_W-1:0] out_origin_r;
  logic        [   ADDR_W-1:0] wgt_step_full_r;
  logic        [   ADDR_W-1:0] wgt_step_half_r;
  logic        [    DIM_W-1:0] out_w_m2_r;
  logic        [    DIM_W-1:0] out_h_m2_r;
  logic                        out_w_one_r;
  logic                        out_h_one_r;
  logic        [   ADDR_W-1:0] top_offset_r;
  logic        [   ADDR_W-1:0] left_offset_r;
  logic        [   ADDR_W-1:0] in_partial_r;
  logic        [   ADDR_W-1:0] in_origin_r;

  // Layer control state
  logic                        active_r;
  logic                        active_nxt;
  logic        [          1:0] setup_r;
  logic        [          1:0] setup_nxt;
  logic                        issue_done_r;
  logic                        issue_done_nxt;

  // Generator
  cursor_t                     gen_r;
  cursor_t                     gen_nxt;
  logic                        gen_busy_r;
  logic                        gen_busy_nxt;
  logic        [    ROW_W-1:0] row_r;
  logic        [    ROW_W-1:0] row_nxt;
  walker_t                     walk_step;
  walker_t                     walk_origin;
  logic        [TAG_CNT_W-1:0] gen_width;
  logic                        gen_last;
  logic                        gen_en;
  logic                        pixel_end;
  logic                        tile_end;
  row_base_t                   gen_row;

  // Staging and output registers
  row_base_t   [        N-1:0] stage_rows_r;
  cursor_t                     stage_start_r;
  logic        [TAG_CNT_W-1:0] stage_pixels_r;
  logic        [TAG_CNT_W-1:0] stage_channels_r;
  logic                        stage_layer_last_r;
  logic                        stage_full_r;
  logic                        stage_full_nxt;
  row_base_t   [        N-1:0] out_rows_r;
  cursor_t                     out_start_r;
  logic        [TAG_CNT_W-1:0] out_pixels_r;
  logic        [TAG_CNT_W-1:0] out_channels_r;
  logic                        out_layer_last_r;
  logic                        out_full_r;
  logic                        out_full_nxt;
  logic                        load_out;
  logic                        take;
  logic        [TAG_CNT_W-1:0] out_width;

  // Tag counters and credits
  logic        [  EPOCH_W-1:0] epoch_r;
  logic        [    SEQ_W-1:0] seq_r;
  logic        [ CREDIT_W-1:0] credit_r;
  logic        [ CREDIT_W-1:0] credit_nxt;
  logic                        credit_ok_r;

  // History of issued tiles not yet retired
  cursor_t                     hist_r             [HOLD_SLOTS];
  logic        [   SLOT_W-1:0] hist_rd_r;
  logic        [   SLOT_W-1:0] hist_rd_nxt;
  logic        [   SLOT_W-1:0] hist_wr_r;
  logic        [   SLOT_W-1:0] hist_wr_nxt;
  logic        [ CREDIT_W-1:0] hist_count_r;
  logic        [ CREDIT_W-1:0] hist_count_nxt;
  logic                        hist_pop;
  logic                        hist_push;
  logic        [   SLOT_W-1:0] hist_second;
  logic                        rewind_load;
  cursor_t                     rewind_target;

  // Re-tiling
  logic                        rise;
  logic                        retile;
  cursor_t                     issue_cursor;
  cursor_t                     reload_source;

  // Events
  logic                        start;
  logic                        abort;
  logic                        rewind;

  // Advance a history pointer with wrap at HOLD_SLOTS
  function automatic logic [SLOT_W-1:0] next_slot(input logic [SLOT_W-1:0] slot);
    return (slot == SLOT_W'(HOLD_SLOTS - 1)) ? '0 : slot + 1'b1;
  endfunction

  // Give the tile width of a full or narrow band
  function automatic logic [TAG_CNT_W-1:0] tile_width(input logic narrow);
    return narrow ? TAG_CNT_W'(N / 2) : TAG_CNT_W'(N);
  endfunction

  // Split a full band at the cursor when the mode narrows the tiles. Both halves then run from
  // the cursor's pixel. An upper half without channels needs no check, because the lower half
  // is then the last of the layer.
  function automatic cursor_t fit_mode(input cursor_t cursor, input mode_e mode);
    cursor_t fitted;
    fitted = cursor;
    if (!cursor.narrow && (mode != MODE_PERF)) begin
      fitted.narrow  = 1'b1;
      fitted.pending = 1'b1;
      fitted.restart = cursor.walk;
    end
    return fitted;
  endfunction

  assign start  = i_start && !active_r;
  assign abort  = i_abort && active_r;
  assign rewind = i_rewind && active_r && !i_abort;
  assign rise   = active_r && !i_abort && (i_mode > mode_r);
  assign take   = o_tile_valid && i_tile_ready;

  // Follow mode rises inside the layer and take the mode afresh at start
  always_comb begin
    mode_nxt = mode_r;
    if (start || rise) begin
      mode_nxt = i_mode;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r    <= MODE_PERF;
      row_end_r <= ROW_W'(N - 1);
    end else begin
      mode_r    <= mode_nxt;
      row_end_r <= (mode_nxt == MODE_TRIPLE) ? ROW_W'(N / 2 - 1) : ROW_W'(N - 1);
    end
  end

  // Capture layer constants at start
  always_ff @(posedge i_clk) begin
    if (start) begin
      wgt_step_full_r <= i_cfg.wgt_pitch << LOG_N;
      wgt_step_half_r <= i_cfg.wgt_pitch << (LOG_N - 1);
      stride_r <= i_cfg.stride2 ? POS_W'(2) : POS_W'(1);
      x_origin_r <= -POS_W'(i_cfg.pad_left);
      y_origin_r <= -POS_W'(i_cfg.pad_top);
      in_col_step_r <= i_cfg.stride2 ? ADDR_W'({i_cfg.in_pitch, 1'b0}) : ADDR_W'(i_cfg.in_pitch);
      in_row_step_r <= i_cfg.stride2 ? i_cfg.in_row_pitch << 1 : i_cfg.in_row_pitch;
      out_col_step_r <= ADDR_W'(i_cfg.out_pitch);
      out_row_step_r <= i_cfg.out_row_pitch;
      out_origin_r <= i_cfg.out_base;
      out_w_m2_r <= i_cfg.out_w - DIM_W'(2);
      out_h_m2_r <= i_cfg.out_h - DIM_W'(2);
      out_w_one_r <= (i_cfg.out_w == DIM_W'(1));
      out_h_one_r <= (i_cfg.out_h == DIM_W'(1));
      top_offset_r   <= (i_cfg.pad_top[1] ? i_cfg.in_row_pitch << 1 : '0)
                      + (i_cfg.pad_top[0] ? i_cfg.in_row_pitch : '0);
      left_offset_r  <= (i_cfg.pad_left[1] ? ADDR_W'({i_cfg.in_pitch, 1'b0}) : '0)
                      + (i_cfg.pad_left[0] ? ADDR_W'(i_cfg.in_pitch) : '0);
    end
  end

  // Subtract the padding offsets from the input base over two setup cycles
  always_ff @(posedge i_clk) begin
    if (setup_r == 2'd1) begin
      in_partial_r <= i_cfg.in_base - top_offset_r;
    end
    if (setup_r == 2'd2) begin
      in_origin_r <= in_partial_r - left_offset_r;
    end
  end

  // Walker at the first pixel of a band
  always_comb begin
    walk_origin              = '0;
    walk_origin.y            = y_origin_r;
    walk_origin.x            = x_origin_r;
    walk_origin.in_row_addr  = in_origin_r;
    walk_origin.in_addr      = in_origin_r;
    walk_origin.out_row_addr = out_origin_r;
    walk_origin.out_addr     = out_origin_r;
    walk_origin.col_last     = out_w_one_r;
    walk_origin.row_last     = out_h_one_r;
  end

  // Step the walker to the next pixel in raster order
  always_comb begin
    walk_step       = gen_r.walk;
    walk_step.pixel = gen_r.walk.pixel + 1'b1;
    if (gen_r.walk.col_last) begin
      walk_step.ox           = '0;
      walk_step.oy           = gen_r.walk.oy + 1'b1;
      walk_step.x            = x_origin_r;
      walk_step.y            = gen_r.walk.y + stride_r;
      walk_step.in_row_addr  = gen_r.walk.in_row_addr + in_row_step_r;
      walk_step.in_addr      = gen_r.walk.in_row_addr + in_row_step_r;
      walk_step.out_row_addr = gen_r.walk.out_row_addr + out_row_step_r;
      walk_step.out_addr     = gen_r.walk.out_row_addr + out_row_step_r;
      walk_step.col_last     = out_w_one_r;
      walk_step.row_last     = (gen_r.walk.oy == out_h_m2_r);
    end else begin
      walk_step.ox       = gen_r.walk.ox + 1'b1;
      walk_step.x        = gen_r.walk.x + stride_r;
      walk_step.in_addr  = gen_r.walk.in_addr + in_col_step_r;
      walk_step.out_addr = gen_r.walk.out_addr + out_col_step_r;
      walk_step.col_last = (gen_r.walk.ox == out_w_m2_r);
    end
  end

  // Generate one row per cycle into the staging registers
  assign gen_width     = tile_width(gen_r.narrow);
  assign gen_last      = (gen_r.left <= CH_W'(gen_width));
  assign load_out      = stage_full_r && !out_full_r;
  assign gen_en        = gen_busy_r && (!stage_full_r || load_out);
  assign pixel_end     = gen_r.walk.col_last && gen_r.walk.row_last;
  assign tile_end      = pixel_end || (row_r == row_end_r);

  assign gen_row.y     = gen_r.walk.y;
  assign gen_row.x     = gen_r.walk.x;
  assign gen_row.addr  = gen_r.walk.in_addr;

  // Find the rewind target, the oldest tile left after this cycle's retire
  assign hist_pop      = i_retire && (hist_count_r != '0);
  assign hist_second   = next_slot(hist_rd_r);
  assign rewind_target = i_retire ? hist_r[hist_second] : hist_r[hist_rd_r];
  assign rewind_load   = rewind && (hist_count_r > CREDIT_W'(hist_pop));
  assign hist_push     = take && !rewind && !abort;

  // Find the first tile not yet taken, where a mode rise re-tiles from
  always_comb begin
    issue_cursor = gen_r;
    if (out_full_r && !take) begin
      issue_cursor = out_start_r;
    end else if (stage_full_r || (row_r != '0)) begin
      issue_cursor = stage_start_r;
    end
  end

  assign retile = rise && (setup_r == 2'd0) && !rewind_load
      && ((out_full_r && !take) || stage_full_r || (row_r != '0) || gen_busy_r);
  assign reload_source = rewind_load ? rewind_target : issue_cursor;

  // Sequence the layer
  always_comb begin
    active_nxt     = active_r;
    setup_nxt      = setup_r;
    issue_done_nxt = issue_done_r;
    gen_nxt        = gen_r;
    gen_busy_nxt   = gen_busy_r;
    row_nxt        = row_r;
    stage_full_nxt = stage_full_r;
    out_full_nxt   = out_full_r;
    hist_rd_nxt    = hist_rd_r;
    hist_wr_nxt    = hist_wr_r;
    hist_count_nxt = hist_count_r;

    // Move tiles through staging, output and history
    if (gen_en) begin
      row_nxt = row_r + 1'b1;
      if (pixel_end) begin
        gen_nxt.base     = gen_r.base + CH_W'(gen_width);
        gen_nxt.left     = gen_r.left - CH_W'(gen_width);
        gen_nxt.wgt_addr = gen_r.wgt_addr + (gen_r.narrow ? wgt_step_half_r : wgt_step_full_r);
        gen_nxt.pending  = 1'b0;
        gen_busy_nxt     = !gen_last;
        if (gen_r.pending) begin
          gen_nxt.walk = gen_r.restart;
        end else begin
          gen_nxt.walk   = walk_origin;
          gen_nxt.narrow = (mode_r != MODE_PERF);
        end
      end else begin
        gen_nxt.walk = walk_step;
      end
      if (tile_end) begin
        row_nxt        = '0;
        stage_full_nxt = 1'b1;
      end else if (load_out) begin
        stage_full_nxt = 1'b0;
      end
    end else if (load_out) begin
      stage_full_nxt = 1'b0;
    end
    if (load_out) begin
      out_full_nxt = 1'b1;
    end else if (take) begin
      out_full_nxt = 1'b0;
    end
    if (take && out_layer_last_r) begin
      issue_done_nxt = 1'b1;
    end
    if (hist_pop) begin
      hist_rd_nxt = hist_second;
    end
    if (hist_push) begin
      hist_wr_nxt = next_slot(hist_wr_r);
    end
    hist_count_nxt = hist_count_r + CREDIT_W'(hist_push) - CREDIT_W'(hist_pop);

    // Regenerate in the current mode from the rewind or re-tiling point
    if (rewind_load || retile) begin
      gen_nxt        = fit_mode(reload_source, mode_nxt);
      gen_busy_nxt   = 1'b1;
      row_nxt        = '0;
      stage_full_nxt = 1'b0;
      out_full_nxt   = 1'b0;
    end
    if (rewind_load) begin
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
      setup_nxt                = 2'd0;
      gen_busy_nxt             = 1'b1;
      gen_nxt.narrow           = (mode_nxt != MODE_PERF);
      gen_nxt.pending          = 1'b0;
      gen_nxt.walk             = walk_origin;
      gen_nxt.walk.in_row_addr = in_partial_r - left_offset_r;
      gen_nxt.walk.in_addr     = in_partial_r - left_offset_r;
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
      gen_busy_nxt   = 1'b0;
      stage_full_nxt = 1'b0;
      out_full_nxt   = 1'b0;
      hist_rd_nxt    = '0;
      hist_wr_nxt    = '0;
      hist_count_nxt = '0;
    end

    // Open a new layer
    if (start) begin
      active_nxt       = 1'b1;
      setup_nxt        = 2'd1;
      issue_done_nxt   = 1'b0;
      gen_busy_nxt     = 1'b0;
      row_nxt          = '0;
      stage_full_nxt   = 1'b0;
      out_full_nxt     = 1'b0;
      hist_rd_nxt      = '0;
      hist_wr_nxt      = '0;
      hist_count_nxt   = '0;
      gen_nxt.base     = '0;
      gen_nxt.left     = i_cfg.c_out;
      gen_nxt.wgt_addr = i_cfg.wgt_base;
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
      gen_busy_r   <= 1'b0;
      row_r        <= '0;
      stage_full_r <= 1'b0;
      out_full_r   <= 1'b0;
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
      gen_busy_r   <= gen_busy_nxt;
      row_r        <= row_nxt;
      stage_full_r <= stage_full_nxt;
      out_full_r   <= out_full_nxt;
      hist_rd_r    <= hist_rd_nxt;
      hist_wr_r    <= hist_wr_nxt;
      hist_count_r <= hist_count_nxt;
      // Refill the credits at each layer start
      // A layer starts only when the units downstream are idle, so every credit is home. The refill
      // restores credits of tiles that an abort dropped in the feeder before they produced a tag.
      if (start) begin
        credit_r    <= CREDIT_W'(HOLD_SLOTS) - CREDIT_W'(take);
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

  // Generator position
  always_ff @(posedge i_clk) begin
    gen_r <= gen_nxt;
  end

  // Write the generated row and the tile start
  always_ff @(posedge i_clk) begin
    if (gen_en) begin
      stage_rows_r[row_r] <= gen_row;
      if (row_r == '0) begin
        stage_start_r <= gen_r;
      end
      if (tile_end) begin
        stage_pixels_r     <= TAG_CNT_W'(row_r) + 1'b1;
        stage_channels_r   <= gen_last ? TAG_CNT_W'(gen_r.left) : gen_width;
        stage_layer_last_r <= pixel_end && gen_last;
      end
    end
  end

  // Move a complete tile into the output register
  always_ff @(posedge i_clk) begin
    if (load_out) begin
      out_rows_r       <= stage_rows_r;
      out_start_r      <= stage_start_r;
      out_pixels_r     <= stage_pixels_r;
      out_channels_r   <= stage_channels_r;
      out_layer_last_r <= stage_layer_last_r;
    end
  end

  // Record the start of each issued tile
  always_ff @(posedge i_clk) begin
    if (hist_push) begin
      hist_r[hist_wr_r] <= out_start_r;
    end
  end

  // Drive the tile command
  assign o_tile_valid = out_full_r && credit_ok_r && !i_issue_hold;
  assign out_width    = tile_width(out_start_r.narrow);

  always_comb begin
    o_tile                  = '0;
    o_tile.tag.pos.oy       = out_start_r.walk.oy;
    o_tile.tag.pos.ox       = out_start_r.walk.ox;
    o_tile.tag.pos.out_addr = out_start_r.walk.out_addr;
    o_tile.tag.epoch        = epoch_r;
    o_tile.tag.seq          = seq_r;
    o_tile.tag.mode         = mode_r;
    o_tile.tag.band_base    = out_start_r.base;
    o_tile.tag.band_width   = out_width;
    o_tile.tag.pixel_base   = out_start_r.walk.pixel;
    o_tile.tag.pixels       = out_pixels_r;
    o_tile.tag.channels     = out_channels_r;
    o_tile.tag.layer_last   = out_layer_last_r;
    o_tile.wgt_addr         = out_start_r.wgt_addr;
  end

  assign o_tile_rows  = out_rows_r;
  assign o_issue_done = issue_done_r;
  assign o_idle       = !active_r;

  // Fields the sequencer does not use
  logic unused_cfg;
  assign unused_cfg = ^{i_cfg.depthwise, i_cfg.int4, i_cfg.min_mode, i_cfg.layer_id, i_cfg.in_h,
                        i_cfg.in_w, i_cfg.c_in, i_cfg.kh, i_cfg.kw, i_cfg.pad_bottom,
                        i_cfg.pad_right, i_cfg.pad_value, i_cfg.param_base, i_cfg.out_zp,
                        i_cfg.clamp_lo, i_cfg.clamp_hi, i_cfg.out_fmt, i_cfg.pool, i_cfg.pool3,
                        i_cfg.pool_stride2, i_cfg.res_en};

`ifndef SYNTHESIS
  // Elaboration checks
  initial begin
    assert (N >= 4 && N <= 32 && (N & (N - 1)) == 0)
    else $fatal(1, "chw_tileseq: N must be a power of two from 4 to 32");
  end

  // Credits never exceed the pool
  a_credit_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_r <= CREDIT_W'(HOLD_SLOTS));

  // Credit returns only for tiles issued
  a_credit_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_credit_return |-> (credit_r != CREDIT_W'(HOLD_SLOTS)) || take);

  // Issue only with a credit
  a_take_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> credit_r != '0);

  // Command holds until taken, unless dropped by abort, rewind, re-tiling or the issue hold
  a_tile_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tile_valid && !i_tile_ready && !i_abort && !i_rewind && !rise |=> i_issue_hold
        || (o_tile_valid && $stable(
      o_tile
  ) && $stable(
      o_tile_rows
  )));

  // Issue nothing while held
  a_hold_no_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue_hold |-> !take);

  // History never overflows, because each entry holds a credit
  a_hist_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hist_count_r <= CREDIT_W'(HOLD_SLOTS));

  a_hist_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hist_push |-> (hist_count_r != CREDIT_W'(HOLD_SLOTS)) || hist_pop);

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

  // Tile geometry stays inside the effective array
  a_tile_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tile_valid |-> (o_tile.tag.pixels != '0) && (o_tile.tag.pixels <= TAG_CNT_W'(row_end_r) + 1'b1)
        && (o_tile.tag.channels != '0) && (o_tile.tag.channels <= out_width));

  // Mode never falls inside a layer
  a_mode_rise_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active_r && !start |=> mode_r >= $past(
      mode_r
  ));
`endif

endmodule
