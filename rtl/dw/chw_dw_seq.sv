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
    input  layer_cfg_t         i_cfg,
    input  logic               i_start,
    input  ctx_t               i_start_ctx,
    input  logic               i_abort,
    input  mode_e              i_mode,
    input  logic               i_issue_hold,
    input  logic               i_may_issue,
    input  logic               i_restart,
    input  logic [EPOCH_W-1:0] i_epoch,
    output logic               o_idle,
    output logic               o_issue_done,
    output logic               o_rise,

    // Issue credits
    input  logic i_credit_ok,
    output logic o_credit_take,
    output ctx_t o_credit_take_ctx,

    // Tiles dropped from the fetch unit before they stream
    input logic                  i_drop,
    input logic [DW_QUEUE_W-1:0] i_drop_count,

    // Tile commands to the fetch unit
    output logic     o_tile_valid,
    output dw_tile_t o_tile,
    input  logic     i_tile_ready,

    // Byte spans of the offered tile for the read-after-write check
    output logic [SPAD_BYTE_ADDR_W-1:0] o_read_lo,
    output logic [SPAD_BYTE_ADDR_W-1:0] o_read_hi,
    output logic [SPAD_BYTE_ADDR_W-1:0] o_write_lo,
    output logic [SPAD_BYTE_ADDR_W-1:0] o_write_hi,
    input  logic                        i_read_ok,

    // Retire and rewind of the engine's own tiles
    input logic i_retire,
    input logic i_rewind
);

  localparam int ADDR_W = SPAD_BYTE_ADDR_W;
  localparam int LOG_N = $clog2(N);
  localparam int GROUPS = 4;
  localparam int GROUP_CH = N / GROUPS;
  localparam int GROUP_W = $clog2(GROUPS);
  localparam int TAG_CNT_W = 6;
  localparam int SLOT_W = (HOLD_SLOTS > 1) ? $clog2(HOLD_SLOTS) : 1;
  localparam int EXT_W = ADDR_W + 3;

  // Band cursor with one restart walker per channel group
  typedef struct packed {
    ctx_t                         ctx;
    logic [CH_W-1:0]              base;
    logic [ADDR_W-1:0]            wgt_addr;
    logic [GROUPS-1:0]            live;
    dw_walk_t [GROUPS-1:0]        pos;
  } cursor_t;

  // Layer constants of each context
  typedef struct packed {
    logic                         stride2;
    logic [CH_W-1:0]              channels;
    logic [DIM_W-1:0]             out_w;
    logic [DIM_W-1:0]             out_h_m1;
    logic signed [DW_POS_W-1:0]   x_origin;
    logic signed [DW_POS_W-1:0]   y_origin;
    logic [ADDR_W-1:0]            in_base;
    logic [ADDR_W-1:0]            in_run_full;
    logic [ADDR_W-1:0]            in_run_half;
    logic [ADDR_W-1:0]            out_run_full;
    logic [ADDR_W-1:0]            out_run_half;
    logic [ADDR_W-1:0]            in_row_step;
    logic [ADDR_W-1:0]            left_offset;
    logic [ADDR_W-1:0]            top_offset;
    logic [ADDR_W-1:0]            out_base;
    logic [ADDR_W-1:0]            out_row_pitch;
    logic [ADDR_W-1:0]            wgt_base;
    logic [ADDR_W-1:0]            wgt_band_step;
    logic [GROUPS-1:0][ADDR_W-1:0] wgt_group_step;
  } layer_t;

  // Context registers
  layer_t                       layer_r          [LAYER_CTXS];
  layer_t                       lc;
  logic        [  ADDR_W-1:0]   row_first_r      [LAYER_CTXS];
  logic        [  ADDR_W-1:0]   in_row_origin_r  [LAYER_CTXS];
  mode_e       [LAYER_CTXS-1:0] mode_r;
  mode_e                        mode;

  // Span extents of each context, for full and half tile runs
  logic        [   EXT_W-1:0]   read_extent_r    [LAYER_CTXS][2];
  logic        [   EXT_W-1:0]   write_extent_r   [LAYER_CTXS][2];
  logic        [LAYER_CTXS-1:0] origin_wrap_r;
  logic        [   EXT_W-1:0]   pixel_bytes;

  // Layer state of each context
  logic        [LAYER_CTXS-1:0] live_r;
  logic        [LAYER_CTXS-1:0] live_nxt;
  logic        [LAYER_CTXS-1:0] ready_r;
  logic        [LAYER_CTXS-1:0] pending_r;
  logic        [LAYER_CTXS-1:0] pending_nxt;
  logic        [LAYER_CTXS-1:0] issue_done_r;
  logic        [LAYER_CTXS-1:0] issue_done_nxt;
  ctx_t                         newest_r;
  logic        [           1:0] setup_r;
  ctx_t                         setup_ctx_r;
  logic                         cold_r;
  logic                         cold_nxt;

  // Issue cursor and tile output
  cursor_t                      cur_r;
  cursor_t                      cur_nxt;
  cursor_t                      band_next;
  cursor_t                      origin;
  dw_walk_t                     walk_origin;
  ctx_t                         origin_ctx;
  logic                         switch_ctx;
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
  logic        [           1:0] out_fresh_r;
  logic                         take;

  // Spans of the tile in the output register
  logic                         span_half;
  logic        [   EXT_W-1:0]   read_end;
  logic        [   EXT_W-1:0]   write_end;
  logic        [  ADDR_W-1:0]   span_in_base;
  logic                         span_padded;
  logic                         read_clamp;
  logic        [  ADDR_W-1:0]   read_lo_r;
  logic        [  ADDR_W-1:0]   read_hi_r;
  logic        [  ADDR_W-1:0]   write_lo_r;
  logic        [  ADDR_W-1:0]   write_hi_r;

  // Tile numbers of each context
  logic        [   SEQ_W-1:0]   seq_r            [LAYER_CTXS];

  // History of issued tiles not yet retired
  cursor_t                      hist_r           [HOLD_SLOTS];
  logic        [  SLOT_W-1:0]   hist_rd_r;
  logic        [  SLOT_W-1:0]   hist_rd_nxt;
  logic        [  SLOT_W-1:0]   hist_wr_r;
  logic        [  SLOT_W-1:0]   hist_wr_nxt;
  logic        [CREDIT_W-1:0]   hist_count_r;
  logic        [CREDIT_W-1:0]   hist_count_nxt;
  logic        [CREDIT_W-1:0]   ctx_entries      [LAYER_CTXS];
  logic        [CREDIT_W-1:0]   keep_entries;
  logic                         hist_pop;
  logic                         hist_push;
  logic        [  SLOT_W-1:0]   hist_second;
  cursor_t                      rewind_target;
  cursor_t                      drop_target;
  logic                         rewind_load;

  // Events
  logic                         start;
  logic                         abort;
  logic                         rewind;
  logic                         restart;
  logic                         drop;
  logic                         rise;

  // Advance a history pointer with wrap at HOLD_SLOTS
  function automatic logic [SLOT_W-1:0] next_slot(input logic [SLOT_W-1:0] slot);
    return (slot == SLOT_W'(HOLD_SLOTS - 1)) ? '0 : slot + 1'b1;
  endfunction

  // Move a history pointer by a count, forward or back, with wrap at HOLD_SLOTS
  function automatic logic [SLOT_W-1:0] slot_ahead(input logic [SLOT_W-1:0] slot,
                                                   input logic [CREDIT_W-1:0] count);
    logic [CREDIT_W:0] sum;
    sum = (CREDIT_W + 1)'(slot) + (CREDIT_W + 1)'(count);
    return (sum >= (CREDIT_W + 1)'(HOLD_SLOTS)) ? SLOT_W'(sum - (CREDIT_W + 1)'(HOLD_SLOTS))
                                                : SLOT_W'(sum);
  endfunction

  function automatic logic [SLOT_W-1:0] slot_back(input logic [SLOT_W-1:0] slot,
                                                  input logic [CREDIT_W-1:0] count);
    return ((CREDIT_W + 1)'(slot) >= (CREDIT_W + 1)'(count))
        ? SLOT_W'((CREDIT_W + 1)'(slot) - (CREDIT_W + 1)'(count))
        : SLOT_W'((CREDIT_W + 1)'(slot) + (CREDIT_W + 1)'(HOLD_SLOTS) - (CREDIT_W + 1)'(count));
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

  assign start   = i_start;
  assign abort   = i_abort && (live_r != '0);
  assign rewind  = i_rewind && (live_r != '0) && !i_abort;
  assign restart = i_restart && live_r[newest_r] && !i_abort;
  assign drop    = i_drop && (i_drop_count != '0) && !i_abort;
  assign take    = o_tile_valid && i_tile_ready;
  assign lc      = layer_r[cur_r.ctx];
  assign mode    = mode_r[cur_r.ctx];
  assign rise    = live_r[cur_r.ctx] && !i_abort && (i_mode > mode);
  assign o_rise  = rise;

  // Take the mode at start and follow rises in every context in flight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < LAYER_CTXS; c++) begin
        mode_r[c] <= MODE_PERF;
      end
    end else begin
      for (int c = 0; c < LAYER_CTXS; c++) begin
        if (start && i_start_ctx == ctx_t'(c)) begin
          mode_r[c] <= i_mode;
        end else if (live_r[c] && i_mode > mode_r[c]) begin
          mode_r[c] <= i_mode;
        end
      end
    end
  end

  // Capture layer constants at start
  always_ff @(posedge i_clk) begin
    if (start) begin
      layer_r[i_start_ctx].stride2 <= i_cfg.stride2;
      layer_r[i_start_ctx].channels <= i_cfg.c_out;
      layer_r[i_start_ctx].out_w <= i_cfg.out_w;
      layer_r[i_start_ctx].out_h_m1 <= i_cfg.out_h - 1'b1;
      layer_r[i_start_ctx].x_origin <= -DW_POS_W'(i_cfg.pad_left);
      layer_r[i_start_ctx].y_origin <= -DW_POS_W'(i_cfg.pad_top);
      layer_r[i_start_ctx].in_base <= i_cfg.in_base;
      layer_r[i_start_ctx].in_run_full <= ADDR_W'(i_cfg.in_pitch) << (LOG_N + 32'(i_cfg.stride2));
      layer_r[i_start_ctx].in_run_half <= ADDR_W'(i_cfg.in_pitch) << (LOG_N - 1 + 32'(i_cfg.stride2));
      layer_r[i_start_ctx].out_run_full <= ADDR_W'(i_cfg.out_pitch) << LOG_N;
      layer_r[i_start_ctx].out_run_half <= ADDR_W'(i_cfg.out_pitch) << (LOG_N - 1);
      layer_r[i_start_ctx].in_row_step <= i_cfg.stride2 ? i_cfg.in_row_pitch << 1 : i_cfg.in_row_pitch;
      layer_r[i_start_ctx].left_offset <= (i_cfg.pad_left[1] ? ADDR_W'({i_cfg.in_pitch, 1'b0}) : '0)
          + (i_cfg.pad_left[0] ? ADDR_W'(i_cfg.in_pitch) : '0);
      layer_r[i_start_ctx].top_offset <= (i_cfg.pad_top[1] ? i_cfg.in_row_pitch << 1 : '0)
          + (i_cfg.pad_top[0] ? i_cfg.in_row_pitch : '0);
      layer_r[i_start_ctx].out_base <= i_cfg.out_base;
      layer_r[i_start_ctx].out_row_pitch <= i_cfg.out_row_pitch;
      layer_r[i_start_ctx].wgt_base <= i_cfg.wgt_base;
      layer_r[i_start_ctx].wgt_band_step <= i_cfg.wgt_pitch << LOG_N;
      layer_r[i_start_ctx].wgt_group_step[0] <= '0;
      layer_r[i_start_ctx].wgt_group_step[1] <= i_cfg.wgt_pitch << (LOG_N - 2);
      layer_r[i_start_ctx].wgt_group_step[2] <= i_cfg.wgt_pitch << (LOG_N - 1);
      layer_r[i_start_ctx].wgt_group_step[3] <= (i_cfg.wgt_pitch << (LOG_N - 1))
          + (i_cfg.wgt_pitch << (LOG_N - 2));
    end
  end

  // Derive the span extents at start. A read reaches two rows below the tile's first window row
  // and (R - 1) x stride + 2 columns right of its first column, where R is the mode's run, and a
  // write reaches the last byte of the pixel R - 1 pixels after the first. Shorter tiles are
  // covered by the same extents, which only widens their spans.
  always_comb begin
    case (i_cfg.out_fmt)
      FMT_INT32: pixel_bytes = EXT_W'(i_cfg.c_out) << 2;
      FMT_INT4:  pixel_bytes = EXT_W'(i_cfg.c_out[CH_W-1:1]) + EXT_W'(i_cfg.c_out[0]);
      default:   pixel_bytes = EXT_W'(i_cfg.c_out);
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      for (int half = 0; half < 2; half++) begin
        read_extent_r[i_start_ctx][half] <= (EXT_W'(i_cfg.in_row_pitch) << 1)
            + (EXT_W'(i_cfg.in_pitch) << (LOG_N - half + 32'(i_cfg.stride2)))
            + (i_cfg.stride2 ? '0 : EXT_W'(i_cfg.in_pitch));
        write_extent_r[i_start_ctx][half] <= (EXT_W'(i_cfg.out_pitch) << (LOG_N - half))
            - EXT_W'(i_cfg.out_pitch) + pixel_bytes;
      end
    end
  end

  // Derive the row start offsets of the starting context during setup
  always_ff @(posedge i_clk) begin
    if (setup_r == 2'd1) begin
      in_row_origin_r[setup_ctx_r] <= layer_r[setup_ctx_r].in_base - layer_r[setup_ctx_r].top_offset;
      origin_wrap_r[setup_ctx_r] <= {1'b0, layer_r[setup_ctx_r].in_base}
          < {1'b0, layer_r[setup_ctx_r].top_offset} + {1'b0, layer_r[setup_ctx_r].left_offset};
      row_first_r[setup_ctx_r] <= layer_r[setup_ctx_r].in_row_step - layer_r[setup_ctx_r].left_offset;
    end
  end

  // Pick the context whose first tile is loaded next, the older one first
  always_comb begin
    origin_ctx = newest_r;
    if (pending_r[!newest_r] && ready_r[!newest_r]) begin
      origin_ctx = !newest_r;
    end
    switch_ctx = (cur_r.live == '0) && pending_r[origin_ctx] && ready_r[origin_ctx];
  end

  // Walker at the first pixel of a band
  function automatic dw_walk_t band_walk(input logic [DIM_W-1:0] out_w,
                                         input logic [DIM_W-1:0] out_h_m1,
                                         input logic signed [DW_POS_W-1:0] y_origin,
                                         input logic signed [DW_POS_W-1:0] x_origin,
                                         input logic [ADDR_W-1:0] left_offset,
                                         input logic [ADDR_W-1:0] out_base,
                                         input logic [ADDR_W-1:0] row_origin);
    dw_walk_t walk_start;
    walk_start              = '0;
    walk_start.cols_left    = out_w;
    walk_start.row_last     = (out_h_m1 == '0);
    walk_start.y0           = y_origin;
    walk_start.xs           = x_origin;
    walk_start.in_row_addr  = row_origin;
    walk_start.in_addr      = row_origin - left_offset;
    walk_start.out_row_addr = out_base;
    walk_start.out_addr     = out_base;
    return walk_start;
  endfunction

  assign walk_origin = band_walk(layer_r[origin_ctx].out_w, layer_r[origin_ctx].out_h_m1,
                                 layer_r[origin_ctx].y_origin, layer_r[origin_ctx].x_origin,
                                 layer_r[origin_ctx].left_offset, layer_r[origin_ctx].out_base,
                                 in_row_origin_r[origin_ctx]);

  // Cursor at the layer's first tile
  always_comb begin
    origin          = '0;
    origin.ctx      = origin_ctx;
    origin.base     = '0;
    origin.wgt_addr = layer_r[origin_ctx].wgt_base;
    origin.live     = live_groups('0, layer_r[origin_ctx].channels);
    for (int g = 0; g < GROUPS; g++) begin
      origin.pos[g] = walk_origin;
    end
  end

  // Pick the lowest live group and the block of groups the mode covers
  always_comb begin
    first_group = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (cur_r.live[g]) begin
        first_group = GROUP_W'(g);
      end
    end
    case (mode)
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
    run_max       = (mode == MODE_TRIPLE) ? TAG_CNT_W'(N / 2) : TAG_CNT_W'(N);
    run           = ({2'b0, walk.cols_left} < (DIM_W + 2)'(run_max)) ? TAG_CNT_W'(walk.cols_left) : run_max;
    tile_base     = cur_r.base + CH_W'(first_group) * CH_W'(GROUP_CH);
    tile_left     = lc.channels - tile_base;
    tile_channels = (tile_left < CH_W'(band_groups) * CH_W'(GROUP_CH))
        ? TAG_CNT_W'(tile_left) : band_groups * TAG_CNT_W'(GROUP_CH);
    row_end       = ({2'b0, walk.cols_left} <= (DIM_W + 2)'(run_max));
    block_end     = row_end && walk.row_last;
    layer_last    = block_end && ((cur_r.live & ~block) == '0)
        && ({1'b0, cur_r.base} + (CH_W + 1)'(N) >= {1'b0, lc.channels});

    tile                  = '0;
    tile.tag.ctx          = cur_r.ctx;
    tile.tag.pos.oy       = walk.oy;
    tile.tag.pos.ox       = walk.ox;
    tile.tag.pos.out_addr = walk.out_addr;
    tile.tag.epoch        = '0;
    tile.tag.seq          = '0;
    tile.tag.mode         = mode;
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
    tile.wgt_addr         = cur_r.wgt_addr + lc.wgt_group_step[first_group];
  end

  // Step the walker past the tile
  always_comb begin
    walk_next       = walk;
    walk_next.pixel = walk.pixel + PIX_W'(run);
    if (row_end) begin
      walk_next.oy           = walk.oy + 1'b1;
      walk_next.ox           = '0;
      walk_next.cols_left    = lc.out_w;
      walk_next.row_last     = (walk.oy + 1'b1 == lc.out_h_m1);
      walk_next.y0           = walk.y0 + (lc.stride2 ? DW_POS_W'(2) : DW_POS_W'(1));
      walk_next.xs           = lc.x_origin;
      walk_next.in_row_addr  = walk.in_row_addr + lc.in_row_step;
      walk_next.in_addr      = walk.in_row_addr + row_first_r[cur_r.ctx];
      walk_next.out_row_addr = walk.out_row_addr + lc.out_row_pitch;
      walk_next.out_addr     = walk.out_row_addr + lc.out_row_pitch;
    end else begin
      walk_next.ox        = walk.ox + DIM_W'(run_max);
      walk_next.cols_left = walk.cols_left - DIM_W'(run_max);
      walk_next.xs        = walk.xs + (DW_POS_W'(run_max) << lc.stride2);
      walk_next.in_addr   = walk.in_addr + ((mode == MODE_TRIPLE) ? lc.in_run_half : lc.in_run_full);
      walk_next.out_addr  = walk.out_addr + ((mode == MODE_TRIPLE) ? lc.out_run_half : lc.out_run_full);
    end
  end

  // Open the next band once every group of this one has ended
  always_comb begin
    band_next          = cur_r;
    band_next.base     = cur_r.base + CH_W'(N);
    band_next.wgt_addr = cur_r.wgt_addr + lc.wgt_band_step;
    band_next.live     = live_groups(cur_r.base + CH_W'(N), lc.channels);
    for (int g = 0; g < GROUPS; g++) begin
      band_next.pos[g] = band_walk(lc.out_w, lc.out_h_m1, lc.y_origin, lc.x_origin, lc.left_offset,
                                   lc.out_base, in_row_origin_r[cur_r.ctx]);
    end
  end

  // Count the unretired tiles of each context, which sit in issue order from the read pointer
  always_comb begin
    for (int c = 0; c < LAYER_CTXS; c++) begin
      ctx_entries[c] = '0;
    end
    for (int i = 0; i < HOLD_SLOTS; i++) begin
      if (CREDIT_W'(i) < hist_count_r) begin
        ctx_entries[hist_r[slot_ahead(hist_rd_r, CREDIT_W'(i))].ctx] += 1'b1;
      end
    end
  end

  // Find the rewind target, the oldest tile left after this cycle's retire, and the oldest dropped tile
  assign hist_pop      = i_retire && (hist_count_r != '0);
  assign hist_second   = next_slot(hist_rd_r);
  assign rewind_target = i_retire ? hist_r[hist_second] : hist_r[hist_rd_r];
  assign rewind_load   = rewind && (hist_count_r > CREDIT_W'(hist_pop));
  assign drop_target   = hist_r[slot_back(hist_wr_r, CREDIT_W'(i_drop_count))];
  assign hist_push     = take && !rewind && !abort && !restart && !drop;

  // A restart keeps only the tiles of the older context, which come first
  assign keep_entries  = ctx_entries[!newest_r]
      - CREDIT_W'(hist_pop && (hist_r[hist_rd_r].ctx != newest_r));

  assign has_work      = live_r[cur_r.ctx] && (cur_r.live != '0);
  assign compute       = has_work && !out_full_r && !rise && !rewind_load && !drop && !restart;

  // Sequence the layers
  always_comb begin
    live_nxt       = live_r;
    pending_nxt    = pending_r;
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
        issue_done_nxt[cur_r.ctx] = 1'b1;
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

    // Issue the dropped tiles again from the oldest of them, and the newer layer after it
    if (drop) begin
      cur_nxt                         = drop_target;
      out_full_nxt                    = 1'b0;
      cold_nxt                        = 1'b1;
      issue_done_nxt[drop_target.ctx] = 1'b0;
      hist_wr_nxt                     = slot_back(hist_wr_r, CREDIT_W'(i_drop_count));
      hist_count_nxt                  = hist_count_r - CREDIT_W'(hist_pop) - CREDIT_W'(i_drop_count);
      if (drop_target.ctx != newest_r) begin
        pending_nxt[newest_r]    = live_r[newest_r];
        issue_done_nxt[newest_r] = 1'b0;
      end
    end

    // Regenerate from the oldest tile not retired
    if (rewind_load) begin
      cur_nxt                           = rewind_target;
      out_full_nxt                      = 1'b0;
      cold_nxt                          = 1'b1;
      issue_done_nxt[rewind_target.ctx] = 1'b0;
      hist_rd_nxt                       = '0;
      hist_wr_nxt                       = '0;
      hist_count_nxt                    = '0;
      if (rewind_target.ctx != newest_r) begin
        pending_nxt[newest_r]    = live_r[newest_r];
        issue_done_nxt[newest_r] = 1'b0;
      end
    end

    // Restart the newest layer from its first tile, keeping the older layer's tiles
    if (restart) begin
      pending_nxt[newest_r]    = 1'b1;
      issue_done_nxt[newest_r] = 1'b0;
      out_full_nxt             = 1'b0;
      cold_nxt                 = 1'b1;
      if (cur_nxt.ctx == newest_r) begin
        cur_nxt.live = '0;
      end
      if (!rewind_load) begin
        hist_count_nxt = (drop && drop_target.ctx != newest_r)
            ? hist_count_r - CREDIT_W'(hist_pop) - CREDIT_W'(i_drop_count) : keep_entries;
        hist_wr_nxt    = slot_ahead(hist_rd_nxt, hist_count_nxt);
      end
    end

    // Load the first tile of a started or restarted layer once the cursor is free
    if (switch_ctx && !take && !drop && !rewind_load && !restart) begin
      cur_nxt                 = origin;
      cold_nxt                = 1'b1;
      out_full_nxt            = 1'b0;
      pending_nxt[origin_ctx] = 1'b0;
    end

    // Leave a layer once every tile of it has retired
    for (int c = 0; c < LAYER_CTXS; c++) begin
      if (issue_done_r[c] && !pending_r[c] && (ctx_entries[c] == '0)
          && !(cur_r.ctx == ctx_t'(c) && cur_r.live != '0)) begin
        live_nxt[c] = 1'b0;
      end
    end

    // Drop everything on abort
    if (abort) begin
      live_nxt       = '0;
      pending_nxt    = '0;
      issue_done_nxt = '1;
      out_full_nxt   = 1'b0;
      cur_nxt.live   = '0;
      hist_rd_nxt    = '0;
      hist_wr_nxt    = '0;
      hist_count_nxt = '0;
    end

    // Open a new layer in its context
    if (start) begin
      live_nxt[i_start_ctx]       = 1'b1;
      pending_nxt[i_start_ctx]    = 1'b1;
      issue_done_nxt[i_start_ctx] = 1'b0;
    end
  end

  // Control registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r       <= '0;
      ready_r      <= '0;
      pending_r    <= '0;
      issue_done_r <= '0;
      newest_r     <= '0;
      setup_r      <= 2'd0;
      setup_ctx_r  <= '0;
      cold_r       <= 1'b1;
      out_full_r   <= 1'b0;
      out_fresh_r  <= '0;
      cur_r.ctx    <= '0;
      cur_r.live   <= '0;
      hist_rd_r    <= '0;
      hist_wr_r    <= '0;
      hist_count_r <= '0;
      for (int c = 0; c < LAYER_CTXS; c++) begin
        seq_r[c] <= '0;
      end
    end else begin
      live_r       <= live_nxt;
      pending_r    <= pending_nxt;
      issue_done_r <= issue_done_nxt;
      cold_r       <= cold_nxt;
      out_full_r   <= out_full_nxt;
      out_fresh_r  <= {out_fresh_r[0], compute};
      cur_r.ctx    <= cur_nxt.ctx;
      cur_r.live   <= cur_nxt.live;
      hist_rd_r    <= hist_rd_nxt;
      hist_wr_r    <= hist_wr_nxt;
      hist_count_r <= hist_count_nxt;

      // Walk the setup steps of a starting context
      if (setup_r != 2'd0) begin
        setup_r <= (setup_r == 2'd2) ? 2'd0 : setup_r + 1'b1;
      end
      if (setup_r == 2'd2) begin
        ready_r[setup_ctx_r] <= 1'b1;
      end
      if (take) begin
        seq_r[cur_r.ctx] <= seq_r[cur_r.ctx] + 1'b1;
      end
      if (start) begin
        newest_r             <= i_start_ctx;
        setup_r              <= 2'd1;
        setup_ctx_r          <= i_start_ctx;
        ready_r[i_start_ctx] <= 1'b0;
        seq_r[i_start_ctx]   <= '0;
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

  // Form the spans of the held tile one cycle after it is loaded. A layer whose padded origin
  // lies below address zero, or a span past the top of the address space, reads everywhere.
  assign span_half = (out_r.tag.mode == MODE_TRIPLE);
  assign read_end  = EXT_W'(out_r.act_addr) + read_extent_r[out_r.tag.ctx][span_half]
      + EXT_W'({(out_r.tag.channels + 6'd7) >> 3, 3'b000}) - 1'b1;
  assign write_end = EXT_W'(out_r.tag.pos.out_addr) + write_extent_r[out_r.tag.ctx][span_half]
      - 1'b1;

  // Start the read span no lower than the input base. The fetch unit reads no word for a padded
  // row or column, and only a tile whose first window is padded can start below the base.
  assign span_in_base = layer_r[out_r.tag.ctx].in_base;
  assign span_padded  = out_r.y0[DW_POS_W-1] || out_r.xs[DW_POS_W-1];
  assign read_clamp   = span_padded && (out_r.act_addr < span_in_base);

  always_ff @(posedge i_clk) begin
    if (origin_wrap_r[out_r.tag.ctx] || (read_end[EXT_W-1:ADDR_W] != '0)) begin
      read_lo_r <= '0;
      read_hi_r <= '1;
    end else begin
      read_lo_r <= read_clamp ? span_in_base : out_r.act_addr;
      read_hi_r <= read_end[ADDR_W-1:0];
    end
    write_lo_r <= out_r.tag.pos.out_addr;
    write_hi_r <= (write_end[EXT_W-1:ADDR_W] != '0) ? '1 : write_end[ADDR_W-1:0];
  end

  // Record the cursor of each issued tile
  always_ff @(posedge i_clk) begin
    if (hist_push) begin
      hist_r[hist_wr_r] <= cur_r;
    end
  end

  // Offer the tile with a credit, in issue order, and never in a cycle that moves the cursor. The
  // two cycles after a load let the spans and then the read-after-write check settle, and the fetch
  // unit registers its plan of the tile in the first of them.
  assign o_tile_valid  = out_full_r && (out_fresh_r == '0) && i_credit_ok && i_may_issue && i_read_ok
      && !i_issue_hold && live_r[cur_r.ctx] && !i_abort && !i_rewind && !i_restart && !i_drop;
  assign o_credit_take     = take;
  assign o_credit_take_ctx = cur_r.ctx;

  always_comb begin
    o_tile           = out_r;
    o_tile.tag.epoch = i_epoch;
    o_tile.tag.seq   = seq_r[cur_r.ctx];
  end

  assign o_idle       = (live_r == '0);
  assign o_issue_done = issue_done_r[newest_r];
  assign o_read_lo    = read_lo_r;
  assign o_read_hi    = read_hi_r;
  assign o_write_lo   = write_lo_r;
  assign o_write_hi   = write_hi_r;

  // Fields the sequencer does not use
  logic unused_cfg;
  assign unused_cfg = ^{i_cfg.depthwise, i_cfg.int4, i_cfg.min_mode, i_cfg.layer_id, i_cfg.in_h,
                        i_cfg.in_w, i_cfg.c_in, i_cfg.kh, i_cfg.kw, i_cfg.pad_bottom,
                        i_cfg.pad_right, i_cfg.pad_value, i_cfg.param_base, i_cfg.out_zp,
                        i_cfg.clamp_lo, i_cfg.clamp_hi, i_cfg.pool, i_cfg.pool3,
                        i_cfg.pool_stride2, i_cfg.res_en, i_cfg.out_h};

  // Constants of the cursor's context read only at setup and at the first tile
  logic unused_layer;
  assign unused_layer = ^{lc.in_base, lc.top_offset, lc.wgt_base};

`ifndef SYNTHESIS
  // Command holds until taken, unless dropped by an event that moves the cursor
  a_tile_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_tile_valid && !i_tile_ready && !i_abort && !i_rewind && !i_restart && !i_drop
        && !rise && !i_issue_hold && i_credit_ok && i_may_issue
        |=> out_full_r && $stable(o_tile.tag.pixel_base) && $stable(o_tile.tag.band_base)
            && $stable(o_tile.tag.mode));

  // History never overflows, because each entry holds a credit
  a_hist_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hist_count_r <= CREDIT_W'(HOLD_SLOTS));

  // Retire only tiles that were issued. The checker can still retire a tile of a restarted
  // layer in the cycle after the restart, before its epoch floor rises, and that retire is ignored.
  a_retire_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_retire && !i_abort && !$past(restart) |-> hist_count_r != '0);

  // Rewind names a tile still waiting to retire
  a_rewind_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rewind |-> rewind_load);

  // Only tiles in the history are dropped, and never one that retires
  a_drop_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    drop |-> CREDIT_W'(i_drop_count) + CREDIT_W'(hist_pop) <= hist_count_r);

  // Start only into a free context
  a_start_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !live_r[i_start_ctx]);

  // Read span starts at the tile's first byte, or at the input base for a padded first window
  a_read_lo_clamp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tile_valid && !((o_read_lo == '0) && (o_read_hi == '1))
        |-> (o_read_lo >= span_in_base)
            && ((o_read_lo == out_r.act_addr) || (span_padded && (o_read_lo == span_in_base))));

  // Tile geometry stays inside the mode's tile
  a_tile_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tile_valid |-> (o_tile.tag.pixels != '0) && (o_tile.tag.channels != '0)
        && (o_tile.tag.channels <= o_tile.tag.band_width));

  // Mode never falls inside a layer
  for (genvar c = 0; c < LAYER_CTXS; c++) begin : g_mode_check
    a_mode_rise_only :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && live_r[c] && !(start && i_start_ctx == ctx_t'(c))
          |=> mode_r[c] >= $past(mode_r[c]));
  end
`endif

endmodule
