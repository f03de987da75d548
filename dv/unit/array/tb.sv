// PE array testbench

`ifndef TB_N
`define TB_N 8
`endif

module tb;
  import chw_pkg::*;

  localparam int N = `TB_N;
  localparam int P = CHAIN_PAR;
  localparam int SKEW = N / 2;
  localparam int HIST = SKEW + 1;
  localparam int DRAIN_LATENCY = 3;
  localparam int WATCHDOG = 400000;

  typedef act_lane_t [N-1:0][P-1:0] act_vec_t;
  typedef logic [N-1:0][P-1:0][7:0] wgt_vec_t;

  // One drained result expected on a lane
  typedef struct {
    int unsigned      tile;
    int               row;
    logic [ACC_W-1:0] value;
    longint           cycle;
  } expect_t;

  // One tile as fed
  typedef struct {
    mode_e mode;
    bit    int4;
    int    k;
    int    bubbles;
    bit    row_off[N];
  } tile_t;

  logic                            clk;
  logic                            rst_n;
  logic                            clear;
  logic                            test;
  logic                            st_active;
  logic                            st_grant;
  act_lane_t   [N-1:0][P-1:0]      act;
  logic        [N-1:0][P-1:0][7:0] wgt;
  drain_lane_t [N-1:0][P-1:0]      drain;
  logic                            map_apply;
  logic                            map_grant;
  repair_map_t                     map_new;
  repair_map_t                     map_used;
  logic                            map_corrected;
  logic                            map_event;
  logic                            judged_live;
  logic                            map_error;

  chw_array #(
      .N          (N),
      .ENABLE_INT4(1'b1)
  ) dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_st_active(st_active),
      .i_st_grant (st_grant),
      .i_clear    (clear),
      .i_test     (test),
      .i_map_apply    (map_apply),
      .i_map_grant    (map_grant),
      .i_map_new      (map_new),
      .i_judged_live  (judged_live),
      .o_map          (map_used),
      .o_map_corrected(map_corrected),
      .o_map_event    (map_event),
      .o_map_error    (map_error),
      .i_act      (act),
      .i_wgt      (wgt),
      .o_drain    (drain)
  );

  // Stimulus before skew, one entry per cycle
  act_vec_t    act_stream [   $];
  wgt_vec_t    wgt_stream [   $];
  longint      when_stream[   $];
  longint      next_slot;
  act_vec_t    act_hist   [HIST];
  wgt_vec_t    wgt_hist   [HIST];

  // Expected results per drain lane and observed cycles per PE
  expect_t     lane_expect[   N]         [P][$];
  longint      seen_cycle [longint];
  bit          seen_valid [longint];
  mode_e       tile_mode  [int unsigned];
  bit          tile_active[longint];

  longint      cycle;
  int unsigned tile_count;
  int          passed;
  int          failed;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Record a check result
  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("check failed: %s", what);
    end
  endfunction

  // Key of one PE of one tile
  function automatic longint pe_key(input int unsigned tile, input int i, input int j);
    return (longint'(tile) * N + i) * N + j;
  endfunction

  // Product of one operand pair as the PE defines it
  function automatic logic signed [31:0] product(input logic [7:0] a, input logic [7:0] w,
                                                 input bit int4);
    if (int4) begin
      return 32'($signed(a[3:0]) * $signed(w[3:0])) + 32'($signed(a[7:4]) * $signed(w[7:4]));
    end
    return 32'($signed(a) * $signed(w));
  endfunction

  // Drive one row lane pair and one column lane pair from fetch lanes by mode
  function automatic void route(input mode_e mode, input logic [7:0] act_fetch[N],
                                input logic [7:0] wgt_fetch[N], input operand_ctrl_t ctrl,
                                input bit row_off[N], output act_vec_t a, output wgt_vec_t w);
    a = '0;
    w = '0;
    for (int i = 0; i < N; i++) begin
      for (int p = 0; p < P; p++) begin
        int src;
        bit idle;
        src  = (mode == MODE_TRIPLE) ? i / 2 : i;
        idle = (mode == MODE_TRIPLE && i % 2 == 1 && p == 1) || row_off[i];
        if (!idle) begin
          a[i][p].ctrl = ctrl;
          a[i][p].data = act_fetch[src];
        end
      end
    end
    for (int j = 0; j < N; j++) begin
      for (int p = 0; p < P; p++) begin
        int src;
        bit idle;
        src  = (mode == MODE_PERF) ? j : j / 2;
        idle = (mode == MODE_TRIPLE && j % 2 == 1 && p == 1);
        if (!idle) begin
          w[j][p] = wgt_fetch[src];
        end
      end
    end
  endfunction

  // Append one tile to the stream and compute its expected drain
  task automatic add_tile(input tile_t t);
    act_vec_t                  a;
    wgt_vec_t                  w;
    logic          [      7:0] act_fetch   [N];
    logic          [      7:0] wgt_fetch   [N];
    operand_ctrl_t             ctrl;
    logic          [ACC_W-1:0] sum         [N] [N];
    logic          [     15:0] first       [N] [N];
    bit                        active      [N] [N];
    int                        length;
    int                        bubble_left;
    int                        fed;
    longint                    last_cycle;

    length      = (t.k + t.bubbles < N) ? N : t.k + t.bubbles;
    bubble_left = length - t.k;
    fed         = 0;
    for (int i = 0; i < N; i++) begin
      for (int j = 0; j < N; j++) begin
        sum[i][j]    = '0;
        active[i][j] = 1'b0;
      end
    end

    // Feed operands with random bubbles between them, never after the last
    while (fed < t.k) begin
      bit bubble;
      bubble = (bubble_left > 0) && ($urandom_range(1, bubble_left + t.k - fed - 1) <= bubble_left);
      for (int n = 0; n < N; n++) begin
        act_fetch[n] = 8'($urandom);
        wgt_fetch[n] = 8'($urandom);
      end
      if (bubble) begin
        ctrl = '{valid: 1'b0, first: 1'($urandom), last: 1'($urandom), int4: 1'($urandom)};
        bubble_left--;
      end else begin
        ctrl = '{valid: 1'b1, first: (fed == 0), last: (fed == t.k - 1), int4: t.int4};
      end
      route(t.mode, act_fetch, wgt_fetch, ctrl, t.row_off, a, w);

      // Garble idle lanes of bubbles so that only valid can protect the sums
      if (bubble) begin
        for (int i = 0; i < N; i++) begin
          for (int p = 0; p < P; p++) begin
            a[i][p].data = 8'($urandom);
          end
        end
      end
      if (!bubble) begin
        for (int i = 0; i < N; i++) begin
          for (int j = 0; j < N; j++) begin
            if (a[i][j%2].ctrl.valid) begin
              if (fed == 0) first[i][j] = 16'(product(a[i][j%2].data, w[j][i%2], t.int4));
              sum[i][j] += product(a[i][j%2].data, w[j][i%2], t.int4);
              active[i][j] = 1'b1;
            end
          end
        end
        fed++;
      end
      act_stream.push_back(a);
      wgt_stream.push_back(w);
      when_stream.push_back(next_slot);
      last_cycle = next_slot;
      next_slot++;
    end

    // Expect each active PE on its drain lane at its fixed offset
    tile_mode[tile_count] = t.mode;
    for (int i = 0; i < N; i++) begin
      for (int j = 0; j < N; j++) begin
        tile_active[pe_key(tile_count, i, j)] = active[i][j];
        if (active[i][j]) begin
          expect_t e;
          e.tile  = tile_count;
          e.row   = i;
          e.value = sum[i][j];
          // With the self-test level high the first sum's upper half takes the swapped bytes
          if (test && st_active && st_grant) begin
            e.value += ({{16{first[i][j][15]}}, first[i][j]}
                ^ {first[i][j][7:0], first[i][j][15:8], 16'h0000})
                - {{16{first[i][j][15]}}, first[i][j]};
          end
          e.cycle = last_cycle + DRAIN_LATENCY + j / 2 + 2 * (i / 2);
          lane_expect[j][i%2].push_back(e);
        end
      end
    end
    tile_count++;
  endtask

  // Build a tile with random operands
  function automatic tile_t make_tile(input mode_e mode, input bit int4, input int k,
                                      input int bubbles, input bit partial);
    tile_t t;
    int    rows;
    t.mode    = mode;
    t.int4    = int4;
    t.k       = k;
    t.bubbles = bubbles;
    // Switch off whole output pixels, so both rows of a TRIPLE pixel
    rows      = (mode == MODE_TRIPLE) ? N / 2 : N;
    rows      = partial ? $urandom_range(1, rows - 1) : rows;
    for (int i = 0; i < N; i++) begin
      t.row_off[i] = (((mode == MODE_TRIPLE) ? i / 2 : i) >= rows);
    end
    return t;
  endfunction

  // Apply the stream with the skew of every lane
  always @(posedge clk) begin
    act_vec_t a_now;
    wgt_vec_t w_now;
    cycle <= cycle + 1;
    if (when_stream.size() > 0 && when_stream[0] < cycle + 1) begin
      $error("stimulus scheduled in the past");
    end
    if (when_stream.size() > 0 && when_stream[0] == cycle + 1) begin
      a_now = act_stream.pop_front();
      w_now = wgt_stream.pop_front();
      void'(when_stream.pop_front());
    end else begin
      a_now = '0;
      w_now = '0;
      for (int i = 0; i < N; i++) begin
        for (int p = 0; p < P; p++) begin
          a_now[i][p].data = 8'($urandom);
          w_now[i][p]      = 8'($urandom);
        end
      end
    end
    for (int h = HIST - 1; h > 0; h--) begin
      act_hist[h] = act_hist[h-1];
      wgt_hist[h] = wgt_hist[h-1];
    end
    act_hist[0] = a_now;
    wgt_hist[0] = w_now;
    for (int i = 0; i < N; i++) begin
      for (int p = 0; p < P; p++) begin
        act[i][p] <= act_hist[i/2][i][p];
        wgt[i][p] <= wgt_hist[i/2][i][p];
      end
    end
  end

  // Match every drained result against the lane's next expected one
  always @(posedge clk) begin
    if (rst_n) begin
      for (int j = 0; j < N; j++) begin
        for (int p = 0; p < P; p++) begin
          if (drain[j][p].valid) begin
            if (lane_expect[j][p].size() == 0) begin
              check(1'b0, $sformatf(
                    "unexpected result on drain lane (%0d,%0d) at cycle %0d", j, p, cycle));
            end else begin
              expect_t e;
              e = lane_expect[j][p].pop_front();
              check(drain[j][p].data == e.value && cycle == e.cycle, $sformatf(
                    "tile %0d PE (%0d,%0d): got %h at %0d, want %h at %0d",
                    e.tile,
                    e.row,
                    j,
                    drain[j][p].data,
                    cycle,
                    e.value,
                    e.cycle
                    ));
              seen_cycle[pe_key(e.tile, e.row, j)] = cycle;
              seen_valid[pe_key(e.tile, e.row, j)] = 1'b1;
            end
          end
        end
      end
    end
  end

  // Check that the copies of every output drained together on disjoint chains
  task automatic check_copies(input int unsigned tile);
    mode_e mode;
    int    rows;
    int    cols;
    mode = tile_mode[tile];
    rows = (mode == MODE_TRIPLE) ? N / 2 : N;
    cols = (mode == MODE_PERF) ? N : N / 2;
    if (mode == MODE_PERF) begin
      return;
    end
    for (int r = 0; r < rows; r++) begin
      for (int c = 0; c < cols; c++) begin
        int pe_row [3];
        int pe_col [3];
        int copies;
        bit ok;
        copies = (mode == MODE_DUAL) ? 2 : 3;
        if (mode == MODE_DUAL) begin
          pe_row = '{r, r, 0};
          pe_col = '{2 * c, 2 * c + 1, 0};
        end else begin
          pe_row = '{2 * r, 2 * r, 2 * r + 1};
          pe_col = '{2 * c, 2 * c + 1, 2 * c};
        end
        if (!tile_active[pe_key(tile, pe_row[0], pe_col[0])]) begin
          continue;
        end
        ok = 1'b1;
        for (int a = 0; a < copies; a++) begin
          ok &= seen_valid.exists(pe_key(tile, pe_row[a], pe_col[a]));
          ok &= seen_cycle[pe_key(
              tile, pe_row[a], pe_col[a]
          )] == seen_cycle[pe_key(
              tile, pe_row[0], pe_col[0]
          )];
          for (int b = a + 1; b < copies; b++) begin
            // Activation chain (i, j mod 2), weight chain (j, i mod 2), drain chain (j, i mod 2)
            ok &= !(pe_row[a] == pe_row[b] && pe_col[a] % 2 == pe_col[b] % 2);
            ok &= !(pe_col[a] == pe_col[b] && pe_row[a] % 2 == pe_row[b] % 2);
          end
        end
        check(ok, $sformatf(
              "tile %0d output (%0d,%0d) copies not aligned on disjoint chains", tile, r, c));
      end
    end
  endtask

  // Wait until every expected result has drained
  task automatic wait_drained();
    int guard;
    bit empty;
    guard = 0;
    do begin
      @(posedge clk);
      empty = (act_stream.size() == 0);
      for (int j = 0; j < N; j++) begin
        for (int p = 0; p < P; p++) begin
          empty &= (lane_expect[j][p].size() == 0);
        end
      end
      guard++;
    end while (!empty && guard < 100000);
    repeat (2 * N) @(posedge clk);
    check(empty, "all expected results drained");
  endtask

  // Clear the stimulus and expectations around a reset
  task automatic flush_expectations();
    act_stream.delete();
    wgt_stream.delete();
    when_stream.delete();
    for (int j = 0; j < N; j++) begin
      for (int p = 0; p < P; p++) begin
        lane_expect[j][p].delete();
      end
    end
    for (int h = 0; h < HIST; h++) begin
      act_hist[h] = '0;
      wgt_hist[h] = '0;
    end
  endtask

  // Feed the next tiles from a cycle in the future
  task automatic start_run();
    if (next_slot < cycle + 2) begin
      next_slot = cycle + 2;
    end
  endtask

  // Count the corrected pulses of the map copies
  int map_corrected_count;

  always @(posedge clk) begin
    if (rst_n && map_corrected) begin
      map_corrected_count++;
    end
  end

  // Plant a stuck fault in one PE, chosen by physical row and column
  int stuck_row;
  int stuck_col;
  int stuck_kind;

  for (genvar i = 0; i < N; i++) begin : g_stuck_row
    for (genvar j = 0; j < N + P; j++) begin : g_stuck_col
      always @(stuck_row, stuck_col, stuck_kind) begin
        release dut.g_row[i].g_col[j].u_pe.u_ctrl_hop.q_r;
        release dut.g_row[i].g_col[j].u_pe.u_act_hop.q_r;
        release dut.g_row[i].g_col[j].u_pe.u_wgt_hop.q_r;
        release dut.g_row[i].g_col[j].u_pe.acc_r;
        release dut.g_row[i].g_col[j].u_pe.drain_data_r;
        if (stuck_row == i && stuck_col == j) begin
          case (stuck_kind)
            0: force dut.g_row[i].g_col[j].u_pe.u_ctrl_hop.q_r = '1;
            1: force dut.g_row[i].g_col[j].u_pe.u_act_hop.q_r = 8'h5a;
            2: force dut.g_row[i].g_col[j].u_pe.u_wgt_hop.q_r = 8'h81;
            3: force dut.g_row[i].g_col[j].u_pe.acc_r = 32'hdead_beef;
            default: force dut.g_row[i].g_col[j].u_pe.drain_data_r = 32'h0bad_cafe;
          endcase
        end
      end
    end
  end

  // Write one map copy or one load register for a cycle, as an upset would
  // The value goes through a static variable, which a force may read.
  repair_map_t upset_value;

  task automatic upset_copy(input int x, input repair_map_t value);
    @(negedge clk);
    upset_value = value;
    case (x)
      0: begin
        force dut.u_map.g_class[0].u_map_copy.q_r = upset_value;
        release dut.u_map.g_class[0].u_map_copy.q_r;
      end
      1: begin
        force dut.u_map.g_class[1].u_map_copy.q_r = upset_value;
        release dut.u_map.g_class[1].u_map_copy.q_r;
      end
      2: begin
        force dut.u_map.g_class[2].u_map_copy.q_r = upset_value;
        release dut.u_map.g_class[2].u_map_copy.q_r;
      end
      default: begin
        force dut.u_map.g_class[3].u_map_copy.q_r = upset_value;
        release dut.u_map.g_class[3].u_map_copy.q_r;
      end
    endcase
  endtask

  // Write two copies in the same cycle
  task automatic upset_pair(input int x, input int y, input repair_map_t value);
    fork
      upset_copy(x, value);
      upset_copy(y, value);
    join
  endtask

  task automatic upset_load(input int x, input repair_map_t value);
    @(negedge clk);
    upset_value = value;
    case (x)
      0: begin
        force dut.u_map.g_class[0].u_map_load.q_r = {1'b1, upset_value};
        release dut.u_map.g_class[0].u_map_load.q_r;
      end
      1: begin
        force dut.u_map.g_class[1].u_map_load.q_r = {1'b1, upset_value};
        release dut.u_map.g_class[1].u_map_load.q_r;
      end
      2: begin
        force dut.u_map.g_class[2].u_map_load.q_r = {1'b1, upset_value};
        release dut.u_map.g_class[2].u_map_load.q_r;
      end
      default: begin
        force dut.u_map.g_class[3].u_map_load.q_r = {1'b1, upset_value};
        release dut.u_map.g_class[3].u_map_load.q_r;
      end
    endcase
  endtask

  // Check that every copy holds one map
  function automatic bit copies_hold(input repair_map_t value);
    bit ok;
    ok = 1'b1;
    for (int r = 0; r < P; r++) begin
      for (int c = 0; c < P; c++) begin
        ok &= (dut.class_map[r][c] == value);
      end
    end
    return ok;
  endfunction

  // Load a map through apply and grant with the array empty
  task automatic load_map(input repair_map_t value);
    @(negedge clk);
    map_new   = value;
    map_apply = 1'b1;
    map_grant = 1'b1;
    @(negedge clk);
    map_apply = 1'b0;
    map_grant = 1'b0;
    map_new   = '0;
    repeat (3) @(negedge clk);
    check(map_used == value && !map_error && copies_hold(value), $sformatf(
          "map skip %0d pair %0d loaded", value.skip, value.pair));
  endtask

  // Watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $error("watchdog expired at cycle %0d", cycle);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

  initial begin
    int          ks         [5];
    mode_e       modes      [3];
    int unsigned first_tile;
    passed     = 0;
    failed     = 0;
    stuck_row  = -1;
    stuck_col  = -1;
    stuck_kind = 0;
    map_corrected_count = 0;
    tile_count = 0;
    cycle      = 0;
    next_slot  = 0;
    ks         = '{1, 31, 32, 33, 200};
    modes      = '{MODE_PERF, MODE_DUAL, MODE_TRIPLE};
    act        = '0;
    wgt        = '0;
    clear      = 1'b0;
    test       = 1'b0;
    st_active  = 1'b0;
    st_grant   = 1'b0;
    map_apply  = 1'b0;
    judged_live = 1'b0;
    map_grant  = 1'b0;
    map_new    = '0;
    flush_expectations();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    $display("array N=%0d: reset released", N);

    // Check that the map is kept in four copies with four load registers
    // The fault tests and the copy check of the layout find the copies by these paths.
    check(chw_tb_keep_count_pkg::map_copies == 4 && chw_tb_keep_count_pkg::map_loads == 4,
          $sformatf("%0d map copies and %0d load registers kept, 4 of each expected",
                    chw_tb_keep_count_pkg::map_copies, chw_tb_keep_count_pkg::map_loads));

    // Back-to-back tiles of every K in every mode and format
    for (int f = 0; f < 2; f++) begin
      for (int m = 0; m < 3; m++) begin
        first_tile = tile_count;
        start_run();
        for (int q = 0; q < 5; q++) begin
          add_tile(make_tile(modes[m], f[0], ks[q], 0, 1'b0));
        end
        wait_drained();
        for (int unsigned t = first_tile; t < tile_count; t++) begin
          check_copies(t);
        end
        $display("back-to-back %s %s: %0d passed, %0d failed", modes[m].name(),
                 f ? "INT4" : "INT8", passed, failed);
      end
    end

    // Random tiles with bubbles and partial rows
    first_tile = tile_count;
    start_run();
    for (int t = 0; t < 24; t++) begin
      add_tile(make_tile(
               modes[$urandom_range(
                   0, 2
               )],
               1'($urandom),
               $urandom_range(
                   1, 70
               ),
               $urandom_range(
                   0, 40
               ),
               ($urandom_range(
                   0, 3) == 0)
               ));
    end
    wait_drained();
    for (int unsigned t = first_tile; t < tile_count; t++) begin
      check_copies(t);
    end
    $display("random tiles with bubbles: %0d passed, %0d failed", passed, failed);

    // Reset in the middle of a tile, then expect nothing until new tiles
    start_run();
    for (int t = 0; t < 3; t++) begin
      add_tile(make_tile(MODE_DUAL, 1'b0, 40, 5, 1'b0));
    end
    repeat (50) @(posedge clk);
    rst_n <= 1'b0;
    $display("reset at cycle %0d", cycle);
    @(posedge clk);
    flush_expectations();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3 * N) @(posedge clk);
    check(1'b1, "no result after reset");
    first_tile = tile_count;
    start_run();
    $display("new tiles from cycle %0d", next_slot);
    for (int t = 0; t < 6; t++) begin
      add_tile(make_tile(modes[t%3], 1'(t / 3), $urandom_range(1, 40), $urandom_range(0, 8), 1'b0));
    end
    wait_drained();
    for (int unsigned t = first_tile; t < tile_count; t++) begin
      check_copies(t);
    end
    $display("reset in mid-traffic: %0d passed, %0d failed", passed, failed);

    // Self-test preload, then the level high with pass-active or grant low, then the level low
    // The array registers the agreement, so each setting is made a few cycles before the tiles.
    for (int level = 3; level >= 0; level--) begin
      test = 1'(level != 0);
      st_active = (level != 2);
      st_grant = (level != 1);
      repeat (2) @(posedge clk);
      first_tile = tile_count;
      start_run();
      for (int t = 0; t < 6; t++) begin
        add_tile(make_tile(modes[t%3], 1'(t / 3), $urandom_range(1, 60), $urandom_range(0, 8),
                           1'b0));
      end
      wait_drained();
      for (int unsigned t = first_tile; t < tile_count; t++) begin
        check_copies(t);
      end
      $display("self-test level %0d, pass-active %0d, grant %0d: %0d passed, %0d failed", test,
               st_active, st_grant, passed, failed);
    end

    // A clear while pass-active and grant do not agree clears nothing
    for (int side = 0; side < 2; side++) begin
      st_active = (side == 0);
      st_grant  = (side == 1);
      first_tile = tile_count;
      start_run();
      for (int t = 0; t < 3; t++) begin
        add_tile(make_tile(MODE_DUAL, 1'b0, 40, 3, 1'b0));
      end
      repeat (60 + $urandom_range(0, 30)) @(posedge clk);
      clear <= 1'b1;
      @(posedge clk);
      clear <= 1'b0;
      wait_drained();
      for (int unsigned t = first_tile; t < tile_count; t++) begin
        check_copies(t);
      end
      $display("clear with only %s set: %0d passed, %0d failed", side ? "grant" : "pass-active",
               passed, failed);
    end
    st_active = 1'b1;
    st_grant  = 1'b1;

    // Clear in the middle of tiles, then expect nothing until new tiles
    start_run();
    for (int t = 0; t < 3; t++) begin
      add_tile(make_tile(MODE_PERF, 1'b0, 40, 3, 1'b0));
    end
    repeat (60 + $urandom_range(0, 30)) @(posedge clk);
    // The array registers the clear, so it reaches the PEs one cycle after the input. Results on
    // the drain lanes until the PEs' clear cycle are still expected.
    clear <= 1'b1;
    act_stream.delete();
    wgt_stream.delete();
    when_stream.delete();
    for (int h = 0; h < HIST; h++) begin
      act_hist[h] = '0;
      wgt_hist[h] = '0;
    end
    $display("clear at cycle %0d", cycle);
    @(posedge clk);
    clear <= 1'b0;
    @(posedge clk);
    #1;
    flush_expectations();
    repeat (3 * N) @(posedge clk);
    check(1'b1, "no result after the clear");
    first_tile = tile_count;
    start_run();
    for (int t = 0; t < 6; t++) begin
      add_tile(make_tile(modes[t%3], 1'(t / 3), $urandom_range(1, 40), $urandom_range(0, 8), 1'b0));
    end
    wait_drained();
    for (int unsigned t = first_tile; t < tile_count; t++) begin
      check_copies(t);
    end
    $display("clear in mid-traffic: %0d passed, %0d failed", passed, failed);

    // Every map gives the logical results of no map, with a stuck PE in the pair left out
    st_active = 1'b0;
    st_grant  = 1'b0;
    repeat (2 * N) @(posedge clk);
    for (int s = -1; s <= N / 2; s++) begin
      repair_map_t value;
      int          left_out;
      value.skip = (s >= 0);
      value.pair = (s >= 0) ? MAP_PAIR_W'(s) : '0;
      load_map(value);
      left_out   = (s >= 0) ? s : N / 2;
      // A run with +stuck_used plants the fault next to the pair left out, where it must show
      if ($test$plusargs("stuck_used")) begin
        left_out = (left_out == 0) ? 1 : left_out - 1;
      end
      stuck_kind = $urandom_range(0, 4);
      stuck_col  = P * left_out + $urandom_range(0, P - 1);
      stuck_row  = $urandom_range(0, N - 1);
      first_tile = tile_count;
      start_run();
      for (int t = 0; t < 3; t++) begin
        add_tile(make_tile(modes[t], 1'($urandom), $urandom_range(1, 40), $urandom_range(0, 6),
                           ($urandom_range(0, 3) == 0)));
      end
      wait_drained();
      for (int unsigned t = first_tile; t < tile_count; t++) begin
        check_copies(t);
      end
      $display("map skip %0d pair %0d, stuck kind %0d at PE (%0d,%0d): %0d passed, %0d failed",
               value.skip, value.pair, stuck_kind, stuck_row, stuck_col, passed, failed);
      stuck_row = -1;
      stuck_col = -1;
      repeat (2 * N) @(posedge clk);
      check(map_corrected_count == 0, "no corrected map copy while the map is in use");
    end

    // One upset copy or load register is corrected once and leaves the map in use
    begin
      repair_map_t value;
      repair_map_t other;
      value.skip = 1'b1;
      value.pair = MAP_PAIR_W'($urandom_range(0, N / 2 - 1));
      load_map(value);
      for (int x = 0; x < P * P; x++) begin
        for (int path = 0; path < 2; path++) begin
          other = value ^ repair_map_t'($urandom_range(1, (1 << $bits(repair_map_t)) - 1));
          map_corrected_count = 0;
          if (path == 0) begin
            upset_copy(x, other);
          end else begin
            upset_load(x, other);
          end
          repeat (4) @(negedge clk);
          check(map_corrected_count == 1 && map_used == value && !map_error && copies_hold(value),
                $sformatf("upset of %s %0d corrected once (%0d pulses)",
                          path ? "load register" : "copy", x, map_corrected_count));
        end
      end
      $display("map copy and load register upsets: %0d passed, %0d failed", passed, failed);

      // Two copies upset alike leave no majority until the next load
      other = value ^ repair_map_t'($urandom_range(1, (1 << $bits(repair_map_t)) - 1));
      upset_pair(0, 3, other);
      repeat (10) @(negedge clk);
      check(map_error, "two upset copies reported as a map error");
      load_map(value);
      check(!map_error, "a load ends the map error");
      $display("two copies upset: %0d passed, %0d failed", passed, failed);

      // Load nothing while apply and grant disagree
      other = value ^ repair_map_t'($urandom_range(1, (1 << $bits(repair_map_t)) - 1));
      map_corrected_count = 0;
      for (int side = 0; side < 2; side++) begin
        @(negedge clk);
        map_new   = other;
        map_apply = (side == 0);
        map_grant = (side == 1);
        repeat (6) @(negedge clk);
        check(map_used == value && copies_hold(value) && map_corrected_count == 0, $sformatf(
              "no load with only %s set", side ? "grant" : "apply"));
      end
      map_apply = 1'b0;
      map_grant = 1'b0;
      $display("load under agreement only: %0d passed, %0d failed", passed, failed);

      // Clear the map on reset
      rst_n <= 1'b0;
      repeat (2) @(posedge clk);
      rst_n <= 1'b1;
      repeat (3) @(negedge clk);
      check(map_used == '0 && copies_hold('0) && !map_error, "reset clears the map");
      $display("map reset: %0d passed, %0d failed", passed, failed);
    end

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
