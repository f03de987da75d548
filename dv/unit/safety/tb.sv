// Safety unit testbench

module tb;
  import chw_pkg::*;
  import chw_safety_pkg::*;
  import chw_selftest_sig_pkg::*;

  parameter bit ENABLE_TRIPLE = 1'b1;
  parameter bit ENABLE_INT4 = 1'b1;

  localparam int N = 32;
  localparam int P = CHAIN_PAR;
  localparam int SUBPASSES = ENABLE_TRIPLE ? 6 : 3;
  localparam int TILES = SUBPASSES * 16;
  localparam int OPERANDS = TILES * 32;
  localparam int CLEAR_AFTER = 16;
  localparam int CLEAR_AT = 40;
  localparam int FED = OPERANDS + 32;
  localparam int WATCHDOG_CYCLES = 600000;
  localparam logic [31:0] POLY = 32'h0040_0007;
  // Mode that a pending map change holds the tiles at
  localparam mode_e HOLD_MODE = ENABLE_TRIPLE ? MODE_TRIPLE : MODE_DUAL;

  logic                                                clk = 1'b0;
  logic                                                rst_n = 1'b0;
  longint                                              cycle = 0;
  int                                                  passed = 0;
  int                                                  failed = 0;

  // Register side
  safety_cfg_t                                         cfg;
  logic                                                st_start = 1'b0;
  logic                                                rate_restart = 1'b0;
  logic                                                rad_alert = 1'b0;
  logic             [            31:0]                 alert_holdoff = 32'd0;
  selftest_status_t                                    status;
  logic             [            31:0]                 sig;
  logic                                                busy;
  logic             [            31:0]                 sweeps;
  logic                                                st_fail;
  fault_event_t                                        st_fault;

  // Command processor side
  logic                                                job_active = 1'b0;
  logic                                                job_queued = 1'b0;
  logic                                                job_block;
  mode_e                                               policy_mode;
  logic             [            31:0]                 scrub_interval;
  logic                                                scrub_sweep = 1'b0;

  // Array and checker
  logic                                                st_active;
  logic                                                st_request;
  logic                                                st_grant = 1'b0;
  logic                                                st_owned;
  logic                                                drop_grant = 1'b0;
  logic                                                st_clear;
  logic                                                check_clear;
  act_lane_t        [           N-1:0][    P-1:0]      array_act;
  logic             [           N-1:0][    P-1:0][7:0] array_wgt;
  logic                                                st_test;
  act_lane_t        [           N-1:0][    P-1:0]      st_act;
  logic             [           N-1:0][    P-1:0][7:0] st_wgt;
  logic                                                st_tag_valid;
  tile_tag_t                                           st_tag;
  logic                                                st_abort;
  drain_lane_t      [           N-1:0][    P-1:0]      drain_lanes;
  logic                                                drain_idle;
  logic                                                pix_valid;
  pix_hdr_t                                            pix;
  logic             [           N-1:0][ACC_W-1:0]      pix_acc;
  logic                                                pix_ready;
  logic                                                credit_return;
  logic                                                retire;
  logic                                                rewind;
  logic                                                fault_valid;
  fault_event_t                                        fault;
  logic                                                replay;
  logic                                                escalate;
  mode_e                                               escalate_mode;
  logic                                                uncorrectable;
  logic             [VOTE_COUNT_W-1:0]                 vote_corrected;

  // Testbench overrides of the checker outputs
  logic                                                hold_credits = 1'b0;
  logic                                                tb_fault = 1'b0;
  logic                                                fault_to_unit;
  int                                                  drop_tag_seq = -1;
  int                                                  move_tag_seq = -1;
  logic             [       PIX_W-1:0]                 move_tag_base = '0;
  logic                                                checker_tag_valid;
  tile_tag_t                                           checker_tag;
  logic                                                flip_drain = 1'b0;
  drain_lane_t      [           N-1:0][    P-1:0]      checker_drain;

  // Repair side
  repair_cfg_t                                         repair_cfg = '0;
  repair_status_t                                      repair_status;
  repair_event_t                                       repair_event;
  pass_report_t                                        st_report;
  logic                                                cpl_valid = 1'b0;
  logic             [    JOB_ID_W-1:0]                 cpl_id = '0;
  logic                                                map_apply;
  repair_map_t                                         map_new;
  repair_map_t                                         array_map;
  logic                                                map_error;
  logic                                                map_corrected = 1'b0;

  always #5 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  chw_safety #(
      .N            (N),
      .ENABLE_TRIPLE(ENABLE_TRIPLE),
      .ENABLE_INT4  (ENABLE_INT4)
  ) dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_cfg            (cfg),
      .i_selftest_start (st_start),
      .i_rate_restart   (rate_restart),
      .i_rad_alert_sync (rad_alert),
      .i_alert_holdoff  (alert_holdoff),
      .o_selftest_status(status),
      .o_selftest_sig   (sig),
      .o_selftest_busy  (busy),
      .o_scrub_sweeps   (sweeps),
      .o_selftest_fail  (st_fail),
      .o_selftest_fault (st_fault),
      .i_job_queued     (job_queued),
      .i_job_active     (job_active),
      .i_compute_idle   (drain_idle),
      .o_job_block      (job_block),
      .o_policy_mode    (policy_mode),
      .o_st_request     (st_request),
      .i_st_grant       (st_grant),
      .o_scrub_interval (scrub_interval),
      .i_scrub_sweep    (scrub_sweep),
      .o_st_active      (st_active),
      .o_st_clear       (st_clear),
      .o_st_test        (st_test),
      .o_st_act         (st_act),
      .o_st_wgt         (st_wgt),
      .o_st_tag_valid   (st_tag_valid),
      .o_st_tag         (st_tag),
      .o_st_abort       (st_abort),
      .i_drain_idle     (drain_idle),
      .i_pix_valid      (pix_valid),
      .i_pix            (pix),
      .i_pix_acc        (pix_acc),
      .o_pix_ready      (pix_ready),
      .i_credit_return  (credit_return && !hold_credits),
      .i_retire         (retire),
      .i_rewind         (rewind),
      .i_fault_valid    (fault_to_unit),
      .i_fault          (fault),
      .i_escalate       (escalate),
      .i_uncorrectable  (uncorrectable),
      .i_vote_corrected (vote_corrected),
      .i_repair_cfg     (repair_cfg),
      .o_repair_status  (repair_status),
      .o_repair_event   (repair_event),
      .o_selftest_report(st_report),
      .i_cpl_valid      (cpl_valid),
      .i_cpl_id         (cpl_id),
      .o_map_apply      (map_apply),
      .o_map_new        (map_new),
      .i_map            (array_map),
      .i_map_error      (map_error),
      .i_map_corrected  (map_corrected)
  );

  assign fault_to_unit = st_active ? fault_valid : tb_fault;

  // Grant the array as the command processor does, while no job runs
  always @(posedge clk) begin
    if (!rst_n) begin
      st_grant <= 1'b0;
    end else begin
      st_grant <= st_request && (st_grant || !job_active) && !drop_grant;
    end
  end

  // Steer the lanes and the checker's clear as the top level does, with idle feeder lanes
  chw_safety_steer #(
      .N(N)
  ) u_steer (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_st_active  (st_active),
      .i_st_grant   (st_grant),
      .o_owned      (st_owned),
      .i_feed_act   ('0),
      .i_feed_wgt   ('0),
      .i_st_act     (st_act),
      .i_st_wgt     (st_wgt),
      .o_act        (array_act),
      .o_wgt        (array_wgt),
      .i_clear      (st_clear),
      .o_check_clear(check_clear)
  );

  // Model the physical array's map: the copies load the requested map while the apply level and
  // the grant agree, two cycles later, through a load register as the array's load path does
  localparam int PAIRS = N / 2;
  logic        map_load_r = 1'b0;
  repair_map_t map_load_value_r = '0;
  repair_map_t map_copy_r = '0;
  logic        map_broken = 1'b0;
  logic        map_error_r = 1'b0;
  int          map_loads = 0;
  int          map_loads_busy = 0;
  bit          map_changed_busy = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      map_load_r  <= 1'b0;
      map_copy_r  <= '0;
      map_error_r <= 1'b0;
    end else begin
      map_load_r <= map_apply && st_grant;
      map_load_value_r <= map_new;
      if (map_load_r) begin
        map_copy_r  <= map_load_value_r;
        map_error_r <= 1'b0;
        map_loads++;
        // The array must be empty when the copies change
        if (map_load_value_r != map_copy_r && (!drain_idle || st_tag_valid)) begin
          map_loads_busy++;
          $display("map load with the array busy at cycle %0d, state %s", cycle,
                   dut.state_r.name());
        end
      end else if (map_broken) begin
        map_error_r <= 1'b1;
      end
    end
  end

  assign array_map = map_copy_r;
  assign map_error = map_error_r;

  // Logical pair computed on a physical pair under the array's map, or -1 where it computes none
  function automatic int logical_of(input int q, input repair_map_t m);
    if (!m.skip || int'(m.pair) >= PAIRS) return (q < PAIRS) ? q : -1;
    if (q < int'(m.pair)) return q;
    if (q == int'(m.pair)) return -1;
    return q - 1;
  endfunction

  // Permanent faults planted by physical pair: a drain lane bit of one column held at one
  int fault_pair[2] = '{-1, -1};
  int fault_column = 1;
  int fault_parity = 0;
  int fault_bit = 3;
  // Planted faults that show only while a trial map is loaded
  bit fault_trial_only = 1'b0;

  // An activation register bit held at one in one PE of row 4, planted by physical pair
  // The bad byte walks on along the chain, so the pairs to the right of it fail as well.
  localparam int ACT_FAULT_ROW = 4;
  int act_fault_pair = -1;
  int act_fault_logical;

  assign act_fault_logical = (act_fault_pair >= 0) ? logical_of(act_fault_pair, map_copy_r) : -1;

  for (genvar q = 0; q < PAIRS; q++) begin : g_act_fault
    always @(act_fault_logical) begin
      if (act_fault_logical == q) begin
        force u_array.g_row[ACT_FAULT_ROW].g_col[2*q].u_pe.u_act_hop.q_r[2] = 1'b1;
      end else begin
        release u_array.g_row[ACT_FAULT_ROW].g_col[2*q].u_pe.u_act_hop.q_r[2];
      end
    end
  end

  // Flip bit 5 of drain lane (0, 0) on its way into the checker, and hold the planted bits
  always_comb begin
    checker_drain = drain_lanes;
    checker_drain[0][0].data[5] = drain_lanes[0][0].data[5] ^ flip_drain;
    for (int f = 0; f < 2; f++) begin
      if (fault_pair[f] >= 0 && logical_of(
              fault_pair[f], map_copy_r
          ) >= 0 && (!fault_trial_only || map_copy_r.skip)) begin
        automatic int column = 2 * logical_of(fault_pair[f], map_copy_r) + fault_column;
        if (checker_drain[column][fault_parity].valid) begin
          checker_drain[column][fault_parity].data[fault_bit] = 1'b1;
        end
      end
    end
  end

  // Lose one tag, or move one tile to another pixel base, on the way into the checker
  always_comb begin
    checker_tag_valid = st_tag_valid;
    checker_tag = st_tag;
    if (st_tag_valid && int'(st_tag.seq) == drop_tag_seq) checker_tag_valid = 1'b0;
    if (st_tag_valid && int'(st_tag.seq) == move_tag_seq) checker_tag.pixel_base = move_tag_base;
  end

  chw_array #(
      .N          (N),
      .ENABLE_INT4(ENABLE_INT4)
  ) u_array (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_map_apply(1'b0),
      .i_map_grant(1'b0),
      .i_map_new('0),
      .o_map(),
      .o_map_corrected(),
      .o_map_error(),
      .i_st_active(st_active),
      .i_st_grant (st_grant),
      .i_clear    (st_clear),
      .i_test     (st_test),
      .i_act      (array_act),
      .i_wgt      (array_wgt),
      .o_drain    (drain_lanes)
  );

  // Trail the newest self-test tag's epoch by nearly half its range, where the floors drop nothing
  logic [EPOCH_W-1:0] floor_epoch;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      floor_epoch <= '0;
    end else if (st_tag_valid) begin
      floor_epoch <= st_tag.epoch - EPOCH_W'((1 << (EPOCH_W - 1)) - 1);
    end
  end

  chw_drain #(
      .N            (N),
      .ENABLE_TRIPLE(ENABLE_TRIPLE)
  ) u_drain (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_map_corrected(1'b0),
      .i_abort         (st_abort && st_owned),
      .i_clear         (check_clear),
      .i_layer_id      ({2{16'h1234}}),
      .i_epoch_floor   ({2{floor_epoch}}),
      .o_idle          (drain_idle),
      .i_drain         (checker_drain),
      .i_tag_valid     (checker_tag_valid),
      .i_tag           (checker_tag),
      .o_pix_valid     (pix_valid),
      .o_pix           (pix),
      .o_pix_acc       (pix_acc),
      .i_pix_ready     (pix_ready),
      .o_credit_return (credit_return),
      .o_retire        (retire),
      .o_retire_ctx    (),
      .o_rewind        (rewind),
      .o_rewind_ctx    (),
      .o_fault_valid   (fault_valid),
      .o_fault         (fault),
      .o_replay        (replay),
      .o_escalate      (escalate),
      .o_escalate_ctx  (),
      .o_escalate_mode (escalate_mode),
      .o_uncorrectable (uncorrectable),
      .o_vote_corrected(vote_corrected)
  );

  // Checks
  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("FAIL %s", what);
    end
  endtask

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("FAIL watchdog expired");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

  // Reference model of the pass, written from the self-test specification
  logic [31:0] gen_act         [  FED];
  logic [31:0] gen_wgt         [  FED];
  logic [31:0] exp_sig         [    6];
  logic [31:0] exp_trial_sig;
  logic [31:0] exp_pair_regular[PAIRS];
  logic [31:0] exp_pair_trial  [PAIRS];
  int          exp_faults      [    6];
  int          exp_corrected   [    6];

  function automatic logic [31:0] step(input logic [31:0] x, input logic [31:0] d);
    return {x[30:0], 1'b0} ^ (x[31] ? POLY : 32'h0) ^ d;
  endfunction

  function automatic logic [7:0] window(input logic [31:0] x, input int shift);
    logic [7:0] b;
    for (int k = 0; k < 8; k++) b[k] = x[(shift+k)%32];
    return b;
  endfunction

  function automatic mode_e mode_of_tile(input int t);
    int s = t / 16;
    if (t < 0) return MODE_PERF;
    if (s == 0) return MODE_PERF;
    if (s <= 2) return MODE_DUAL;
    return MODE_TRIPLE;
  endfunction

  // Operand g of the pass counts the clear tile's 32 operands after tile 15, which is tile -1 here
  function automatic int tile_of_op(input int g);
    if (g < 32 * CLEAR_AFTER) return g / 32;
    if (g < 32 * (CLEAR_AFTER + 1)) return -1;
    return g / 32 - 1;
  endfunction

  function automatic int op_of(input int t, input int n);
    return (t < CLEAR_AFTER) ? 32 * t + n : 32 * (t + 1) + n;
  endfunction

  // Last operand of every tile, by the tile number modulo 8
  logic [7:0] corner_act[8] = '{8'h80, 8'h88, 8'h80, 8'h87, 8'h7F, 8'h78, 8'h7F, 8'h77};
  logic [7:0] corner_wgt[8] = '{8'h80, 8'h88, 8'h7F, 8'h78, 8'h80, 8'h87, 8'h7F, 8'h77};

  // Odd tiles are INT4 tiles where the INT4 path is built, and the clear tile is INT8
  function automatic bit int4_tile(input int t);
    return ENABLE_INT4 && (t >= 0) && (t % 2 == 1);
  endfunction

  // Multiply two bytes, or their nibble pairs for an INT4 operand
  function automatic int product(input logic [7:0] a, input logic [7:0] w, input bit int4);
    if (!int4) return int'($signed(a)) * int'($signed(w));
    return int'($signed(
        a[3:0]
    )) * int'($signed(
        w[3:0]
    )) + int'($signed(
        a[7:4]
    )) * int'($signed(
        w[7:4]
    ));
  endfunction

  function automatic int data_index(input int t, input int copy);
    int s = (t < 0) ? 0 : t / 16;
    int u = t % 16;
    if (s == 2 || s == 5) return copy;
    if (s == 4) return (copy == u % 3) ? 1 : 0;
    return 0;
  endfunction

  // Byte and idle flag of an activation lane for operand g
  function automatic void act_lane(input int g, input int i, input int p, output bit idle,
                                   output logic [7:0] value);
    int t = tile_of_op(g);
    mode_e m = mode_of_tile(t);
    int x;
    int copy;
    idle = 1'b0;
    case (m)
      MODE_PERF: begin
        x = i;
        copy = 0;
      end
      MODE_DUAL: begin
        x = i;
        copy = p;
      end
      default: begin
        idle = (i % 2 == 1) && (p == 1);
        x = i / 2;
        copy = (i % 2 == 1) ? 2 : p;
      end
    endcase
    value = idle ? 8'd0 : window(gen_act[g], x + 11 * data_index(t, copy));
    if (!idle && g % 32 == 31) value = corner_act[(t<0)?0 : t%8];
  endfunction

  function automatic void wgt_lane(input int g, input int j, input int p, output bit idle,
                                   output logic [7:0] value);
    int t = tile_of_op(g);
    mode_e m = mode_of_tile(t);
    int y;
    int copy;
    idle = 1'b0;
    case (m)
      MODE_PERF: begin
        y = j;
        copy = 0;
      end
      MODE_DUAL: begin
        y = j / 2;
        copy = j % 2;
      end
      default: begin
        idle = (j % 2 == 1) && (p == 1);
        y = j / 2;
        copy = (p == 1) ? 2 : j % 2;
      end
    endcase
    value = idle ? 8'd0 : window(gen_wgt[g], y + 11 * data_index(t, copy));
    if (!idle && g % 32 == 31) value = corner_wgt[(t<0)?0 : t%8];
  endfunction

  // Compute the accumulators of every PE for one tile
  function automatic void tile_acc(input int t, output logic [31:0] acc[N][N],
                                   output bit live[N][N]);
    for (int i = 0; i < N; i++) begin
      for (int j = 0; j < N; j++) begin
        bit a_idle;
        bit w_idle;
        logic [7:0] a;
        logic [7:0] w;
        int sum = 0;
        logic [15:0] first;
        act_lane(op_of(t, 0), i, j % 2, a_idle, a);
        live[i][j] = !a_idle;
        for (int n = 0; n < 32; n++) begin
          act_lane(op_of(t, n), i, j % 2, a_idle, a);
          wgt_lane(op_of(t, n), j, i % 2, w_idle, w);
          sum += product(a, w, int4_tile(t));
          if (n == 0) first = 16'(product(a, w, int4_tile(t)));
        end
        // From sub-pass 1 on, the first sum's upper half takes the first product's bytes
        // swapped, by exclusive or
        acc[i][j] = 32'(sum);
        if (t >= 16) begin
          acc[i][j] += ({{16{first[15]}}, first} ^ {first[7:0], first[15:8], 16'h0000})
              - {{16{first[15]}}, first};
        end
      end
    end
  endfunction

  // Compute every sub-pass signature from the patterns and the checker's rules
  function automatic void build_model();
    logic [31:0] pix_sig[7];
    logic [31:0] ver_sig[7];
    gen_act[0] = 32'h1C3A_5F27;
    gen_wgt[0] = 32'h8B6D_0E93;
    for (int g = 1; g < FED; g++) begin
      gen_act[g] = step(gen_act[g-1], 0);
      gen_wgt[g] = step(gen_wgt[g-1], 0);
    end
    foreach (pix_sig[s]) begin
      pix_sig[s] = 32'hFFFF_FFFF;
      ver_sig[s] = 32'hFFFF_FFFF;
    end
    foreach (exp_faults[s]) begin
      exp_faults[s] = 0;
      exp_corrected[s] = 0;
    end
    for (int q = 0; q < PAIRS; q++) begin
      exp_pair_regular[q] = 32'hFFFF_FFFF;
      exp_pair_trial[q]   = 32'hFFFF_FFFF;
    end
    for (int t = 0; t < TILES; t++) begin
      logic [31:0] acc[N][N];
      bit live[N][N];
      mode_e m = mode_of_tile(t);
      int s = t / 16;
      // Tiles 12 to 15 form the trial part, with signature registers of their own
      int slot = (t >= 12 && t < 16) ? 6 : t / 16;
      int rows = (m == MODE_TRIPLE) ? N / 2 : N;
      int chans = (m == MODE_PERF) ? N : N / 2;
      logic [31:0] out[N][N];
      bit found = 1'b0;
      int miss_row = 0;
      int miss_col = 0;
      int miss_count = 0;
      int corrected = 0;
      tile_acc(t, acc, live);
      for (int r = 0; r < rows; r++) begin
        int row_misses = 0;
        int row_first = 0;
        for (int c = 0; c < chans; c++) begin
          bit miss = 1'b0;
          case (m)
            MODE_PERF: out[r][c] = acc[r][c];
            MODE_DUAL: begin
              out[r][c] = acc[r][2*c];
              miss = acc[r][2*c] != acc[r][2*c+1];
            end
            default: begin
              logic [31:0] x = acc[2*r][2*c];
              logic [31:0] y = acc[2*r][2*c+1];
              logic [31:0] z = acc[2*r+1][2*c];
              int pairs = int'(x == y) + int'(x == z) + int'(y == z);
              out[r][c] = (x & y) | (x & z) | (y & z);
              miss = (pairs == 0);
              if (pairs == 1) corrected++;
            end
          endcase
          if (miss) begin
            if (row_misses == 0) row_first = c;
            row_misses++;
          end
        end
        if (!found && row_misses != 0) begin
          found = 1'b1;
          miss_row = r;
          miss_col = row_first;
          miss_count = row_misses;
        end
      end
      if (found) exp_faults[s]++;
      exp_corrected[s] += found ? 0 : corrected;
      if (found) begin
        logic [31:0] word = {
          4'h2,
          1'b1,
          1'b0,
          1'b0,
          7'd0,
          2'(m),
          5'(miss_row),
          5'(miss_col),
          6'((miss_count - 1 > 63) ? 63 : miss_count - 1)
        };
        ver_sig[slot] = step(step(ver_sig[slot], word), {16'd0, 16'(t)});
      end else begin
        ver_sig[slot] = step(ver_sig[slot], {4'h1, 28'(corrected)});
        for (int r = 0; r < rows; r++) begin
          pix_sig[slot] = step(pix_sig[slot],
                               {16'(t), 4'(t % 16), 2'b00, 2'(m), 2'b00, 1'(r == rows - 1), 5'(r)});
          for (int c = 0; c < N; c++) begin
            pix_sig[slot] = step(pix_sig[slot], (c < chans) ? out[r][c] : 32'h0);
          end
          // Each column pair of a PERF pixel steps its own register by its two lanes
          if (m == MODE_PERF) begin
            for (int q = 0; q < PAIRS; q++) begin
              if (slot == 6) begin
                exp_pair_trial[q] = step(step(exp_pair_trial[q], out[r][2*q]), out[r][2*q+1]);
              end else begin
                exp_pair_regular[q] = step(step(exp_pair_regular[q], out[r][2*q]), out[r][2*q+1]);
              end
            end
          end
        end
      end
    end
    foreach (exp_sig[s]) exp_sig[s] = pix_sig[s] ^ ver_sig[s];
    exp_trial_sig = pix_sig[6] ^ ver_sig[6];
  endfunction

  // Lane monitor: row 0 defines the operand order, every other lane follows its skew
  // The clear step flushes the clear tile's operands still in the generator's skew history.
  longint clear_tile_at;
  longint flush_at;

  function automatic bit flushed(input int g, input int h);
    int op = (g >= 0) ? g : h;
    return op >= 0 && tile_of_op(op) < 0 && flush_at >= 0 && cycle > flush_at;
  endfunction

  int    row0_op[longint];
  int    row0_hold[longint];
  int    holds_seen;
  int    next_op;
  bit    lane_checking = 1'b0;
  int    lane_errors;
  int    tag_errors;
  int    tags_seen;

  always @(posedge clk) begin
    if (rst_n && lane_checking) begin
      if (dut.clear_late_r && flush_at < 0) flush_at = cycle;
      if (st_act[0][0].ctrl.valid) begin
        row0_op[cycle] = next_op;
        if (st_act[0][0].ctrl.first != (next_op % 32 == 0)
            || st_act[0][0].ctrl.last != (next_op % 32 == 31)
            || st_act[0][0].ctrl.int4 != int4_tile(
                tile_of_op(next_op)
            )) begin
          lane_errors++;
        end
        if (st_tag_valid != (next_op % 32 == 0 && tile_of_op(next_op) >= 0)) begin
          tag_errors++;
        end
        if (next_op == 32 * CLEAR_AFTER) clear_tile_at = cycle;
        if (st_tag_valid) begin
          automatic int t = tile_of_op(next_op);
          automatic tile_tag_t e = '0;
          e.epoch = 4'(t % 16);
          e.seq = 16'(t);
          e.mode = mode_of_tile(t);
          e.band_width = (e.mode == MODE_PERF) ? 6'd32 : 6'd16;
          e.channels = e.band_width;
          e.pixels = (e.mode == MODE_TRIPLE) ? 6'd16 : 6'd32;
          e.pixel_base = 20'(64 * t);
          tags_seen++;
          if (st_tag != e) tag_errors++;
        end
        next_op++;
      end else if (st_act[0][0].ctrl.first || st_act[0][0].ctrl.last) begin
        // A hold slot shows the next operand's bytes with valid low, in the middle of a tile
        row0_op[cycle]   = -1;
        row0_hold[cycle] = next_op;
        holds_seen++;
        if (next_op % 32 != 16 || !st_act[0][0].ctrl.first || !st_act[0][0].ctrl.last
            || st_act[0][0].ctrl.int4 != int4_tile(
                tile_of_op(next_op)
            )) begin
          lane_errors++;
        end
        if (st_tag_valid) tag_errors++;
      end else begin
        row0_op[cycle] = -1;
        if (st_tag_valid) tag_errors++;
      end
      for (int i = 0; i < N; i++) begin
        for (int p = 0; p < P; p++) begin
          automatic longint at = cycle - i / 2;
          automatic int g = row0_op.exists(at) ? row0_op[at] : -1;
          automatic int h = row0_hold.exists(at) ? row0_hold[at] : -1;
          automatic bit idle;
          automatic logic [7:0] value;
          if (flushed(g, h)) begin
            if (st_act[i][p].ctrl != '0) lane_errors++;
          end else if (h >= 0) begin
            act_lane(h, i, p, idle, value);
            if (st_act[i][p].data != value || st_act[i][p].ctrl.valid
                || st_act[i][p].ctrl.first != !idle || st_act[i][p].ctrl.last != !idle
                || st_act[i][p].ctrl.int4 != (!idle && int4_tile(
                    tile_of_op(h)
                ))) begin
              lane_errors++;
            end
          end else if (g < 0) begin
            if (st_act[i][p] != '0) lane_errors++;
          end else begin
            act_lane(g, i, p, idle, value);
            if (st_act[i][p].data != value || st_act[i][p].ctrl.valid == idle
                || st_act[i][p].ctrl.first != (!idle && g % 32 == 0)
                || st_act[i][p].ctrl.last != (!idle && g % 32 == 31)
                || st_act[i][p].ctrl.int4 != (!idle && int4_tile(
                    tile_of_op(g)
                ))) begin
              lane_errors++;
            end
          end
          at = cycle - i / 2;
          g  = row0_op.exists(at) ? row0_op[at] : -1;
          h  = row0_hold.exists(at) ? row0_hold[at] : -1;
          if (flushed(g, h)) begin
            // The generator's flush clears the flags, and the bytes behind them run out
          end else if (h >= 0) begin
            wgt_lane(h, i, p, idle, value);
            if (st_wgt[i][p] != value) lane_errors++;
          end else if (g < 0) begin
            if (st_wgt[i][p] != '0) lane_errors++;
          end else begin
            wgt_lane(g, i, p, idle, value);
            if (st_wgt[i][p] != value) lane_errors++;
          end
        end
      end
    end
  end

  logic [N-1:0][N-1:0] pe_clear;
  logic [N-1:0][N-1:0] pe_test;
  logic [N-1:0][N-1:0] pe_hop;
  logic [N-1:0][N-1:0] pe_prod;
  logic [N-1:0][N-1:0] pe_drain;

  for (genvar i = 0; i < N; i++) begin : g_probe_row
    for (genvar j = 0; j < N; j++) begin : g_probe_col
      assign pe_clear[i][j] = u_array.g_row[i].g_col[j].u_pe.i_clear;
      assign pe_test[i][j]  = u_array.g_row[i].g_col[j].u_pe.i_test;
      assign pe_hop[i][j]   = u_array.g_row[i].g_col[j].u_pe.ctrl_r.valid;
      assign pe_prod[i][j]  = u_array.g_row[i].g_col[j].u_pe.prod_valid_r;
      assign pe_drain[i][j] = u_array.g_row[i].g_col[j].u_pe.drain_valid_r;
    end
  end

  // Record the clear step: its cycle and what it finds in flight
  longint pe_clear_at;
  longint check_clear_at;
  int     clears_seen;
  int     hops_live;
  int     products_live;
  int     drains_live;
  int     drains_moving;
  bit     checker_busy;
  bit     test_at_clear;

  always @(posedge clk) begin
    if (rst_n && lane_checking) begin
      if (u_array.g_row[0].g_col[0].u_pe.i_clear) begin
        clears_seen++;
        pe_clear_at = cycle;
        hops_live = 0;
        products_live = 0;
        drains_live = 0;
        drains_moving = 0;
        test_at_clear = 1'b0;
        for (int i = 0; i < N; i++) begin
          for (int j = 0; j < N; j++) begin
            if (!probe_pe_clear(i, j)) clears_seen = clears_seen + 1000;
            if (probe_pe_test(i, j)) test_at_clear = 1'b1;
          end
        end
        count_live(hops_live, products_live, drains_live, drains_moving);
        checker_busy = !drain_idle;
      end
      if (check_clear) check_clear_at = cycle;
    end
  end

  // Read the state of one PE by its place
  function automatic bit probe_pe_clear(input int i, input int j);
    return pe_clear[i][j];
  endfunction

  function automatic bit probe_pe_test(input int i, input int j);
    return pe_test[i][j];
  endfunction

  task automatic count_live(inout int hops, inout int products, inout int drains, inout int moving);
    for (int i = 0; i < N; i++) begin
      for (int j = 0; j < N; j++) begin
        hops += pe_hop[i][j];
        products += pe_prod[i][j];
        drains += pe_drain[i][j];
        if (i >= 2) moving += pe_drain[i][j];
      end
    end
  endtask

  // Count the checker's replays and escalations
  int escalates_seen;
  int replays_seen;

  always @(posedge clk) begin
    if (rst_n && st_active) begin
      if (escalate) escalates_seen++;
      if (replay) replays_seen++;
    end
  end

  // Reset and register defaults
  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic default_cfg();
    cfg.selftest_periodic    = 1'b0;
    cfg.selftest_interval    = SELFTEST_INTERVAL_RESET;
    cfg.scrub_interval       = SCRUB_INTERVAL_RESET;
    cfg.scrub_interval_alert = SCRUB_INTERVAL_ALERT_RESET;
    cfg.fault_window         = FAULT_WINDOW_RESET;
    cfg.fault_threshold      = FAULT_THRESHOLD_RESET;
  endtask

  task automatic pulse_start();
    @(negedge clk);
    st_start = 1'b1;
    @(negedge clk);
    st_start = 1'b0;
  endtask

  // Start a pass, wait for its end and note whether it reported a failure
  task automatic start_and_wait(output longint length, output bit report_fail,
                                input bit pulse = 1'b1);
    longint start_at;
    if (pulse) pulse_start();
    while (!st_active) @(posedge clk);
    start_at = cycle;
    report_fail = 1'b0;
    while (st_active) begin
      @(posedge clk);
      if (st_fail) report_fail = 1'b1;
    end
    length = cycle - start_at;
    repeat (2) begin
      @(posedge clk);
      if (st_fail) report_fail = 1'b1;
    end
  endtask

  // Run one pass from a start pulse and check it against the model
  task automatic run_pass(input string name, output longint length, input bit pulse = 1'b1);
    bit report_fail;
    lane_errors = 0;
    tag_errors = 0;
    tags_seen = 0;
    next_op = 0;
    holds_seen = 0;
    row0_op.delete();
    row0_hold.delete();
    clear_tile_at = -1;
    flush_at = -1;
    clears_seen = 0;
    pe_clear_at = -1;
    check_clear_at = -1;
    lane_checking = 1'b1;
    start_and_wait(length, report_fail, pulse);
    lane_checking = 1'b0;
    $display("%s: pass of %0d cycles, %0d operands, %0d tags", name, length, next_op, tags_seen);
    check(length <= 4096, $sformatf("%s: pass within 4,096 cycles (%0d)", name, length));
    check(next_op == FED, $sformatf("%s: every operand fed (%0d)", name, next_op));
    check(holds_seen == TILES + 1, $sformatf(
          "%s: one hold slot per tile and the clear tile (%0d)", name, holds_seen));
    check(lane_errors == 0, $sformatf(
          "%s: chain lanes match the specification (%0d errors)", name, lane_errors));
    $display(
        "%s: clear %0d cycles after the clear tile's first slot, %0d operand hops, %0d products, %0d drain results (%0d below row 1) live, checker %s",
        name, pe_clear_at - clear_tile_at, hops_live, products_live, drains_live, drains_moving,
        checker_busy ? "busy" : "idle");
    check(clears_seen == 1 && pe_clear_at - clear_tile_at == CLEAR_AT, $sformatf(
          "%s: one clear of every PE, %0d cycles after the clear tile's first slot (%0d, %0d)",
          name,
          CLEAR_AT,
          clears_seen,
          pe_clear_at - clear_tile_at
          ));
    check(
        check_clear_at == pe_clear_at, $sformatf(
        "%s: checker cleared in the cycle of the PEs (%0d, %0d)", name, check_clear_at, pe_clear_at
        ));
    check(hops_live > 0 && products_live > 0 && drains_moving > 0 && checker_busy && !test_at_clear,
          $sformatf(
          "%s: operands, products and drain results in flight at the clear, preload off", name));
    check(tag_errors == 0 && tags_seen == TILES, $sformatf(
          "%s: tags match the specification (%0d errors, %0d tags)", name, tag_errors, tags_seen));
    check(dut.u_misr.o_trial_sig == exp_trial_sig, $sformatf(
          "%s: trial part signature 0x%08h expected 0x%08h",
          name,
          dut.u_misr.o_trial_sig,
          exp_trial_sig
          ));
    for (int s = 0; s < SUBPASSES; s++) begin
      check(dut.u_misr.o_sig[s] == exp_sig[s], $sformatf(
            "%s: sub-pass %0d signature 0x%08h expected 0x%08h",
            name,
            s,
            dut.u_misr.o_sig[s],
            exp_sig[s]
            ));
    end
    begin
      logic [31:0] total = '0;
      bit wrong = 1'b0;
      int first = -1;
      for (int s = 0; s < SUBPASSES; s++) begin
        logic [31:0] constant = ENABLE_INT4 ? SELFTEST_SIGNATURE[s] : SELFTEST_SIGNATURE_INT8[s];
        total ^= exp_sig[s];
        if (exp_sig[s] != constant) begin
          wrong = 1'b1;
          if (first < 0) first = s;
        end
      end
      check(sig == total, $sformatf("%s: SELFTEST_SIG 0x%08h expected 0x%08h", name, sig, total));
      check(status.done && !status.running && !status.timeout && !status.abandoned, $sformatf(
            "%s: status done", name));
      check(status.fail == wrong && report_fail == wrong, $sformatf(
            "%s: outcome against the package constants (fail %0d, expected %0d)",
            name,
            status.fail,
            wrong
            ));
      if (wrong) begin
        check(status.fail_subpass == 3'(first), $sformatf(
              "%s: first failing sub-pass %0d", name, status.fail_subpass));
        check(
            st_fault.layer_id == 16'hFFFF && st_fault.seq == 16'(16 * first)
              && st_fault.mode == mode_of_tile(
            16 * first) && st_fault.row == 0 && st_fault.col == 0 && st_fault.extra == 0, $sformatf(
            "%s: fault record of the failure", name));
      end
    end
  endtask

  // Tests
  task automatic test_clean_pass();
    longint length;
    $display("test: clean pass against the model");
    run_pass("first pass", length);
    check(status.passes == 8'd1, "one pass counted");
    run_pass("second pass", length);
    check(status.passes == 8'd2, "two passes counted");
    check(!busy && !job_block, "block released after the passes");
  endtask

  task automatic test_job_block();
    longint length;
    int waited;
    $display("test: a job running at the start request and a job pushed during a pass");
    @(negedge clk);
    job_active = 1'b1;
    pulse_start();
    check(job_block, "request blocks new jobs");
    waited = 0;
    repeat (200) begin
      @(posedge clk);
      if (st_active) waited++;
    end
    check(waited == 0, "pass waits for the running job");
    check(busy && job_block, "request pending while the job runs");
    @(negedge clk);
    job_active = 1'b0;
    lane_checking = 1'b0;
    while (!st_active) @(posedge clk);
    waited = 0;
    while (st_active) begin
      @(posedge clk);
      #1;
      if (st_active && !job_block) waited++;
    end
    check(waited == 0, "jobs blocked through the whole pass");
    @(posedge clk);
    #1;
    check(!job_block, "jobs released after the pass");

    // The start pulse itself blocks in its own cycle
    @(negedge clk);
    st_start = 1'b1;
    #1;
    check(job_block, "start pulse blocks at once");
    @(negedge clk);
    st_start = 1'b0;
    while (st_active || busy) @(posedge clk);
    run_pass("pass after a job", length);
  endtask

  task automatic test_periodic();
    longint ended;
    longint gap;
    $display("test: periodic passes");
    @(negedge clk);
    cfg.selftest_interval = 32'd500;
    cfg.selftest_periodic = 1'b1;
    while (!st_active) @(posedge clk);
    while (st_active) @(posedge clk);
    ended = cycle;
    while (!st_active) @(posedge clk);
    gap = cycle - ended;
    $display("periodic gap %0d cycles for an interval of 500", gap);
    check(gap >= 500 && gap <= 504, $sformatf("periodic pass after the interval (%0d)", gap));
    @(negedge clk);
    cfg.selftest_periodic = 1'b0;
    while (st_active) @(posedge clk);
    repeat (1000) @(posedge clk);
    check(!st_active && !busy, "no pass after PERIODIC is cleared");
  endtask

  // Count the cycles with a request, a job block or a pass
  task automatic count_requests(input int cycles, output int requested);
    requested = 0;
    repeat (cycles) begin
      @(negedge clk);
      if (st_request || busy || job_block || st_active) requested++;
    end
  endtask

  task automatic test_periodic_short();
    longint length;
    longint ended;
    int requested;
    int passes;
    int job_blocked;
    bit taken;
    $display("test: PERIODIC with an interval of 0 and of 1");

    // Check that an interval of 0 requests nothing over three pass lengths
    @(negedge clk);
    cfg.selftest_interval = 32'd0;
    cfg.selftest_periodic = 1'b1;
    count_requests(3 * 4096, requested);
    $display("interval 0: %0d of %0d cycles with a request, block or pass", requested, 3 * 4096);
    check(requested == 0, $sformatf("interval 0: no periodic request (%0d cycles)", requested));

    // Run a pass from a start request and check that none follows it
    passes = int'(status.passes);
    run_pass("start at interval 0", length);
    check(int'(status.passes) == passes + 1, "interval 0: the start request ran one pass");
    count_requests(3 * 4096, requested);
    $display("interval 0 after a pass: %0d cycles with a request, block or pass", requested);
    check(requested == 0, $sformatf(
          "interval 0: no periodic request after a pass (%0d cycles)", requested));

    // Take a queued job in the first cycle after a pass with neither block nor grant
    cfg.selftest_interval = 32'd1;
    while (!st_active) @(negedge clk);
    while (st_active) @(negedge clk);
    ended = cycle;
    taken = 1'b0;
    while (!taken && !st_active) begin
      if (!job_block && !st_grant) begin
        taken = 1'b1;
      end else begin
        @(negedge clk);
      end
    end
    $display("interval 1: job %s %0d cycles after the pass", taken ? "taken" : "not taken",
             cycle - ended);
    check(taken, "interval 1: a queued job is taken between two periodic passes");

    // Run the job and check that the next pass waits for it
    @(negedge clk);
    job_active  = 1'b1;
    job_blocked = 0;
    requested   = 0;
    repeat (300) begin
      @(negedge clk);
      if (st_active) requested++;
      if (job_block) job_blocked++;
    end
    check(requested == 0 && job_blocked > 290, $sformatf(
          "interval 1: the periodic request waits for the job and blocks others (%0d, %0d)",
          requested,
          job_blocked
          ));
    job_active = 1'b0;
    run_pass("periodic after the job", length, 1'b0);

    // Stop the passes
    @(negedge clk);
    cfg.selftest_periodic = 1'b0;
    cfg.selftest_interval = SELFTEST_INTERVAL_RESET;
    while (st_active || busy) @(posedge clk);
    repeat (10) @(posedge clk);
    check(!st_active && !busy && !job_block, "interval 1: no pass after PERIODIC is cleared");
  endtask

  task automatic test_timeout();
    longint length;
    bit report_fail;
    $display("test: a pass that loses its credits ends by time-out");
    hold_credits = 1'b1;
    start_and_wait(length, report_fail);
    hold_credits = 1'b0;
    $display("time-out pass of %0d cycles", length);
    check(length <= 4096, $sformatf("time-out pass within 4,096 cycles (%0d)", length));
    check(status.fail && status.timeout && report_fail, "time-out reported as a failure");
    check(st_fault.layer_id == 16'hFFFF && st_fault.seq == 16'(16 * status.fail_subpass),
          "time-out fault record");
    repeat (20) @(posedge clk);
    check(drain_idle, "checker idle after the time-out flush");
  endtask

  // Lose the last tile's tag, so that its results wait in the checker until the time-out
  task automatic test_timeout_lost_tag();
    longint start_at;
    longint length = -1;
    bit report_fail = 1'b0;
    $display("test: a pass whose last tag is lost ends by time-out and leaves the checker empty");
    drop_tag_seq = TILES - 1;
    pulse_start();
    while (!st_active) @(posedge clk);
    start_at = cycle;

    // Wait a little past the pass bound, so that a pass stuck in its end flush fails here
    repeat (4200) begin
      @(posedge clk);
      if (st_fail) report_fail = 1'b1;
      if (!st_active) begin
        length = cycle - start_at;
        break;
      end
    end
    drop_tag_seq = -1;
    repeat (2) begin
      @(posedge clk);
      if (st_fail) report_fail = 1'b1;
    end
    #1;
    $display("lost-tag pass of %0d cycles, status 0x%04h", length, status);
    check(length >= 0 && length <= 4096, $sformatf(
          "lost tag: pass ended within 4,096 cycles (%0d)", length));
    check(status.done && status.fail && status.timeout && !status.running && report_fail,
          "lost tag: time-out reported as a failure");
    check(status.fail_subpass == 3'(SUBPASSES - 1), $sformatf(
          "lost tag: sub-pass of the tile without a verdict (%0d)", status.fail_subpass));
    check(
        st_fault.layer_id == 16'hFFFF && st_fault.seq == 16'(16 * (SUBPASSES - 1))
          && st_fault.mode == mode_of_tile(
        16 * (SUBPASSES - 1)), "lost tag: fault record");
    check(drain_idle && !st_active, "lost tag: checker empty and array handed back");

    // Recover a unit stuck in its flush, so that the later tests still run
    if (st_active || !drain_idle) begin
      $display("lost-tag pass did not end, resetting the unit");
      apply_reset();
    end
    run_pass("pass after the lost tag", length);
  endtask

  // Move the first failing tile of a pass onto the position of the previous pass's last failure
  // A failure count left over from the previous pass would make it a second attempt and escalate it.
  task automatic test_fresh_count();
    longint length;
    int failing = 0;
    $display(
        "test: the first failure of a pass counts from one at the last failure of the pass before");
    for (int s = 0; s < SUBPASSES; s++) failing += exp_faults[s];
    move_tag_seq   = 32;
    move_tag_base  = PIX_W'(64 * (TILES - 1));
    escalates_seen = 0;
    replays_seen   = 0;
    run_pass("pass with a moved first failure", length);
    move_tag_seq = -1;
    check(escalates_seen == 0 && replays_seen == failing, $sformatf(
          "moved failure: %0d replays and %0d escalations, expected %0d and 0",
          replays_seen,
          escalates_seen,
          failing
          ));
  endtask

  // Flip one result bit into the checker in sub-pass 0, where a PERF tile has no copy to compare
  // it with, so that only the pixel signature can show it
  task automatic test_signature_fail();
    longint length;
    bit report_fail;
    int moved;
    $display("test: a result bit flipped in sub-pass 0 fails the pass by its signature");
    fork
      begin
        while (!st_active) @(posedge clk);
        do @(negedge clk); while (!drain_lanes[0][0].valid);
        flip_drain = 1'b1;
        @(negedge clk);
        flip_drain = 1'b0;
      end
    join_none
    start_and_wait(length, report_fail);
    moved = 0;
    for (int s = 1; s < SUBPASSES; s++) if (dut.u_misr.o_sig[s] != exp_sig[s]) moved++;
    $display("signature failure pass of %0d cycles, status 0x%04h", length, status);
    check(status.done && status.fail && !status.timeout && !status.running && report_fail,
          "signature failure reported without a time-out");
    check(status.fail_subpass == 3'd0, $sformatf(
          "signature failure: failing sub-pass %0d, expected 0", status.fail_subpass));
    check(dut.u_misr.o_sig[0] != exp_sig[0] && moved == 0,
          "signature failure: only the signature of sub-pass 0 moved");
    check(
        st_fault.layer_id == 16'hFFFF && st_fault.seq == 16'd0 && st_fault.mode == MODE_PERF
          && st_fault.row == 0 && st_fault.col == 0 && st_fault.extra == 0,
        "signature failure: fault record");
    run_pass("pass after the signature failure", length);
  endtask

  task automatic test_reset_mid_pass();
    longint length;
    $display("test: reset in mid-pass, then a clean pass");
    pulse_start();
    while (!st_active) @(posedge clk);
    repeat (1500) @(posedge clk);
    apply_reset();
    #1;
    check(!st_active && !busy && !job_block, "reset ends the pass");
    check(status == '0 && sig == '0, "reset clears the status");
    run_pass("pass after reset", length);
  endtask

  // Repair events seen since the last clear of the counts
  int commits_seen;
  int commits_auto_seen;
  int repair_fails_seen;
  int correctables_seen;
  int uncorrectables_seen;

  always @(posedge clk) begin
    if (rst_n) begin
      commits_seen += repair_event.commit;
      commits_auto_seen += repair_event.commit_auto;
      repair_fails_seen += repair_event.fail;
      correctables_seen += repair_event.correctable;
      uncorrectables_seen += repair_event.uncorrectable;
    end
  end

  task automatic clear_event_counts();
    commits_seen = 0;
    commits_auto_seen = 0;
    repair_fails_seen = 0;
    correctables_seen = 0;
    uncorrectables_seen = 0;
  endtask

  // Start from reset with no fault planted and the repair registers at rest
  task automatic repair_reset();
    fault_pair = '{-1, -1};
    fault_trial_only = 1'b0;
    map_broken = 1'b0;
    map_corrected = 1'b0;
    repair_cfg = '0;
    apply_reset();
    clear_event_counts();
    map_loads_busy = 0;
  endtask

  // Pulse one field of the repair control
  task automatic repair_write(input repair_map_t m);
    @(negedge clk);
    repair_cfg.write = 1'b1;
    repair_cfg.map   = m;
    @(negedge clk);
    repair_cfg.write = 1'b0;
  endtask

  task automatic repair_clear();
    @(negedge clk);
    repair_cfg.clear = 1'b1;
    @(negedge clk);
    repair_cfg.clear = 1'b0;
  endtask

  // Run the pass that the unit starts by itself for a pending change
  task automatic wait_confirm(input string name, output longint length, output bit report_fail,
                              input bit started = 1'b0);
    int waited = 0;
    while (!started && !st_active && waited < 100) begin
      @(posedge clk);
      waited++;
    end
    check(st_active, $sformatf("%s: confirm pass started within 100 cycles (%0d)", name, waited));
    start_and_wait(length, report_fail, 1'b0);
    $display("%s: confirm pass of %0d cycles, %s, REPAIR_STATUS in use %0d pair %0d", name, length,
             report_fail ? "failed" : "passed", repair_status.in_use, repair_status.pair);
    check(length <= 4096, $sformatf("%s: confirm pass within 4,096 cycles (%0d)", name, length));
  endtask

  // A planted fault in one physical pair is diagnosed at that pair, in every place of the array
  task automatic test_diagnosis();
    int pairs[3] = '{0, PAIRS / 2 - 1, PAIRS - 1};
    longint length;
    bit report_fail;
    $display("test: a drain fault in one physical pair fails that pair alone");
    foreach (pairs[k]) begin
      repair_reset();
      fault_pair[0] = pairs[k];
      @(negedge clk);
      cpl_valid = 1'b1;
      cpl_id = JOB_ID_W'(8'h30 + k);
      @(negedge clk);
      cpl_valid = 1'b0;
      start_and_wait(length, report_fail);
      $display("fault in pair %0d: pass of %0d cycles, REPAIR_FAIL_MAP 0x%05h, pair %0d", pairs[k],
               length, repair_status.fail_map, st_report.pair);
      check(report_fail && status.fail, $sformatf("pair %0d: pass failed", pairs[k]));
      // The trial part skips pair 0, so a fault in any other pair fails it as well
      check(
          repair_status.fail_map == PHYS_PAIRS_MAX'(1) << pairs[k]
              && repair_status.trial_fail == (pairs[k] != 0),
          $sformatf("pair %0d: only that pair fails (0x%05h)", pairs[k], repair_status.fail_map));
      check(st_report.pair_valid && int'(st_report.pair) == pairs[k], $sformatf(
            "pair %0d: fault record names the pair (%0d)", pairs[k], st_report.pair));
      check(st_report.last_job_valid && st_report.last_job == JOB_ID_W'(8'h30 + k), $sformatf(
            "pair %0d: fault record keeps the last completed job", pairs[k]));
      check(!repair_status.pending && !repair_status.in_use && policy_mode == MODE_PERF, $sformatf(
            "pair %0d: no change without automatic repair", pairs[k]));
      check(repair_status.trial_ran && repair_status.trial_pair == '0, $sformatf(
            "pair %0d: the pass ran a trial part skipping pair 0", pairs[k]));
    end
    check(map_loads_busy == 0, "maps loaded only with the array empty");
  endtask

  // An activation fault fails its pair and the pairs to its right, and the lowest is repaired
  task automatic test_activation_fault();
    longint length;
    bit report_fail;
    logic [PHYS_PAIRS_MAX-1:0] expected;
    $display("test: an activation fault in pair 3 is diagnosed and repaired");
    repair_reset();
    repair_cfg.auto_en = 1'b1;
    act_fault_pair = 3;
    start_and_wait(length, report_fail);
    expected = '0;
    for (int q = 3; q < PAIRS; q++) expected[q] = 1'b1;
    $display("activation fault: REPAIR_FAIL_MAP 0x%05h, pair %0d, trial fail %0d",
             repair_status.fail_map, st_report.pair, repair_status.trial_fail);
    check(
        report_fail && repair_status.fail_map == expected && st_report.pair == 3
            && repair_status.trial_fail && repair_status.pending_pair == 3,
        "activation fault: pairs 3 and up fail, pair 3 diagnosed");
    wait_confirm("activation fault", length, report_fail);
    check(!report_fail && commits_seen == 1 && array_map == '{skip: 1'b1, pair: 5'd3},
          "activation fault: map skipping pair 3 committed");
    start_and_wait(length, report_fail);
    check(!report_fail, "activation fault: later pass under the map passes");
    act_fault_pair = -1;
  endtask

  // The trial pair steps from pass to pass, and a faulty spare alone marks the spare path
  task automatic test_trial_part();
    longint length;
    bit report_fail;
    $display("test: the trial pair rotates and a faulty spare is marked apart");
    repair_reset();
    for (int k = 0; k < 3; k++) begin
      int loads = map_loads;
      start_and_wait(length, report_fail);
      check(
          !report_fail && repair_status.trial_ran && int'(repair_status.trial_pair) == k
              && map_loads - loads >= 2 && array_map == '0,
          $sformatf(
          "trial pass %0d: passed with pair %0d skipped and the map cleared after (%0d)",
          k,
          repair_status.trial_pair,
          map_loads - loads
          ));
    end
    fault_pair[0] = PAIRS;
    start_and_wait(length, report_fail);
    $display("faulty spare: pass of %0d cycles, REPAIR_STATUS spare bad %0d, trial fail %0d",
             length, repair_status.spare_bad, repair_status.trial_fail);
    check(
        !report_fail && !status.fail && repair_status.spare_bad && repair_status.trial_fail
            && repair_status.fail_map == '0,
        "faulty spare: pass counted as passing, spare marked");
    check(
        correctables_seen == 1 && repair_fails_seen == 1 && uncorrectables_seen == 0
            && policy_mode == MODE_PERF,
        "faulty spare: one correctable event, floor unchanged");
    start_and_wait(length, report_fail);
    check(!report_fail && !repair_status.trial_ran, "spare marked: next pass has no trial part");
    repair_clear();
    check(!repair_status.spare_bad, "clear drops the spare mark");
    check(map_loads_busy == 0, "maps loaded only with the array empty");
  endtask

  // A failed pass with automatic repair makes a change that a confirm pass commits
  task automatic test_repair_commit();
    longint length;
    bit report_fail;
    $display("test: automatic repair of one faulty pair");
    repair_reset();
    repair_cfg.auto_en = 1'b1;
    fault_pair[0] = 5;
    start_and_wait(length, report_fail);
    check(report_fail && !st_report.last_job_valid,
          "failed pass with no job completed since reset");
    check(
        report_fail && st_report.pair == 5 && repair_status.pending
            && repair_status.pending_source == REPAIR_SRC_AUTO && repair_status.pending_skip
            && repair_status.pending_pair == 5 && policy_mode == HOLD_MODE,
        "failed pass: change skipping pair 5 pending, tiles held at TRIPLE");
    wait_confirm("automatic repair", length, report_fail);
    check(!report_fail && commits_seen == 1 && commits_auto_seen == 1 && correctables_seen == 1,
          "confirm pass passed: commit and correctable event");
    check(
        repair_status.in_use && repair_status.pair == 5 && repair_status.source == REPAIR_SRC_AUTO
            && !repair_status.pending && array_map ==
        '{skip: 1'b1, pair: 5'd5} && policy_mode == MODE_PERF,
        "map skipping pair 5 in use, hold released");
    start_and_wait(length, report_fail);
    check(!report_fail && !repair_status.trial_ran && repair_status.fail_map == '0,
          "pass under the map passes without a trial part");
    fault_pair[1] = 9;
    start_and_wait(length, report_fail);
    check(report_fail && st_report.pair == 9 && !repair_status.pending,
          "second fault with a map in use: pair 9 blamed, no change");
    check(map_loads_busy == 0, "maps loaded only with the array empty");
  endtask

  // A confirm pass that fails is reverted, and no more automatic repair is tried until a clear
  task automatic test_repair_revert();
    longint length;
    bit report_fail;
    $display("test: a failed confirm pass reverts the map");
    for (int variant = 0; variant < 2; variant++) begin
      repair_reset();
      repair_cfg.auto_en = 1'b1;
      fault_pair[0] = 3;
      fault_pair[1] = (variant == 0) ? PAIRS : 9;
      start_and_wait(length, report_fail);
      check(report_fail && st_report.pair == 3 && repair_status.pending, $sformatf(
            "variant %0d: change skipping pair 3 pending", variant));
      wait_confirm((variant == 0) ? "faulty spare and pair" : "two faulty pairs", length,
                   report_fail);
      check(
          report_fail && status.fail && commits_seen == 0 && repair_fails_seen == 1
              && repair_status.failed && !repair_status.pending && !repair_status.in_use
              && array_map == '0,
          $sformatf("variant %0d: confirm failed, map reverted, repair failed", variant));
      start_and_wait(length, report_fail);
      check(report_fail && !repair_status.pending, $sformatf(
            "variant %0d: no automatic repair after a failed confirm", variant));
      repair_clear();
      check(!repair_status.failed, $sformatf("variant %0d: clear drops the failure", variant));
    end
  endtask

  // An alert during a confirm pass abandons it, restores the map and keeps the change
  task automatic test_repair_abandon();
    longint length;
    longint cause_at;
    bit report_fail;
    selftest_status_t prior;
    $display("test: an alert during a confirm pass");
    repair_reset();
    repair_cfg.auto_en = 1'b1;
    alert_holdoff = 32'd50;
    fault_pair[0] = 7;
    start_and_wait(length, report_fail);
    while (!st_active) @(posedge clk);
    repeat (800) @(posedge clk);
    check(array_map == '{skip: 1'b1, pair: 5'd7} && repair_status.confirming,
          "confirm pass runs under the pending map");
    prior = status;
    @(negedge clk);
    rad_alert = 1'b1;
    @(posedge clk);
    #1;
    cause_at = cycle;
    abandon_and_check("alert in a confirm pass", prior, cause_at);
    check(
        array_map == '0 && repair_status.pending && !repair_status.confirming
            && policy_mode == HOLD_MODE,
        "abandon: map restored, change still pending");
    @(negedge clk);
    rad_alert = 1'b0;
    wait_confirm("after the alert", length, report_fail);
    check(!report_fail && commits_seen == 1 && array_map == '{skip: 1'b1, pair: 5'd7},
          "confirm pass after the alert commits");
    alert_holdoff = 32'd0;
  endtask

  // A reset in a confirm pass clears the map and the change
  task automatic test_repair_reset();
    longint length;
    bit report_fail;
    $display("test: reset during a confirm pass");
    repair_reset();
    repair_cfg.auto_en = 1'b1;
    fault_pair[0] = 2;
    start_and_wait(length, report_fail);
    while (!st_active) @(posedge clk);
    repeat (1000) @(posedge clk);
    apply_reset();
    #1;
    check(repair_status == '0 && array_map == '0 && policy_mode == MODE_PERF && !st_active,
          "first cycle after reset: no map, no change, no hold");
    repeat (50) @(posedge clk);
    check(!st_active && !busy, "no confirm pass after reset");
  endtask

  // Software writes a map, replaces it, and is refused during a confirm pass
  task automatic test_repair_write();
    longint length;
    bit report_fail;
    $display("test: software map writes");
    repair_reset();
    @(negedge clk);
    job_active = 1'b1;
    repair_write('{skip: 1'b1, pair: 5'd6});
    check(
        repair_status.pending && repair_status.pending_pair == 6
            && repair_status.pending_source == REPAIR_SRC_SW && policy_mode == HOLD_MODE,
        "write during a job: change pending, held at TRIPLE");
    repair_write('{skip: 1'b1, pair: 5'd2});
    repair_write('{skip: 1'b1, pair: 5'(PAIRS + 1)});
    check(repair_status.pending_pair == 2, "a later write replaces the change, an illegal one not");
    repeat (20) @(posedge clk);
    check(!st_active && job_block, "confirm pass waits for the job and blocks new jobs");
    @(negedge clk);
    job_active = 1'b0;
    while (!st_active) @(posedge clk);
    repeat (300) @(posedge clk);
    repair_write('{skip: 1'b0, pair: 5'd0});
    wait_confirm("software map", length, report_fail);
    check(
        !report_fail && commits_seen == 1 && commits_auto_seen == 0 && repair_status.in_use
            && repair_status.pair == 2 && repair_status.source == REPAIR_SRC_SW
            && array_map ==
        '{skip: 1'b1, pair: 5'd2}, "software map committed, write in the pass refused");
    repair_write('{skip: 1'b0, pair: 5'd0});
    wait_confirm("no map", length, report_fail);
    check(!report_fail && !repair_status.in_use && array_map == '0, "no map committed");
  endtask

  // Loss of agreement among the copies is restored at once, and a parity error drops a change
  task automatic test_map_error_and_parity();
    longint length;
    longint error_at;
    bit report_fail;
    bit free_job = 1'b0;
    bit busy_seen = 1'b0;
    int passes;
    $display("test: map error restore and parity drop");
    repair_reset();
    repair_write('{skip: 1'b1, pair: 5'd4});
    wait_confirm("map for the error", length, report_fail);
    repeat (5) @(posedge clk);
    // Break the copies under a high alert level with a job queued, which must not delay the restore
    passes = status.passes;
    @(negedge clk);
    rad_alert  = 1'b1;
    job_queued = 1'b1;
    repeat (3) @(negedge clk);
    map_broken = 1'b1;
    @(negedge clk);
    map_broken = 1'b0;
    error_at   = cycle;
    while (map_error && cycle < error_at + 50) begin
      @(posedge clk);
      #1;
      if (!job_block) free_job = 1'b1;
      if (busy) busy_seen = 1'b1;
    end
    $display("map error: restored %0d cycles after the copies broke", cycle - error_at);
    check(!map_error && cycle - error_at <= 8, $sformatf(
          "map error: committed map loaded within 8 cycles whatever the alert level (%0d)",
          cycle - error_at
          ));
    check(!free_job, "map error: jobs blocked until the committed map is loaded");
    repeat (3) @(posedge clk);
    #1;
    check(
        !repair_status.map_error && repair_status.in_use && repair_status.pair == 4
            && repair_status.source == REPAIR_SRC_SW && !repair_status.pending
            && array_map ==
        '{skip: 1'b1, pair: 5'd4}
        && status.passes == passes && !st_active && !job_block && !busy_seen,
        "map error: restore step without a pass, MAP_ERROR cleared, array handed back");
    @(negedge clk);
    rad_alert  = 1'b0;
    job_queued = 1'b0;
    repeat (alert_holdoff + 4) @(posedge clk);
    clear_event_counts();
    @(negedge clk);
    job_active = 1'b1;
    repair_write('{skip: 1'b1, pair: 5'd8});
    @(negedge clk);
    dut.u_repair.pending_r.parity = !dut.u_repair.pending_r.parity;
    repeat (3) @(posedge clk);
    check(
        !repair_status.pending && repair_status.dropped && repair_fails_seen == 1
            && uncorrectables_seen == 1,
        "parity error drops the change and reports it");
    @(negedge clk);
    job_active = 1'b0;
    while (busy) @(posedge clk);
    check(repair_status.in_use && repair_status.pair == 4 && array_map ==
          '{skip: 1'b1, pair: 5'd4}, "map kept after the drop");
    repair_clear();
    check(!repair_status.dropped, "clear drops the parity mark");
    // A parity error of the committed map falls back to no map, which the restore step loads
    clear_event_counts();
    @(negedge clk);
    dut.u_repair.committed_r.parity = !dut.u_repair.committed_r.parity;
    repeat (12) @(posedge clk);
    #1;
    check(
        !repair_status.in_use && repair_status.source == REPAIR_SRC_NONE && repair_status.failed
            && repair_status.dropped && repair_fails_seen == 1 && uncorrectables_seen == 1
            && array_map == '0 && !st_active && !job_block,
        "committed parity error: no map, FAILED and DROPPED, one report, array restored");
    repair_clear();
  endtask

  // A CLEAR in the cycle of an event that sets DROPPED leaves the bit set
  task automatic test_clear_meets_event();
    $display("test: CLEAR and a parity drop in one cycle");
    repair_reset();
    @(negedge clk);
    job_active = 1'b1;
    repair_write('{skip: 1'b1, pair: 5'd3});
    @(negedge clk);
    dut.u_repair.pending_r.parity = !dut.u_repair.pending_r.parity;
    repair_cfg.clear = 1'b1;
    @(negedge clk);
    repair_cfg.clear = 1'b0;
    repeat (2) @(posedge clk);
    #1;
    check(repair_status.dropped && !repair_status.pending && uncorrectables_seen == 1,
          "CLEAR meeting a drop: DROPPED stays set");
    repair_clear();
    check(!repair_status.dropped, "a later CLEAR drops it");
    @(negedge clk);
    job_active = 1'b0;
    repeat (5) @(posedge clk);
  endtask

  // A pass that loses its grant hands the array back only under the committed map
  task automatic test_grant_lost();
    longint length;
    longint cause_at;
    bit report_fail;
    bit free_job = 1'b0;
    $display("test: a confirm pass that loses its grant restores the committed map first");
    repair_reset();
    repair_write('{skip: 1'b1, pair: 5'd5});
    wait_confirm("map before the grant loss", length, report_fail);
    repair_write('{skip: 1'b1, pair: 5'd9});
    while (!st_active) @(posedge clk);
    repeat (700) @(posedge clk);
    check(array_map == '{skip: 1'b1, pair: 5'd9} && repair_status.confirming,
          "grant loss: confirm pass runs under the pending map");
    // Take the grant away for 40 cycles under a high alert level, with a job queued
    @(negedge clk);
    drop_grant = 1'b1;
    rad_alert  = 1'b1;
    job_queued = 1'b1;
    cause_at   = cycle;
    repeat (40) begin
      @(posedge clk);
      #1;
      if (!job_block) free_job = 1'b1;
    end
    check(st_request && array_map == '{skip: 1'b1, pair: 5'd9},
          "grant loss: array asked for again");
    @(negedge clk);
    drop_grant = 1'b0;
    while (st_active && cycle < cause_at + 200) begin
      @(posedge clk);
      #1;
      if (!job_block && st_active) free_job = 1'b1;
    end
    $display("grant loss: array handed back %0d cycles after the grant returned",
             cycle - cause_at - 41);
    check(!st_active && cycle - cause_at - 41 <= 16 && array_map == '{skip: 1'b1, pair: 5'd5}
          && !free_job,
          "grant loss: committed map loaded and the array handed back within 16 cycles of the grant, no job free before it");
    check(
        u_array.g_row[0].g_col[0].u_pe.ctrl_r == '0
          && !u_array.g_row[0].g_col[0].u_pe.drain_valid_r
          && u_array.g_row[15].g_col[16].u_pe.ctrl_r == '0
          && !u_array.g_row[15].g_col[16].u_pe.prod_valid_r
          && !u_array.g_row[31].g_col[31].u_pe.drain_valid_r && drain_idle,
        "grant loss: array and checker empty at the hand-back");
    check(map_loads_busy == 0, "grant loss: map loaded only with the array empty");
    check(repair_status.pending && repair_status.pending_pair == 9 && !repair_status.confirming,
          "grant loss: change stays pending");
    @(negedge clk);
    rad_alert  = 1'b0;
    job_queued = 1'b0;
    repeat (alert_holdoff + 4) @(posedge clk);
    wait_confirm("after the grant loss", length, report_fail);
    check(!report_fail && array_map == '{skip: 1'b1, pair: 5'd9},
          "grant loss: change confirmed later");
  endtask

  // A failed trial part is judged by its lowest failing pair against the trial pair
  task automatic test_trial_lowest_pair();
    longint length;
    bit report_fail;
    int t;
    $display(
        "test: a failed trial part below the trial pair fails the pass, above it marks the spare");
    repair_reset();
    repair_cfg.auto_en = 1'b1;
    // Step the trial pair to 3
    for (int k = 0; k < 3; k++) start_and_wait(length, report_fail);
    t = 3;
    fault_trial_only = 1'b1;
    fault_pair[0] = 1;
    clear_event_counts();
    start_and_wait(length, report_fail);
    $display("trial fault in pair 1 under trial pair %0d: REPAIR_FAIL_MAP 0x%05h, pair %0d", t,
             repair_status.fail_map, st_report.pair);
    check(
        report_fail && status.fail && repair_status.trial_fail
            && repair_status.fail_map == PHYS_PAIRS_MAX'(1) << 1 && st_report.pair_valid
            && st_report.pair == 1 && !repair_status.spare_bad,
        "trial fault below the trial pair: pass failed, pair 1 diagnosed");
    check(
        repair_status.pending && repair_status.pending_pair == 1
            && repair_status.pending_source == REPAIR_SRC_AUTO && correctables_seen == 0,
        "trial fault below the trial pair: automatic change skipping pair 1");
    repair_reset();
    for (int k = 0; k < 3; k++) start_and_wait(length, report_fail);
    fault_trial_only = 1'b1;
    fault_pair[0] = 6;
    clear_event_counts();
    start_and_wait(length, report_fail);
    check(
        !report_fail && !status.fail && repair_status.spare_bad && repair_status.trial_fail
            && repair_status.fail_map == '0 && correctables_seen == 1 && uncorrectables_seen == 0
            && !repair_status.pending && policy_mode == MODE_PERF,
        "trial fault above the trial pair: spare marked, pass passed, floor kept");
    fault_pair[0] = -1;
    fault_trial_only = 1'b0;
  endtask

  // A time-out fails a pass with no diagnosed pair, and no change is made for it
  task automatic test_no_pair_no_change();
    longint length;
    bit report_fail;
    $display("test: no automatic change for a failure without a pair");
    repair_reset();
    repair_cfg.auto_en = 1'b1;
    hold_credits = 1'b1;
    start_and_wait(length, report_fail);
    hold_credits = 1'b0;
    check(report_fail && status.timeout && !st_report.pair_valid && st_report.pair == '0,
          "time-out: failed with PAIR_VALID clear");
    check(!repair_status.pending && policy_mode == MODE_PERF, "time-out: no change made");
    repeat (20) @(posedge clk);
  endtask

  // A map copy correction during a pass abandons it
  task automatic test_correction_abandons();
    selftest_status_t prior;
    longint cause_at;
    longint length;
    $display("test: a map copy correction during a pass abandons it");
    repair_reset();
    pulse_start();
    while (!st_active) @(posedge clk);
    repeat (900) @(posedge clk);
    prior = status;
    @(negedge clk);
    map_corrected = 1'b1;
    @(negedge clk);
    map_corrected = 1'b0;
    cause_at = cycle - 1;
    abandon_and_check("map copy corrected", prior, cause_at);
    run_pass("pass after the correction", length, 1'b0);
  endtask

  // A map write that skips the spare pair is no map, and a write in the start cycle of a confirm
  // pass is refused
  task automatic test_spare_write();
    longint length;
    bit report_fail;
    bit seen_start = 1'b0;
    $display("test: a written map that skips the spare pair, and CONFIRMING from the start cycle");
    repair_reset();
    repair_write('{skip: 1'b1, pair: 5'(PAIRS)});
    check(repair_status.pending && !repair_status.pending_skip && repair_status.pending_pair == '0,
          "spare skip: pending change with no map");
    // CONFIRMING is shown in the cycle in which the confirm pass takes the array
    while (!seen_start) begin
      @(posedge clk);
      #1;
      if (dut.u_repair.i_pass_start) begin
        seen_start = 1'b1;
        check(repair_status.confirming, "CONFIRMING shown in the start cycle of a confirm pass");
        // A write in that cycle does not reach the pending change
        repair_cfg.write = 1'b1;
        repair_cfg.map   = '{skip: 1'b1, pair: 5'd2};
        @(posedge clk);
        #1;
        repair_cfg.write = 1'b0;
      end
    end
    wait_confirm("spare skip", length, report_fail, 1'b1);
    check(
        !report_fail && !repair_status.in_use && repair_status.source == REPAIR_SRC_NONE
            && !repair_status.pending && array_map == '0,
        "spare skip: committed as no map, IN_USE 0, SOURCE 0");
  endtask

  // Map in use as the repair status shows it
  function automatic repair_map_t repair_home();
    repair_map_t m;
    m.skip = repair_status.in_use;
    m.pair = repair_status.pair;
    return m;
  endfunction

  // Abandon a running pass and check the clear, the status and the hand-back
  task automatic abandon_and_check(input string name, input selftest_status_t prior,
                                   input longint cause_at);
    longint clear_at = -1;
    longint idle_at = -1;
    bit report_fail = 1'b0;
    // A trial or confirm map in the array is loaded back before the hand-over
    bit restore = array_map != repair_home();
    if (st_clear) clear_at = cycle;
    while (st_active) begin
      @(posedge clk);
      #1;
      if (st_clear && clear_at < 0) clear_at = cycle;
      if (drain_idle && clear_at >= 0 && idle_at < 0 && cycle > clear_at + 1) idle_at = cycle;
      if (st_fail) report_fail = 1'b1;
    end
    $display(
        "%s: clear %0d cycles after the cause, array handed back %0d cycles after it (%0d after the checker went idle)",
        name, clear_at - cause_at, cycle - cause_at, cycle - idle_at);
    check(clear_at >= 0 && clear_at - cause_at <= 2, $sformatf(
          "%s: array and checker cleared within 2 cycles (%0d)", name, clear_at - cause_at));
    check(idle_at >= 0 && (restore || cycle - idle_at <= 4), $sformatf(
          "%s: array handed back once the checker is empty (%0d)", name, cycle - idle_at));
    check(cycle - cause_at <= 16 && array_map == repair_home(), $sformatf(
          "%s: array handed back with the map in use within 16 cycles of the cause (%0d)",
          name,
          cycle - cause_at
          ));
    check(
        u_array.g_row[0].g_col[0].u_pe.ctrl_r == '0
          && !u_array.g_row[0].g_col[0].u_pe.drain_valid_r
          && u_array.g_row[15].g_col[16].u_pe.ctrl_r == '0
          && !u_array.g_row[15].g_col[16].u_pe.prod_valid_r
          && !u_array.g_row[31].g_col[31].u_pe.drain_valid_r,
        $sformatf("%s: operand flags and drain valid bits of the PEs cleared", name));
    repeat (2) @(posedge clk);
    #1;
    check(!report_fail && !st_fail, $sformatf("%s: no failure reported", name));
    check(
        status.abandoned && !status.fail && !status.timeout && !status.running
          && status.done == prior.done && status.passes == prior.passes,
        $sformatf("%s: status shows the pass abandoned (0x%04h)", name, status));
  endtask

  task automatic test_abandon_alert();
    selftest_status_t prior;
    longint cause_at;
    longint length;
    int started;
    $display("test: an alert rise abandons a pass, which runs again after the alert level falls");
    @(negedge clk);
    alert_holdoff = 32'd300;
    pulse_start();
    while (!st_active) @(posedge clk);
    repeat (1200) @(posedge clk);
    prior = status;
    @(negedge clk);
    rad_alert = 1'b1;
    @(posedge clk);
    #1;
    cause_at = cycle;
    abandon_and_check("alert rise", prior, cause_at);
    started = 0;
    repeat (500) begin
      @(posedge clk);
      #1;
      if (st_active) started++;
      if (job_block) started++;
    end
    check(started == 0, "no pass and no job block while the alert level is high");
    @(negedge clk);
    rad_alert = 1'b0;
    repeat (290) begin
      @(posedge clk);
      #1;
      if (st_active || job_block) started++;
    end
    check(started == 0, "pass withheld through the hold-off");
    run_pass("pass after the alert level fell", length, 1'b0);
    @(negedge clk);
    alert_holdoff = 32'd0;
  endtask

  task automatic test_abandon_queued();
    selftest_status_t prior;
    longint cause_at;
    longint length;
    int errors;
    $display(
        "test: under the alert level a request never blocks jobs and a queued job abandons the pass");
    @(negedge clk);
    rad_alert  = 1'b1;
    job_queued = 1'b1;
    repeat (4) @(posedge clk);
    @(negedge clk);
    st_start = 1'b1;
    #1;
    check(!job_block, "start request under the alert level does not block jobs");
    @(negedge clk);
    st_start = 1'b0;
    errors   = 0;
    repeat (200) begin
      @(posedge clk);
      #1;
      if (st_active || job_block) errors++;
    end
    check(errors == 0 && busy, "no pass while a job is queued, request kept");

    // A running job holds the pass back too
    @(negedge clk);
    job_queued = 1'b0;
    job_active = 1'b1;
    repeat (100) begin
      @(posedge clk);
      #1;
      if (st_active || job_block) errors++;
    end
    check(errors == 0, "no pass while a job runs");
    @(negedge clk);
    job_active = 1'b0;
    while (!st_active) @(posedge clk);

    // A job queued in the first cycle of the pass abandons it
    prior = status;
    @(negedge clk);
    job_queued = 1'b1;
    @(posedge clk);
    #1;
    cause_at = cycle;
    abandon_and_check("job queued at the start", prior, cause_at);
    @(negedge clk);
    job_queued = 1'b0;
    errors = 0;
    repeat (300) begin
      @(posedge clk);
      #1;
      if (st_active || job_block) errors++;
    end
    check(errors == 0, "abandoned pass waits for the alert level to fall");

    // Fall, rise again and queue a job in the middle of the next pass
    @(negedge clk);
    rad_alert = 1'b0;
    while (!st_active) @(posedge clk);
    prior = status;
    @(negedge clk);
    rad_alert = 1'b1;
    @(posedge clk);
    #1;
    abandon_and_check("alert rise in the repeated pass", prior, cycle);
    @(negedge clk);
    rad_alert = 1'b0;
    while (!st_active) @(posedge clk);
    repeat (SUBPASSES * 330) @(posedge clk);
    prior = status;
    @(negedge clk);
    rad_alert = 1'b1;
    @(posedge clk);
    #1;
    abandon_and_check("alert rise late in the pass", prior, cycle);
    @(negedge clk);
    rad_alert = 1'b0;
    while (!st_active) @(posedge clk);
    repeat (700) @(posedge clk);
    @(negedge clk);
    rad_alert = 1'b1;
    prior = status;
    @(posedge clk);
    #1;
    abandon_and_check("alert rise early in the pass", prior, cycle);
    repeat (20) @(posedge clk);
    @(negedge clk);
    job_queued = 1'b1;
    @(negedge clk);
    job_queued = 1'b0;
    check(!st_active, "queued job after the abandon finds no pass");
    @(negedge clk);
    rad_alert = 1'b0;
    run_pass("pass after the second alert", length, 1'b0);
  endtask

  // Hold the clear of chosen PEs low, as a clear input stuck at 0 would
  bit [N-1:0][N-1:0] block_clear = '0;

  for (genvar i = 0; i < N; i++) begin : g_block_row
    for (genvar j = 0; j < N; j++) begin : g_block_col
      always @(block_clear[i][j]) begin
        if (block_clear[i][j]) force u_array.g_row[i].g_col[j].u_pe.i_clear = 1'b0;
        else release u_array.g_row[i].g_col[j].u_pe.i_clear;
      end
    end
  end

  // Run a pass with the clear of the given PEs stuck at 0 and report whether it fails
  task automatic pass_without_clear(input string name, input bit [N-1:0][N-1:0] blocked,
                                    output bit failed_pass);
    longint length;
    bit report_fail;
    // Turn off the array's check that a clear ends every tile, which a stuck clear breaks
    $assertoff(0, u_array.a_tile_after_clear_first);
    block_clear = blocked;
    start_and_wait(length, report_fail);
    block_clear = '0;
    $asserton(0, u_array.a_tile_after_clear_first);
    failed_pass = status.fail && report_fail;
    $display("%s: pass of %0d cycles, %s (status 0x%04h)", name, length,
             failed_pass ? "failed" : "passed", status);
  endtask

  task automatic test_clear_survivors();
    bit [N-1:0][N-1:0] blocked;
    bit failed_pass;
    longint length;
    $display("test: results that survive the clear step fail the pass");
    blocked = '1;
    pass_without_clear("clear of every PE stuck at 0", blocked, failed_pass);
    check(failed_pass, "a clear that reaches no PE fails the pass");
    blocked = '0;
    for (int i = 0; i < N; i++) blocked[i][0] = 1'b1;
    pass_without_clear("clear of column 0 stuck at 0", blocked, failed_pass);
    check(failed_pass, "a clear that misses column 0 fails the pass");
    blocked = '0;
    blocked[2][0] = 1'b1;
    pass_without_clear("clear of PE (2, 0) stuck at 0", blocked, failed_pass);
    run_pass("pass after the clear faults", length);
  endtask

  // Hold the test input of one PE high through a pass, which sub-pass 0 must show
  task automatic test_stuck_preload();
    longint length;
    bit report_fail;
    $display("test: a test input stuck at 1 in one PE fails sub-pass 0");
    force u_array.g_row[5].g_col[7].u_pe.i_test = 1'b1;
    start_and_wait(length, report_fail);
    release u_array.g_row[5].g_col[7].u_pe.i_test;
    $display("preload stuck on at PE (5, 7): pass of %0d cycles, status 0x%04h", length, status);
    check(status.fail && report_fail && !status.timeout && status.fail_subpass == 3'd0, $sformatf(
          "test input of PE (5, 7) stuck at 1 fails sub-pass 0 (0x%04h)", status));
    run_pass("pass after the stuck test input", length);
  endtask

  // Steering and test controls that either register alone would set
  logic [N-1:0][P-1:0] steer_sel;
  logic [N-1:0][P-1:0] array_ctl;

  for (genvar i = 0; i < N; i++) begin : g_steer_probe
    for (genvar p = 0; p < P; p++) begin : g_par
      assign steer_sel[i][p] = u_steer.g_lane[i].g_par[p].act_sel
          || u_steer.g_lane[i].g_par[p].wgt_sel;
      assign array_ctl[i][p] = |u_array.g_ctl_col[i].g_par[p].u_ctl.q_r;
    end
  end

  // Count checker outputs that are not owned by the self-test, which would reach the job path
  int leaks = 0;

  always @(posedge clk) begin
    if (rst_n && (pix_valid || credit_return || retire || fault_valid) && !st_owned) leaks++;
  end

  // Set one register of the hand-over for one cycle while a job runs
  task automatic upset_one(input string name, input int which);
    int seen = 0;
    @(negedge clk);
    case (which)
      0: begin
        force dut.u_active.q_r = 1'b1;
        release dut.u_active.q_r;
      end
      1: st_grant = 1'b1;
      default: begin
        force dut.u_clear.q_r = 1'b1;
        release dut.u_clear.q_r;
      end
    endcase
    #1;
    check((which == 0) ? st_active : (which == 1) ? st_grant : st_clear, $sformatf(
          "%s upset visible", name));
    repeat (6) begin
      @(posedge clk);
      #1;
      if (steer_sel != '0 || array_ctl != '0 || check_clear || st_owned) seen++;
    end
    check(seen == 0 && !st_active && !st_grant && !st_clear, $sformatf(
          "%s alone for one cycle steers, preloads and clears nothing (%0d cycles)", name, seen));
  endtask

  task automatic test_agreement();
    longint length;
    bit report_fail;
    selftest_status_t prior;
    $display("test: pass-active, grant and clear source each alone act on nothing");
    @(negedge clk);
    job_active = 1'b1;
    upset_one("pass-active", 0);
    upset_one("grant", 1);
    upset_one("clear source", 2);
    @(negedge clk);
    job_active = 1'b0;

    // A pass that loses its grant while pixels leave the checker is abandoned and runs again, and
    // none of its pixels leaves the self-test
    pulse_start();
    while (!st_active) @(posedge clk);
    repeat (860) @(posedge clk);
    prior = status;
    begin
      bit earlier;
      do begin
        earlier = pix_valid;
        @(negedge clk);
      end while (!pix_valid || earlier);
    end
    drop_grant = 1'b1;
    @(negedge clk);
    drop_grant = 1'b0;
    #1;
    check(!st_grant && pix_valid && st_owned, $sformatf(
          "grant lost in a cycle with a pixel, which the self-test keeps (grant %0d, pixel %0d)",
          st_grant,
          pix_valid
          ));
    while (st_active) @(posedge clk);
    repeat (2) @(posedge clk);
    #1;
    check(status.abandoned && status.passes == prior.passes, $sformatf(
          "a pass that loses its grant is abandoned (0x%04h)", status));
    run_pass("pass after the lost grant", length, 1'b0);

    // A pass whose pass-active register is upset is abandoned in the same way
    pulse_start();
    while (!st_active) @(posedge clk);
    repeat (1700) @(posedge clk);
    prior = status;
    @(negedge clk);
    force dut.u_active.q_r = 1'b0;
    release dut.u_active.q_r;
    repeat (2) @(posedge clk);
    #1;
    while (st_active) begin
      @(posedge clk);
      #1;
    end
    repeat (2) @(posedge clk);
    #1;
    check(status.abandoned && !status.fail && status.passes == prior.passes && !st_fail, $sformatf(
          "a pass whose pass-active is upset is abandoned, not failed (0x%04h)", status));
    run_pass("pass after the pass-active upset", length, 1'b0);
    check(leaks == 0, $sformatf("no checker output left the self-test (%0d)", leaks));
  endtask

  // Count self-test tags that leave the generator while no pass runs
  int stray_tags = 0;

  always @(posedge clk) begin
    if (rst_n && st_tag_valid && !dut.pass_running) stray_tags++;
  end

  // Upset pass-active or the grant for one cycle in a cycle that starts a tile
  // The pass is abandoned in that cycle, so the tile must not start and its tag must not follow.
  task automatic upset_at_tile_start(input string name, input int which, input int after);
    selftest_status_t prior;
    longint cause_at;
    longint length;
    int tags_before;
    int wait_cycles;
    pulse_start();
    while (!st_active) @(posedge clk);
    repeat (after) @(posedge clk);
    prior = status;
    tags_before = stray_tags;

    // Find the next cycle that starts a tile and upset the register in it
    wait_cycles = 0;
    do begin
      @(negedge clk);
      wait_cycles++;
    end while (!dut.tile_start && wait_cycles < 200);
    check(dut.tile_start, $sformatf("%s: a tile starts within 200 cycles", name));
    if (which == 0) begin
      force dut.u_active.q_r = 1'b0;
      release dut.u_active.q_r;
    end else begin
      st_grant = 1'b0;
    end
    #1;
    cause_at = cycle;
    $display("%s: upset in a tile start cycle %0d cycles into the pass, trial map %0d", name,
             after, array_map != repair_home());
    check(dut.abandon && !dut.tile_start, $sformatf(
          "%s: the pass is abandoned and no tile starts in the upset cycle", name));
    @(posedge clk);
    #1;
    abandon_and_check(name, prior, cause_at);
    check(stray_tags == tags_before, $sformatf(
          "%s: no self-test tag outside a pass (%0d)", name, stray_tags - tags_before));
    run_pass({name, ", pass after it"}, length, 1'b0);
  endtask

  task automatic test_upset_at_tile_start();
    $display("test: one-cycle upsets of pass-active and of the grant in a tile start cycle");
    upset_at_tile_start("pass-active upset in the trial part", 0, 605);
    upset_at_tile_start("grant upset in the trial part", 1, 605);
    upset_at_tile_start("pass-active upset in sub-pass 1", 0, 1100);
    upset_at_tile_start("grant upset in sub-pass 1", 1, 1100);
  endtask

  // Fault level from the mismatch rate, against a model of the rule
  task automatic test_rate();
    mode_e expected;
    mode_e window_reached;
    int count;
    int left;
    int errors;
    $display("test: fault level from the mismatch rate");
    @(negedge clk);
    cfg.fault_window = 32'd200;
    cfg.fault_threshold = 16'h0503;
    rate_restart = 1'b1;
    @(negedge clk);
    rate_restart = 1'b0;
    expected = policy_mode;
    window_reached = MODE_PERF;
    count = 0;
    left = 198;
    errors = 0;
    for (int k = 0; k < 3000; k++) begin
      bit event_now;
      int phase = k / 600;
      case (phase)
        0: event_now = ($urandom_range(0, 99) < 3);
        1: event_now = ($urandom_range(0, 99) < 1);
        2: event_now = 1'b0;
        3: event_now = ($urandom_range(0, 99) < 4);
        default: event_now = 1'b0;
      endcase
      @(negedge clk);
      tb_fault = event_now;
      @(posedge clk);
      #1;
      // Model the rule for the cycle just taken
      if (event_now && count < 255) count++;
      begin
        mode_e reached = MODE_PERF;
        if (count >= 3) reached = MODE_DUAL;
        if (count >= 5) reached = ENABLE_TRIPLE ? MODE_TRIPLE : MODE_DUAL;
        if (left == 0) begin
          expected = (window_reached > reached) ? window_reached : reached;
          window_reached = MODE_PERF;
          count = 0;
          left = 199;
        end else begin
          if (reached > window_reached) window_reached = reached;
          if (reached > expected) expected = reached;
          left--;
        end
      end
      if (policy_mode != expected) errors++;
    end
    @(negedge clk);
    tb_fault = 1'b0;
    check(errors == 0, $sformatf("rate level follows the rule (%0d errors)", errors));

    // A zero window turns the level off
    cfg.fault_window = 32'd0;
    repeat (3) @(posedge clk);
    #1;
    check(policy_mode == MODE_PERF, "zero window, level off");
    @(negedge clk);
    cfg.fault_window = FAULT_WINDOW_RESET;
    rate_restart = 1'b1;
    @(negedge clk);
    rate_restart = 1'b0;
  endtask

  task automatic test_scrub();
    $display("test: scrub interval and sweep count");
    @(negedge clk);
    cfg.scrub_interval = 32'd1000;
    cfg.scrub_interval_alert = 32'd50;
    repeat (2) @(posedge clk);
    #1;
    check(scrub_interval == 32'd1000, "scrub interval without alert");
    @(negedge clk);
    rad_alert = 1'b1;
    repeat (2) @(posedge clk);
    #1;
    check(scrub_interval == 32'd50, "scrub interval with alert");
    @(negedge clk);
    rad_alert = 1'b0;
    repeat (5) begin
      @(negedge clk);
      scrub_sweep = 1'b1;
      @(negedge clk);
      scrub_sweep = 1'b0;
    end
    @(posedge clk);
    #1;
    check(sweeps == 32'd5, $sformatf("five sweeps counted (%0d)", sweeps));
  endtask

  initial begin
    $display("chw_safety unit test, TRIPLE %0d, INT4 %0d", ENABLE_TRIPLE, ENABLE_INT4);
    default_cfg();
    build_model();
    for (int s = 0; s < SUBPASSES; s++) begin
      $display("model: sub-pass %0d signature 0x%08h, %0d mismatched tiles, %0d outputs voted", s,
               exp_sig[s], exp_faults[s], exp_corrected[s]);
    end
    begin
      bit pairs_match = 1'b1;
      for (int q = 0; q < PAIRS; q++) begin
        if (exp_pair_regular[q] != (ENABLE_INT4 ? SELFTEST_PAIR_REGULAR[q]
                                                : SELFTEST_PAIR_REGULAR_INT8[q])
            || exp_pair_trial[q] != (ENABLE_INT4 ? SELFTEST_PAIR_TRIAL[q]
                                                 : SELFTEST_PAIR_TRIAL_INT8[q])) begin
          pairs_match = 1'b0;
        end
      end
      check(pairs_match, "model: pair signatures equal the package constants");
      check(
          exp_trial_sig == (ENABLE_INT4 ? SELFTEST_TRIAL_SIGNATURE : SELFTEST_TRIAL_SIGNATURE_INT8),
          $sformatf("model: trial signature 0x%08h equals the package constant", exp_trial_sig));
    end
    check(exp_faults[0] == 0 && exp_faults[1] == 0 && exp_faults[2] == 16,
          "patterns: only the differing DUAL sub-pass mismatches");
    if (ENABLE_TRIPLE) begin
      check(exp_faults[3] == 0 && exp_faults[4] == 0 && exp_faults[5] == 16,
            "patterns: only the all-different TRIPLE sub-pass mismatches");
      check(exp_corrected[3] == 0 && exp_corrected[4] == 16 * 256,
            "patterns: every output of sub-pass 4 is voted");
    end
    apply_reset();
    repeat (5) @(posedge clk);
    check(!st_active && !busy && !job_block && policy_mode == MODE_PERF, "idle after reset");
    test_clean_pass();
    test_job_block();
    test_periodic();
    test_periodic_short();
    test_timeout();
    test_timeout_lost_tag();
    test_fresh_count();
    test_signature_fail();
    test_reset_mid_pass();
    test_abandon_alert();
    test_abandon_queued();
    test_agreement();
    test_upset_at_tile_start();
    test_clear_survivors();
    test_stuck_preload();
    test_rate();
    test_scrub();
    test_diagnosis();
    test_trial_part();
    test_activation_fault();
    test_repair_commit();
    test_repair_revert();
    test_repair_abandon();
    test_repair_reset();
    test_repair_write();
    test_map_error_and_parity();
    test_grant_lost();
    test_clear_meets_event();
    test_trial_lowest_pair();
    test_no_pair_no_change();
    test_correction_abandons();
    test_spare_write();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("chw_safety unit test failed");
    $finish;
  end

endmodule
