// Tile sequencer

module chw_tileseq
  import chw_pkg::*;
#(
    parameter int N = ARRAY_DIM
) (
    input logic i_clk,
    input logic i_rst_n,

    // Layer control
    input  layer_cfg_t                  i_cfg,
    input  logic                        i_start,
    input  ctx_t                        i_start_ctx,
    input  logic                        i_abort,
    input  logic                        i_restart,
    input  ctx_t                        i_restart_ctx,
    input  mode_e                       i_mode,
    input  logic                        i_issue_hold,
    input  logic                        i_may_issue,
    input  logic       [   EPOCH_W-1:0] i_epoch,
    output logic       [LAYER_CTXS-1:0] o_issue_done,
    output logic                        o_idle,

    // Tile commands to the feeders
    output logic              o_tile_valid,
    output tile_cmd_t         o_tile,
    output row_base_t [N-1:0] o_tile_rows,
    input  logic              i_tile_ready,

    // Credits and the read-after-write check
    input  logic                        i_credit_ok,
    output logic                        o_credit_take,
    output logic [SPAD_BYTE_ADDR_W-1:0] o_write_lo,
    output logic [SPAD_BYTE_ADDR_W-1:0] o_write_hi,
    output logic [SPAD_BYTE_ADDR_W-1:0] o_read_lo,
    output logic [SPAD_BYTE_ADDR_W-1:0] o_read_hi,
    input  logic                        i_read_ok,

    // Retire and rewind from the drain checker
    input logic i_retire,
    input logic i_rewind
);

  localparam int ADDR_W = SPAD_BYTE_ADDR_W;
  localparam int POS_W = DIM_W + 2;
  localparam int LOG_N = $clog2(N);
  localparam int ROW_W = (N > 1) ? LOG_N : 1;
  localparam int TAG_CNT_W = 6;
  localparam int SLOT_W = (HOLD_SLOTS > 1) ? $clog2(HOLD_SLOTS) : 1;
  localparam int EXT_W = ADDR_W + 3;
  localparam int OFFSET_W = ADDR_W + 2;

  // Walker state at one output pixel
  typedef struct packed {
    logic [PIX_W-1:0]        pixel;
    logic [DIM_W-1:0]        oy;
    logic [DIM_W-1:0]        ox;
    logic signed [POS_W-1:0] y;
    logic signed [POS_W-1:0] x;
    logic [ADDR_W-1:0]       in_row_addr;
    logic [ADDR_W-1:0]       in_addr;
    logic                    in_row_wrap;
    logic                    in_wrap;
    logic [ADDR_W-1:0]       out_row_addr;
    logic [ADDR_W-1:0]       out_addr;
    logic                    col_last;
    logic                    row_last;
  } walker_t;

  // Position of a tile or of the next row to generate, in the layer context ctx. A band split
  // by a mode rise keeps the restart pixel of its upper half while the lower half is walked.
  typedef struct packed {
    ctx_t              ctx;
    logic [CH_W-1:0]   base;
    logic [CH_W-1:0]   left;
    logic [ADDR_W-1:0] wgt_addr;
    logic              narrow;
    logic              pending;
    walker_t           restart;
    walker_t           walk;
  } cursor_t;

  // Constants of one layer context
  typedef struct packed {
    logic [ADDR_W-1:0]       wgt_base;
    logic [CH_W-1:0]         c_out;
    logic [ADDR_W-1:0]       wgt_step_full;
    logic [ADDR_W-1:0]       wgt_step_half;
    logic signed [POS_W-1:0] stride;
    logic signed [POS_W-1:0] x_origin;
    logic signed [POS_W-1:0] y_origin;
    logic [ADDR_W-1:0]       in_col_step;
    logic [ADDR_W-1:0]       in_row_step;
    logic                    in_row_step_wrap;
    logic [ADDR_W-1:0]       out_col_step;
    logic [ADDR_W-1:0]       out_row_step;
    logic [ADDR_W-1:0]       out_origin;
    logic [DIM_W-1:0]        out_w_m2;
    logic [DIM_W-1:0]        out_h_m2;
    logic                    out_w_one;
    logic                    out_h_one;
    logic [ADDR_W-1:0]       in_base;
    logic [OFFSET_W-1:0]     top_offset;
    logic [ADDR_W-1:0]       left_offset;
    logic [ADDR_W-1:0]       in_partial;
    logic [ADDR_W-1:0]       in_origin;
    logic                    partial_borrow;
    logic                    origin_wrap;
    logic [ADDR_W+2:0]       row_extent;
    logic [ADDR_W+2:0]       col_extent;
    logic [ADDR_W+3:0]       read_extent;
    logic [ADDR_W-1:0]       write_extent;
  } layer_t;

  // Layer contexts
  layer_t                                   layer_r             [LAYER_CTXS];
  layer_t                                   cur;
  mode_e     [LAYER_CTXS-1:0]               mode_r;
  mode_e     [LAYER_CTXS-1:0]               mode_nxt;
  logic      [LAYER_CTXS-1:0]               active_r;
  logic      [LAYER_CTXS-1:0]               active_nxt;
  logic      [LAYER_CTXS-1:0][         1:0] setup_r;
  logic      [LAYER_CTXS-1:0]               gen_done_r;
  logic      [LAYER_CTXS-1:0]               gen_done_nxt;
  logic      [LAYER_CTXS-1:0]               issue_done_r;
  logic      [LAYER_CTXS-1:0]               issue_done_nxt;
  logic      [LAYER_CTXS-1:0][   SEQ_W-1:0] seq_r;
  ctx_t                                     newest_r;
  ctx_t                                     old;
  ctx_t                                     young;
  logic      [LAYER_CTXS-1:0]               rise;

  // Generator
  cursor_t                                  gen_r;
  cursor_t                                  gen_nxt;
  logic                                     gen_busy_r;
  logic                                     gen_busy_nxt;
  logic      [     ROW_W-1:0]               row_r;
  logic      [     ROW_W-1:0]               row_nxt;
  logic      [     ROW_W-1:0]               row_end_r;
  walker_t                                  walk_step;
  logic      [      ADDR_W:0]               in_row_sum;
  logic      [      ADDR_W:0]               in_col_sum;
  logic      [ TAG_CNT_W-1:0]               gen_width;
  logic                                     gen_last;
  logic                                     gen_en;
  logic                                     pixel_end;
  logic                                     tile_end;
  row_base_t                                gen_row;
  logic                                     fresh;
  ctx_t                                     fresh_ctx;

  // Staging and output registers
  row_base_t [         N-1:0]               stage_rows_r;
  cursor_t                                  stage_start_r;
  logic      [ TAG_CNT_W-1:0]               stage_pixels_r;
  logic      [ TAG_CNT_W-1:0]               stage_channels_r;
  logic                                     stage_layer_last_r;
  logic      [    ADDR_W-1:0]               stage_read_first_r;
  logic      [    ADDR_W-1:0]               stage_read_last_r;
  logic      [    ADDR_W-1:0]               stage_write_first_r;
  logic      [    ADDR_W-1:0]               stage_write_last_r;
  logic                                     stage_read_wrap_r;
  logic                                     stage_full_r;
  logic                                     stage_full_nxt;
  row_base_t [         N-1:0]               out_rows_r;
  cursor_t                                  out_start_r;
  logic      [ TAG_CNT_W-1:0]               out_pixels_r;
  logic      [ TAG_CNT_W-1:0]               out_channels_r;
  logic                                     out_layer_last_r;
  logic      [    ADDR_W-1:0]               out_read_lo_r;
  logic      [    ADDR_W-1:0]               out_read_hi_r;
  logic      [    ADDR_W-1:0]               out_write_lo_r;
  logic      [    ADDR_W-1:0]               out_write_hi_r;
  logic                                     out_full_r;
  logic                                     out_full_nxt;
  logic                                     out_fresh_r;
  logic                                     load_out;
  logic                                     take;
  logic      [ TAG_CNT_W-1:0]               out_width;
  logic      [       EXT_W:0]               read_end;
  logic      [    ADDR_W-1:0]               stage_in_base;
  logic      [    ADDR_W-1:0]               read_start;
  logic      [      ADDR_W:0]               write_end;

  // History of issued tiles not yet retired
  cursor_t                                  hist_r              [HOLD_SLOTS];
  logic      [    SLOT_W-1:0]               hist_rd_r;
  logic      [    SLOT_W-1:0]               hist_rd_nxt;
  logic      [    SLOT_W-1:0]               hist_wr_r;
  logic      [    SLOT_W-1:0]               hist_wr_nxt;
  logic      [  CREDIT_W-1:0]               hist_count_r;
  logic      [  CREDIT_W-1:0]               hist_count_nxt;
  logic      [LAYER_CTXS-1:0][CREDIT_W-1:0] ctx_count_r;
  logic      [LAYER_CTXS-1:0][CREDIT_W-1:0] ctx_count_nxt;
  logic                                     hist_pop;
  logic                                     hist_push;
  logic      [    SLOT_W-1:0]               hist_second;
  logic                                     rewind_load;
  cursor_t                                  rewind_target;

  // Reloads of the generator
  logic                                     pending;
  logic                                     restart_first;
  logic                                     reload;
  logic                                     drop;
  cursor_t                                  issue_cursor;
  cursor_t                                  reload_source;

  // Kernel extent terms
  logic      [           2:0]               kh_m1;
  logic      [           2:0]               kw_m1;
  logic      [      CH_W-1:0]               c_out_m1;

  // Events
  logic                                     abort;
  logic                                     rewind;
  logic                                     restart;

  // Advance a history pointer with wrap at HOLD_SLOTS
  function automatic logic [SLOT_W-1:0] next_slot(input logic [SLOT_W-1:0] slot);
    return (slot == SLOT_W'(HOLD_SLOTS - 1)) ? '0 : slot + 1'b1;
  endfunction

  // Move a history pointer back by a count, with wrap at HOLD_SLOTS
  function automatic logic [SLOT_W-1:0] back_slots(input logic [SLOT_W-1:0] slot,
                                                   input logic [CREDIT_W-1:0] count);
    logic [CREDIT_W:0] wrapped;
    wrapped = (CREDIT_W + 1)'(slot) + (CREDIT_W + 1)'(HOLD_SLOTS) - (CREDIT_W + 1)'(count);
    return (wrapped >= (CREDIT_W + 1)'(HOLD_SLOTS)) ? SLOT_W'(wrapped - (CREDIT_W + 1)'(HOLD_SLOTS))
                                                    : SLOT_W'(wrapped);
  endfunction

  // Give the tile width of a full or narrow band
  function automatic logic [TAG_CNT_W-1:0] tile_width(input logic narrow);
    return narrow ? TAG_CNT_W'(N / 2) : TAG_CNT_W'(N);
  endfunction

  // Give the walker at the first pixel of a band. Both helpers read only some of the constants.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic walker_t origin_of(input layer_t layer);
    walker_t walk;
    walk              = '0;
    walk.y            = layer.y_origin;
    walk.x            = layer.x_origin;
    walk.in_row_addr  = layer.in_origin;
    walk.in_addr      = layer.in_origin;
    walk.out_row_addr = layer.out_origin;
    walk.out_addr     = layer.out_origin;
    walk.col_last     = layer.out_w_one;
    walk.row_last     = layer.out_h_one;
    return walk;
  endfunction

  // Give the cursor at the first tile of a layer
  function automatic cursor_t first_of(input ctx_t ctx, input layer_t layer, input mode_e mode);
    cursor_t cursor;
    cursor          = '0;
    cursor.ctx      = ctx;
    cursor.left     = layer.c_out;
    cursor.wgt_addr = layer.wgt_base;
    cursor.narrow   = (mode != MODE_PERF);
    cursor.walk     = origin_of(layer);
    return cursor;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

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

  // Order the two contexts by their start
  assign young   = newest_r;
  assign old     = (&active_r) ? !newest_r : young;

  assign abort   = i_abort && (active_r != '0);
  assign rewind  = i_rewind && (active_r != '0) && !i_abort;
  assign restart = i_restart && active_r[i_restart_ctx] && !i_abort;
  assign take    = o_tile_valid && i_tile_ready;

  // Follow mode rises inside a layer and take the mode afresh at start
  always_comb begin
    for (int c = 0; c < LAYER_CTXS; c++) begin
      rise[c]     = active_r[c] && !i_abort && (i_mode > mode_r[c]);
      mode_nxt[c] = mode_r[c];
      if (rise[c] || (i_start && (i_start_ctx == ctx_t'(c)))) begin
        mode_nxt[c] = i_mode;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r <= {LAYER_CTXS{MODE_PERF}};
    end else begin
      mode_r <= mode_nxt;
    end
  end

  // Capture the layer constants at start
  assign kh_m1 = i_cfg.kh - 3'd1;
  assign kw_m1 = i_cfg.kw - 3'd1;
  assign c_out_m1 = i_cfg.c_out - 1'b1;

  for (genvar c = 0; c < LAYER_CTXS; c++) begin : g_layer
    always_ff @(posedge i_clk) begin
      if (i_start && (i_start_ctx == ctx_t'(c))) begin
        layer_r[c].wgt_base <= i_cfg.wgt_base;
        layer_r[c].c_out <= i_cfg.c_out;
        layer_r[c].wgt_step_full <= i_cfg.wgt_pitch << LOG_N;
        layer_r[c].wgt_step_half <= i_cfg.wgt_pitch << (LOG_N - 1);
        layer_r[c].stride <= i_cfg.stride2 ? POS_W'(2) : POS_W'(1);
        layer_r[c].x_origin <= -POS_W'(i_cfg.pad_left);
        layer_r[c].y_origin <= -POS_W'(i_cfg.pad_top);
        layer_r[c].in_col_step <= i_cfg.stride2 ? ADDR_W'({i_cfg.in_pitch, 1'b0})
                                                : ADDR_W'(i_cfg.in_pitch);
        layer_r[c].in_row_step <= i_cfg.stride2 ? i_cfg.in_row_pitch << 1 : i_cfg.in_row_pitch;
        layer_r[c].in_row_step_wrap <= i_cfg.stride2 && i_cfg.in_row_pitch[ADDR_W-1];
        layer_r[c].out_col_step <= ADDR_W'(i_cfg.out_pitch);
        layer_r[c].out_row_step <= i_cfg.out_row_pitch;
        layer_r[c].out_origin <= i_cfg.out_base;
        layer_r[c].out_w_m2 <= i_cfg.out_w - DIM_W'(2);
        layer_r[c].out_h_m2 <= i_cfg.out_h - DIM_W'(2);
        layer_r[c].out_w_one <= (i_cfg.out_w == DIM_W'(1));
        layer_r[c].out_h_one <= (i_cfg.out_h == DIM_W'(1));
        layer_r[c].in_base <= i_cfg.in_base;
        layer_r[c].top_offset <= (i_cfg.pad_top[1] ? OFFSET_W'(i_cfg.in_row_pitch) << 1 : '0)
                               + (i_cfg.pad_top[0] ? OFFSET_W'(i_cfg.in_row_pitch) : '0);
        layer_r[c].left_offset <= (i_cfg.pad_left[1] ? ADDR_W'({i_cfg.in_pitch, 1'b0}) : '0)
                                + (i_cfg.pad_left[0] ? ADDR_W'(i_cfg.in_pitch) : '0);
        // Bytes below a row base that its kernel window can read
        layer_r[c].row_extent <= (kh_m1[2] ? EXT_W'(i_cfg.in_row_pitch) << 2 : '0)
            + (kh_m1[1] ? EXT_W'(i_cfg.in_row_pitch) << 1 : '0)
            + (kh_m1[0] ? EXT_W'(i_cfg.in_row_pitch) : '0);
        layer_r[c].col_extent <= (kw_m1[2] ? EXT_W'(i_cfg.in_pitch) << 2 : '0)
            + (kw_m1[1] ? EXT_W'(i_cfg.in_pitch) << 1 : '0) + (kw_m1[0] ? EXT_W'(i_cfg.in_pitch) : '0)
            + EXT_W'(i_cfg.c_in) - 1'b1;
        case (i_cfg.out_fmt)
          FMT_INT32: layer_r[c].write_extent <= (ADDR_W'(i_cfg.c_out) << 2) - 1'b1;
          FMT_INT4:  layer_r[c].write_extent <= ADDR_W'(c_out_m1 >> 1);
          default:   layer_r[c].write_extent <= ADDR_W'(i_cfg.c_out) - 1'b1;
        endcase
      end

      // Subtract the padding offsets from the input base over two setup cycles
      if (setup_r[c] == 2'd1) begin
        layer_r[c].partial_borrow <= (OFFSET_W'(layer_r[c].in_base) < layer_r[c].top_offset);
        layer_r[c].in_partial <= layer_r[c].in_base - layer_r[c].top_offset[ADDR_W-1:0];
        layer_r[c].read_extent <= (EXT_W + 1)'(layer_r[c].row_extent)
            + (EXT_W + 1)'(layer_r[c].col_extent);
      end
      if (setup_r[c] == 2'd2) begin
        layer_r[c].in_origin <= layer_r[c].in_partial - layer_r[c].left_offset;
        layer_r[c].origin_wrap <= layer_r[c].partial_borrow
            || (layer_r[c].in_partial < layer_r[c].left_offset);
      end
    end
  end

  // Read the constants of the generator's context
  assign cur = layer_r[gen_r.ctx];

  // Step the walker to the next pixel in raster order, noting a carry past the top of the address
  // space in the input addresses
  assign in_row_sum = {1'b0, gen_r.walk.in_row_addr} + {1'b0, cur.in_row_step};
  assign in_col_sum = {1'b0, gen_r.walk.in_addr} + {1'b0, cur.in_col_step};

  always_comb begin
    walk_step       = gen_r.walk;
    walk_step.pixel = gen_r.walk.pixel + 1'b1;
    if (gen_r.walk.col_last) begin
      walk_step.ox           = '0;
      walk_step.oy           = gen_r.walk.oy + 1'b1;
      walk_step.x            = cur.x_origin;
      walk_step.y            = gen_r.walk.y + cur.stride;
      walk_step.in_row_addr  = in_row_sum[ADDR_W-1:0];
      walk_step.in_addr      = in_row_sum[ADDR_W-1:0];
      walk_step.in_row_wrap  = gen_r.walk.in_row_wrap || in_row_sum[ADDR_W] || cur.in_row_step_wrap;
      walk_step.in_wrap      = walk_step.in_row_wrap;
      walk_step.out_row_addr = gen_r.walk.out_row_addr + cur.out_row_step;
      walk_step.out_addr     = gen_r.walk.out_row_addr + cur.out_row_step;
      walk_step.col_last     = cur.out_w_one;
      walk_step.row_last     = (gen_r.walk.oy == cur.out_h_m2);
    end else begin
      walk_step.ox       = gen_r.walk.ox + 1'b1;
      walk_step.x        = gen_r.walk.x + cur.stride;
      walk_step.in_addr  = in_col_sum[ADDR_W-1:0];
      walk_step.in_wrap  = gen_r.walk.in_wrap || in_col_sum[ADDR_W];
      walk_step.out_addr = gen_r.walk.out_addr + cur.out_col_step;
      walk_step.col_last = (gen_r.walk.ox == cur.out_w_m2);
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

  // Find the first tile not yet taken, where a mode rise or a restart regenerates from
  always_comb begin
    issue_cursor = gen_r;
    if (out_full_r && !take) begin
      issue_cursor = out_start_r;
    end else if (stage_full_r || (row_r != '0)) begin
      issue_cursor = stage_start_r;
    end
  end

  assign pending = (out_full_r && !take) || stage_full_r || (row_r != '0) || gen_busy_r;

  // A restart wins over a rewind into its own layer, because it regenerates from the first tile
  assign restart_first = restart && !(rewind_load && (rewind_target.ctx != i_restart_ctx));

  always_comb begin
    reload        = 1'b0;
    drop          = 1'b0;
    reload_source = issue_cursor;
    if (rewind_load && !restart_first) begin
      reload        = 1'b1;
      reload_source = rewind_target;
    end else if (restart_first) begin
      reload = pending && (issue_cursor.ctx != i_restart_ctx);
      drop   = !reload;
    end else if ((rise != '0) && pending) begin
      reload = 1'b1;
    end
  end

  // Start a layer from its first tile once the generator is free, older layer first
  assign fresh_ctx = (active_r[old] && !gen_done_r[old]) ? old : young;
  assign fresh = !gen_busy_r && (row_r == '0) && active_r[fresh_ctx] && !gen_done_r[fresh_ctx]
      && (setup_r[fresh_ctx] == 2'd0) && !reload && !drop && !abort
      && !(i_start && (i_start_ctx == fresh_ctx));

  // Sequence the layers
  always_comb begin
    active_nxt     = active_r;
    gen_done_nxt   = gen_done_r;
    issue_done_nxt = issue_done_r;
    gen_nxt        = gen_r;
    gen_busy_nxt   = gen_busy_r;
    row_nxt        = row_r;
    stage_full_nxt = stage_full_r;
    out_full_nxt   = out_full_r;
    hist_rd_nxt    = hist_rd_r;
    hist_wr_nxt    = hist_wr_r;
    hist_count_nxt = hist_count_r;
    ctx_count_nxt  = ctx_count_r;

    // Move tiles through staging, output and history
    if (gen_en) begin
      row_nxt = row_r + 1'b1;
      if (pixel_end) begin
        gen_nxt.base     = gen_r.base + CH_W'(gen_width);
        gen_nxt.left     = gen_r.left - CH_W'(gen_width);
        gen_nxt.wgt_addr = gen_r.wgt_addr + (gen_r.narrow ? cur.wgt_step_half : cur.wgt_step_full);
        gen_nxt.pending  = 1'b0;
        gen_busy_nxt     = !gen_last;
        if (gen_last) begin
          gen_done_nxt[gen_r.ctx] = 1'b1;
        end
        if (gen_r.pending) begin
          gen_nxt.walk = gen_r.restart;
        end else begin
          gen_nxt.walk   = origin_of(cur);
          gen_nxt.narrow = (mode_r[gen_r.ctx] != MODE_PERF);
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
      issue_done_nxt[out_start_r.ctx] = 1'b1;
    end
    if (hist_pop) begin
      hist_rd_nxt = hist_second;
      ctx_count_nxt[hist_r[hist_rd_r].ctx] = ctx_count_nxt[hist_r[hist_rd_r].ctx] - 1'b1;
    end
    if (hist_push) begin
      hist_wr_nxt = next_slot(hist_wr_r);
      ctx_count_nxt[out_start_r.ctx] = ctx_count_nxt[out_start_r.ctx] + 1'b1;
    end
    hist_count_nxt = hist_count_r + CREDIT_W'(hist_push) - CREDIT_W'(hist_pop);

    // Regenerate from the rewind target, the issue cursor or a first tile
    if (reload || drop) begin
      gen_busy_nxt   = reload;
      row_nxt        = '0;
      stage_full_nxt = 1'b0;
      out_full_nxt   = 1'b0;
    end
    if (reload) begin
      gen_nxt = fit_mode(reload_source, mode_nxt[reload_source.ctx]);
      gen_done_nxt[reload_source.ctx] = 1'b0;
      if ((&active_r) && (reload_source.ctx == old)) begin
        gen_done_nxt[young] = 1'b0;
      end
    end
    if (fresh) begin
      gen_nxt      = first_of(fresh_ctx, layer_r[fresh_ctx], mode_nxt[fresh_ctx]);
      gen_busy_nxt = 1'b1;
    end

    // Drop the history behind a rewind, and the restarting layer's tiles on a restart
    if (rewind_load) begin
      hist_rd_nxt    = '0;
      hist_wr_nxt    = '0;
      hist_count_nxt = '0;
      ctx_count_nxt  = '0;
      issue_done_nxt[rewind_target.ctx] = 1'b0;
      if ((&active_r) && (rewind_target.ctx == old)) begin
        issue_done_nxt[young] = 1'b0;
        gen_done_nxt[young]   = 1'b0;
      end
    end else if (restart) begin
      hist_wr_nxt    = back_slots(hist_wr_nxt, ctx_count_nxt[i_restart_ctx]);
      hist_count_nxt = hist_count_nxt - ctx_count_nxt[i_restart_ctx];
      ctx_count_nxt[i_restart_ctx] = '0;
    end
    if (restart) begin
      issue_done_nxt[i_restart_ctx] = 1'b0;
      gen_done_nxt[i_restart_ctx]   = 1'b0;
    end

    // Leave a layer once its last tile is taken and every tile of it has retired
    for (int c = 0; c < LAYER_CTXS; c++) begin
      if (issue_done_nxt[c] && (ctx_count_nxt[c] == '0)) begin
        active_nxt[c] = 1'b0;
      end
    end

    // Drop everything not yet taken on abort
    if (abort) begin
      active_nxt     = '0;
      issue_done_nxt = '1;
      gen_done_nxt   = '1;
      gen_busy_nxt   = 1'b0;
      row_nxt        = '0;
      stage_full_nxt = 1'b0;
      out_full_nxt   = 1'b0;
      hist_rd_nxt    = '0;
      hist_wr_nxt    = '0;
      hist_count_nxt = '0;
      ctx_count_nxt  = '0;
    end

    // Open a new layer in its context
    if (i_start) begin
      active_nxt[i_start_ctx]     = 1'b1;
      issue_done_nxt[i_start_ctx] = 1'b0;
      gen_done_nxt[i_start_ctx]   = 1'b0;
    end
  end

  // Control registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r     <= '0;
      setup_r      <= '0;
      gen_done_r   <= '1;
      issue_done_r <= '0;
      newest_r     <= '0;
      gen_busy_r   <= 1'b0;
      row_r        <= '0;
      row_end_r    <= ROW_W'(N - 1);
      stage_full_r <= 1'b0;
      out_full_r   <= 1'b0;
      out_fresh_r  <= 1'b0;
      hist_rd_r    <= '0;
      hist_wr_r    <= '0;
      hist_count_r <= '0;
      ctx_count_r  <= '0;
      seq_r        <= '0;
    end else begin
      active_r     <= active_nxt;
      gen_done_r   <= gen_done_nxt;
      issue_done_r <= issue_done_nxt;
      gen_busy_r   <= gen_busy_nxt;
      row_r        <= row_nxt;
      row_end_r    <= (mode_nxt[gen_nxt.ctx] == MODE_TRIPLE) ? ROW_W'(N / 2 - 1) : ROW_W'(N - 1);
      stage_full_r <= stage_full_nxt;
      out_full_r   <= out_full_nxt;
      out_fresh_r  <= load_out;
      hist_rd_r    <= hist_rd_nxt;
      hist_wr_r    <= hist_wr_nxt;
      hist_count_r <= hist_count_nxt;
      ctx_count_r  <= ctx_count_nxt;
      for (int c = 0; c < LAYER_CTXS; c++) begin
        if (setup_r[c] != 2'd0) begin
          setup_r[c] <= (setup_r[c] == 2'd3) ? 2'd0 : setup_r[c] + 1'b1;
        end
      end
      if (abort) begin
        setup_r <= '0;
      end
      if (i_start) begin
        setup_r[i_start_ctx] <= 2'd1;
        newest_r             <= i_start_ctx;
        seq_r[i_start_ctx]   <= '0;
      end else if (take) begin
        seq_r[out_start_r.ctx] <= seq_r[out_start_r.ctx] + 1'b1;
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

  // Keep the lowest and highest row base and output address of the tile, which need not be its
  // first and last rows where a row pitch is shorter than a row
  always_ff @(posedge i_clk) begin
    if (gen_en) begin
      if ((row_r == '0) || (gen_r.walk.in_addr < stage_read_first_r)) begin
        stage_read_first_r <= gen_r.walk.in_addr;
      end
      if ((row_r == '0) || (gen_r.walk.in_addr > stage_read_last_r)) begin
        stage_read_last_r <= gen_r.walk.in_addr;
      end
      stage_read_wrap_r <= gen_r.walk.in_wrap || ((row_r != '0) && stage_read_wrap_r);
      if ((row_r == '0) || (gen_r.walk.out_addr < stage_write_first_r)) begin
        stage_write_first_r <= gen_r.walk.out_addr;
      end
      if ((row_r == '0) || (gen_r.walk.out_addr > stage_write_last_r)) begin
        stage_write_last_r <= gen_r.walk.out_addr;
      end
    end
  end

  // Move a complete tile into the output register with its read and write spans. A span that
  // wraps past the top of the address space is widened to the whole space.
  assign read_end  = (EXT_W + 1)'(stage_read_last_r) + layer_r[stage_start_r.ctx].read_extent;
  assign write_end = {1'b0, stage_write_last_r} + {1'b0, layer_r[stage_start_r.ctx].write_extent};

  // Start the read span no lower than the input base. Padded positions are never read, and a row
  // base below the input base belongs to a padded position where no row of the tile has wrapped
  // past the top of the address space.
  assign stage_in_base = layer_r[stage_start_r.ctx].in_base;
  assign read_start = (!stage_read_wrap_r && (stage_read_first_r < stage_in_base))
      ? stage_in_base : stage_read_first_r;

  always_ff @(posedge i_clk) begin
    if (load_out) begin
      out_rows_r       <= stage_rows_r;
      out_start_r      <= stage_start_r;
      out_pixels_r     <= stage_pixels_r;
      out_channels_r   <= stage_channels_r;
      out_layer_last_r <= stage_layer_last_r;
      // Padded row bases of an input near address zero wrap, so such a layer reads everywhere
      if ((read_end[EXT_W:ADDR_W] != '0) || layer_r[stage_start_r.ctx].origin_wrap) begin
        out_read_lo_r <= '0;
        out_read_hi_r <= '1;
      end else begin
        out_read_lo_r <= read_start;
        out_read_hi_r <= read_end[ADDR_W-1:0];
      end
      out_write_lo_r <= stage_write_first_r;
      out_write_hi_r <= write_end[ADDR_W] ? '1 : write_end[ADDR_W-1:0];
    end
  end

  // Record the start of each issued tile
  always_ff @(posedge i_clk) begin
    if (hist_push) begin
      hist_r[hist_wr_r] <= out_start_r;
    end
  end

  // Drive the tile command once the credit, the issue order and the read-after-write check allow
  assign o_tile_valid = out_full_r && !out_fresh_r && i_credit_ok && i_may_issue && i_read_ok
                      && !i_issue_hold;
  assign out_width = tile_width(out_start_r.narrow);

  always_comb begin
    o_tile                  = '0;
    o_tile.tag.pos.oy       = out_start_r.walk.oy;
    o_tile.tag.pos.ox       = out_start_r.walk.ox;
    o_tile.tag.pos.out_addr = out_start_r.walk.out_addr;
    o_tile.tag.epoch        = i_epoch;
    o_tile.tag.seq          = seq_r[out_start_r.ctx];
    o_tile.tag.mode         = mode_r[out_start_r.ctx];
    o_tile.tag.band_base    = out_start_r.base;
    o_tile.tag.band_width   = out_width;
    o_tile.tag.pixel_base   = out_start_r.walk.pixel;
    o_tile.tag.pixels       = out_pixels_r;
    o_tile.tag.channels     = out_channels_r;
    o_tile.tag.ctx          = out_start_r.ctx;
    o_tile.tag.layer_last   = out_layer_last_r;
    o_tile.wgt_addr         = out_start_r.wgt_addr;
  end

  assign o_tile_rows   = out_rows_r;
  assign o_credit_take = take;
  assign o_write_lo    = out_write_lo_r;
  assign o_write_hi    = out_write_hi_r;
  assign o_read_lo     = out_read_lo_r;
  assign o_read_hi     = out_read_hi_r;
  assign o_issue_done  = issue_done_r;
  assign o_idle        = (active_r == '0);

  // Fields the sequencer does not use
  logic unused_cfg;
  assign unused_cfg = ^{i_cfg.depthwise, i_cfg.int4, i_cfg.min_mode, i_cfg.layer_id, i_cfg.in_h,
                        i_cfg.in_w, i_cfg.pad_bottom, i_cfg.pad_right, i_cfg.pad_value,
                        i_cfg.param_base, i_cfg.out_zp, i_cfg.clamp_lo, i_cfg.clamp_hi,
                        i_cfg.pool, i_cfg.pool3, i_cfg.pool_stride2, i_cfg.res_en};

`ifndef SYNTHESIS
  // Elaboration checks
  initial begin
    assert (N >= 4 && N <= 32 && (N & (N - 1)) == 0)
    else $fatal(1, "chw_tileseq: N must be a power of two from 4 to 32");
  end

  // Issue only with a credit from the pool
  a_take_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> i_credit_ok && i_may_issue);

  // The output tile holds until taken, unless dropped by abort, rewind, restart or a rise
  a_tile_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && out_full_r && !take && !abort && !rewind && !restart && (rise == '0) |=> out_full_r
        && $stable(
      out_start_r
  ) && $stable(
      out_rows_r
  ) && $stable(
      out_pixels_r
  ));

  // Issue nothing while held
  a_hold_no_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue_hold |-> !take);

  // History never overflows, because each entry holds a credit
  a_hist_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hist_count_r <= CREDIT_W'(HOLD_SLOTS));

  a_hist_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hist_push |-> (hist_count_r != CREDIT_W'(HOLD_SLOTS)) || hist_pop);

  // Sum the history entries of every context
  logic [CREDIT_W-1:0] ctx_count_sum;
  always_comb begin
    ctx_count_sum = '0;
    for (int c = 0; c < LAYER_CTXS; c++) begin
      ctx_count_sum = ctx_count_sum + ctx_count_r[c];
    end
  end

  a_hist_split :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hist_count_r == ctx_count_sum);

  // Retire only tiles that were issued
  a_retire_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_retire && (active_r != '0) && !i_abort |-> hist_count_r != '0);

  // Rewind names a tile still waiting to retire
  a_rewind_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rewind |-> rewind_load);

  // Start only into a free context
  a_start_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !active_r[i_start_ctx]);

  // Tiles of the older layer are issued before any of the younger
  a_issue_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take && (&active_r) && (out_start_r.ctx == young) |-> issue_done_r[old]);

  // Tile geometry stays inside the effective array
  a_tile_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tile_valid |-> (o_tile.tag.pixels != '0)
        && (o_tile.tag.pixels <= ((o_tile.tag.mode == MODE_TRIPLE) ? TAG_CNT_W'(N / 2) : TAG_CNT_W'(N)))
        && (o_tile.tag.channels != '0) && (o_tile.tag.channels <= out_width));

  // Mode never falls inside a layer
  for (genvar c = 0; c < LAYER_CTXS; c++) begin : g_mode_check
    a_mode_rise_only :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && active_r[c] && !(i_start && (i_start_ctx == ctx_t'(c))) |=> mode_r[c] >= $past(
        mode_r[c]
    ));
  end
`endif

endmodule
