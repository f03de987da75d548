// Depthwise engine unit testbench

module tb;
  import chw_pkg::*;

  localparam int N = ARRAY_DIM;
  localparam int LANES = SPAD_DW_LANES;
  localparam int LATENCY = SPAD_RD_LATENCY;
  localparam longint WATCHDOG_CYCLES = 2_000_000;

  typedef drain_lane_t [N-1:0][CHAIN_PAR-1:0] drain_vec_t;

  // Layer under test
  typedef struct {
    int in_h, in_w, ch, stride, pt, pb, pl, pr;
    int out_h, out_w;
    int pad_value;
    mode_e mode;
  } layer_t;

  // Tile seen at the drain lanes
  typedef struct {
    longint    start;
    tile_tag_t tag;
  } open_tile_t;

  logic         clk;
  logic         rst_n;
  layer_cfg_t   cfg;
  logic         start;
  logic         abort;
  mode_e        mode;
  logic         issue_hold;
  logic         flush;
  logic         chain_empty;
  logic         idle;
  logic         poison;
  logic      [LANES-1:0] req_valid;
  spad_req_t [LANES-1:0] req;
  logic      [LANES-1:0] req_ready;
  logic      [LANES-1:0] rsp_valid;
  spad_rsp_t [LANES-1:0] rsp;
  drain_vec_t   drain;
  logic         tag_valid;
  tile_tag_t    tag;
  logic         retire;
  logic         rewind;
  logic         start_ctx;
  logic         may_issue;
  logic         release_ok;
  logic         restart;
  logic [EPOCH_W-1:0] epoch;
  logic         issue_done;
  logic         cancel;
  logic         credit_ok;
  logic         credit_take;
  logic         credit_take_ctx;
  logic [CREDIT_W-1:0] credit_cancel;
  logic [SPAD_BYTE_ADDR_W-1:0] read_lo;
  logic [SPAD_BYTE_ADDR_W-1:0] read_hi;
  logic [SPAD_BYTE_ADDR_W-1:0] write_lo;
  logic [SPAD_BYTE_ADDR_W-1:0] write_hi;
  logic         read_ok;

  chw_dw #(
      .N            (N),
      .ENABLE_TRIPLE(1'b1)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .i_start        (start),
      .i_start_ctx    (start_ctx),
      .i_abort        (abort),
      .i_mode         (mode),
      .i_issue_hold   (issue_hold),
      .i_flush        (flush),
      .i_may_issue    (may_issue),
      .i_release      (release_ok),
      .i_restart      (restart),
      .i_epoch        (epoch),
      .o_issue_done   (issue_done),
      .o_cancel       (cancel),
      .i_credit_ok    (credit_ok),
      .o_credit_take  (credit_take),
      .o_credit_take_ctx(credit_take_ctx),
      .o_credit_cancel(credit_cancel),
      .o_read_lo      (read_lo),
      .o_read_hi      (read_hi),
      .o_write_lo     (write_lo),
      .o_write_hi     (write_hi),
      .i_read_ok      (read_ok),
      .o_chain_empty  (chain_empty),
      .o_idle         (idle),
      .o_poison       (poison),
      .o_req_valid    (req_valid),
      .o_req          (req),
      .i_req_ready    (req_ready),
      .i_rsp_valid    (rsp_valid),
      .i_rsp          (rsp),
      .o_drain        (drain),
      .o_tag_valid    (tag_valid),
      .o_tag          (tag),
      .i_retire       (retire),
      .i_rewind       (rewind)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Scratchpad image, words by word address
  logic [63:0] mem       [int];
  int          poison_word;
  bit          poison_every;
  int          ready_pct;
  longint      cycle;

  // Model state
  layer_t      layer;
  int          in_pitch, in_row_pitch, in_base, wgt_base, wgt_pitch, out_base, out_pitch, out_row_pitch;
  int          written   [int];
  tile_tag_t   tags      [$];
  open_tile_t  open      [$];
  int          epoch_floor;
  bit          rewind_wait;
  int          credit_count;
  logic        credit_back;
  bit          refill;
  int          cancels_done;
  int          cancelled_credits;
  int          out_base_ctx [2];
  bit          ctx_next;
  int          rewind_pct;
  int          rewinds_done;
  int          regroups_done;
  int          tiles_checked;
  int          spans_checked;
  int          spans_whole;
  int          tiles_retired;
  int          errors;
  int          passed;
  int          failed;
  int          pending_credit;
  int          pending_retire;
  int          pending_rewind;
  longint      last_start;
  longint      first_req;
  longint      last_retire;

  // Upset of one pixel's mode in the delay line of lane 0, whose entry is two modes and a pair
  localparam int ENTRY_W = 4 + $bits(chw_dw_pkg::dw_pair_t);
  int          upset_j;
  int          upset_p;
  int          upset_misses;
  // Kept outside the task, because Verilator reads a forced value outside the task's lifetime
  logic [ENTRY_W-1:0] upset_value;

  // Read one byte of the scratchpad image
  function automatic int mem_byte(int addr);
    int word = (addr >> 3) & 32'h1FFFF;
    logic [63:0] data = mem.exists(word) ? mem[word] : 64'd0;
    return int'(data[8*(addr&7)+:8]);
  endfunction

  function automatic int signed8(int value);
    return (value & 128) ? value - 256 : value & 255;
  endfunction

  // Reference accumulator from the definition of a depthwise convolution
  function automatic int reference(int oy, int ox, int c);
    int sum = 0;
    for (int kh = 0; kh < 3; kh++) begin
      for (int kw = 0; kw < 3; kw++) begin
        int y = oy * layer.stride - layer.pt + kh;
        int x = ox * layer.stride - layer.pl + kw;
        int a;
        int w;
        if (y < 0 || y >= layer.in_h || x < 0 || x >= layer.in_w) begin
          a = signed8(layer.pad_value);
        end else begin
          a = signed8(mem_byte(in_base + y * in_row_pitch + x * in_pitch + c));
        end
        w = signed8(mem_byte(wgt_base + c * wgt_pitch + kh * 3 + kw));
        sum += a * w;
      end
    end
    return sum;
  endfunction

  // Scratchpad lane model with random ready and fixed latency
  spad_rsp_t   rsp_pipe [LANES][LATENCY];
  logic        rsp_live [LANES][LATENCY];

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      req_ready[l] <= ($urandom_range(99) < ready_pct);
    end
  end

  always @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      spad_rsp_t word_rsp;
      logic      taken;
      for (int k = LATENCY - 1; k > 0; k--) begin
        rsp_pipe[l][k] <= rsp_pipe[l][k-1];
        rsp_live[l][k] <= rsp_live[l][k-1];
      end
      taken    = rst_n && req_valid[l] && req_ready[l];
      word_rsp = '0;
      if (taken) begin
        int word;
        word = int'(req[l].addr);
        if (first_req < 0) first_req = cycle;
        word_rsp.rdata  = mem.exists(word) ? mem[word] : 64'd0;
        word_rsp.poison = (word == poison_word) || poison_every;
      end
      rsp_live[l][0] <= taken;
      rsp_pipe[l][0] <= word_rsp;
    end
  end

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      rsp_valid[l] = rsp_live[l][LATENCY-1];
      rsp[l]       = rsp_pipe[l][LATENCY-1];
    end
  end

  // Collect tags in order
  always @(posedge clk) begin
    cycle++;
    if (rst_n && tag_valid) begin
      tags.push_back(tag);
    end
  end

  // Check one drain lane against the open tiles
  task automatic check_lane(int j, int p, drain_lane_t lane);
    logic expect_valid = 1'b0;
    for (int t = 0; t < open.size(); t++) begin
      longint u = cycle - open[t].start - j / 2;
      tile_tag_t tt = open[t].tag;
      int steps = N / 2;
      if (u >= 0 && u % 2 == 0 && u / 2 < steps) begin
        int k = int'(u / 2);
        int r, c;
        logic live = 1'b1;
        logic known;
        case (tt.mode)
          MODE_PERF: begin r = 2 * k + p; c = j; end
          MODE_DUAL: begin r = 2 * k + p; c = j / 2; end
          default: begin
            r = k; c = j / 2;
            live = !(j % 2 == 1 && p == 1);
          end
        endcase
        if (!live) continue;
        expect_valid = 1'b1;
        // Count the one result that the upset removes, and check nothing else of it
        if (!lane.valid && j == upset_j && p == upset_p) begin
          upset_misses++;
          continue;
        end
        if (!lane.valid) begin
          $error("cycle %0d: lane (%0d, %0d) not valid in tile seq %0d step %0d", cycle, j, p, tt.seq, k);
          errors++;
        end
        // Copies of one output must agree, known value or not
        if (tt.mode == MODE_DUAL && j % 2 == 0 && drain[j+1][p] !== lane) begin
          $error("cycle %0d: DUAL copies of pixel %0d channel %0d differ", cycle, r, c);
          errors++;
        end
        if (tt.mode == MODE_TRIPLE && j % 2 == 0 && p == 0 && (drain[j+1][0] !== lane || drain[j][1] !== lane)) begin
          $error("cycle %0d: TRIPLE copies of pixel %0d channel %0d differ", cycle, r, c);
          errors++;
        end
        known = (r >= tt.pixels) || (c < tt.channels && !(tt.mode == MODE_TRIPLE && j >= N / 2));
        if (tt.mode == MODE_TRIPLE && j >= N / 2) begin
          if (lane.data !== '0) begin
            $error("cycle %0d: idle TRIPLE lane (%0d, %0d) carries %0h", cycle, j, p, lane.data);
            errors++;
          end
        end else if (known) begin
          int want = (r >= tt.pixels) ? 0 : reference(int'(tt.pos.oy), int'(tt.pos.ox) + r, int'(tt.band_base) + c);
          if (lane.data !== ACC_W'(want)) begin
            $error("cycle %0d: tile seq %0d mode %0d pixel %0d ch %0d lane (%0d, %0d): got %0d expected %0d",
                   cycle, tt.seq, tt.mode, int'(tt.pixel_base) + r, int'(tt.band_base) + c, j, p,
                   $signed(lane.data), want);
            errors++;
          end
        end
      end
    end
    if (!expect_valid && lane.valid) begin
      $error("cycle %0d: lane (%0d, %0d) valid outside any tile", cycle, j, p);
      errors++;
    end
  endtask

  // Judge a tile once its results have all left, the way the drain checker does
  task automatic judge(tile_tag_t tt);
    tiles_checked++;
    pending_credit++;
    // Drop a tile older than the floor, or any tile while a rewind waits for its epoch
    if (rewind_wait || epoch_floor < 0
        || ((int'(tt.epoch) - epoch_floor) & ((1 << EPOCH_W) - 1)) >= (1 << (EPOCH_W - 1))) begin
      return;
    end
    if ($urandom_range(99) < rewind_pct) begin
      pending_rewind++;
      rewinds_done++;
      rewind_wait = 1'b1;
      return;
    end
    pending_retire++;
    tiles_retired++;
    last_retire = cycle;
    // Check the tag against the tile's own geometry
    if (int'(tt.pixel_base) != int'(tt.pos.oy) * layer.out_w + int'(tt.pos.ox)) begin
      $error("tile seq %0d: pixel base %0d does not match (%0d, %0d)", tt.seq, tt.pixel_base, tt.pos.oy, tt.pos.ox);
      errors++;
    end
    if (int'(tt.pos.out_addr) != ((out_base_ctx[tt.ctx] + int'(tt.pos.oy) * out_row_pitch + int'(tt.pos.ox) * out_pitch) & 32'hFFFFF)) begin
      $error("tile seq %0d: output address %0h wrong", tt.seq, tt.pos.out_addr);
      errors++;
    end
    for (int r = 0; r < int'(tt.pixels); r++) begin
      for (int c = 0; c < int'(tt.channels); c++) begin
        int key = (int'(tt.ctx) << 28) + ((int'(tt.pos.oy) * layer.out_w + int'(tt.pos.ox) + r) << 12)
            + int'(tt.band_base) + c;
        if (int'(tt.pos.ox) + r >= layer.out_w || int'(tt.band_base) + c >= layer.ch) begin
          $error("tile seq %0d: output (%0d, %0d) outside the layer", tt.seq, int'(tt.pixel_base) + r,
                 int'(tt.band_base) + c);
          errors++;
        end
        written[key] = written.exists(key) ? written[key] + 1 : 1;
      end
    end
  endtask

  // A credit is taken with the context of the tile that takes it
  always @(posedge clk) begin
    if (rst_n && credit_take && credit_take_ctx !== dut.tile.tag.ctx) begin
      $error("cycle %0d: credit taken for context %0d by a tile of context %0d", cycle, credit_take_ctx,
             dut.tile.tag.ctx);
      errors++;
    end
  end

  // Check the spans of each issued tile against the bytes its window reads and its outputs take.
  // The tile is named by the tag at the sequencer's output; the bytes come from the layer geometry.
  always @(posedge clk) begin
    if (rst_n && credit_take) begin
      tile_tag_t tt;
      int y_lo, y_hi, x_lo, x_hi, words, need_lo, need_hi, out_lo, out_hi;
      tt = dut.tile.tag;
      if (!read_ok) begin
        $error("cycle %0d: tile issued while the read check holds it", cycle);
        errors++;
      end
      y_lo = int'(tt.pos.oy) * layer.stride - layer.pt;
      y_hi = y_lo + 2;
      x_lo = int'(tt.pos.ox) * layer.stride - layer.pl;
      x_hi = (int'(tt.pos.ox) + int'(tt.pixels) - 1) * layer.stride - layer.pl + 2;
      if (y_lo < 0) y_lo = 0;
      if (y_hi > layer.in_h - 1) y_hi = layer.in_h - 1;
      if (x_lo < 0) x_lo = 0;
      if (x_hi > layer.in_w - 1) x_hi = layer.in_w - 1;
      words = (int'(tt.channels) + 7) / 8;
      need_lo = in_base + y_lo * in_row_pitch + x_lo * in_pitch + int'(tt.band_base);
      need_hi = in_base + y_hi * in_row_pitch + x_hi * in_pitch + int'(tt.band_base) + 8 * words - 1;
      out_lo = out_base_ctx[tt.ctx] + int'(tt.pos.oy) * out_row_pitch + int'(tt.pos.ox) * out_pitch
          + int'(tt.band_base);
      out_hi = out_lo + (int'(tt.pixels) - 1) * out_pitch + int'(tt.channels) - 1;
      if (read_lo == '0 && read_hi == '1) spans_whole++;
      if (y_lo <= y_hi && x_lo <= x_hi
          && (int'(read_lo) > need_lo || int'(read_hi) < need_hi)) begin
        $error("cycle %0d: read span 0x%05h..0x%05h misses bytes 0x%05h..0x%05h of tile %0d/%0d", cycle,
               read_lo, read_hi, need_lo, need_hi, tt.pos.oy, tt.pos.ox);
        errors++;
      end
      if (int'(write_lo) > out_lo || int'(write_hi) < out_hi) begin
        $error("cycle %0d: write span 0x%05h..0x%05h misses bytes 0x%05h..0x%05h of tile %0d/%0d", cycle,
               write_lo, write_hi, out_lo, out_hi, tt.pos.oy, tt.pos.ox);
        errors++;
      end
      spans_checked++;
    end
  end

  // No tile leaves the sequencer while issue is held
  always @(posedge clk) begin
    if (rst_n && issue_hold && dut.tile_valid) begin
      $error("cycle %0d: tile offered while issue is held", cycle);
      errors++;
    end
  end

  // Stop early once a run is clearly broken
  always @(posedge clk) begin
    if (errors > 40) begin
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "unit/dw: stopped after %0d errors", errors);
    end
  end

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "unit/dw: watchdog, still running after %0d cycles", cycle);
    end
  end

  // Watch the drain lanes, open a tile at each start and judge it when it is done
  bit aborting = 1'b0;

  always @(posedge clk) begin
    if (aborting) begin
      open.delete();
      tags.delete();
    end else if (rst_n) begin
      // Find a tile by a vote of two of the three start lanes, as the drain checker does
      if (int'(drain[0][0].valid) + int'(drain[1][0].valid) + int'(drain[0][1].valid) >= 2
          && (open.size() == 0 || cycle > open[$].start + N - 2)) begin
        open_tile_t ot;
        if (tags.size() == 0) begin
          $error("cycle %0d: tile results without a tag", cycle);
          errors++;
        end else begin
          ot.start = cycle;
          ot.tag   = tags.pop_front();
          if (open.size() != 0 && cycle - open[$].start < N) begin
            $error("cycle %0d: tiles only %0d cycles apart", cycle, cycle - open[$].start);
            errors++;
          end
          open.push_back(ot);
        end
      end
      for (int j = 0; j < N; j++) begin
        for (int p = 0; p < CHAIN_PAR; p++) begin
          check_lane(j, p, drain[j][p]);
        end
      end
      while (open.size() != 0 && cycle >= open[0].start + N + N / 2) begin
        judge(open[0].tag);
        void'(open.pop_front());
      end
    end
  end

  // Layer control: one credit pool, and the epoch, bumped by every rewind, restart and cancel.
  // A rewind or a restart raises the floor below which tiles are dropped to the new epoch.
  always @(posedge clk) begin
    int bumps;
    if (!rst_n) begin
      epoch        <= '0;
      credit_count <= HOLD_SLOTS;
      credit_back  <= 1'b0;
    end else begin
      bumps = int'(rewind) + int'(restart) + int'(cancel);
      epoch <= EPOCH_W'(int'(epoch) + bumps);
      if (rewind || restart) begin
        epoch_floor = (int'(epoch) + bumps) % (1 << EPOCH_W);
        rewind_wait = 1'b0;
      end
      if (cancel) begin
        cancels_done++;
      end
      cancelled_credits += int'(credit_cancel);
      credit_back  <= (pending_credit > 0);
      if (pending_credit > 0) begin
        pending_credit--;
      end
      credit_count <= credit_count - int'(credit_take) + int'(credit_cancel) + int'(credit_back);
      // Refill the pool at the end of an abort, when the engine is idle
      if (refill) begin
        credit_count <= HOLD_SLOTS;
        credit_back  <= 1'b0;
        refill = 1'b0;
      end
      if (credit_count < 0 || credit_count > HOLD_SLOTS) begin
        $error("cycle %0d: credit pool at %0d", cycle, credit_count);
        errors++;
      end
    end
  end

  assign credit_ok = (credit_count > 0);

  // Send credits back, retires and rewinds one per cycle, never a retire and a rewind together
  always @(posedge clk) begin
    retire        <= 1'b0;
    rewind        <= 1'b0;
    if (pending_retire > 0) begin
      retire <= 1'b1;
      pending_retire--;
    end else if (pending_rewind > 0) begin
      rewind <= 1'b1;
      pending_rewind--;
    end
  end

  // Hold issue and release low now and then, as the layer control does for an older layer
  int gate_pct;

  always @(posedge clk) begin
    may_issue  <= ($urandom_range(99) >= gate_pct);
    read_ok    <= ($urandom_range(99) >= gate_pct);
    release_ok <= ($urandom_range(99) >= gate_pct) || !chain_empty;
  end

  // Fill the scratchpad with a layer's tensors
  task automatic setup_layer(layer_t l);
    layer = l;
    layer.out_h = (l.in_h + l.pt + l.pb - 3) / l.stride + 1;
    layer.out_w = (l.in_w + l.pl + l.pr - 3) / l.stride + 1;
    in_pitch = ((l.ch + 7) / 8) * 8 + 8 * $urandom_range(1);
    in_row_pitch = in_pitch * l.in_w + 8 * $urandom_range(2);
    in_base = 8 * $urandom_range(4000);
    wgt_base = in_base + in_row_pitch * l.in_h + 8 * $urandom_range(40);
    wgt_pitch = 16 + 8 * $urandom_range(1);
    out_base = 32'h80000 + 8 * $urandom_range(100);
    out_pitch = 8 * $urandom_range(1, 8);
    out_row_pitch = out_pitch * layer.out_w + 8;
    mem.delete();
    for (int a = in_base; a < wgt_base + wgt_pitch * l.ch + 16; a += 8) begin
      mem[a>>3] = {$urandom(), $urandom()};
    end
    cfg = '0;
    cfg.depthwise = 1'b1;
    cfg.in_base = 20'(in_base);
    cfg.in_h = DIM_W'(l.in_h);
    cfg.in_w = DIM_W'(l.in_w);
    cfg.in_row_pitch = 20'(in_row_pitch);
    cfg.in_pitch = 16'(in_pitch);
    cfg.c_in = CH_W'(l.ch);
    cfg.c_out = CH_W'(l.ch);
    cfg.kh = 3'd3;
    cfg.kw = 3'd3;
    cfg.stride2 = (l.stride == 2);
    cfg.pad_top = 2'(l.pt);
    cfg.pad_bottom = 2'(l.pb);
    cfg.pad_left = 2'(l.pl);
    cfg.pad_right = 2'(l.pr);
    cfg.pad_value = 8'(l.pad_value);
    cfg.out_h = DIM_W'(layer.out_h);
    cfg.out_w = DIM_W'(layer.out_w);
    cfg.wgt_base = 20'(wgt_base);
    cfg.wgt_pitch = 20'(wgt_pitch);
    cfg.out_base = 20'(out_base);
    cfg.out_pitch = 16'(out_pitch);
    cfg.out_row_pitch = 20'(out_row_pitch);
  endtask

  // Start the layer into the next context and give its start cycle
  task automatic start_layer(output longint t0);
    @(posedge clk);
    start     <= 1'b1;
    start_ctx <= ctx_next;
    out_base_ctx[ctx_next] = out_base;
    t0 = cycle;
    @(posedge clk);
    start <= 1'b0;
    ctx_next = !ctx_next;
  endtask

  // Run one layer, with mode rises at the given cycles after start
  task automatic run_layer(string name, layer_t l, int rise_dual, int rise_triple, int rew_pct, int ready,
                           int regroup_at = 0, bit overlap = 1'b0, int restart_at = 0);
    int errors_before = errors;
    int missing = 0;
    int twice = 0;
    int layers;
    int restarts_done = 0;
    bit second_started;
    bit ctx_of [2];
    longint t0;
    setup_layer(l);
    written.delete();
    rewind_pct = rew_pct;
    ready_pct = ready;
    rewinds_done = 0;
    regroups_done = 0;
    cancels_done = 0;
    cancelled_credits = 0;
    tiles_retired = 0;
    first_req = -1;
    mode = l.mode;
    layers = overlap ? 2 : 1;
    second_started = !overlap;
    $display("%s: %0dx%0d in, %0dx%0d out, %0d channels, stride %0d, pads %0d %0d %0d %0d, mode %0d, %0d layer%s",
             name, l.in_h, l.in_w, layer.out_h, layer.out_w, l.ch, l.stride, l.pt, l.pb, l.pl, l.pr, l.mode,
             layers, overlap ? "s overlapped" : "");
    ctx_of[0] = ctx_next;
    start_layer(t0);
    fork
      begin
        if (rise_dual > 0) begin
          repeat (rise_dual) @(posedge clk);
          if (mode < MODE_DUAL) mode <= MODE_DUAL;
        end
        if (rise_triple > 0) begin
          repeat (rise_triple) @(posedge clk);
          mode <= MODE_TRIPLE;
        end
      end
      // Quiesce, drain, flush and regroup one level up, as the mode state machine does
      if (regroup_at > 0) begin
        longint hold_cycle;
        repeat (regroup_at) @(posedge clk);
        issue_hold <= 1'b1;
        hold_cycle = cycle;
        do @(posedge clk); while (!chain_empty);
        // Drain waits for the streaming tile only
        $display("%s: chain empty %0d cycles after the hold", name, cycle - hold_cycle);
        if (cycle - hold_cycle > 80) begin
          $error("%s: chain empty %0d cycles after the hold, bound 80", name, cycle - hold_cycle);
          errors++;
        end
        repeat ($urandom_range(0, 3)) @(posedge clk);
        flush <= 1'b1;
        if (mode != MODE_TRIPLE) mode <= mode_e'(mode + 1);
        @(posedge clk);
        flush <= 1'b0;
        repeat ($urandom_range(0, 3)) @(posedge clk);
        issue_hold <= 1'b0;
        regroups_done++;
      end
      // Start the same layer again into the other context once the first has issued its last tile
      if (overlap) begin
        do @(posedge clk); while (!issue_done);
        repeat ($urandom_range(0, 20)) @(posedge clk);
        cfg.out_base <= 20'(out_base + 32'h40000);
        out_base_ctx[ctx_next] = out_base + 32'h40000;
        start     <= 1'b1;
        start_ctx <= ctx_next;
        ctx_of[1] = ctx_next;
        @(posedge clk);
        start <= 1'b0;
        ctx_next = !ctx_next;
        second_started = 1'b1;
      end
      // Restart the newest layer from its first tile in REGROUP, one mode up, once every tile
      // streamed before it has been judged
      if (restart_at > 0) begin
        repeat (restart_at) @(posedge clk);
        issue_hold <= 1'b1;
        do @(posedge clk); while (!chain_empty || open.size() != 0 || pending_retire != 0 || pending_rewind != 0);
        if (dut.u_seq.live_r[dut.u_seq.newest_r]) begin
          restart <= 1'b1;
          if (mode != MODE_TRIPLE) mode <= mode_e'(mode + 1);
          foreach (written[k]) if ((k >> 28) == int'(dut.u_seq.newest_r)) written.delete(k);
          @(posedge clk);
          restart <= 1'b0;
          restarts_done++;
        end
        repeat ($urandom_range(0, 3)) @(posedge clk);
        issue_hold <= 1'b0;
      end
    join_none
    do @(posedge clk); while (!(idle && second_started) && cycle - t0 < 90000);
    disable fork;
    issue_hold <= 1'b0;
    flush <= 1'b0;
    restart <= 1'b0;
    start <= 1'b0;
    repeat (4) @(posedge clk);
    if (!idle) begin
      $error("%s: engine not idle after %0d cycles", name, cycle - t0);
      errors++;
    end
    // Every output written exactly once
    for (int k = 0; k < layers; k++) begin
      for (int p = 0; p < layer.out_h * layer.out_w; p++) begin
        for (int c = 0; c < l.ch; c++) begin
          int key = (int'(ctx_of[k]) << 28) + (p << 12) + c;
          if (!written.exists(key)) missing++;
          else if (written[key] != 1) twice++;
        end
      end
    end
    if (missing != 0 || twice != 0) begin
      $error("%s: %0d outputs never retired, %0d retired more than once", name, missing, twice);
      errors++;
    end
    if (tags.size() != 0 || open.size() != 0) begin
      $error("%s: %0d tags and %0d tiles left over", name, tags.size(), open.size());
      errors++;
      tags.delete();
      open.delete();
    end
    if (credit_count != HOLD_SLOTS) begin
      $error("%s: %0d credits in the pool after the layer", name, credit_count);
      errors++;
    end
    if (restart_at > 0) $display("%s: %0d restarts", name, restarts_done);
    $display("%s: %0d cancels returned %0d credits", name, cancels_done, cancelled_credits);
    $display("%s: %0d tiles retired, %0d rewinds, %0d regroups, %0d cycles, %0d errors", name, tiles_retired,
             rewinds_done, regroups_done, last_retire - t0, errors - errors_before);
    if (errors == errors_before) passed++;
    else failed++;
  endtask

  // Read a poisoned word, expect the poison flag, abort in mid-layer and expect the engine idle
  task automatic run_poison_abort();
    int errors_before = errors;
    longint t0;
    setup_layer(make(12, 60, 64, 1, 1, 1, 1, 1, MODE_PERF));
    poison_word = (in_base + 3 * in_row_pitch + 5 * in_pitch) >> 3;
    ready_pct = 90;
    rewind_pct = 0;
    mode = MODE_PERF;
    $display("poison_abort: poisoned word %0h, abort after the flag", poison_word);
    start_layer(t0);
    do @(posedge clk); while (!poison && cycle - t0 < 20000);
    if (!poison) begin
      $error("poison_abort: no poison flag");
      errors++;
    end
    repeat ($urandom_range(0, 20)) @(posedge clk);
    abort <= 1'b1;
    aborting = 1'b1;
    @(posedge clk);
    abort <= 1'b0;
    // Results still in the lanes drain out and are dropped, as the drain checker does after an abort
    epoch_floor = -1;
    do @(posedge clk); while (!idle && cycle - t0 < 40000);
    repeat (N + N / 2 + 2) @(posedge clk);
    if (!idle || poison) begin
      $error("poison_abort: idle %0d poison %0d after the abort", idle, poison);
      errors++;
    end
    aborting = 1'b0;
    poison_word = -1;
    epoch_floor = int'(epoch);
    pending_credit = 0;
    refill = 1'b1;
    @(posedge clk);
    $display("poison_abort: %0d errors", errors - errors_before);
    if (errors == errors_before) passed++;
    else failed++;
  endtask

  // Poison every read and abort in the cycle of a poisoned response. Expect no poison after the
  // abort cycle, and no idle while a read is outstanding.
  task automatic run_poison_flood();
    int errors_before = errors;
    int met_count = 0;
    for (int round = 0; round < 6; round++) begin
      longint t0;
      int skip;
      int seen;
      int late;
      int n;
      bit met;
      setup_layer(make(6 + round, 20 + 7 * round, 16 + 8 * round, 1 + round % 2, 1, 1, 1, 1,
                       mode_e'(round % 3)));
      ready_pct = 50 + $urandom_range(50);
      rewind_pct = 0;
      mode = mode_e'(round % 3);
      poison_every = 1'b1;
      start_layer(t0);

      // Wait for a random one of the first poisoned responses
      skip = $urandom_range(60);
      seen = 0;
      met  = 1'b0;
      @(negedge clk);
      while (cycle - t0 < 20000) begin
        met = 1'b0;
        for (int l = 0; l < LANES; l++) begin
          met |= rsp_valid[l] && rsp[l].poison;
        end
        if (met && seen == skip) break;
        seen += int'(met);
        @(negedge clk);
      end
      met_count += int'(met);
      abort = 1'b1;
      aborting = 1'b1;
      @(negedge clk);
      abort = 1'b0;

      // Poison stays low from the cycle after the abort until well after idle
      epoch_floor = -1;
      late = 0;
      n = 0;
      while ((!idle || n < N + N / 2 + 2) && cycle - t0 < 40000) begin
        late += int'(poison);
        n = idle ? n + 1 : 0;
        @(negedge clk);
      end
      if (!idle || late != 0) begin
        $error("poison_flood: idle %0d, poison in %0d cycles after the abort", idle, late);
        errors++;
      end
      aborting = 1'b0;
      poison_every = 1'b0;
      epoch_floor = int'(epoch);
      pending_credit = 0;
      refill = 1'b1;
      @(posedge clk);
      run_layer($sformatf("after_poison_flood_%0d", round), make(5, 20, 24, 1, 1, 1, 1, 1, MODE_DUAL),
                0, 0, 0, 90);
    end
    $display("poison_flood: %0d of 6 aborts met a poisoned response, %0d errors", met_count,
             errors - errors_before);
    if (met_count != 6) begin
      $error("poison_flood: only %0d aborts met a poisoned response", met_count);
      errors++;
    end
    if (errors == errors_before) passed++;
    else failed++;
  endtask

  // Check that idle is never reported with a read outstanding
  always @(negedge clk) begin
    if (rst_n && idle) begin
      int flight;
      flight = 0;
      for (int l = 0; l < LANES; l++) begin
        for (int k = 0; k < LATENCY; k++) begin
          flight += int'(rsp_live[l][k]);
        end
      end
      if (flight != 0 || req_valid != '0) begin
        $error("cycle %0d: idle with %0d reads in flight and requests %b", cycle, flight, req_valid);
        errors++;
      end
    end
  end

  // Flip one mode bit of the first pair of pixels in lane 0's delay line, then expect the tile found
  // by the other two start lanes and exactly one result missing, on lane (j, p)
  task automatic run_vote_upset(string name, int flip_bit, int j, int p);
    int errors_before = errors;
    int passed_before = passed;
    upset_j = j;
    upset_p = p;
    upset_misses = 0;
    $assertoff(0, dut.a_start_lanes);
    fork
      begin
        do @(negedge clk); while (!(dut.g_lane[0].u_lane.line_r[0].pair.v0 && dut.g_lane[0].u_lane.line_r[0].pair.v1));
        upset_value = dut.g_lane[0].u_lane.line_r[0] ^ (ENTRY_W'(1) << flip_bit);
        $display("%s: mode bit %0d of lane 0's first pair flipped at cycle %0d", name, flip_bit, cycle);
        force dut.g_lane[0].u_lane.line_r[0] = upset_value;
        release dut.g_lane[0].u_lane.line_r[0];
      end
    join_none
    run_layer(name, make(6, 40, 48, 1, 1, 1, 1, 1, MODE_DUAL), 0, 0, 0, 100);
    $asserton(0, dut.a_start_lanes);
    upset_j = -1;
    upset_p = -1;
    $display("%s: %0d results removed by the upset", name, upset_misses);
    if (upset_misses != 1) begin
      $error("%s: the upset removed %0d results, expected exactly 1", name, upset_misses);
      errors++;
      if (passed != passed_before) begin
        passed--;
        failed++;
      end
    end
  endtask

  function automatic layer_t make(int in_h, int in_w, int ch, int stride, int pt, int pb, int pl, int pr,
                                  mode_e m);
    layer_t l;
    l.in_h = in_h; l.in_w = in_w; l.ch = ch; l.stride = stride;
    l.pt = pt; l.pb = pb; l.pl = pl; l.pr = pr;
    l.pad_value = $urandom_range(255);
    l.mode = m;
    return l;
  endfunction

  initial begin
    int random_layers;
    layer_t l;
    random_layers = 12;
    void'($value$plusargs("layers=%d", random_layers));
    cycle = 0;
    errors = 0;
    passed = 0;
    failed = 0;
    epoch_floor = 0;
    rewind_wait = 1'b0;
    ctx_next = 1'b0;
    start_ctx = 1'b0;
    restart = 1'b0;
    may_issue = 1'b1;
    read_ok = 1'b1;
    spans_checked = 0;
    spans_whole = 0;
    release_ok = 1'b1;
    credit_count = HOLD_SLOTS;
    gate_pct = 0;
    pending_credit = 0;
    pending_retire = 0;
    pending_rewind = 0;
    poison_word = -1;
    poison_every = 1'b0;
    upset_j = -1;
    upset_p = -1;
    upset_misses = 0;
    for (int l = 0; l < LANES; l++) begin
      for (int k = 0; k < LATENCY; k++) begin
        rsp_live[l][k] = 1'b0;
        rsp_pipe[l][k] = '0;
      end
    end
    ready_pct = 100;
    rst_n = 1'b0;
    start = 1'b0;
    abort = 1'b0;
    issue_hold = 1'b0;
    flush = 1'b0;
    mode = MODE_PERF;
    cfg = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // Directed layers
    run_layer("perf_s1", make(10, 12, 64, 1, 1, 1, 1, 1, MODE_PERF), 0, 0, 0, 100);
    run_layer("perf_s2_odd_channels", make(9, 13, 40, 2, 1, 1, 1, 1, MODE_PERF), 0, 0, 0, 80);
    run_layer("pads_uneven", make(7, 9, 8, 1, 2, 0, 0, 2, MODE_PERF), 0, 0, 0, 70);
    run_layer("wide_rows", make(4, 70, 33, 1, 1, 1, 1, 1, MODE_PERF), 0, 0, 0, 90);
    run_layer("dual_s1", make(6, 40, 48, 1, 1, 1, 1, 1, MODE_DUAL), 0, 0, 0, 90);
    run_layer("triple_s2", make(11, 37, 20, 2, 1, 0, 0, 1, MODE_TRIPLE), 0, 0, 0, 90);
    run_layer("no_pad_one_pixel", make(3, 3, 5, 1, 0, 0, 0, 0, MODE_PERF), 0, 0, 0, 100);
    run_layer("rise_in_split_band", make(8, 50, 64, 1, 1, 1, 1, 1, MODE_PERF), 150, 400, 0, 90);
    run_layer("rewind", make(6, 45, 40, 1, 1, 1, 1, 1, MODE_PERF), 0, 0, 15, 90);
    run_layer("rise_and_rewind", make(7, 40, 64, 2, 1, 1, 1, 1, MODE_PERF), 300, 700, 10, 80);
    run_layer("regroup_perf_to_dual", make(9, 48, 64, 1, 1, 1, 1, 1, MODE_PERF), 0, 0, 0, 90, 500);
    run_layer("regroup_dual_to_triple", make(8, 33, 40, 2, 0, 1, 1, 0, MODE_DUAL), 0, 0, 5, 80, 300);

    // Two layers in flight, with rewinds into the older one, and a restart of the newer one
    run_layer("overlap", make(6, 40, 48, 1, 1, 1, 1, 1, MODE_PERF), 0, 0, 0, 90, 0, 1'b1);
    run_layer("overlap_rewind", make(5, 36, 40, 2, 1, 1, 1, 1, MODE_DUAL), 0, 0, 20, 80, 0, 1'b1);
    run_layer("restart", make(8, 40, 40, 1, 1, 1, 1, 1, MODE_PERF), 0, 0, 0, 90, 0, 1'b0, 400);
    gate_pct = 10;
    run_layer("overlap_restart_gated", make(6, 40, 36, 1, 1, 1, 1, 1, MODE_PERF), 0, 0, 5, 90, 0, 1'b1, 900);
    gate_pct = 0;

    // Mode upsets of each pixel of a pair in DUAL, from DUAL to the unused encoding
    run_vote_upset("upset_even_mode", ENTRY_W - 1, 0, 0);
    run_vote_upset("upset_odd_mode", ENTRY_W - 3, 0, 1);

    // Poisoned word, then an abort in mid-layer, then a clean layer
    run_poison_abort();
    run_layer("after_abort", make(5, 20, 24, 1, 1, 1, 1, 1, MODE_DUAL), 0, 0, 0, 90);
    run_poison_flood();

    // Random layers
    for (int i = 0; i < random_layers; i++) begin
      int s;
      mode_e m;
      s = $urandom_range(1, 2);
      m = mode_e'($urandom_range(2));
      l = make($urandom_range(1, 12), $urandom_range(1, 80), $urandom_range(1, 70), s, $urandom_range(3),
               $urandom_range(3), $urandom_range(3), $urandom_range(3), m);
      if (l.in_h + l.pt + l.pb < 3) l.pb = 3 - l.in_h - l.pt;
      if (l.in_w + l.pl + l.pr < 3) l.pr = 3 - l.in_w - l.pl;
      if (l.pb > 3) begin l.pt = 3 - l.in_h; l.pb = 0; end
      if (l.pr > 3) begin l.pl = 3 - l.in_w; l.pr = 0; end
      gate_pct = $urandom_range(1) * 10;
      run_layer($sformatf("random_%0d", i), l, $urandom_range(1) * $urandom_range(1, 2000),
                $urandom_range(1) * $urandom_range(1, 2000), $urandom_range(1) * 8, $urandom_range(50, 100),
                $urandom_range(1) * $urandom_range(1, 1500), $urandom_range(1),
                $urandom_range(3) == 0 ? $urandom_range(1, 2000) : 0);
      gate_pct = 0;
    end

    // Resident 56x56, 64-channel, stride-1 layer in PERF
    run_layer("perf_56x56", make(56, 56, 64, 1, 1, 1, 1, 1, MODE_PERF), 0, 0, 0, 100);
    begin
      real share;
      share = 100.0 * (56.0 * 56.0 * 64.0) / (32.0 * real'(last_retire - first_req));
      $display("perf_56x56: %0d cycles from the first read to the last retire, %0.1f%% of peak MACs",
               last_retire - first_req, share);
    end

    $display("tile spans: %0d checked, %0d widened to the whole address space", spans_checked, spans_whole);
    if (spans_checked == 0) begin
      $error("unit/dw: no tile span checked");
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("unit/dw failed");
    $finish;
  end

endmodule
