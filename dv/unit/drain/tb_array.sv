// PE array and drain checker testbench

`ifndef TB_N
`define TB_N 8
`endif

module tb;
  import chw_pkg::*;

  localparam int N = `TB_N;
  localparam int P = CHAIN_PAR;
  localparam int HIST = N / 2 + 1;
  localparam int WATCHDOG = 400000;
  localparam int TAG_DELAY = N / 2 + 2;
  localparam int MAX_K = 60;

  typedef act_lane_t [N-1:0][P-1:0] act_vec_t;
  typedef logic [N-1:0][P-1:0][7:0] wgt_vec_t;

  // One tile position, the same operands on every replay
  typedef struct {
    mode_e            mode;
    bit               int4;
    int               k;
    int               pixels;
    int               channels;
    logic [7:0]       act[MAX_K][N];
    logic [7:0]       wgt[MAX_K][N];
    logic [ACC_W-1:0] result[N][N];
  } position_t;

  logic                                            clk;
  logic                                            rst_n;
  act_lane_t    [           N-1:0][    P-1:0]      act;
  logic         [           N-1:0][    P-1:0][7:0] wgt;
  drain_lane_t  [           N-1:0][    P-1:0]      drain;
  logic                                            tag_valid;
  tile_tag_t                                       tag;
  logic                                            pix_valid;
  pix_hdr_t                                        pix;
  logic         [           N-1:0][ACC_W-1:0]      pix_acc;
  logic                                            pix_ready;
  logic                                            credit_return;
  logic                                            retire;
  logic                                            rewind;
  logic                                            fault_valid;
  logic                                            replay;
  logic                                            escalate;
  mode_e                                           escalate_mode;
  logic                                            uncorrectable;
  logic         [VOTE_COUNT_W-1:0]                 vote_corrected;
  fault_event_t                                    fault;
  logic                                            idle;
  logic                                            map_load;
  logic                                            map_corrected;
  logic                                            map_event;
  logic                                            map_error;
  logic                                            judged_live;

  chw_array #(
      .N          (N),
      .ENABLE_INT4(1'b1)
  ) u_array (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_map_apply(map_load),
      .i_map_grant(map_load),
      .i_map_new('0),
      .i_judged_live  (judged_live),
      .o_map(),
      .o_map_corrected(map_corrected),
      .o_map_event    (map_event),
      .o_map_error(map_error),
      .i_st_active(1'b0),
      .i_st_grant (1'b0),
      .i_clear    (1'b0),
      .i_test     (1'b0),
      .i_act      (act),
      .i_wgt      (wgt),
      .o_drain    (drain)
  );

  // Sequencer epoch, which the floors trail by nearly half its range
  logic [EPOCH_W-1:0] epoch;

  chw_drain #(
      .N            (N),
      .ENABLE_TRIPLE(1'b1)
  ) u_drain (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_map_corrected(map_corrected),
      .o_judged_live  (judged_live),
      .i_abort         (1'b0),
      .i_clear         (1'b0),
      .i_layer_id      ({2{16'h00a5}}),
      .i_epoch_floor   ({2{epoch - EPOCH_W'((1 << (EPOCH_W - 1)) - 2)}}),
      .o_idle          (idle),
      .i_drain         (drain),
      .i_tag_valid     (tag_valid),
      .i_tag           (tag),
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

  // Stimulus before skew and tags, keyed by cycle
  act_vec_t  act_plan     [longint];
  wgt_vec_t  wgt_plan     [longint];
  tile_tag_t tag_plan     [longint];
  act_vec_t  act_hist     [HIST];
  wgt_vec_t  wgt_hist     [HIST];

  // Layer and sequencer model
  position_t positions    [   $];
  int        issue_pos;
  int        retire_pos;
  int        credits;
  longint    next_free;
  int        upset_pe;
  longint    upset_at;
  int        upsets_due   [   $];
  int        expect_pos   [   $];
  int        expect_index;
  int        rewinds;
  int        attempts;
  int        escalations;
  longint    cycle;
  int        passed;
  int        failed;

  // Map copy upsets swept over the phases of one PERF tile at a time
  bit        map_phase;
  longint    map_upset_at;
  longint    map_drain_last;
  longint    map_retire_at;
  bit        map_seen;
  bit        map_hit;
  bit        map_error_q;
  int        map_planned;
  int        map_error_seq;
  int        map_events;
  int        map_errors;
  int        map_replays;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Record a check result
  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("check failed at cycle %0d: %s", cycle, what);
    end
  endfunction

  // Product of one operand pair
  function automatic logic signed [31:0] product(input logic [7:0] a, input logic [7:0] w,
                                                 input bit int4);
    if (int4) begin
      return 32'($signed(a[3:0]) * $signed(w[3:0])) + 32'($signed(a[7:4]) * $signed(w[7:4]));
    end
    return 32'($signed(a) * $signed(w));
  endfunction

  // Make a position with its reference results from the fetch lanes
  function automatic position_t make_position(input mode_e mode);
    position_t p;
    int        rows;
    int        cols;
    rows       = (mode == MODE_TRIPLE) ? N / 2 : N;
    cols       = (mode == MODE_PERF) ? N : N / 2;
    p.mode     = mode;
    p.int4     = 1'($urandom);
    p.k        = $urandom_range(16, MAX_K);
    p.pixels   = $urandom_range(1, rows);
    p.channels = $urandom_range(1, cols);
    for (int r = 0; r < N; r++) begin
      for (int c = 0; c < N; c++) begin
        p.result[r][c] = '0;
      end
    end
    for (int n = 0; n < p.k; n++) begin
      logic [7:0] a[N];
      logic [7:0] w[N];
      for (int x = 0; x < N; x++) begin
        a[x] = 8'($urandom);
        w[x] = 8'($urandom);
      end
      p.act[n] = a;
      p.wgt[n] = w;
      for (int r = 0; r < rows; r++) begin
        for (int c = 0; c < cols; c++) begin
          p.result[r][c] += product(a[r], w[c], p.int4);
        end
      end
    end
    return p;
  endfunction

  // Plan the operands of one issue, routed and masked as the feeder does
  task automatic plan_issue(input position_t p, input tile_tag_t t, output longint last_at);
    int bubbles;
    int fed;
    longint at;
    bubbles = (p.k < N) ? N - p.k : $urandom_range(0, 6);
    fed     = 0;
    at      = next_free;
    while (fed < p.k) begin
      act_vec_t a;
      wgt_vec_t w;
      bit       bubble;
      bubble = (bubbles > 0) && ($urandom_range(1, bubbles + p.k - fed - 1) <= bubbles);
      a      = '0;
      w      = '0;
      if (bubble) begin
        bubbles--;
      end else begin
        for (int i = 0; i < N; i++) begin
          int r;
          r = (p.mode == MODE_TRIPLE) ? i / 2 : i;
          for (int q = 0; q < P; q++) begin
            bit live;
            live = (r < p.pixels) && !(p.mode == MODE_TRIPLE && i % 2 == 1 && q == 1);
            if (live) begin
              a[i][q].ctrl = '{
                  valid: 1'b1,
                  first: (fed == 0),
                  last: (fed == p.k - 1),
                  int4: p.int4
              };
              a[i][q].data = p.act[fed][r];
            end
          end
        end
        for (int j = 0; j < N; j++) begin
          int c;
          c = (p.mode == MODE_PERF) ? j : j / 2;
          for (int q = 0; q < P; q++) begin
            if (c < p.channels && !(p.mode == MODE_TRIPLE && j % 2 == 1 && q == 1)) begin
              w[j][q] = p.wgt[fed][c];
            end
          end
        end
        fed++;
      end
      act_plan[at] = a;
      wgt_plan[at] = w;
      last_at      = at;
      at++;
    end
    next_free = at;
    tag_plan[last_at+TAG_DELAY] = t;
  endtask

  // Issue the next position, with an accumulator upset on some redundant issues
  task automatic issue();
    position_t p;
    tile_tag_t t;
    longint    last_at;
    bit        planned;
    planned      = 1'b0;
    p            = positions[issue_pos];
    t            = '0;
    t.epoch      = epoch;
    t.seq        = SEQ_W'(issue_pos);
    t.mode       = p.mode;
    t.pixels     = 6'(p.pixels);
    t.channels   = 6'(p.channels);
    t.band_width = 6'((p.mode == MODE_PERF) ? N : N / 2);
    if (next_free < cycle + 2) begin
      next_free = cycle + 2;
    end
    plan_issue(p, t, last_at);

    // Plan no upset on the replay of a position that has failed twice, because a third failure
    // is uncorrectable and only an abort ends it. The system runs that replay in TRIPLE, where
    // the vote masks one upset, and this testbench runs it again in DUAL.
    if (p.mode != MODE_PERF && upset_at < cycle && !(issue_pos == retire_pos && attempts >= 2)) begin
      planned = ($urandom_range(0, 2) == 0);
    end
    if (planned) begin
      upset_pe = $urandom_range(0, 6);
      upset_at = last_at - p.k / 2;
      upsets_due.push_back(issue_pos);
    end
    issue_pos++;
    credits--;
  endtask

  // Flip an accumulator bit of one of four PEs, or an operand hop register of one PE
  // In DUAL the accumulators hold one copy of outputs (0,0), (2,1), (3,1) and (2,1). In TRIPLE
  // they hold one copy of outputs (0,0) and (1,1), so the vote must mask each of them. A flipped
  // hop register passes its byte or flag on along one chain, so it spoils one copy of several
  // outputs of a row or a column, or only idle PEs in TRIPLE.
  task automatic upset(input int which);
    case (which)
      0: u_array.g_row[0].g_col[1].u_pe.acc_r ^= 32'h0000_0100;
      1: u_array.g_row[2].g_col[2].u_pe.acc_r ^= 32'h0001_0000;
      2: u_array.g_row[3].g_col[2].u_pe.acc_r ^= 32'h8000_0000;
      3: u_array.g_row[2].g_col[3].u_pe.acc_r ^= 32'h0000_0004;
      4: u_array.g_row[2].g_col[2].u_pe.u_act_hop.q_r ^= 8'h10;
      5: u_array.g_row[3].g_col[1].u_pe.u_wgt_hop.q_r ^= 8'h41;
      default: u_array.g_row[0].g_col[1].u_pe.u_ctrl_hop.q_r ^= 4'b0001;
    endcase
  endtask

  // Drive the skewed lanes, the tags and ready
  always @(posedge clk) begin
    longint   next;
    act_vec_t a_now;
    wgt_vec_t w_now;
    next = cycle + 1;
    cycle <= next;
    a_now = act_plan.exists(next) ? act_plan[next] : '0;
    w_now = wgt_plan.exists(next) ? wgt_plan[next] : '0;
    act_plan.delete(next);
    wgt_plan.delete(next);
    for (int h = HIST - 1; h > 0; h--) begin
      act_hist[h] = act_hist[h-1];
      wgt_hist[h] = wgt_hist[h-1];
    end
    act_hist[0] = a_now;
    wgt_hist[0] = w_now;
    for (int i = 0; i < N; i++) begin
      for (int q = 0; q < P; q++) begin
        act[i][q] <= act_hist[i/2][i][q];
        wgt[i][q] <= wgt_hist[i/2][i][q];
      end
    end
    tag_valid <= tag_plan.exists(next);
    tag       <= tag_plan.exists(next) ? tag_plan[next] : '0;
    tag_plan.delete(next);
    pix_ready <= ($urandom_range(0, 2) != 0);
  end

  // Apply a planned upset between clock edges
  always @(negedge clk) begin
    if (cycle == upset_at) begin
      upset(upset_pe);
    end
  end

  // Issue while credits last, one tile at a time in the map phase sweep
  always @(posedge clk) begin
    if (rst_n && credits > (map_phase ? HOLD_SLOTS - 1 : 0) && issue_pos < positions.size()
        && (!map_phase || (idle && next_free <= cycle && cycle > map_upset_at + 2 && !map_error
            && !map_load))
        && $urandom_range(0, 1) == 0) begin
      if (map_phase) begin
        if (issue_pos > map_planned) begin
          map_upset_at = cycle + 2 + 2 * longint'(issue_pos % (MAX_K + 3 * N));
          map_planned  = issue_pos;
        end
        map_drain_last = -1;
        map_seen       = 1'b0;
      end
      issue();
    end
  end

  // Check pixels against the reference and follow retire and rewind
  always @(posedge clk) begin
    if (rst_n) begin
      if (pix_valid && pix_ready) begin
        int seq;
        bit ok;
        seq = int'(pix.tag.seq);
        ok = (expect_pos.size() > 0) && (int'(pix.tag.seq) == expect_pos[0])
          && (int'(pix.index) == expect_index);
        for (int m = 0; m < positions[seq].channels; m++) begin
          ok &= (pix_acc[m] == positions[seq].result[pix.index][m]);
        end
        // Leave the tile written under a map error unchecked, as its job is aborted
        if (seq != map_error_seq) begin
          check(ok, $sformatf(
                "pixel %0d of seq %0d (%s)", pix.index, pix.tag.seq, positions[seq].mode.name()));
        end
        expect_index = pix.tile_last ? 0 : expect_index + 1;
        if (pix.tile_last) begin
          void'(expect_pos.pop_front());
        end
      end
      if (retire) begin
        check(retire_pos < positions.size(), "retire of a known position");
        expect_pos.push_back(retire_pos);
        retire_pos++;
        attempts = 0;
        map_retire_at = cycle;
      end

      // Check the recovery action against the failed attempts at the retire cursor
      if (fault_valid) begin
        bit ok;
        attempts++;
        ok = rewind && replay && !uncorrectable && (escalate == (attempts == 2));
        ok &= !escalate || (escalate_mode == MODE_TRIPLE);
        check(ok, $sformatf("recovery of attempt %0d at seq %0d", attempts, retire_pos));
        escalations += escalate;
      end
      if (!fault_valid && (rewind || replay || escalate || uncorrectable)) begin
        check(1'b0, "recovery action without a fault event");
      end
      if (rewind) begin
        position_t p;
        p = positions[retire_pos];
        check(fault_valid && int'(fault.seq) == retire_pos && (p.mode == MODE_DUAL || map_hit), $sformatf(
              "rewind of seq %0d in %s", retire_pos, p.mode.name()));
        issue_pos = retire_pos;
        rewinds++;
        map_replays += map_hit;
        map_hit = 1'b0;
        epoch++;
      end
      if (credit_return) begin
        credits++;
      end
    end
  end

  // Flip one map copy for one cycle, and judge the outcome of the correction
  // A map error is allowed only where the tile's verdict came before the correction and its
  // drain window, which takes every row step whether or not its pixel is used, was still open. Otherwise the correction must
  // fail the tile, and the pixel check shows that nothing wrong is written.
  always @(negedge clk) begin
    if (map_phase && rst_n && cycle == map_upset_at) begin
      case (issue_pos % 4)
        0: force u_array.u_map.g_class[0].u_map_copy.q_r = {1'b1, MAP_PAIR_W'(0)};
        1: force u_array.u_map.g_class[1].u_map_copy.q_r = {1'b1, MAP_PAIR_W'(1)};
        2: force u_array.u_map.g_class[2].u_map_copy.q_r = {1'b1, MAP_PAIR_W'(0)};
        default: force u_array.u_map.g_class[3].u_map_copy.q_r = {1'b1, MAP_PAIR_W'(1)};
      endcase
      @(posedge clk);
      #1;
      release u_array.u_map.g_class[0].u_map_copy.q_r;
      release u_array.u_map.g_class[1].u_map_copy.q_r;
      release u_array.u_map.g_class[2].u_map_copy.q_r;
      release u_array.u_map.g_class[3].u_map_copy.q_r;
    end
  end

  always @(posedge clk) begin
    map_error_q <= map_error;
    if (map_phase && rst_n) begin
      // Find the end of the tile's drain window, row step r of column pair g at 2r + g
      if (map_drain_last < 0) begin
        for (int j = 0; j < N; j++) begin
          for (int q = 0; q < P; q++) begin
            if (drain[j][q].valid && map_drain_last < 0) begin
              map_drain_last = cycle + 3 * N / 2 - 3;
            end
          end
        end
      end
      // Mark the tags still in the skew lines, as the feeder does
      if (map_corrected) begin
        map_seen = 1'b1;
        map_hit  = 1'b1;
        foreach (tag_plan[at]) begin
          tag_plan[at].parity_error = 1'b1;
        end
      end
      check(!(map_event && map_error && !map_error_q), "map correction reported twice");
      if (map_event) begin
        map_events++;
      end
      if (map_error && !map_error_q) begin
        map_errors++;
        map_error_seq = retire_pos - 1;
        check(map_retire_at <= map_upset_at + 2 && map_drain_last >= map_upset_at - 1,
              $sformatf("map error for an upset at cycle %0d, verdict at %0d, drain window end %0d",
                        map_upset_at, map_retire_at, map_drain_last));
      end
    end
  end

  // Load the map in use again after a map error, with the array empty
  always @(posedge clk) begin
    map_load <= map_phase && map_error && idle && !map_load && next_free <= cycle
             && !(|drain) && !(|act) && cycle > map_upset_at + 4 * N;
  end

  // Watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $error("watchdog expired at cycle %0d", cycle);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

  initial begin

    passed       = 0;
    failed       = 0;
    cycle        = 0;
    issue_pos    = 0;
    retire_pos   = 0;
    credits      = HOLD_SLOTS;
    epoch        = '0;
    next_free    = 0;
    upset_at     = -1;
    upset_pe     = 0;
    expect_index = 0;
    rewinds      = 0;
    attempts     = 0;
    escalations  = 0;
    map_phase    = $test$plusargs("map_phase");
    map_upset_at = -1;
    map_retire_at = -1;
    map_drain_last = -1;
    map_hit      = 1'b0;
    map_error_seq = -1;
    map_planned  = -1;
    map_events   = 0;
    map_errors   = 0;
    map_replays  = 0;
    map_load     = 1'b0;
    for (int h = 0; h < HIST; h++) begin
      act_hist[h] = '0;
      wgt_hist[h] = '0;
    end
    for (int n = 0; n < 60; n++) begin
      positions.push_back(make_position(map_phase ? MODE_PERF : mode_e'($urandom_range(0, 2))));
    end
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    $display("array and drain N=%0d: %0d positions", N, positions.size());
    while ((retire_pos < positions.size() || !idle || credits != HOLD_SLOTS) && cycle < WATCHDOG - 1000) begin
      @(posedge clk);
    end
    repeat (8) @(posedge clk);
    check(retire_pos == positions.size(), "every position retired");
    check(expect_pos.size() == 0, "every retired tile sent");
    check(credits == HOLD_SLOTS, "every credit returned");
    $display("upsets planned on %0d issues, %0d rewinds, %0d escalations, %0d votes corrected",
             upsets_due.size(), rewinds, escalations, u_drain.votes_corrected_r);
    if (map_phase) begin
      $display("map copy upsets: %0d corrected events, %0d map errors, %0d tiles replayed",
               map_events, map_errors, map_replays);
      check(map_events > 0 && map_errors > 0 && map_replays > 0,
            "the sweep reached corrected, replayed and map error outcomes");
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
