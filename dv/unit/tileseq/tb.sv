// Tile sequencer testbench

module tb;
  import chw_pkg::*;

  parameter int N = ARRAY_DIM;
  localparam longint ADDR_MASK = (64'd1 << SPAD_BYTE_ADDR_W) - 1;
  localparam int RANDOM_LAYERS = 160;
  localparam int LAYER_WATCHDOG = 20000;
  localparam int SCALE = ARRAY_DIM / N;
  localparam longint TOTAL_WATCHDOG = 64'd30000000 * longint'(SCALE * SCALE);
  localparam int MAX_FAILURES = 20;

  // Clock and DUT signals
  logic                              clk;
  logic                              rst_n;
  layer_cfg_t                        cfg;
  logic                              start;
  logic                              start_ctx;
  layer_cfg_t                        dut_cfg;
  bit                                cfg_hidden;
  logic                              layer_ctx;
  logic                              abort;
  logic                              restart;
  logic                              restart_ctx;
  logic                              may_issue;
  logic       [         EPOCH_W-1:0] epoch;
  logic       [                 1:0] issue_done_ctx;
  mode_e                             mode;
  logic                              issue_hold;
  logic                              issue_done;
  logic                              idle;
  logic                              tile_valid;
  tile_cmd_t                         tile;
  row_base_t  [               N-1:0] tile_rows;
  logic                              tile_ready;
  logic                              credit_return;
  logic                              credit_ok;
  logic                              credit_take;
  logic                              read_ok;
  logic       [SPAD_BYTE_ADDR_W-1:0] write_lo;
  logic       [SPAD_BYTE_ADDR_W-1:0] write_hi;
  logic       [SPAD_BYTE_ADDR_W-1:0] read_lo;
  logic       [SPAD_BYTE_ADDR_W-1:0] read_hi;
  logic                              retire;
  logic                              rewind;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  chw_tileseq #(
      .N(N)
  ) dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cfg        (dut_cfg),
      .i_start      (start),
      .i_start_ctx  (start_ctx),
      .i_abort      (abort),
      .i_restart    (restart),
      .i_restart_ctx(restart_ctx),
      .i_mode       (mode),
      .i_issue_hold (issue_hold),
      .i_may_issue  (may_issue),
      .i_epoch      (epoch),
      .o_issue_done (issue_done_ctx),
      .o_idle       (idle),
      .o_tile_valid (tile_valid),
      .o_tile       (tile),
      .o_tile_rows  (tile_rows),
      .i_tile_ready (tile_ready),
      .i_credit_ok  (credit_ok),
      .o_credit_take(credit_take),
      .o_write_lo   (write_lo),
      .o_write_hi   (write_hi),
      .o_read_lo    (read_lo),
      .o_read_hi    (read_hi),
      .i_read_ok    (read_ok),
      .i_retire     (retire),
      .i_rewind     (rewind)
  );

  // The descriptor is valid only in the start cycle, so the overlap test inverts it elsewhere
  assign dut_cfg = cfg_hidden ? ~cfg : cfg;

  // Issue done of the layer's own context
  assign issue_done = issue_done_ctx[layer_ctx];

  // Expected tile, without epoch and sequence number
  typedef struct {
    tile_cmd_t cmd;
    row_base_t rows[N];
  } exp_tile_t;

  // Next tile of the layer: a band's first channel, its width, a pending upper half with its
  // restart pixel, and the first pixel
  typedef struct {
    int base;
    bit narrow;
    bit pending;
    int restart;
    int pixel;
  } place_t;

  // Tile issued and not yet retired or discarded
  typedef struct {
    place_t place;
    int     pixel_base;
    int     pixels;
    int     band_base;
    int     channels;
    int     epoch;
    int     layer;
    longint due;
  } flight_t;

  // Reference state
  place_t  place;
  flight_t flight_q              [ $];
  longint  credit_due_q          [ $];
  byte     hits                  [];
  int      model_credit;
  int      model_epoch;
  int      model_seq;
  int      layer_count;
  int      layer_tiles;
  int      most_tiles;
  int      pixel_total;
  bit      model_active;
  bit      model_issue_done;
  bit      layer_aborted;
  bit      in_reset;
  mode_e   eff_mode;
  mode_e   eff_mode_prev;

  // Stimulus knobs, set per layer
  int      ready_percent;
  bit      paced;
  int      pace;
  longint  next_feed;
  int      drain_min;
  int      drain_max;
  int      credit_min;
  int      credit_max;
  int      rewind_permille;
  int      rewind_budget;
  int      retire_rewind_percent;
  int      rise_permille;
  int      rise_at_take          [ $];
  mode_e   rise_to               [ $];
  longint  rise_cycle;
  int      rise_latency;
  mode_e   rise_mode;

  // Issue hold: random holds, and mode changes that rise under the hold as the command
  // processor's QUIESCE, DRAIN, REGROUP and RESUME do
  int      hold_permille;
  bit      hold_sequence;
  int      hold_left;
  mode_e   hold_rise_mode;
  longint  release_cycle;
  int      resume_latency;
  int      held_rewinds;
  int      sequences;

  // Driven in the last cycle, applied to the model at the next edge
  bit      drove_retire;
  bit      drove_rewind;

  // Results
  int      passed;
  int      failed;
  longint  cycle_count;
  int      layer_rewinds;
  int      feed_waits;
  int      tiles_taken;
  int      most_in_flight;

  // Scenario counts
  int      seen_split_rise;
  int      seen_rise_in_split;
  int      seen_split_rewind;
  int      seen_rewind_pending;
  mode_e   last_take_mode;

  // Record one check
  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("check failed at cycle %0d: %s", cycle_count, what);
      if (failed >= MAX_FAILURES) begin
        $display("%0d passed, %0d failed", passed, failed);
        $fatal(1, "stopping after %0d failures", failed);
      end
    end
  endtask

  // Width of the tiles of a full or narrow band
  function automatic int band_width(input bit narrow);
    return narrow ? N / 2 : N;
  endfunction

  // Rows of a tile in a mode
  function automatic int tile_rows_of(input mode_e m);
    return (m == MODE_TRIPLE) ? N / 2 : N;
  endfunction

  // Split a full band at the next tile when the mode narrows the tiles
  function automatic place_t fit_place(input place_t at, input mode_e m);
    place_t fitted;
    fitted = at;
    if (!at.narrow && m != MODE_PERF) begin
      fitted.narrow  = 1'b1;
      fitted.pending = (int'(cfg.c_out) - at.base > N / 2);
      fitted.restart = at.pixel;
    end
    return fitted;
  endfunction

  // Step past one tile: the next pixel block, the upper half of a split band, or the next band
  function automatic place_t next_place(input place_t at, input mode_e m);
    place_t next;
    int pixels;
    next   = at;
    pixels = pixel_total - at.pixel;
    if (pixels > tile_rows_of(m)) pixels = tile_rows_of(m);
    next.pixel = at.pixel + pixels;
    if (next.pixel == pixel_total) begin
      next.base = at.base + band_width(at.narrow);
      if (at.pending) begin
        next.pixel   = at.restart;
        next.pending = 1'b0;
      end else begin
        next.pixel  = 0;
        next.narrow = 1'b0;
      end
    end
    return next;
  endfunction

  // Tell whether a place is past the last channel
  function automatic bit place_done(input place_t at);
    return at.base >= int'(cfg.c_out);
  endfunction

  // Compute the expected tile at a place with multiplies and divides
  function automatic exp_tile_t expected_tile(input place_t at, input mode_e m);
    exp_tile_t t;
    int width;
    int pixels;
    int channels;
    int stride;
    int oy;
    int ox;
    width  = band_width(at.narrow);
    pixels = pixel_total - at.pixel;
    if (pixels > tile_rows_of(m)) pixels = tile_rows_of(m);
    channels = int'(cfg.c_out) - at.base;
    if (channels > width) channels = width;
    stride = cfg.stride2 ? 2 : 1;
    oy = at.pixel / int'(cfg.out_w);
    ox = at.pixel % int'(cfg.out_w);
    t.cmd = '0;
    t.cmd.tag.pos.oy = DIM_W'(oy);
    t.cmd.tag.pos.ox = DIM_W'(ox);
    t.cmd.tag.pos.out_addr = SPAD_BYTE_ADDR_W'((longint'(cfg.out_base) + longint'(oy) * cfg.out_row_pitch
        + longint'(ox) * cfg.out_pitch) & ADDR_MASK);
    t.cmd.tag.mode = m;
    t.cmd.tag.band_base = CH_W'(at.base);
    t.cmd.tag.band_width = 6'(width);
    t.cmd.tag.pixel_base = PIX_W'(at.pixel);
    t.cmd.tag.pixels = 6'(pixels);
    t.cmd.tag.channels = 6'(channels);
    t.cmd.tag.layer_last = place_done(next_place(at, m));
    t.cmd.wgt_addr = SPAD_BYTE_ADDR_W'((longint'(cfg.wgt_base) + longint'(at.base) * cfg.wgt_pitch) & ADDR_MASK);
    for (int r = 0; r < N; r++) begin
      t.rows[r] = '0;
      if (r < pixels) begin
        int p;
        int row_y;
        int row_x;
        longint y;
        longint x;
        p = at.pixel + r;
        row_y = (p / int'(cfg.out_w)) * stride - int'(cfg.pad_top);
        row_x = (p % int'(cfg.out_w)) * stride - int'(cfg.pad_left);
        y = longint'(row_y);
        x = longint'(row_x);
        t.rows[r].y = (DIM_W + 2)'(y);
        t.rows[r].x = (DIM_W + 2)'(x);
        t.rows[r].addr = SPAD_BYTE_ADDR_W'((longint'(cfg.in_base) + y * longint'(cfg.in_row_pitch)
            + x * longint'(cfg.in_pitch)) & ADDR_MASK);
      end
    end
    return t;
  endfunction

  // Count the tiles of a layer run in one mode
  function automatic int count_tiles(input mode_e m);
    place_t at;
    int count;
    at = '{default: 0};
    count = 0;
    while (!place_done(
        at
    )) begin
      at = next_place(fit_place(at, m), m);
      count++;
    end
    return count;
  endfunction

  // Draw a valid compute descriptor
  function automatic layer_cfg_t rand_cfg(input int shape);
    layer_cfg_t c;
    int stride;
    int in_h;
    int in_w;
    int kh;
    int kw;
    int pad_top;
    int pad_bottom;
    int pad_left;
    int pad_right;
    c = '0;
    kh = $urandom_range(1, 7);
    kw = $urandom_range(1, 7);
    stride = $urandom_range(1, 2);
    pad_top = $urandom_range(0, 3);
    pad_bottom = $urandom_range(0, 3);
    pad_left = $urandom_range(0, 3);
    pad_right = $urandom_range(0, 3);
    c.kh = 3'(kh);
    c.kw = 3'(kw);
    c.stride2 = (stride == 2);
    c.pad_top = 2'(pad_top);
    c.pad_bottom = 2'(pad_bottom);
    c.pad_left = 2'(pad_left);
    c.pad_right = 2'(pad_right);
    case (shape)
      0: begin
        in_h = $urandom_range(1, 24);
        in_w = $urandom_range(1, 24);
      end
      1: begin
        in_h = $urandom_range(1, 6);
        in_w = $urandom_range(1, 90);
      end
      2: begin
        in_h = $urandom_range(1, 60);
        in_w = $urandom_range(1, 4);
      end
      default: begin
        in_h = $urandom_range(1, 3);
        in_w = $urandom_range(1, 3);
      end
    endcase
    if (in_h + pad_top + pad_bottom < kh) in_h = kh - pad_top - pad_bottom;
    if (in_w + pad_left + pad_right < kw) in_w = kw - pad_left - pad_right;
    if (in_h < 1) in_h = 1;
    if (in_w < 1) in_w = 1;
    c.in_h = DIM_W'(in_h);
    c.in_w = DIM_W'(in_w);
    c.out_h = DIM_W'((in_h + pad_top + pad_bottom - kh) / stride + 1);
    c.out_w = DIM_W'((in_w + pad_left + pad_right - kw) / stride + 1);
    c.c_in = CH_W'($urandom_range(1, 300));
    c.c_out = ($urandom_range(0, 5) == 0) ? CH_W'($urandom_range(1, 260)) :
        CH_W'($urandom_range(1, 80));
    c.in_base = SPAD_BYTE_ADDR_W'($urandom_range(0, 131071) * 8);
    c.in_pitch = 16'($urandom_range(1, 8191) * 8);
    c.in_row_pitch = SPAD_BYTE_ADDR_W'($urandom_range(0, 131071) * 8);
    c.wgt_base = SPAD_BYTE_ADDR_W'($urandom_range(0, 131071) * 8);
    c.wgt_pitch = SPAD_BYTE_ADDR_W'($urandom_range(0, 131071) * 8);
    c.out_base = SPAD_BYTE_ADDR_W'($urandom_range(0, 131071) * 8);
    c.out_pitch = 16'($urandom_range(0, 8191) * 8);
    c.out_row_pitch = SPAD_BYTE_ADDR_W'($urandom_range(0, 131071) * 8);
    c.layer_id = 16'($urandom);
    return c;
  endfunction

  // Compare a taken tile with the reference
  task automatic check_tile(input exp_tile_t e);
    tile_cmd_t got;
    bit        ok;
    got = tile;
    got.tag.epoch = '0;
    got.tag.seq = '0;
    got.tag.ctx = '0;
    ok = (got == e.cmd) && (int'(tile.tag.epoch) == model_epoch % (1 << EPOCH_W))
        && (int'(tile.tag.seq) == model_seq % (1 << SEQ_W));
    for (int r = 0; r < int'(e.cmd.tag.pixels); r++) begin
      if (tile_rows[r] != e.rows[r]) begin
        ok = 1'b0;
        $display("  row %0d: got y %0d x %0d addr %05h, expected y %0d x %0d addr %05h", r,
                 tile_rows[r].y, tile_rows[r].x, tile_rows[r].addr, e.rows[r].y, e.rows[r].x,
                 e.rows[r].addr);
      end
    end
    if (!ok) begin
      $display("  got      %p", tile);
      $display("  expected %p (epoch %0d seq %0d)", e.cmd, model_epoch, model_seq);
    end
    check(ok, $sformatf("layer %0d tile seq %0d fields and rows", layer_count, model_seq));
  endtask

  // Count the outputs of a retired tile
  function automatic void cover_tile(input flight_t f);
    for (int p = f.pixel_base; p < f.pixel_base + f.pixels; p++) begin
      for (int c = f.band_base; c < f.band_base + f.channels; c++) begin
        int index;
        index = p * int'(cfg.c_out) + c;
        hits[index] = hits[index] + 1'b1;
      end
    end
  endfunction

  // Two layers in flight: reference state per context
  layer_cfg_t ov_cfg            [2];
  int         ov_pixels         [2];
  place_t     ov_place          [2];
  bit         ov_active         [2];
  bit         ov_issue_done     [2];
  int         ov_floor          [2];
  byte        ov_hits           [2] [];
  bit         ov_newest;
  bit         drove_start;
  bit         drove_restart;
  bit         drove_restart_ctx;
  bit         drove_read_ok;
  int         ov_layers_done;
  int         ov_rewinds_old;
  int         ov_restarts;
  int         ov_read_waits;
  int         tight_spans;
  int         padded_spans;
  int         wrapped_spans;

  // Tile of the overlap test in flight
  typedef struct {
    bit     ctx;
    place_t place;
    int     pixel_base;
    int     pixels;
    int     band_base;
    int     channels;
    int     epoch;
    longint due;
  } ov_flight_t;
  ov_flight_t ov_flight_q[$];

  // Give the older and the issuing context of the overlap model
  function automatic bit ov_old();
    return (ov_active[0] && ov_active[1]) ? !ov_newest : ov_newest;
  endfunction

  function automatic bit ov_issuing();
    return (ov_active[ov_old()] && !ov_issue_done[ov_old()]) ? ov_old() : ov_newest;
  endfunction

  // Point the reference functions at one context
  function automatic void ov_use(input bit x);
    cfg = ov_cfg[x];
    pixel_total = ov_pixels[x];
  endfunction

  // Check that a taken tile's read and write spans cover every byte it touches
  task automatic ov_check_spans(input bit x, input exp_tile_t e);
    longint lo;
    longint hi;
    longint cbytes;
    longint out_bytes;
    longint origin;
    longint base_lo;
    longint base_hi;
    longint extent;
    int     outside;
    lo = ADDR_MASK;
    hi = 0;
    outside = 0;
    cbytes = longint'(ov_cfg[x].c_in);
    for (int r = 0; r < int'(e.cmd.tag.pixels); r++) begin
      for (int ky = 0; ky < int'(ov_cfg[x].kh); ky++) begin
        for (int kx = 0; kx < int'(ov_cfg[x].kw); kx++) begin
          longint y;
          longint xx;
          longint a;
          y  = longint'($signed(e.rows[r].y)) + ky;
          xx = longint'($signed(e.rows[r].x)) + kx;
          if (y >= 0 && y < ov_cfg[x].in_h && xx >= 0 && xx < ov_cfg[x].in_w) begin
            a = longint'(ov_cfg[x].in_base) + y * ov_cfg[x].in_row_pitch + xx * ov_cfg[x].in_pitch;
            if (a < lo) lo = a;
            if (a + cbytes - 1 > hi) hi = a + cbytes - 1;
            // Hold every read to the span also where its address wraps modulo 2^20
            a = a % (ADDR_MASK + 1);
            if (a + cbytes - 1 > ADDR_MASK) begin
              if (read_lo != '0 || read_hi != '1) outside++;
            end else if (longint'(read_lo) > a || longint'(read_hi) < a + cbytes - 1) begin
              outside++;
            end
          end
        end
      end
    end
    if (hi >= lo && hi <= ADDR_MASK) begin
      check(longint'(read_lo) <= lo && longint'(read_hi) >= hi, $sformatf(
            "read span %05h..%05h covers %05h..%05h", read_lo, read_hi, lo, hi));
    end
    if (hi > ADDR_MASK) wrapped_spans++;
    check(outside == 0, $sformatf("read span %05h..%05h misses %0d reads of the tile", read_lo,
                                  read_hi, outside));

    // Expect the exact span where no row base wraps: from the higher of the lowest row base and
    // IN_BASE to the highest row base plus the kernel extent
    origin = longint'(ov_cfg[x].in_base) - longint'(ov_cfg[x].pad_top) * ov_cfg[x].in_row_pitch
        - longint'(ov_cfg[x].pad_left) * ov_cfg[x].in_pitch;
    base_lo = ADDR_MASK + 1;
    base_hi = -1;
    for (int r = 0; r < int'(e.cmd.tag.pixels); r++) begin
      longint b;
      b = longint'(ov_cfg[x].in_base) + longint'($signed(e.rows[r].y)) * ov_cfg[x].in_row_pitch
          + longint'($signed(e.rows[r].x)) * ov_cfg[x].in_pitch;
      if (b < base_lo) base_lo = b;
      if (b > base_hi) base_hi = b;
    end
    extent = (longint'(ov_cfg[x].kh) - 1) * ov_cfg[x].in_row_pitch
        + (longint'(ov_cfg[x].kw) - 1) * ov_cfg[x].in_pitch + cbytes - 1;
    if (origin >= 0 && base_hi + extent <= ADDR_MASK) begin
      longint want_lo;
      want_lo = (base_lo < longint'(ov_cfg[x].in_base)) ? longint'(ov_cfg[x].in_base) : base_lo;
      tight_spans++;
      if (base_lo < longint'(ov_cfg[x].in_base)) padded_spans++;
      check(longint'(read_lo) == want_lo && longint'(read_hi) == base_hi + extent, $sformatf(
            "read span %05h..%05h, expected %05h..%05h", read_lo, read_hi, want_lo,
            base_hi + extent));
    end
    out_bytes = longint'(ov_cfg[x].c_out);
    lo = longint'(e.cmd.tag.pos.out_addr);
    hi = lo;
    for (int r = 0; r < int'(e.cmd.tag.pixels); r++) begin
      longint p;
      longint a;
      p = longint'(e.cmd.tag.pixel_base) + r;
      a = longint'(ov_cfg[x].out_base) + (p / ov_cfg[x].out_w) * ov_cfg[x].out_row_pitch
          + (p % ov_cfg[x].out_w) * ov_cfg[x].out_pitch;
      if (a + out_bytes - 1 > hi) hi = a + out_bytes - 1;
    end
    if (hi <= ADDR_MASK) begin
      check(longint'(write_lo) <= lo && longint'(write_hi) >= hi, $sformatf(
            "write span %05h..%05h covers %05h..%05h", write_lo, write_hi, lo, hi));
    end
  endtask

  // Sample the overlap test at the clock edge
  task automatic ov_sample();
    bit took;
    bit bumped;
    took = tile_valid && tile_ready;

    // Take a tile of the issuing layer
    if (took) begin
      bit         x;
      exp_tile_t  e;
      tile_cmd_t  got;
      ov_flight_t f;
      x = ov_issuing();
      check(model_credit > 0 && drove_read_ok && may_issue,
            "tile taken with a credit, in order and after the read check");
      check(tile.tag.ctx == x, $sformatf("tile of context %0d, expected %0d", tile.tag.ctx, x));
      ov_use(x);
      check(ov_active[x] && !place_done(ov_place[x]), "tile taken inside a layer");
      e = expected_tile(ov_place[x], MODE_PERF);
      got = tile;
      got.tag.epoch = '0;
      got.tag.seq = '0;
      got.tag.ctx = '0;
      check(got == e.cmd && int'(tile.tag.epoch) == model_epoch % (1 << EPOCH_W), $sformatf(
            "overlap tile of context %0d at pixel %0d band %0d",
            x,
            ov_place[x].pixel,
            ov_place[x].base
            ));
      if (got != e.cmd) begin
        $display("  got      %p", tile);
        $display("  expected %p", e.cmd);
      end
      for (int r = 0; r < int'(e.cmd.tag.pixels); r++) begin
        check(tile_rows[r] == e.rows[r], "overlap tile row bases");
      end
      ov_check_spans(x, e);
      f.ctx = x;
      f.place = ov_place[x];
      f.pixel_base = ov_place[x].pixel;
      f.pixels = int'(e.cmd.tag.pixels);
      f.band_base = ov_place[x].base;
      f.channels = int'(e.cmd.tag.channels);
      f.epoch = model_epoch;
      f.due = cycle_count + longint'($urandom_range(drain_min, drain_max));
      ov_flight_q.push_back(f);
      ov_place[x] = next_place(ov_place[x], MODE_PERF);
      if (place_done(ov_place[x])) ov_issue_done[x] = 1'b1;
      model_credit--;
    end

    // Return a credit
    if (credit_return) begin
      model_credit++;
      check(model_credit <= HOLD_SLOTS, "credit returned beyond the pool");
    end

    // Retire the oldest tile and count its outputs
    if (drove_retire) begin
      ov_flight_t f;
      f = ov_flight_q.pop_front();
      for (int p = f.pixel_base; p < f.pixel_base + f.pixels; p++) begin
        for (int c = f.band_base; c < f.band_base + f.channels; c++) begin
          int index;
          index = p * int'(ov_cfg[f.ctx].c_out) + c;
          ov_hits[f.ctx][index] = ov_hits[f.ctx][index] + 1'b1;
        end
      end
      credit_due_q.push_back(cycle_count + longint'($urandom_range(credit_min, credit_max)));
    end

    // Rewind to the oldest tile: the younger layer starts again behind it
    bumped = 1'b0;
    if (drove_rewind) begin
      ov_flight_t f;
      f = ov_flight_q[0];
      bumped = 1'b1;
      ov_floor[0] = model_epoch + 1;
      ov_floor[1] = model_epoch + 1;
      ov_place[f.ctx] = f.place;
      ov_issue_done[f.ctx] = 1'b0;
      if (ov_active[0] && ov_active[1] && f.ctx == ov_old()) begin
        ov_place[!f.ctx] = '{default: 0};
        ov_issue_done[!f.ctx] = 1'b0;
        ov_rewinds_old++;
      end
    end

    // Restart the newest layer from its first tile
    if (drove_restart) begin
      bumped = 1'b1;
      ov_floor[drove_restart_ctx] = model_epoch + 1;
      ov_place[drove_restart_ctx] = '{default: 0};
      ov_issue_done[drove_restart_ctx] = 1'b0;
      for (int i = 0; i < ov_hits[drove_restart_ctx].size(); i++) ov_hits[drove_restart_ctx][i] = 0;
      ov_restarts++;
    end
    if (bumped) model_epoch++;

    // Open a layer
    if (drove_start) begin
      ov_active[start_ctx] = 1'b1;
      ov_issue_done[start_ctx] = 1'b0;
      ov_place[start_ctx] = '{default: 0};
      ov_floor[start_ctx] = model_epoch;
      ov_newest = start_ctx;
    end

    // Close a layer once it has issued every tile and none of its live tiles is left
    for (int x = 0; x < 2; x++) begin
      if (ov_active[x] && ov_issue_done[x]) begin
        bit live;
        int missing;
        int twice;
        live = 1'b0;
        foreach (ov_flight_q[i]) begin
          if (ov_flight_q[i].ctx == x && ov_flight_q[i].epoch >= ov_floor[x]) live = 1'b1;
        end
        if (!live) begin
          missing = 0;
          twice   = 0;
          for (int i = 0; i < ov_hits[x].size(); i++) begin
            if (ov_hits[x][i] == 0) missing++;
            if (ov_hits[x][i] > 1) twice++;
          end
          check(missing == 0 && twice == 0, $sformatf(
                "overlap layer in context %0d: %0d outputs missing, %0d twice", x, missing, twice));
          ov_active[x] = 1'b0;
          ov_layers_done++;
        end
      end
    end
  endtask

  // Drive the overlap test for the next cycle
  task automatic ov_drive(input int layers_left, input layer_cfg_t next_cfg);
    bit next_ctx;
    drove_retire = 1'b0;
    drove_rewind = 1'b0;
    drove_start = 1'b0;
    drove_restart = 1'b0;
    retire = 1'b0;
    rewind = 1'b0;
    restart = 1'b0;
    credit_return = 1'b0;
    start = 1'b0;
    cfg_hidden = 1'b1;

    // Start the next layer once the one in flight has issued its last tile
    next_ctx = !ov_newest;
    if (layers_left > 0 && !ov_active[next_ctx]
        && (!ov_active[ov_newest] || ov_issue_done[ov_newest]) && $urandom_range(
            0, 3
        ) == 0) begin
      start = 1'b1;
      start_ctx = next_ctx;
      ov_cfg[next_ctx] = next_cfg;
      ov_pixels[next_ctx] = int'(next_cfg.out_h) * int'(next_cfg.out_w);
      ov_hits[next_ctx] = new[ov_pixels[next_ctx] * int'(next_cfg.c_out)];
      for (int i = 0; i < ov_hits[next_ctx].size(); i++) ov_hits[next_ctx][i] = 0;
      cfg = next_cfg;
      cfg_hidden = 1'b0;
      drove_start = 1'b1;
    end

    // Feeder readiness, issue order and the read-after-write check at random
    tile_ready = ($urandom_range(0, 99) < ready_percent);
    may_issue = ($urandom_range(0, 19) != 0);
    drove_read_ok = ($urandom_range(0, 9) != 0);
    if (!drove_read_ok) ov_read_waits++;
    read_ok = drove_read_ok;

    // Return one due credit a cycle
    if (credit_due_q.size() != 0) begin
      credit_due_q.sort();
      if (credit_due_q[0] <= cycle_count) begin
        void'(credit_due_q.pop_front());
        credit_return = 1'b1;
      end
    end

    // Drain: drop stale tiles, retire or rewind the oldest
    if (ov_flight_q.size() != 0 && ov_flight_q[0].due <= cycle_count) begin
      if (ov_flight_q[0].epoch < ov_floor[ov_flight_q[0].ctx]) begin
        void'(ov_flight_q.pop_front());
        credit_due_q.push_back(cycle_count + longint'($urandom_range(credit_min, credit_max)));
      end else if (rewind_budget > 0 && $urandom_range(0, 999) < rewind_permille) begin
        rewind = 1'b1;
        drove_rewind = 1'b1;
        rewind_budget--;
      end else begin
        retire = 1'b1;
        drove_retire = 1'b1;
      end
    end

    // Restart the newest layer now and then, as a layer replay does
    if (!drove_start && ov_active[ov_newest] && rewind_budget > 0 && $urandom_range(
            0, 999
        ) < 2) begin
      restart = 1'b1;
      restart_ctx = ov_newest;
      drove_restart = 1'b1;
      drove_restart_ctx = ov_newest;
      rewind_budget--;
    end
  endtask

  // Run a chain of layers, each started once the previous one has issued its last tile
  task automatic run_overlap(input int count);
    layer_cfg_t chain   [$];
    int         started;
    longint     guard;
    for (int i = 0; i < count; i++) begin
      layer_cfg_t c;
      do begin
        c = rand_cfg($urandom_range(0, 3));
        cfg = c;
        pixel_total = int'(c.out_h) * int'(c.out_w);
      end while (count_tiles(
          MODE_PERF
      ) > 24);
      chain.push_back(c);
    end
    ov_active = '{0, 0};
    ov_issue_done = '{1, 1};
    ov_newest = 1'b1;
    ov_floor = '{model_epoch, model_epoch};
    ov_flight_q.delete();
    mode = MODE_PERF;
    started = 0;
    guard = 0;
    while ((started < count || ov_active[0] || ov_active[1] || ov_flight_q.size() != 0
            || credit_due_q.size() != 0)
           && guard < 400000) begin
      @(posedge clk);
      cycle_count++;
      ov_sample();
      #1;
      if (drove_start) started++;
      ov_drive(count - started, (started < count) ? chain[started] : layer_cfg_t'('0));
      credit_ok = (model_credit > 0);
      epoch = EPOCH_W'(model_epoch);
      guard++;
    end
    if (guard >= 400000) begin
      $display("  model: active %0d%0d issue_done %0d%0d newest %0d flight %0d credit %0d",
               ov_active[0], ov_active[1], ov_issue_done[0], ov_issue_done[1], ov_newest,
               ov_flight_q.size(), model_credit);
      $display("  dut: active %b gen_done %b issue_done %b gen_busy %0d stage %0d out %0d setup %p",
               dut.active_r, dut.gen_done_r, dut.issue_done_r, dut.gen_busy_r, dut.stage_full_r,
               dut.out_full_r, dut.setup_r);
    end
    check(guard < 400000, $sformatf("overlap chain of %0d layers finished", count));
    repeat (4) begin
      @(posedge clk);
      if (credit_return) model_credit++;
      #1;
      start = 1'b0;
      retire = 1'b0;
      rewind = 1'b0;
      restart = 1'b0;
      credit_return = 1'b0;
      cfg_hidden = 1'b0;
    end
    check(idle, "sequencer idle after the chain");
  endtask

  // Sample the DUT at the clock edge and advance the reference
  task automatic sample_edge();
    bit take;
    take = tile_valid && tile_ready;
    if (!rst_n) begin
      if (in_reset) begin
        check(!tile_valid && idle, "no tile offered while in reset");
      end
      in_reset = 1'b1;
      flight_q.delete();
      credit_due_q.delete();
      model_credit = HOLD_SLOTS;
      model_epoch = 0;
      model_seq = 0;
      model_active = 1'b0;
      model_issue_done = 1'b0;
      return;
    end
    in_reset = 1'b0;

    // Nothing is offered while held
    if (issue_hold && tile_valid) check(1'b0, "tile offered while the issue hold is high");
    if (issue_hold && drove_rewind) held_rewinds++;

    // Status outputs follow the previous edge
    if (idle != !model_active) begin
      check(1'b0, $sformatf("idle is %0d, expected %0d", idle, !model_active));
    end
    if (issue_done != model_issue_done) begin
      check(1'b0, $sformatf("issue_done is %0d, expected %0d", issue_done, model_issue_done));
    end

    // Start a layer
    eff_mode_prev = eff_mode;
    if (start) begin
      layer_ctx = start_ctx;
      model_active = 1'b1;
      model_issue_done = 1'b0;
      layer_aborted = 1'b0;
      model_seq = 0;
      place = '{default: 0};
      eff_mode = mode;
      eff_mode_prev = mode;
    end else if (model_active && mode > eff_mode) begin
      eff_mode = mode;
    end

    // Take a tile
    if (take) begin
      flight_t   f;
      exp_tile_t e;
      check(model_credit > 0, "tile issued without a credit");
      check(model_active && !place_done(place), "tile issued outside a layer");
      check(tile.tag.mode == eff_mode_prev, $sformatf(
            "tile mode %s, expected %s", tile.tag.mode.name(), eff_mode_prev.name()));
      if (model_active && !place_done(place)) begin
        if (tiles_taken > 0 && eff_mode_prev != last_take_mode) begin
          if (!place.narrow && eff_mode_prev != MODE_PERF) seen_split_rise++;
          if (place.pending) seen_rise_in_split++;
        end
        last_take_mode = eff_mode_prev;
        place = fit_place(place, eff_mode_prev);
        e = expected_tile(place, eff_mode_prev);
        check_tile(e);
        f.place = place;
        f.pixel_base = place.pixel;
        f.pixels = int'(e.cmd.tag.pixels);
        f.band_base = place.base;
        f.channels = int'(e.cmd.tag.channels);
        f.epoch = model_epoch;
        f.layer = layer_count;
        f.due = cycle_count + longint'($urandom_range(drain_min, drain_max));
        flight_q.push_back(f);
        place = next_place(place, eff_mode_prev);
        if (place_done(place)) model_issue_done = 1'b1;
      end
      model_credit--;
      if (HOLD_SLOTS - model_credit > most_in_flight) most_in_flight = HOLD_SLOTS - model_credit;
      model_seq++;
      tiles_taken++;
    end

    // Return a credit
    if (credit_return) begin
      model_credit++;
      check(model_credit <= HOLD_SLOTS, "credit returned beyond the pool");
    end

    // Retire the oldest tile
    if (drove_retire) begin
      flight_t f;
      f = flight_q.pop_front();
      if (f.layer == layer_count && !layer_aborted) cover_tile(f);
      credit_due_q.push_back(cycle_count + longint'($urandom_range(credit_min, credit_max)));
    end

    // Rewind to the oldest tile left
    if (drove_rewind && model_active && !abort) begin
      place = flight_q[0].place;
      if (!place.narrow && mode != MODE_PERF) seen_split_rewind++;
      if (place.pending) seen_rewind_pending++;
      model_epoch++;
      model_issue_done = 1'b0;
      layer_rewinds++;
    end

    // Abort the layer
    if (abort && model_active) begin
      model_active = 1'b0;
      model_issue_done = 1'b1;
      layer_aborted = 1'b1;
    end

    // Close the layer once every tile has retired
    if (model_active && model_issue_done) begin
      bit pending;
      pending = 1'b0;
      foreach (flight_q[i]) begin
        if (flight_q[i].epoch == model_epoch && flight_q[i].layer == layer_count) pending = 1'b1;
      end
      if (!pending) model_active = 1'b0;
    end
  endtask

  // Drive the feeder and drain models for the next cycle
  task automatic drive_cycle();
    drove_retire = 1'b0;
    drove_rewind = 1'b0;
    retire = 1'b0;
    rewind = 1'b0;
    credit_return = 1'b0;
    if (!rst_n) begin
      tile_ready = 1'b0;
      issue_hold = 1'b0;
      hold_left  = 0;
      return;
    end

    // Feeder: random or paced readiness
    if (paced) begin
      tile_ready = (cycle_count >= next_feed);
    end else begin
      tile_ready = ($urandom_range(0, 99) < ready_percent);
    end

    // Raise the mode at random or after a given number of tiles
    if (model_active && !start && hold_left == 0) begin
      mode_e higher;
      higher = mode;
      if (rise_at_take.size() != 0 && tiles_taken >= rise_at_take[0]) begin
        void'(rise_at_take.pop_front());
        higher = rise_to.pop_front();
      end else if (mode != MODE_TRIPLE && $urandom_range(0, 999) < rise_permille) begin
        higher = mode_e'($urandom_range(int'(mode) + 1, 2));
      end
      if (higher > mode && hold_sequence) begin
        hold_left = $urandom_range(3, 60);
        hold_rise_mode = higher;
        sequences++;
      end else if (higher > mode) begin
        mode = higher;
        rise_cycle = cycle_count;
        rise_mode = higher;
        rise_latency = -1;
      end
    end

    // Hold issue, and raise the mode in the last held cycle as REGROUP does
    if (hold_left == 0 && model_active && $urandom_range(0, 999) < hold_permille) begin
      hold_left = $urandom_range(1, 40);
      hold_rise_mode = mode;
    end
    issue_hold = (hold_left != 0);
    if (hold_left != 0) begin
      hold_left--;
      if (hold_left == 0 && hold_rise_mode > mode) begin
        mode = hold_rise_mode;
        rise_cycle = cycle_count;
        rise_mode = hold_rise_mode;
        rise_latency = -1;
        release_cycle = cycle_count + 1;
      end
    end

    // Return one due credit a cycle
    if (credit_due_q.size() != 0) begin
      credit_due_q.sort();
      if (credit_due_q[0] <= cycle_count) begin
        void'(credit_due_q.pop_front());
        credit_return = 1'b1;
      end
    end

    // Drain: discard stale tiles, retire or rewind the oldest
    if (flight_q.size() != 0 && flight_q[0].due <= cycle_count) begin
      bit stale;
      stale = (flight_q[0].layer == layer_count) && (flight_q[0].epoch != model_epoch);
      if (stale) begin
        void'(flight_q.pop_front());
        credit_due_q.push_back(cycle_count + longint'($urandom_range(credit_min, credit_max)));
      end else if (model_active && flight_q[0].layer == layer_count && rewind_budget > 0
                   && $urandom_range(
              0, 999
          ) < rewind_permille) begin
        rewind = 1'b1;
        drove_rewind = 1'b1;
        rewind_budget--;
      end else begin
        retire = 1'b1;
        drove_retire = 1'b1;
        if (model_active && flight_q.size() > 1 && flight_q[1].layer == layer_count
            && flight_q[1].epoch == model_epoch && rewind_budget > 0
            && $urandom_range(
                0, 99
            ) < retire_rewind_percent) begin
          rewind = 1'b1;
          drove_rewind = 1'b1;
          rewind_budget--;
        end
      end
    end
  endtask

  // Advance one clock
  task automatic cycle();
    bit was_taken;
    @(posedge clk);
    cycle_count++;
    was_taken = tile_valid && tile_ready && rst_n;
    if (paced && tile_ready && !tile_valid && rst_n && model_active && !model_issue_done
        && model_credit > 0 && tiles_taken > 0) begin
      feed_waits++;
    end
    if (rise_latency < 0 && tile_valid && tile.tag.mode == rise_mode && rst_n) begin
      rise_latency   = int'(cycle_count - rise_cycle);
      resume_latency = int'(cycle_count - release_cycle);
    end
    sample_edge();
    if (was_taken) next_feed = cycle_count + longint'(pace) - 1;
    if (was_taken) begin
      check(tile.tag.ctx == layer_ctx, "tile carries its layer's context");
      check(credit_take, "credit taken with the tile");
    end
    if (cycle_count > TOTAL_WATCHDOG) begin
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog: simulation ran past %0d cycles", TOTAL_WATCHDOG);
    end
    #1;
    drive_cycle();

    // Stand in for layer control: the credit pool and the epoch
    credit_ok = rst_n && (model_credit > 0);
    epoch = EPOCH_W'(model_epoch);
  endtask

  // Wait for the drain model to empty and the DUT to go idle
  task automatic wait_quiet();
    int guard;
    guard = 0;
    while (!(idle && flight_q.size() == 0)) begin
      cycle();
      guard++;
      if (guard > LAYER_WATCHDOG) begin
        check(1'b0, "sequencer did not go idle");
        return;
      end
    end
  endtask

  // Wait until every credit is back
  task automatic wait_credits();
    int guard;
    guard = 0;
    while (model_credit != HOLD_SLOTS) begin
      cycle();
      guard++;
      if (guard > LAYER_WATCHDOG) begin
        check(1'b0, "credits did not return");
        return;
      end
    end
  endtask

  // Pick stimulus knobs for one layer
  task automatic rand_knobs();
    paced = 1'b0;
    pace  = 32;
    case ($urandom_range(
        0, 3
    ))
      0: ready_percent = 100;
      1: ready_percent = 50;
      2: ready_percent = 10;
      default: ready_percent = $urandom_range(1, 100);
    endcase
    drain_min = $urandom_range(1, 40);
    drain_max = drain_min + $urandom_range(0, 200);
    credit_min = $urandom_range(0, 20);
    credit_max = credit_min +
        (($urandom_range(0, 3) == 0) ? $urandom_range(0, 600) : $urandom_range(0, 30));
    case ($urandom_range(
        0, 2
    ))
      0: rewind_permille = 0;
      1: rewind_permille = 20;
      default: rewind_permille = 150;
    endcase
    rewind_budget = $urandom_range(0, 6);
    retire_rewind_percent = $urandom_range(0, 1) * 30;
    hold_permille = ($urandom_range(0, 2) == 0) ? 10 : 0;
    hold_sequence = ($urandom_range(0, 1) == 0);
    case ($urandom_range(
        0, 3
    ))
      0: rise_permille = 2;
      1: rise_permille = 20;
      default: rise_permille = 0;
    endcase
  endtask

  // Describe a layer in one line
  function automatic string describe(input mode_e m);
    return $sformatf(
        "%s k%0dx%0d s%0d pad %0d/%0d/%0d/%0d out %0dx%0d cout %0d, %0d tiles",
        m.name(),
        cfg.kh,
        cfg.kw,
        cfg.stride2 ? 2 : 1,
        cfg.pad_top,
        cfg.pad_bottom,
        cfg.pad_left,
        cfg.pad_right,
        cfg.out_h,
        cfg.out_w,
        cfg.c_out,
        layer_tiles
    );
  endfunction

  // Run one layer, with an optional abort or reset after a given cycle count
  task automatic run_layer(input layer_cfg_t c, input mode_e m, input int abort_after,
                           input int reset_after);
    int guard;
    bit done;
    string notes;
    cfg = c;
    mode = m;
    pixel_total = int'(c.out_h) * int'(c.out_w);
    layer_tiles = count_tiles(m);
    most_tiles = count_tiles(MODE_TRIPLE);
    hits = new[pixel_total * int'(c.c_out)];
    foreach (hits[i]) hits[i] = 0;
    rise_latency = 0;
    layer_count++;
    layer_rewinds = 0;
    tiles_taken = 0;
    most_in_flight = 0;
    feed_waits = 0;
    next_feed = 0;
    // Start only with every unit downstream idle, as the command processor does, then model the refill
    while (flight_q.size() != 0 || credit_due_q.size() != 0 || credit_return) cycle();
    model_credit = HOLD_SLOTS;
    credit_ok = 1'b1;
    start_ctx = layer_count[0];
    start = 1'b1;
    cycle();
    start = 1'b0;
    guard = 0;
    done  = 1'b0;
    while (!done) begin
      if (guard == abort_after) begin
        abort = 1'b1;
        cycle();
        abort = 1'b0;
        check(!tile_valid && issue_done, "abort stops issue");
        done = 1'b1;
      end else if (guard == reset_after) begin
        rst_n = 1'b0;
        repeat ($urandom_range(1, 3)) cycle();
        rst_n = 1'b1;
        done  = 1'b1;
      end else begin
        cycle();
        if (!model_active) done = 1'b1;
      end
      guard++;
      if (guard > LAYER_WATCHDOG + most_tiles * 2000) begin
        check(1'b0, "layer watchdog");
        done = 1'b1;
      end
    end
    if (abort_after < 0 && reset_after < 0) begin
      int missing;
      int twice;
      missing = 0;
      twice   = 0;
      foreach (hits[i]) begin
        if (hits[i] == 0) missing++;
        if (hits[i] > 1) twice++;
      end
      check(place_done(place) && issue_done, "every tile of the layer issued");
      check(missing == 0 && twice == 0, $sformatf(
            "retired tiles cover every output once: %0d missing, %0d twice", missing, twice));
    end
    rise_at_take.delete();
    rise_to.delete();
    hold_left  = 0;
    issue_hold = 1'b0;
    if (mode < hold_rise_mode && model_active) mode = hold_rise_mode;
    notes = "";
    if (abort_after >= 0) notes = {notes, ", aborted"};
    if (reset_after >= 0) notes = {notes, ", reset"};
    if (paced) notes = {notes, $sformatf(", paced at %0d with %0d waits", pace, feed_waits)};
    if (eff_mode != m) notes = {notes, $sformatf(", rose to %s", eff_mode.name())};
    $display("layer %0d: %s, %0d rewinds%s, %0d checks passed, %0d failed", layer_count, describe(m
             ), layer_rewinds, notes, passed, failed);
  endtask

  // Target layer: 3x3, stride 1, 64 to 64 channels, 28x28 outputs
  function automatic layer_cfg_t target_cfg();
    layer_cfg_t c;
    c = '0;
    c.kh = 3'd3;
    c.kw = 3'd3;
    c.pad_top = 2'd1;
    c.pad_bottom = 2'd1;
    c.pad_left = 2'd1;
    c.pad_right = 2'd1;
    c.in_h = DIM_W'(28);
    c.in_w = DIM_W'(28);
    c.out_h = DIM_W'(28);
    c.out_w = DIM_W'(28);
    c.c_in = CH_W'(64);
    c.c_out = CH_W'(64);
    c.in_base = SPAD_BYTE_ADDR_W'('h1000);
    c.in_pitch = 16'd64;
    c.in_row_pitch = SPAD_BYTE_ADDR_W'(28 * 64);
    c.wgt_base = SPAD_BYTE_ADDR_W'('h40000);
    c.wgt_pitch = SPAD_BYTE_ADDR_W'(576);
    c.out_base = SPAD_BYTE_ADDR_W'('h80000);
    c.out_pitch = 16'd64;
    c.out_row_pitch = SPAD_BYTE_ADDR_W'(28 * 64);
    return c;
  endfunction

  // Run a layer with a feeder that takes one tile every pace cycles
  task automatic run_paced(input layer_cfg_t c, input mode_e m, input int feed_pace);
    wait_credits();
    paced = 1'b1;
    pace = feed_pace;
    drain_min = feed_pace + 10;
    drain_max = feed_pace + 30;
    credit_min = 2;
    credit_max = 8;
    rewind_permille = 0;
    rewind_budget = 0;
    retire_rewind_percent = 0;
    rise_permille = 0;
    hold_permille = 0;
    run_layer(c, m, -1, -1);
    check(feed_waits == 0, $sformatf(
          "feeder waited %0d cycles for the sequencer at a pace of %0d", feed_waits, feed_pace));
    paced = 1'b0;
    wait_quiet();
  endtask

  // Test sequence
  initial begin
    layer_cfg_t c;
    mode_e      m;
    passed = 0;
    failed = 0;
    cycle_count = 0;
    layer_count = 0;
    eff_mode = MODE_PERF;
    eff_mode_prev = MODE_PERF;
    place = '{default: 0};
    rise_permille = 0;
    rise_latency = 0;
    rise_cycle = 0;
    rise_mode = MODE_PERF;
    seen_split_rise = 0;
    seen_rise_in_split = 0;
    seen_split_rewind = 0;
    seen_rewind_pending = 0;
    last_take_mode = MODE_PERF;
    in_reset = 1'b0;
    rst_n = 1'b0;
    cfg = '0;
    cfg_hidden = 1'b0;
    start = 1'b0;
    start_ctx = 1'b0;
    layer_ctx = 1'b0;
    abort = 1'b0;
    restart = 1'b0;
    restart_ctx = 1'b0;
    may_issue = 1'b1;
    read_ok = 1'b1;
    credit_ok = 1'b0;
    epoch = '0;
    mode = MODE_PERF;
    tile_ready = 1'b0;
    retire = 1'b0;
    rewind = 1'b0;
    credit_return = 1'b0;
    drove_retire = 1'b0;
    drove_rewind = 1'b0;
    paced = 1'b0;
    issue_hold = 1'b0;
    hold_left = 0;
    hold_permille = 0;
    hold_sequence = 1'b0;
    hold_rise_mode = MODE_PERF;
    release_cycle = 0;
    resume_latency = 0;
    held_rewinds = 0;
    sequences = 0;
    repeat (3) cycle();
    rst_n = 1'b1;

    // Target layer at its own pace in every mode
    $display("target layer, feeder at K = 576");
    run_paced(target_cfg(), MODE_PERF, 576);
    run_paced(target_cfg(), MODE_DUAL, 576);
    run_paced(target_cfg(), MODE_TRIPLE, 576);

    // Shortest tiles, 32 feed cycles each
    $display("feeder at 32 cycles a tile");
    for (int k = 0; k < 3; k++) begin
      run_paced(target_cfg(), mode_e'(k), 32);
    end
    for (int i = 0; i < 12; i++) begin
      run_paced(rand_cfg(i % 4), mode_e'(i % 3), 32);
    end

    // Directed edges: single pixel, exact multiples, one channel
    $display("directed layers");
    rand_knobs();
    c = rand_cfg(3);
    c.out_h = DIM_W'(1);
    c.out_w = DIM_W'(1);
    c.c_out = CH_W'(1);
    run_layer(c, MODE_PERF, -1, -1);
    wait_quiet();
    c = rand_cfg(0);
    c.out_h = DIM_W'(8);
    c.out_w = DIM_W'(8);
    c.c_out = CH_W'(64);
    for (int k = 0; k < 3; k++) begin
      rand_knobs();
      run_layer(c, mode_e'(k), -1, -1);
      wait_quiet();
    end
    c.out_h = DIM_W'(11);
    c.out_w = DIM_W'(3);
    c.c_out = CH_W'(17);
    for (int k = 0; k < 3; k++) begin
      rand_knobs();
      run_layer(c, mode_e'(k), -1, -1);
      wait_quiet();
    end

    // Credits held downstream for a long time: exactly the pool is issued, then issue resumes
    rand_knobs();
    ready_percent = 100;
    rewind_permille = 0;
    rise_permille = 0;
    credit_min = 3000;
    credit_max = 3000;
    run_layer(target_cfg(), MODE_PERF, -1, -1);
    check(most_in_flight == HOLD_SLOTS, $sformatf(
          "%0d tiles in flight, expected the pool of %0d", most_in_flight, HOLD_SLOTS));
    wait_quiet();

    // Alert while tile 5 is fed: the rest is re-tiled from the issue cursor
    $display("mode rises in mid-layer");
    rise_at_take = '{6};
    rise_to = '{MODE_TRIPLE};
    run_paced(target_cfg(), MODE_PERF, 576);
    $display("first TRIPLE tile offered %0d cycles after the rise", rise_latency);
    check(rise_latency >= 0 && rise_latency <= N / 2 + 4, $sformatf(
          "first TRIPLE tile offered %0d cycles after the rise", rise_latency));

    // The same rise through the mode change sequence: held, raised in the last held cycle, then
    // released, with the first TRIPLE tile offered within the generation time of its rows
    hold_sequence = 1'b1;
    rise_at_take = '{6};
    rise_to = '{MODE_TRIPLE};
    run_paced(target_cfg(), MODE_PERF, 576);
    $display("first TRIPLE tile offered %0d cycles after the hold fell", resume_latency);
    check(rise_latency >= 0 && resume_latency <= N / 2 + 3, $sformatf(
          "first TRIPLE tile offered %0d cycles after the hold fell", resume_latency));
    hold_sequence = 1'b0;

    // Rewinds while held and rises in the last held cycle, as after an escalation
    for (int k = 0; k < 6; k++) begin
      rand_knobs();
      ready_percent = 100;
      drain_min = 40;
      drain_max = 120;
      hold_sequence = 1'b1;
      hold_permille = 20;
      rewind_permille = 300;
      rewind_budget = 8;
      rise_permille = 0;
      rise_at_take = '{$urandom_range(2, 8), $urandom_range(9, 16)};
      rise_to = '{MODE_DUAL, MODE_TRIPLE};
      run_layer(target_cfg(), MODE_PERF, -1, -1);
      wait_quiet();
    end
    $display("%0d mode change sequences, %0d rewinds while held", sequences, held_rewinds);
    check(held_rewinds > 0, "a rewind arrived while the issue hold was high");

    // Second rise inside a split band, with rewinds across both rises
    for (int k = 0; k < 8; k++) begin
      rand_knobs();
      c = target_cfg();
      c.c_out = CH_W'((k < 4) ? 64 : 8 * $urandom_range(1, 12));
      rise_permille = 0;
      rewind_permille = 150;
      rewind_budget = 8;
      retire_rewind_percent = 30;
      rise_at_take = '{$urandom_range(1, 10), $urandom_range(11, 20)};
      rise_to = '{MODE_DUAL, MODE_TRIPLE};
      run_layer(c, MODE_PERF, -1, -1);
      wait_quiet();
    end

    // Rewind to a full-width tile after the rise, which splits the band at that tile
    for (int k = 0; k < 2; k++) begin
      rand_knobs();
      ready_percent = 100;
      drain_min = 200;
      drain_max = 200;
      credit_min = 1;
      credit_max = 4;
      rise_permille = 0;
      rewind_permille = 500;
      rewind_budget = 2;
      retire_rewind_percent = 0;
      rise_at_take = '{3};
      rise_to = '{mode_e'(k + 1)};
      run_layer(target_cfg(), MODE_PERF, -1, -1);
      wait_quiet();
    end

    // Random layers with backpressure, credit delays, rewinds, rises, aborts and resets
    $display("random layers");
    for (int i = 0; i < RANDOM_LAYERS; i++) begin
      int abort_after;
      int reset_after;
      int fate;
      rand_knobs();
      c = rand_cfg($urandom_range(0, 3));
      m = mode_e'($urandom_range(0, 2));
      abort_after = -1;
      reset_after = -1;
      fate = $urandom_range(0, 9);
      if (fate == 0) abort_after = $urandom_range(0, 400);
      if (fate == 1) reset_after = $urandom_range(0, 400);
      run_layer(c, m, abort_after, reset_after);
      if (reset_after < 0) wait_quiet();
    end

    // Chains of layers, two in flight, with rewinds into the older layer and restarts
    $display("overlapped layers");
    ov_layers_done = 0;
    ov_rewinds_old = 0;
    ov_restarts = 0;
    ov_read_waits = 0;
    tight_spans = 0;
    padded_spans = 0;
    wrapped_spans = 0;
    for (int i = 0; i < 12; i++) begin
      rand_knobs();
      ready_percent = 70;
      drain_min = 20;
      drain_max = 300;
      credit_min = 1;
      credit_max = 60;
      rewind_permille = 40;
      rewind_budget = 6;
      run_overlap(6);
    end
    $display("overlap: %0d layers, %0d rewinds into the older layer, %0d restarts", ov_layers_done,
             ov_rewinds_old, ov_restarts);
    check(ov_layers_done == 72 && ov_rewinds_old > 0 && ov_restarts > 0,
          "every overlapped layer closed, with rewinds across the boundary and restarts");
    $display("read spans: %0d checked exactly, %0d of them with a row base below IN_BASE,",
             tight_spans, padded_spans);
    $display("  %0d with reads past the top of the address space", wrapped_spans);
    check(padded_spans > 0, "a padded tile's read span was checked against IN_BASE");

    $display(
        "scenarios: %0d splits on a rise, %0d rises inside a split band, %0d splits on a rewind,",
        seen_split_rise, seen_rise_in_split, seen_split_rewind);
    $display("  %0d rewinds to a tile with a pending upper half", seen_rewind_pending);
    check(
        seen_split_rise > 0 && seen_rise_in_split > 0 && seen_split_rewind > 0 && seen_rewind_pending > 0,
        "every re-tiling scenario was reached");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $error("tile sequencer test failed");
    end
    $finish;
  end

endmodule
