// Feeder unit testbench

module tb;
  import chw_pkg::*;

  parameter int N = ARRAY_DIM;
  parameter bit PERF_ONLY = 1'b0;

  localparam int SKEW = (N - 1) / 2;
  localparam int HIST = 64;
  localparam int WATCHDOG = 4_000_000;

  // One issued tile with its reference operand streams
  class tile_c;
    tile_cmd_t       cmd;
    row_base_t       rows         [N];
    int              k;
    int              rows_active;
    int              cols_active;
    logic      [7:0] act          []  [];
    logic      [7:0] wgt          []  [];
    bit              parity_error;
    bit              int4;
  endclass

  logic                                                       clk;
  logic                                                       rst_n;
  layer_cfg_t                                                 cfg;
  logic                                                       abort;
  logic                                                       start;
  logic                                                       start_ctx;
  logic                                                       release_feed;
  logic                                                       flush;
  logic                                                       idle;
  logic                                                       chain_empty;
  logic                                                       poison;
  logic [1:0]                                                 poison_ctx;
  logic                                                       tile_valid;
  tile_cmd_t                                                  tile;
  row_base_t       [               N-1:0]                     tile_rows;
  logic                                                       tile_ready;
  logic            [2*SPAD_ACT_LANES-1:0]                     req_valid;
  spad_req_t       [2*SPAD_ACT_LANES-1:0]                     req;
  logic            [2*SPAD_ACT_LANES-1:0]                     req_ready;
  logic            [2*SPAD_ACT_LANES-1:0]                     rsp_valid;
  spad_rsp_t       [2*SPAD_ACT_LANES-1:0]                     rsp;
  act_lane_t       [               N-1:0][CHAIN_PAR-1:0]      act_out;
  logic            [               N-1:0][CHAIN_PAR-1:0][7:0] wgt_out;
  logic                                                       tag_valid;
  tile_tag_t                                                  tag;

  int unsigned                                                passed = 0;
  int unsigned                                                failed = 0;
  longint unsigned                                            cycle = 0;

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $error("watchdog expired at cycle %0d", cycle);
      $finish;
    end
  end

  chw_feed #(
      .N(N)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_map_corrected(1'b0),
      .i_cfg          (cfg),
      .i_start        (start),
      .i_start_ctx    (start_ctx),
      .i_abort        (abort),
      .i_release      (release_feed),
      .i_flush        (flush),
      .o_idle         (idle),
      .o_chain_empty  (chain_empty),
      .o_poison       (poison),
      .o_poison_ctx   (poison_ctx),
      .i_tile_valid   (tile_valid),
      .i_tile         (tile),
      .i_tile_rows    (tile_rows),
      .o_tile_ready   (tile_ready),
      .o_act_req_valid(req_valid[SPAD_ACT_LANES-1:0]),
      .o_act_req      (req[SPAD_ACT_LANES-1:0]),
      .i_act_req_ready(req_ready[SPAD_ACT_LANES-1:0]),
      .i_act_rsp_valid(rsp_valid[SPAD_ACT_LANES-1:0]),
      .i_act_rsp      (rsp[SPAD_ACT_LANES-1:0]),
      .o_wgt_req_valid(req_valid[2*SPAD_ACT_LANES-1:SPAD_ACT_LANES]),
      .o_wgt_req      (req[2*SPAD_ACT_LANES-1:SPAD_ACT_LANES]),
      .i_wgt_req_ready(req_ready[2*SPAD_ACT_LANES-1:SPAD_ACT_LANES]),
      .i_wgt_rsp_valid(rsp_valid[2*SPAD_ACT_LANES-1:SPAD_ACT_LANES]),
      .i_wgt_rsp      (rsp[2*SPAD_ACT_LANES-1:SPAD_ACT_LANES]),
      .o_act          (act_out),
      .o_wgt          (wgt_out),
      .o_tag_valid    (tag_valid),
      .o_tag          (tag)
  );

  tb_feed_spad #(
      .LANES(SPAD_ACT_LANES)
  ) u_spad (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_req_valid(req_valid),
      .i_req      (req),
      .o_req_ready(req_ready),
      .o_rsp_valid(rsp_valid),
      .o_rsp      (rsp)
  );

  // Count one check
  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $error("cycle %0d: %s", cycle, what);
      end
    end
  endfunction

  // Geometry of a mode
  function automatic int rows_of(input mode_e mode);
    return (mode == MODE_TRIPLE) ? N / 2 : N;
  endfunction

  function automatic int cols_of(input mode_e mode);
    return (mode == MODE_PERF) ? N : N / 2;
  endfunction

  function automatic int cbytes();
    return cfg.int4 ? (int'(cfg.c_in) + 1) / 2 : int'(cfg.c_in);
  endfunction

  function automatic int stride();
    return cfg.stride2 ? 2 : 1;
  endfunction

  // Reference operand of tile row r, operand n, from the im2col formula
  function automatic logic [7:0] act_reference(input int p, input int n);
    int         cb;
    int         kpos;
    int         b;
    int         y;
    int         x;
    int         oy;
    int         ox;
    bit         odd_last;
    logic [7:0] value;
    cb       = cbytes();
    kpos     = n / cb;
    b        = n % cb;
    oy       = p / int'(cfg.out_w);
    ox       = p % int'(cfg.out_w);
    y        = oy * stride() - int'(cfg.pad_top) + kpos / int'(cfg.kw);
    x        = ox * stride() - int'(cfg.pad_left) + kpos % int'(cfg.kw);
    odd_last = cfg.int4 && cfg.c_in[0] && (b == cb - 1);
    if (y < 0 || y >= int'(cfg.in_h) || x < 0 || x >= int'(cfg.in_w)) begin
      value = cfg.int4 ? {cfg.pad_value[3:0], cfg.pad_value[3:0]} : cfg.pad_value;
    end else begin
      value = u_spad.read_byte(SPAD_BYTE_ADDR_W'(int'(cfg.in_base) + y * int'(cfg.in_row_pitch)
                                                 + x * int'(cfg.in_pitch) + b));
    end
    if (odd_last) begin
      value[7:4] = 4'b0;
    end
    return value;
  endfunction

  function automatic logic [7:0] wgt_reference(input int channel, input int n);
    logic [7:0] value;
    value =
        u_spad.read_byte(SPAD_BYTE_ADDR_W'(int'(cfg.wgt_base) + channel * int'(cfg.wgt_pitch) + n));
    if (cfg.int4 && cfg.c_in[0] && (n % cbytes() == cbytes() - 1)) begin
      value[7:4] = 4'b0;
    end
    return value;
  endfunction

  // Build a tile command as the sequencer would
  function automatic tile_c make_tile(input mode_e mode, input int pixel_base, input int band_base,
                                      input int seq);
    tile_c t;
    int    pixels_total;
    t = new();
    pixels_total = int'(cfg.out_h) * int'(cfg.out_w);
    t.cmd = '0;
    t.cmd.tag.mode = mode;
    t.cmd.tag.seq = SEQ_W'(seq);
    t.cmd.tag.epoch = EPOCH_W'($urandom());
    t.cmd.tag.band_base = CH_W'(band_base);
    t.cmd.tag.band_width = 6'(cols_of(mode));
    t.cmd.tag.pixel_base = PIX_W'(pixel_base);
    t.rows_active = (pixels_total - pixel_base < rows_of(mode)) ? pixels_total - pixel_base :
        rows_of(mode);
    t.cols_active = (int'(cfg.c_out) - band_base < cols_of(mode)) ? int'(cfg.c_out) - band_base :
        cols_of(mode);
    t.cmd.tag.pixels = 6'(t.rows_active);
    t.cmd.tag.channels = 6'(t.cols_active);
    t.cmd.tag.pos.oy = DIM_W'(pixel_base / int'(cfg.out_w));
    t.cmd.tag.pos.ox = DIM_W'(pixel_base % int'(cfg.out_w));
    t.cmd.tag.pos.out_addr = SPAD_BYTE_ADDR_W'($urandom());
    t.cmd.tag.layer_last = 1'b0;
    t.cmd.tag.ctx = start_ctx;
    t.cmd.tag.parity_error = 1'b0;
    t.cmd.wgt_addr = SPAD_BYTE_ADDR_W'(int'(cfg.wgt_base) + band_base * int'(cfg.wgt_pitch));
    t.k = int'(cfg.kh) * int'(cfg.kw) * cbytes();
    t.int4 = cfg.int4;
    t.parity_error = 1'b0;
    for (int r = 0; r < N; r++) begin
      int p;
      int oy;
      int ox;
      p = pixel_base + r;
      if (r < t.rows_active) begin
        oy = p / int'(cfg.out_w);
        ox = p % int'(cfg.out_w);
        t.rows[r].y = (DIM_W + 2)'(oy * stride() - int'(cfg.pad_top));
        t.rows[r].x = (DIM_W + 2)'(ox * stride() - int'(cfg.pad_left));
        t.rows[r].addr = SPAD_BYTE_ADDR_W
            '(int'(cfg.in_base) + int'($signed(t.rows[r].y)) * int'(cfg.in_row_pitch) +
              int'($signed(t.rows[r].x)) * int'(cfg.in_pitch));
      end else begin
        t.rows[r] = {$urandom(), $urandom()};
      end
    end
    t.act = new[t.rows_active];
    for (int r = 0; r < t.rows_active; r++) begin
      t.act[r] = new[t.k];
      for (int n = 0; n < t.k; n++) begin
        t.act[r][n] = act_reference(pixel_base + r, n);
      end
    end
    t.wgt = new[t.cols_active];
    for (int c = 0; c < t.cols_active; c++) begin
      t.wgt[c] = new[t.k];
      for (int n = 0; n < t.k; n++) begin
        t.wgt[c][n] = wgt_reference(band_base + c, n);
      end
    end
    return t;
  endfunction

  // Sequencer model state
  tile_c       issued            [$];
  tile_c       streaming         [$];
  tile_c       awaiting_tag      [$];
  int unsigned gap_max = 0;
  bit          expect_cut = 1'b0;

  // Offer one tile in mid-cycle and wait for its handshake
  task automatic issue_tile(input tile_c t);
    repeat ($urandom_range(gap_max)) @(posedge clk);
    @(negedge clk);
    tile_valid = 1'b1;
    tile       = t.cmd;
    for (int r = 0; r < N; r++) begin
      tile_rows[r] = t.rows[r];
    end
    while (!tile_ready) begin
      @(negedge clk);
    end
    check_intake();
    streaming.push_back(t);
    @(posedge clk);
    tile_valid <= 1'b0;
    tile       <= tile_cmd_t'({$urandom(), $urandom(), $urandom(), $urandom()});
  endtask

  // A tile is taken only near the end of the tile ahead of it. Its remaining operands are counted
  // at the deskewed output, which trails the feed by the operand register and the skew lines.
  localparam int FEED_LEAD = 32;
  int intake_checks = 0;
  bit intake_on = 1'b1;

  function automatic void check_intake();
    int ahead;
    if (!intake_on) return;
    ahead = 0;
    foreach (streaming[i]) begin
      ahead += streaming[i].k - ((i == 0) ? operand : 0);
    end
    intake_checks++;
    check(ahead <= FEED_LEAD + SKEW + 3, $sformatf(
          "tile taken with %0d operands still ahead of it", ahead));
  endfunction

  // Chain lane history and the deskewed stream
  act_lane_t [N-1:0][CHAIN_PAR-1:0]      hist_act           [HIST];
  logic      [N-1:0][CHAIN_PAR-1:0][7:0] hist_wgt           [HIST];
  int                                    operand = 0;
  bit                                    checking = 1'b0;
  longint                                last_end = -1000;
  longint                                last_start = -1000;
  longint                                valid_cycles = 0;
  longint                                first_valid = -1;
  longint                                last_valid = -1;
  longint                                tile_lasts = 0;

  always @(posedge clk) begin
    int slot;
    hist_act[cycle%HIST] = act_out;
    hist_wgt[cycle%HIST] = wgt_out;
    if (checking && cycle > SKEW) begin
      act_lane_t [N-1:0][CHAIN_PAR-1:0]      aligned_act;
      logic      [N-1:0][CHAIN_PAR-1:0][7:0] aligned_wgt;
      for (int i = 0; i < N; i++) begin
        slot = int'((cycle - longint'(SKEW - i / 2)) % HIST);
        aligned_act[i] = hist_act[slot][i];
        aligned_wgt[i] = hist_wgt[slot][i];
      end
      check_operand(aligned_act, aligned_wgt);
    end
    if (checking && tag_valid) begin
      check_tag();
    end
  end

  // Compare one deskewed operand index with the reference
  function automatic void check_operand(input act_lane_t [N-1:0][CHAIN_PAR-1:0] a,
                                        input logic [N-1:0][CHAIN_PAR-1:0][7:0] w);
    tile_c t;
    bit    ok;
    bit    valid;
    valid = a[0][0].ctrl.valid;
    if (!valid) begin
      ok = (a == '0) && (w == '0);
      if (!ok || failed < 20) begin
        check(ok, "bubble must be zero on every lane");
      end
      return;
    end
    if (streaming.size() == 0) begin
      check(1'b0, "operand with no tile issued");
      return;
    end
    t = streaming[0];
    valid_cycles++;
    if (first_valid < 0) begin
      first_valid = longint'(cycle);
    end
    last_valid = longint'(cycle);
    if (operand == 0) begin
      check(longint'(cycle) - last_start >= 32,
            "tile started within 32 cycles of the previous one");
      last_start = longint'(cycle);
    end
    for (int i = 0; i < N; i++) begin
      for (int p = 0; p < CHAIN_PAR; p++) begin
        act_lane_t       expect_act;
        logic      [7:0] expect_wgt;
        int              source;
        bit              lane_idle;
        lane_idle  = (t.cmd.tag.mode == MODE_TRIPLE) && (i % 2 == 1) && (p == 1);
        expect_act = '0;
        if (!lane_idle) begin
          source                = (t.cmd.tag.mode == MODE_TRIPLE) ? i / 2 : i;
          expect_act.ctrl.valid = 1'b1;
          expect_act.ctrl.first = (operand == 0);
          expect_act.ctrl.last  = (operand == t.k - 1);
          expect_act.ctrl.int4  = t.int4;
          expect_act.data       = (source < t.rows_active) ? t.act[source][operand] : 8'h00;
        end
        check(a[i][p] == expect_act, $sformatf(
              "tile %0d operand %0d act lane (%0d,%0d): got %h want %h",
              t.cmd.tag.seq,
              operand,
              i,
              p,
              a[i][p],
              expect_act
              ));
        expect_wgt = '0;
        if (!lane_idle) begin
          source     = (t.cmd.tag.mode == MODE_PERF) ? i : i / 2;
          expect_wgt = (source < t.cols_active) ? t.wgt[source][operand] : 8'h00;
        end
        check(w[i][p] == expect_wgt, $sformatf(
              "tile %0d operand %0d wgt lane (%0d,%0d): got %h want %h",
              t.cmd.tag.seq,
              operand,
              i,
              p,
              w[i][p],
              expect_wgt
              ));
      end
    end
    operand++;
    if (operand == t.k) begin
      check(longint'(cycle) - last_end >= 32, "last operands closer than 32 cycles");
      last_end = longint'(cycle);
      operand  = 0;
      tile_lasts++;
      void'(streaming.pop_front());
      awaiting_tag.push_back(t);
    end
  endfunction

  // Tags come out in tile order after the last operand has left the skew lines
  function automatic void check_tag();
    tile_c     t;
    tile_tag_t want;
    if (awaiting_tag.size() == 0) begin
      check(1'b0, $sformatf("tag %0d before its last operand left the skew lines", tag.seq));
      return;
    end
    t                 = awaiting_tag.pop_front();
    want              = t.cmd.tag;
    want.parity_error = t.parity_error;
    check(tag == want, $sformatf(
          "tag: got seq %0d perr %0b, want seq %0d perr %0b",
          tag.seq,
          tag.parity_error,
          want.seq,
          want.parity_error
          ));
  endfunction

  // Layer descriptor for a test case
  task automatic set_layer(input int k, input int c_in, input bit int4, input bit stride2,
                           input int in_h, input int in_w, input int c_out);
    int cb;
    int pitch_words;
    @(negedge clk);
    cfg              = '0;
    cfg.int4         = int4;
    cfg.c_in         = CH_W'(c_in);
    cfg.kh           = 3'(k);
    cfg.kw           = 3'(k);
    cfg.stride2      = stride2;
    cfg.pad_top      = 2'($urandom_range((k - 1 < 3) ? k - 1 : 3));
    cfg.pad_bottom   = 2'($urandom_range((k - 1 < 3) ? k - 1 : 3));
    cfg.pad_left     = 2'($urandom_range((k - 1 < 3) ? k - 1 : 3));
    cfg.pad_right    = 2'($urandom_range((k - 1 < 3) ? k - 1 : 3));
    cfg.pad_value    = 8'($urandom());
    cfg.in_h         = DIM_W'(in_h);
    cfg.in_w         = DIM_W'(in_w);
    cb               = int4 ? (c_in + 1) / 2 : c_in;
    pitch_words      = (cb + 7) / 8 + $urandom_range(2);
    cfg.in_pitch     = 16'(8 * pitch_words);
    cfg.in_row_pitch = SPAD_BYTE_ADDR_W'(in_w * 8 * pitch_words + 8 * $urandom_range(3));
    cfg.in_base      = SPAD_BYTE_ADDR_W'(8 * $urandom_range(20000));
    cfg.out_h        = DIM_W'((in_h + cfg.pad_top + cfg.pad_bottom - k) / (stride2 ? 2 : 1) + 1);
    cfg.out_w        = DIM_W'((in_w + cfg.pad_left + cfg.pad_right - k) / (stride2 ? 2 : 1) + 1);
    cfg.c_out        = CH_W'(c_out);
    cfg.wgt_base     = SPAD_BYTE_ADDR_W'(8 * $urandom_range(20000, 100000));
    cfg.wgt_pitch    = SPAD_BYTE_ADDR_W'(8 * (((k * k * cb) + 7) / 8 + $urandom_range(3)));

    // Start the layer in the other context, as the command processor does in turn
    start_ctx        = !start_ctx;
    start            = 1'b1;
    @(negedge clk);
    start = 1'b0;
  endtask

  // Wait until the feeder is idle and every tile has come back
  task automatic wait_drained(input int limit);
    int count;
    count = 0;
    while (!(idle && streaming.size() == 0 && awaiting_tag.size() == 0) && count < limit) begin
      @(posedge clk);
      count++;
    end
    check(idle && streaming.size() == 0 && awaiting_tag.size() == 0, $sformatf(
          "drain: idle %0b, %0d tiles streaming, %0d awaiting tags",
          idle,
          streaming.size(),
          awaiting_tag.size()
          ));
  endtask

  // Run one layer with the tiles the sequencer would issue, at most max_tiles of them
  task automatic run_layer(input int mode_sel, input int max_tiles);
    tile_c tiles[$];
    int    pixels_total;
    int    seq;
    mode_e mode;
    pixels_total = int'(cfg.out_h) * int'(cfg.out_w);
    seq          = 0;
    repeat (20) @(posedge clk);
    if (mode_sel < 3) begin
      mode = mode_e'(mode_sel);
      for (int band = 0; band < int'(cfg.c_out); band += cols_of(mode)) begin
        for (int pix = 0; pix < pixels_total; pix += rows_of(mode)) begin
          tiles.push_back(make_tile(mode, pix, band, seq));
          seq++;
        end
      end
    end else begin
      for (int s = 0; s < max_tiles; s++) begin
        mode = mode_e'($urandom_range(2));
        tiles.push_back(
            make_tile(
            mode, $urandom_range(pixels_total - 1), $urandom_range(int'(cfg.c_out) - 1), seq));
        seq++;
      end
    end
    while (tiles.size() > max_tiles) begin
      tiles.delete($urandom_range(tiles.size() - 2));
    end
    foreach (tiles[t]) begin
      issue_tile(tiles[t]);
    end
  endtask

  // Sweep kernel, channels, format, stride, padding and mode
  task automatic functional_sweep();
    int cases;
    int c_in_set[4] = '{1, 3, 12, 64};
    cases = 0;
    for (int k = 1; k <= 7; k++) begin
      foreach (c_in_set[ci]) begin
        for (int fmt = 0; fmt < 2; fmt++) begin
          int in_h;
          int in_w;
          bit stride2;
          int mode_sel;
          int c_out;
          stride2  = ((k + ci + fmt) % 2 == 1);
          in_h     = k + $urandom_range(4);
          in_w     = k + $urandom_range(5);
          c_out    = 1 + $urandom_range(N + N / 2);
          mode_sel = (cases % 4);
          set_layer(k, c_in_set[ci], fmt[0], stride2, in_h, in_w, c_out);
          u_spad.ready_mode    = cases % 3;
          u_spad.ready_percent = 30 + $urandom_range(60);
          u_spad.busy_percent  = $urandom_range(40);
          u_spad.extra_max     = (cases % 4 == 1) ? $urandom_range(1, 6) : 0;
          gap_max              = (cases % 5 == 0) ? 40 : 3;
          $display(
              "case %0d: %0dx%0d c_in %0d %s stride %0d pad %0d/%0d/%0d/%0d out %0dx%0d c_out %0d mode %0d ready %0d",
              cases, k, k, c_in_set[ci], fmt ? "INT4" : "INT8", stride2 ? 2 : 1, cfg.pad_top,
              cfg.pad_bottom, cfg.pad_left, cfg.pad_right, cfg.out_h, cfg.out_w, c_out, mode_sel,
              u_spad.ready_mode);
          run_layer(mode_sel, (k * k * c_in_set[ci] > 1000) ? 3 : 6);
          wait_drained(200000);
          cases++;
        end
      end
    end
    u_spad.extra_max = 0;
  endtask

  // Flip one parity bit in a response during one of several tiles
  task automatic parity_test();
    tile_c t;
    $display("parity: injecting one parity flip per tile in turn");
    set_layer(3, 16, 1'b0, 1'b0, 6, 6, N);
    u_spad.ready_mode = 1;
    u_spad.ready_percent = 70;
    for (int s = 0; s < 3; s++) begin
      repeat (20) @(posedge clk);
      t = make_tile(mode_e'(s), 0, 0, 100 + s);
      t.parity_error = 1'b1;
      u_spad.flip_mask = 8'h01 << $urandom_range(1);
      u_spad.flip_at = int'(u_spad.handshakes) + 5 + $urandom_range(20);
      issue_tile(t);
      wait_drained(20000);
      t = make_tile(mode_e'(s), 0, 0, 200 + s);
      issue_tile(t);
      wait_drained(20000);
    end
    u_spad.flip_at = -1;
    // A tag that arrives with parity_error set keeps it
    t = make_tile(MODE_PERF, 0, 0, 300);
    t.cmd.tag.parity_error = 1'b1;
    t.parity_error = 1'b1;
    issue_tile(t);
    wait_drained(20000);
  endtask

  // Poison raises o_poison, abort drops the rest and the feeder recovers
  task automatic poison_abort_test();
    int wait_cycles;
    $display("poison: poisoned response, abort in mid-layer, recovery");
    set_layer(3, 64, 1'b0, 1'b0, 8, 8, 2 * N);
    u_spad.ready_mode = 2;
    u_spad.busy_percent = 20;
    u_spad.poison_at = int'(u_spad.handshakes) + 300;
    gap_max = 2;
    fork
      run_layer(0, 4);
    join_none
    wait_cycles = 0;
    while (!poison && wait_cycles < 20000) begin
      @(posedge clk);
      wait_cycles++;
    end
    check(poison, "o_poison after a poisoned response");
    check(poison_ctx == (2'b01 << start_ctx), $sformatf(
          "o_poison_ctx %b names the layer's context %0d", poison_ctx, start_ctx));
    repeat ($urandom_range(30)) @(posedge clk);
    check(poison, "o_poison holds until abort");
    disable fork;
    abort      <= 1'b1;
    tile_valid <= 1'b0;
    @(posedge clk);
    abort <= 1'b0;
    expect_cut = 1'b1;
    @(posedge clk);
    check(!poison && poison_ctx == '0, "o_poison and o_poison_ctx clear on abort");
    wait_cycles = 0;
    while (!idle && wait_cycles < 200) begin
      @(posedge clk);
      wait_cycles++;
    end
    check(idle, "idle after abort");
    repeat (SKEW + 8) @(posedge clk);
    resync();
    u_spad.poison_at = -1;
    $display("poison: recovery layer");
    set_layer(2, 12, 1'b1, 1'b1, 7, 7, N);
    run_layer(1, 4);
    wait_drained(50000);
  endtask

  // Abort in the cycle of a poisoned response, with every read poisoned, and expect no poison
  // after the abort cycle and no idle while reads are outstanding
  task automatic poison_flood_test();
    int met_count;
    met_count = 0;
    $display("poison flood: abort in the cycle of a poisoned response");
    for (int round = 0; round < 8; round++) begin
      int  skip;
      int  seen;
      int  late;
      int  n;
      bit  met;
      set_layer(1 + 2 * (round % 3), 16 + 8 * round, round[0], round[1], 7, 7, N);
      u_spad.ready_mode    = round % 3;
      u_spad.ready_percent = 40 + $urandom_range(60);
      u_spad.busy_percent  = $urandom_range(30);
      u_spad.extra_max     = round[2] ? 3 : 0;
      u_spad.poison_all    = 1'b1;
      gap_max              = 0;
      fork
        run_layer(0, 4);
      join_none

      // Wait for a random one of the first poisoned responses
      skip = $urandom_range(6);
      seen = 0;
      met  = 1'b0;
      @(negedge clk);
      for (int t = 0; t < 20000; t++) begin
        met = 1'b0;
        for (int l = 0; l < 2 * SPAD_ACT_LANES; l++) begin
          met |= rsp_valid[l] && rsp[l].poison;
        end
        if (met && seen == skip) break;
        seen += int'(met);
        @(negedge clk);
      end
      disable fork;
      met_count += int'(met);
      abort      = 1'b1;
      tile_valid = 1'b0;
      @(negedge clk);
      abort = 1'b0;

      // Poison stays low from the cycle after the abort until well after idle
      late = 0;
      n    = 0;
      for (int t = 0; t < 3000 && (!idle || n < 30); t++) begin
        late += int'(poison);
        n = idle ? n + 1 : 0;
        @(negedge clk);
      end
      check(idle, "idle after a poisoned abort");
      check(late == 0, $sformatf("poison seen in %0d cycles after the abort", late));
      repeat (SKEW + 8) @(posedge clk);
      resync();
      u_spad.poison_all = 1'b0;
      u_spad.extra_max  = 0;
      set_layer(3, 12, 1'b0, 1'b0, 6, 6, N);
      run_layer(round % 3, 2);
      wait_drained(50000);
      check(!poison, "no poison after a clean layer");
    end
    $display("poison flood: %0d of 8 aborts met a poisoned response", met_count);
    check(met_count == 8, "every abort met a poisoned response");
  endtask

  // Check that idle is never reported with a read outstanding
  always @(negedge clk) begin
    if (rst_n && idle && u_spad.outstanding() != 0) begin
      check(1'b0, $sformatf("idle with %0d reads outstanding", u_spad.outstanding()));
    end
  end

  // Abort in mid-tile and offer the next tile at once, while dropped reads are still returning
  task automatic abort_restart_test();
    tile_c t;
    $display("abort: restart without waiting for idle");
    intake_on = 1'b0;
    set_layer(3, 24, 1'b0, 1'b0, 7, 7, N);
    u_spad.ready_mode    = 1;
    u_spad.ready_percent = 25;
    gap_max              = 0;
    for (int round = 0; round < 6; round++) begin
      fork
        run_layer(0, 3);
      join_none
      repeat (40 + $urandom_range(400)) @(posedge clk);
      disable fork;
      abort      <= 1'b1;
      tile_valid <= 1'b0;
      @(posedge clk);
      abort <= 1'b0;
      t = make_tile(MODE_PERF, 0, 0, 500 + round);
      fork
        issue_tile(t);
      join_none
      // Operands fed before the abort leave the skew lines before the new tile can arrive
      repeat (SKEW + 4) @(posedge clk);
      check(awaiting_tag.size() == 0, "every tile whose last operand was fed got its tag");
      while (streaming.size() != 0 && streaming[0] != t) begin
        void'(streaming.pop_front());
      end
      operand    = 0;
      last_start = -1000;
      wait fork;
      wait_drained(50000);
    end
    intake_on = 1'b1;
  endtask

  // Drop the partly streamed tile after an abort, flush or reset
  function automatic void resync();
    check(awaiting_tag.size() == 0, "every tile whose last operand was fed got its tag");
    streaming.delete();
    awaiting_tag.delete();
    operand    = 0;
    expect_cut = 1'b0;
  endfunction

  // Two layers back to back: the newer layer's tiles are fetched while the older layer's last tile
  // is fed, each with its own context's constants
  task automatic overlap_test();
    tile_c older[$];
    tile_c newer[$];
    $display("overlap: two layer contexts back to back");
    for (int round = 0; round < 6; round++) begin
      older.delete();
      newer.delete();
      set_layer(1 + 2 * (round % 4), 8 + 8 * round, round[0], round[1], 7, 8, N);
      older.push_back(make_tile(MODE_PERF, 0, 0, 0));
      older.push_back(make_tile(mode_e'(round % 3), 1, 0, 1));
      set_layer(7 - 2 * (round % 4), 3 + 16 * round, !round[0], !round[1], 8, 7, N);
      newer.push_back(make_tile(mode_e'(round % 3), 0, 0, 0));
      newer.push_back(make_tile(MODE_PERF, 2, 0, 1));
      u_spad.ready_mode    = round % 3;
      u_spad.ready_percent = 50 + $urandom_range(40);
      gap_max              = 0;
      foreach (older[i]) issue_tile(older[i]);
      foreach (newer[i]) issue_tile(newer[i]);
      wait_drained(50000);
    end
  endtask

  // Hold the first operand until released, as for a layer behind a depthwise layer
  task automatic release_test();
    int fed;
    $display("release: no operand enters the chain lanes before the release");
    set_layer(3, 16, 1'b0, 1'b0, 6, 6, N);
    release_feed = 1'b0;
    fork
      run_layer(0, 2);
    join_none
    fed = 0;
    repeat (300) begin
      @(posedge clk);
      if (act_out[0][0].ctrl.valid) fed++;
    end
    check(fed == 0 && !chain_empty, "tile held at its first operand while not released");
    release_feed = 1'b1;
    wait fork;
    wait_drained(50000);
  endtask

  // Flush clears the skew lines in one cycle
  task automatic flush_test();
    $display("flush: clear skew lines in mid-tile");
    set_layer(3, 64, 1'b0, 1'b0, 6, 6, N);
    u_spad.ready_mode = 0;
    fork
      run_layer(0, 2);
    join_none
    while (!act_out[N-1][0].ctrl.valid) begin
      @(posedge clk);
    end
    repeat (10) @(posedge clk);
    disable fork;
    checking   <= 1'b0;
    flush      <= 1'b1;
    abort      <= 1'b1;
    tile_valid <= 1'b0;
    @(posedge clk);
    flush <= 1'b0;
    abort <= 1'b0;
    @(posedge clk);
    check(act_out == '0 && wgt_out == '0, "chain lanes zero after flush");
    repeat (SKEW + 8) @(posedge clk);
    check(idle, "idle after flush and abort");
    awaiting_tag.delete();
    resync();
    checking <= 1'b1;
    set_layer(1, 3, 1'b0, 1'b0, 5, 5, N);
    run_layer(2, 3);
    wait_drained(20000);
  endtask

  // Chain empty tracks the operands of taken tiles, and nothing valid leaves the chain lanes while
  // it is high
  bit     chain_quiet = 1'b0;
  longint empty_rise = -1;

  always @(posedge clk) begin
    if (!rst_n || (tile_valid && tile_ready)) begin
      chain_quiet <= 1'b0;
    end else if (chain_empty && checking) begin
      if (!chain_quiet) empty_rise = longint'(cycle);
      chain_quiet <= 1'b1;
      for (int i = 0; i < N; i++) begin
        for (int p = 0; p < CHAIN_PAR; p++) begin
          if (act_out[i][p].ctrl.valid) begin
            check(1'b0, $sformatf("valid operand on lane (%0d,%0d) while the chain is empty", i, p
                  ));
          end
        end
      end
    end
  end

  // Plant a flip in a skew register that is not the last of its line, so that it could reach the
  // array only through later cycles
  task automatic plant_flips(input int which);
    case (which % 3)
      0: begin
        force dut.g_chain_row[4].g_chain_par[0].u_act_chain.u_byte.q_r =
            dut.g_chain_row[4].g_chain_par[0].u_act_chain.u_byte.q_r ^ 13'h1001;
        release dut.g_chain_row[4].g_chain_par[0].u_act_chain.u_byte.q_r;
      end
      1: begin
        force dut.g_chain_row[7].g_chain_par[1].u_act_chain.g_skew[2].u_skew.q_r =
            dut.g_chain_row[7].g_chain_par[1].u_act_chain.g_skew[2].u_skew.q_r ^ 13'h1010;
        release dut.g_chain_row[7].g_chain_par[1].u_act_chain.g_skew[2].u_skew.q_r;
      end
      default: begin
        force dut.g_chain_row[6].g_chain_par[1].u_wgt_chain.g_skew[1].u_skew.q_r =
            dut.g_chain_row[6].g_chain_par[1].u_wgt_chain.g_skew[1].u_skew.q_r ^ 9'h042;
        release dut.g_chain_row[6].g_chain_par[1].u_wgt_chain.g_skew[1].u_skew.q_r;
      end
    endcase
  endtask

  // Mode change as the command processor makes it: stop issue, wait for chain empty, flush in the
  // regroup cycle with flips planted just before it, and go on in the new mode
  task automatic regroup_test();
    mode_e from_mode[3] = '{MODE_PERF, MODE_DUAL, MODE_PERF};
    mode_e to_mode[3] = '{MODE_DUAL, MODE_TRIPLE, MODE_TRIPLE};
    int    seen;
    $display("regroup: drain to chain empty, flush with planted flips, continue in the new mode");
    for (int c = 0; c < 3; c++) begin
      set_layer(3, 16 + 8 * c, 1'b0, 1'b0, 7, 7, N);
      u_spad.ready_mode    = 1;
      u_spad.ready_percent = 60;
      gap_max              = 0;
      issue_tile(make_tile(from_mode[c], 0, 0, 10 * c));
      issue_tile(make_tile(from_mode[c], 0, N / 2, 10 * c + 1));
      @(posedge clk);
      check(!chain_empty, "chain busy while tiles are fed");
      while (!chain_empty) @(posedge clk);
      check(longint'(cycle) - last_valid <= 4, $sformatf(
            "chain empty %0d cycles after the last operand left the skew lines",
            longint'(cycle) - last_valid
            ));
      check(streaming.size() == 0, "every operand left before chain empty");
      repeat ($urandom_range(0, 3)) @(posedge clk);
      @(negedge clk);
      plant_flips(c);
      flush = 1'b1;
      @(negedge clk);
      flush = 1'b0;
      repeat (SKEW + 4) @(posedge clk);
      check(act_out == '0 && wgt_out == '0, "no planted flip left after the flush");
      issue_tile(make_tile(to_mode[c], 0, 0, 10 * c + 2));
      issue_tile(make_tile(to_mode[c], 0, N / 2, 10 * c + 3));
      wait_drained(20000);
    end

    // Without the flush a planted flip reaches the array, so the check above can fail
    set_layer(3, 16, 1'b0, 1'b0, 7, 7, N);
    issue_tile(make_tile(MODE_PERF, 0, 0, 90));
    wait_drained(20000);
    checking <= 1'b0;
    @(negedge clk);
    plant_flips(0);
    seen = 0;
    repeat (SKEW + 4) begin
      @(posedge clk);
      if (act_out != '0 || wgt_out != '0) seen++;
    end
    check(seen > 0, "a planted flip reaches the chain outputs when nothing flushes it");
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    @(posedge clk);
    checking <= 1'b1;
    $display("regroup: %0d intake checks", intake_checks);
  endtask

  // Reset in mid-traffic, then a tile at the first opportunity
  task automatic reset_test();
    $display("reset: reset in mid-layer");
    set_layer(5, 12, 1'b0, 1'b1, 9, 9, N);
    u_spad.ready_mode = 1;
    u_spad.ready_percent = 50;
    gap_max = 0;
    fork
      run_layer(0, 4);
    join_none
    repeat (300 + $urandom_range(300)) @(posedge clk);
    disable fork;
    checking   <= 1'b0;
    rst_n      <= 1'b0;
    tile_valid <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    check(act_out == '0 && wgt_out == '0 && !tag_valid, "outputs quiet after reset");
    check(idle, "idle after reset");
    streaming.delete();
    awaiting_tag.delete();
    for (int h = 0; h < HIST; h++) begin
      hist_act[h] = '0;
      hist_wgt[h] = '0;
    end
    operand    = 0;
    last_end   = -1000;
    last_start = -1000;
    checking <= 1'b1;

    // A reset forgets the layer, so it starts again before its first tile is offered
    @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    issue_tile(make_tile(MODE_DUAL, 0, 0, 400));
    run_layer(1, 3);
    wait_drained(50000);
  endtask

  // Target layer: bubble fraction against the pixel pitch
  task automatic perf_sweep();
    int perf_busy;
    int pitches[6] = '{8, 16, 40, 64, 128, 256};
    if (!$value$plusargs("busy=%d", perf_busy)) begin
      perf_busy = 2;
    end
    foreach (pitches[pi]) begin
      longint begin_cycle;
      longint span;
      longint feed_span;
      longint unsigned stalls_before;
      int unsigned reads_before;
      @(negedge clk);
      cfg              = '0;
      cfg.c_in         = 64;
      cfg.kh           = 3;
      cfg.kw           = 3;
      cfg.pad_top      = 1;
      cfg.pad_bottom   = 1;
      cfg.pad_left     = 1;
      cfg.pad_right    = 1;
      cfg.in_h         = 28;
      cfg.in_w         = 28;
      cfg.out_h        = 28;
      cfg.out_w        = 28;
      cfg.c_out        = 64;
      cfg.in_pitch     = 16'(8 * pitches[pi]);
      cfg.in_row_pitch = SPAD_BYTE_ADDR_W'(28 * 8 * pitches[pi]);
      cfg.in_base      = SPAD_BYTE_ADDR_W'(8 * $urandom_range(1000));
      cfg.wgt_base     = SPAD_BYTE_ADDR_W'(8 * (30000 + $urandom_range(1000)));
      cfg.wgt_pitch    = 576;
      start_ctx        = !start_ctx;
      start            = 1'b1;
      @(negedge clk);
      start               = 1'b0;
      u_spad.ready_mode   = 2;
      u_spad.busy_percent = perf_busy;
      gap_max             = 0;
      valid_cycles        = 0;
      first_valid         = -1;
      repeat (20) @(posedge clk);
      begin_cycle   = longint'(cycle);
      stalls_before = u_spad.stalls;
      reads_before  = u_spad.handshakes;
      run_layer(0, 1000);
      wait_drained(200000);
      span      = longint'(cycle) - begin_cycle;
      feed_span = last_valid - first_valid + 1;
      $display(
          "perf: pitch %0d words, bank load %0d%%: %0d operands in %0d feed cycles, bubbles %0.2f%%, %0d cycles end to end, %0d reads, %0d lane-cycles refused",
          pitches[pi], perf_busy, valid_cycles, feed_span,
          100.0 * real'(feed_span - valid_cycles) / real'(feed_span), span,
          u_spad.handshakes - reads_before, u_spad.stalls - stalls_before);
      // Hold the target only at the target layer's own scratchpad load
      check(perf_busy > 2 || real'(feed_span - valid_cycles) / real'(feed_span) < 0.10, $sformatf(
            "bubble fraction at pitch %0d words under 10%%", pitches[pi]));
    end
  endtask

  initial begin
    rst_n        = 1'b0;
    abort        = 1'b0;
    start        = 1'b0;
    start_ctx    = 1'b0;
    release_feed = 1'b1;
    flush        = 1'b0;
    tile_valid   = 1'b0;
    tile         = '0;
    tile_rows    = '0;
    cfg          = '0;
    for (int h = 0; h < HIST; h++) begin
      hist_act[h] = '0;
      hist_wgt[h] = '0;
    end
    u_spad.randomize_image();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    checking <= 1'b1;
    if (!PERF_ONLY) begin
      functional_sweep();
      overlap_test();
      release_test();
      parity_test();
      poison_abort_test();
      poison_flood_test();
      abort_restart_test();
      flush_test();
      regroup_test();
      reset_test();
    end
    if (N == 32) begin
      perf_sweep();
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $error("feeder test failed");
    end
    $finish;
  end

endmodule
