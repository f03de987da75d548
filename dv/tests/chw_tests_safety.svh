// Self-test, fault-rate and scrub tests

// Base test with self-test and scrub helpers
class chw_guard_test extends chw_mode_test;
  int correctable_pulses;
  int uncorrectable_pulses;
  bit counting;

  function new(chw_env env, string name);
    super.new(env, name);
  endfunction

  // Count the error output pulses until counting is cleared
  task count_pulses();
    correctable_pulses = 0;
    uncorrectable_pulses = 0;
    counting = 1;
    fork
      while (counting) begin
        @(posedge env.sys.clk);
        if (env.sys.err_correctable === 1'b1) correctable_pulses++;
        if (env.sys.err_uncorrectable === 1'b1) uncorrectable_pulses++;
      end
    join_none
  endtask

  // Return the XOR of the expected signatures of the sub-passes that run
  function bit [31:0] expected_sig();
    bit [31:0] v;
    v = 0;
    for (int s = 0; s < 6; s++) v ^= chw_selftest_sig_pkg::SELFTEST_SIGNATURE[s];
    return v;
  endfunction

  // Start one pass and wait for it to end; returns SELFTEST_STATUS
  task pass(string tag, output bit [31:0] st);
    int passes;
    int n;
    passes = chw_tb_mode_pkg::st_passes;
    env.axil.wr(REG_SELFTEST_CTRL, 32'h1);
    wait_pass(passes, tag, st);
  endtask

  // Wait until the probe has seen a pass end after a count; returns SELFTEST_STATUS
  task wait_pass(int passes, string tag, output bit [31:0] st);
    int n;
    n = 0;
    while (chw_tb_mode_pkg::st_passes == passes && n < 400000) begin
      env.cycles(16);
      n += 16;
    end
    chw_log::check(chw_tb_mode_pkg::st_passes > passes, $sformatf(
                   "%s: no self-test pass ended within %0d cycles", tag, n));
    env.cycles(4);
    env.axil.rd(REG_SELFTEST_STATUS, st);
  endtask

  // Check a clean pass: status, signature, length and no side effects at the ports
  task check_clean(string tag, bit [31:0] st, int passes_before);
    bit [31:0] sig;
    env.axil.rd(REG_SELFTEST_SIG, sig);
    chw_log::note($sformatf("%s: pass of %0d cycles, SELFTEST_STATUS 0x%08h, SELFTEST_SIG 0x%08h",
                            tag, chw_tb_mode_pkg::st_last_cycles, st, sig));
    chw_log::check(st[0] == 1'b1 && st[1] == 1'b0 && st[2] == 1'b0, $sformatf(
                   "%s: SELFTEST_STATUS 0x%08h, expected DONE without FAIL or RUNNING", tag, st));
    chw_log::check(int'(st[15:8]) == passes_before + 1, $sformatf(
                   "%s: SELFTEST_STATUS counts %0d passes, expected %0d", tag, st[15:8],
                   passes_before + 1));
    chw_log::check(sig == expected_sig(), $sformatf(
                   "%s: SELFTEST_SIG 0x%08h, the model's signatures give 0x%08h", tag, sig,
                   expected_sig()));
    chw_log::check(chw_tb_mode_pkg::st_last_cycles <= 4096, $sformatf(
                   "%s: the pass took %0d cycles, limit 4,096", tag,
                   chw_tb_mode_pkg::st_last_cycles));
  endtask

  // Return the keep probe of a register below chw_top, named by its chw_keep_reg instance; -1
  // where no probe has the name and -2 where several have it
  function int find_keep(string keep_path);
    string probe;
    int found;
    probe = {".u_dut.", keep_path, ".u_tb_keep_probe"};
    found = -1;
    foreach (chw_tb_keep_pkg::paths[i]) begin
      string p;
      p = chw_tb_keep_pkg::paths[i];
      if (p.len() >= probe.len() && p.substr(p.len() - probe.len(), p.len() - 1) == probe)
        found = found == -1 ? i : -2;
    end
    chw_log::check(found >= 0, $sformatf("%s: register %s.q_r %s", name, keep_path,
                                         found == -2 ? "matches more than one keep probe" :
                                         "has no keep probe"));
    return found;
  endfunction

  // Flip one bit of a keep register at the next falling edge; returns whether it held a one
  task flip_keep(int index, int bit_index, output bit held);
    int done_before;
    @(negedge env.sys.clk);
    chw_tb_keep_pkg::nonzero.delete();
    ->chw_tb_keep_pkg::sample;
    #0;
    held = chw_tb_keep_pkg::nonzero.exists(index);
    chw_tb_keep_pkg::flip_index.delete();
    chw_tb_keep_pkg::flip_bits.delete();
    chw_tb_keep_pkg::flip_index.push_back(index);
    chw_tb_keep_pkg::flip_bits.push_back(bit_index);
    done_before = chw_tb_keep_pkg::flips_done;
    ->chw_tb_keep_pkg::kick;
    #1;
    chw_tb_keep_pkg::flip_index.delete();
    chw_log::check(chw_tb_keep_pkg::flips_done == done_before + 1, $sformatf(
                   "%s: the flip of %s was not made", name, chw_tb_keep_pkg::paths[index]));
  endtask

  // Return the value of a counter register
  task counter(bit [11:0] addr, output int value);
    bit [31:0] v;
    env.axil.rd(addr, v);
    value = int'(v);
  endtask
endclass

// One clean pass, checked against the model's signatures
class test_selftest_clean extends chw_guard_test;
  function new(chw_env env);
    super.new(env, "selftest_clean");
  endfunction

  task run();
    bit alive;
    bit [31:0] st;
    bit [31:0] v;
    int prior[5];
    int later[5];
    int faults;
    int fault_modes[$];
    bit [31:0] fault_tiles[$];
    int busy_seen;
    up(alive);
    if (!alive) return;
    env.axil.rd(REG_SELFTEST_STATUS, st);
    chw_log::check(st == 0, $sformatf("SELFTEST_STATUS 0x%08h after reset, expected 0", st));
    read_counters(prior);
    count_pulses();

    // Watch STATUS.SELFTEST_BUSY while the pass runs
    env.axil.wr(REG_SELFTEST_CTRL, 32'h1);
    for (int n = 0; n < 8; n++) begin
      env.axil.rd(REG_STATUS, v);
      busy_seen += v[23];
    end
    wait_pass(0, "selftest_clean", st);
    counting = 0;
    check_clean("selftest_clean", st, 0);
    chw_log::check(busy_seen > 0, "selftest_clean: STATUS.SELFTEST_BUSY never read as 1");
    env.axil.rd(REG_STATUS, v);
    chw_log::check(v[23] == 1'b0, "selftest_clean: STATUS.SELFTEST_BUSY still set after the pass");

    // Nothing of the pass reaches the counters, fault records or error outputs
    read_counters(later);
    pop_faults(faults, fault_modes, fault_tiles);
    chw_log::check(later == prior, $sformatf(
                   "selftest_clean: counters moved from %p to %p during a pass", prior, later));
    chw_log::check(faults == 0, $sformatf("selftest_clean: %0d fault records after a pass",
                                          faults));
    chw_log::check(correctable_pulses == 0 && uncorrectable_pulses == 0, $sformatf(
                   "selftest_clean: %0d correctable and %0d uncorrectable pulses during a pass",
                   correctable_pulses, uncorrectable_pulses));
    env.axil.rd(REG_MODE_FLOOR, v);
    chw_log::check(v == 0, $sformatf("selftest_clean: MODE_FLOOR reads %0d after a clean pass", v
                   ));

    // A job afterwards runs in PERF
    env.run_layer(plain_layer(3, 3, 0, 10, 10, 16, 40, 0, 0, 1, 1, 1, 1),
                  "selftest_clean job after the pass");
    chw_log::check(last_mode() == 0, "selftest_clean: the job after the pass left PERF");
  endtask
endclass

// Passes between jobs, a job pushed during a pass and a start during a job
class test_selftest_jobs extends chw_guard_test;
  function new(chw_env env);
    super.new(env, "selftest_jobs");
  endfunction

  task run();
    bit alive;
    bit [31:0] st;
    chw_layer_cfg l;
    int passes;
    up(alive);
    if (!alive) return;
    l = plain_layer(3, 3, 0, 12, 12, 24, 40, 0, 0, 1, 1, 1, 1);
    env.run_layer(l, "selftest_jobs load");
    passes = 0;

    // Back to back with jobs
    for (int i = 0; i < 3; i++) begin
      chw_job j;
      pass($sformatf("selftest_jobs pass %0d", i), st);
      check_clean($sformatf("selftest_jobs pass %0d", i), st, passes);
      passes++;
      submit_layer(l, $sformatf("selftest_jobs job %0d", i), j);
      env.collect(j);
    end

    // A job pushed during a pass waits for the pass
    for (int i = 0; i < 2; i++) begin
      chw_job j;
      int executions;
      int earlier;
      earlier = chw_tb_mode_pkg::st_passes;
      executions = chw_tb_mon_pkg::executions;
      env.axil.wr(REG_SELFTEST_CTRL, 32'h1);
      env.cycles(i == 0 ? 10 : 1500);
      submit_layer(l, $sformatf("selftest_jobs job during pass %0d", i), j);
      env.collect(j);
      wait_pass(earlier, "selftest_jobs pass with a job pushed", st);
      check_clean($sformatf("selftest_jobs pass with a job pushed %0d", i), st, passes);
      passes++;
      chw_log::check(chw_tb_mon_pkg::executions > executions &&
                     chw_tb_mon_pkg::start_cycle > chw_tb_mode_pkg::st_fall_cycle, $sformatf(
                     "selftest_jobs: a job pushed during pass %0d started at cycle %0d, before the pass ended at %0d",
                     i, chw_tb_mon_pkg::start_cycle, chw_tb_mode_pkg::st_fall_cycle));
    end

    // A start during a job waits for the job
    begin
      chw_job j;
      int earlier;
      earlier = chw_tb_mode_pkg::st_passes;
      submit_layer(l, "selftest_jobs start during a job", j);
      wait_first_tile(chw_tb_mon_pkg::executions, alive);
      env.axil.wr(REG_SELFTEST_CTRL, 32'h1);
      env.collect(j);
      wait_pass(earlier, "selftest_jobs start during a job", st);
      check_clean("selftest_jobs start during a job", st, passes);
      passes++;
    end
    chw_log::check(chw_tb_mode_pkg::st_job_overlap == 0, $sformatf(
                   "selftest_jobs: a pass and a job were active together for %0d cycles",
                   chw_tb_mode_pkg::st_job_overlap));
    store_and_check(l, "selftest_jobs");
  endtask
endclass

// Reset in mid-pass, an access in the first cycle after it, then a clean pass
class test_selftest_reset extends chw_guard_test;
  function new(chw_env env);
    super.new(env, "selftest_reset");
  endfunction

  task run();
    bit alive;
    bit [31:0] st;
    bit [31:0] v;
    up(alive);
    if (!alive) return;
    for (int i = 0; i < 3; i++) begin
      int delay;
      int n;
      delay = i == 0 ? 5 : $urandom_range(100, 3500);
      env.axil.wr(REG_SELFTEST_CTRL, 32'h1);
      n = 0;
      while (!chw_tb_mode_pkg::st_active && n < 1000) begin
        tick();
        n++;
      end
      chw_log::check(chw_tb_mode_pkg::st_active, "selftest_reset: the pass did not start");
      env.cycles(delay);
      chw_log::note($sformatf("selftest_reset: reset %0d cycles into the pass", delay));

      // Reset and read in the first cycle after it
      env.sys.rst_n <= 1'b0;
      env.cycles($urandom_range(1, 12));
      env.sys.rst_n <= 1'b1;
      env.axil.rd(REG_ID, v);
      chw_log::check(v == ID_VALUE, $sformatf("selftest_reset: ID reads 0x%08h after reset", v));
      env.axil.rd(REG_SELFTEST_STATUS, st);
      chw_log::check(st == 0, $sformatf("selftest_reset: SELFTEST_STATUS 0x%08h after reset", st)
                     );
      env.axil.rd(REG_STATUS, v);
      chw_log::check(v[23] == 1'b0, "selftest_reset: STATUS.SELFTEST_BUSY set after reset");
      env.axil.rd(REG_MODE_FLOOR, v);
      chw_log::check(v == 0, $sformatf("selftest_reset: MODE_FLOOR reads %0d after reset", v));
      env.model.reset_spad();
      env.spad_unknown.delete();
      env.irq_enabled = 0;
      env.wait_init();
      env.enable();

      // A clean pass and a job afterwards
      pass("selftest_reset pass after reset", st);
      check_clean("selftest_reset pass after reset", st, 0);
      env.run_layer(plain_layer(3, 3, 0, 9, 9, 16, 24, 0, 0, 1, 1, 1, 1), $sformatf(
                    "selftest_reset job %0d", i));
    end
  endtask
endclass

// A stuck-at fault in a PE or in the voter's input fails the pass and raises the floor
class test_selftest_stuck extends chw_guard_test;
  function new(chw_env env);
    super.new(env, "selftest_stuck");
  endfunction

  task stuck_case(int kind, string tag, chw_layer_cfg l);
    bit [31:0] st;
    bit [31:0] v;
    int fails_before;
    int fails_after;
    int faults;
    int fault_modes[$];
    bit [31:0] fault_tiles[$];
    int passes;
    env.axil.rd(REG_SELFTEST_STATUS, st);
    passes = int'(st[15:8]);
    counter(REG_CNT_SELFTEST_FAIL, fails_before);
    pop_faults(faults, fault_modes, fault_tiles);
    fault_tiles.delete();
    fault_modes.delete();
    env.axil.wr(REG_IRQ_STATUS, 32'h4);

    // Hold the fault through the pass and the next job
    if (kind == 0) begin
      chw_tb_stuck_pkg::pe_row = 2;
      chw_tb_stuck_pkg::pe_col = 3;
      chw_tb_stuck_pkg::pe_bit = 9;
      chw_tb_stuck_pkg::pe_value = 1;
    end else begin
      chw_tb_stuck_pkg::lane_col = 5;
      chw_tb_stuck_pkg::lane_parity = 0;
      chw_tb_stuck_pkg::lane_bit = 4;
      chw_tb_stuck_pkg::lane_value = 0;
    end
    count_pulses();
    pass(tag, st);
    counting = 0;
    env.axil.rd(REG_SELFTEST_SIG, v);
    chw_log::note($sformatf("%s: SELFTEST_STATUS 0x%08h, SELFTEST_SIG 0x%08h", tag, st, v));
    chw_log::check(st[0] == 1'b1 && st[1] == 1'b1 && int'(st[15:8]) == passes + 1, $sformatf(
                   "%s: SELFTEST_STATUS 0x%08h, expected DONE and FAIL", tag, st));
    chw_log::check(uncorrectable_pulses >= 1, $sformatf(
                   "%s: o_err_uncorrectable did not pulse for the failed pass", tag));
    counter(REG_CNT_SELFTEST_FAIL, fails_after);
    chw_log::check(fails_after == fails_before + 1, $sformatf(
                   "%s: CNT_SELFTEST_FAIL went from %0d to %0d", tag, fails_before, fails_after));
    env.axil.rd(REG_IRQ_STATUS, v);
    chw_log::check(v[2] == 1'b1, $sformatf("%s: IRQ_STATUS.FAULT not set", tag));
    pop_faults(faults, fault_modes, fault_tiles);
    chw_log::check(faults == 1 && fault_tiles[0][31:16] == 16'hFFFF, $sformatf(
                   "%s: %0d fault records, the first naming layer 0x%04h, expected one of 0xFFFF",
                   tag, faults, faults > 0 ? fault_tiles[0][31:16] : 0));
    env.axil.rd(REG_MODE_FLOOR, v);
    chw_log::check(v == 2, $sformatf("%s: MODE_FLOOR reads %0d after a failed pass, expected 2",
                                     tag, v));

    // The next job runs voted and still matches the model
    env.run_layer(l, $sformatf("%s job", tag));
    chw_log::check(chw_tb_mon_pkg::history.size() > 0 && chw_tb_mon_pkg::tiles_by_mode[2] > 0 &&
                   chw_tb_mon_pkg::history[0].mode == chw_pkg::MODE_TRIPLE && last_mode() == 2,
                   $sformatf("%s: the job after the failed pass did not run in TRIPLE", tag));

    // Remove the fault, clear the floor and pass again
    chw_tb_stuck_pkg::pe_row = -1;
    chw_tb_stuck_pkg::lane_col = -1;
    env.cycles(2);
    env.axil.wr(REG_MODE_FLOOR, 32'd0);
    pass($sformatf("%s after repair", tag), st);
    check_clean($sformatf("%s after repair", tag), st, passes + 1);
  endtask

  task run();
    bit alive;
    chw_layer_cfg l;
    up(alive);
    if (!alive) return;
    l = plain_layer(3, 3, 0, 12, 12, 16, 32, 0, 2, 1, 1, 1, 1);
    stuck_case(0, "selftest_stuck PE (2, 3) accumulator bit 9 at 1", l);
    stuck_case(1, "selftest_stuck drain lane (5, 0) bit 4 at 0", l);
  endtask
endclass

// Periodic passes between jobs
class test_selftest_periodic extends chw_guard_test;
  function new(chw_env env);
    super.new(env, "selftest_periodic");
  endfunction

  task run();
    bit alive;
    bit [31:0] st;
    chw_layer_cfg l;
    int interval;
    int passes;
    up(alive);
    if (!alive) return;
    l = plain_layer(3, 3, 0, 12, 12, 24, 40, 0, 0, 1, 1, 1, 1);
    env.run_layer(l, "selftest_periodic load");
    interval = 3000;
    env.axil.wr(REG_SELFTEST_INTERVAL, 32'(interval));
    env.axil.wr(REG_SELFTEST_CTRL, 32'h2);

    // Idle: passes follow each other at the interval
    for (int i = 0; i < 3; i++) begin
      int earlier;
      longint unsigned fell;
      earlier = chw_tb_mode_pkg::st_passes;
      fell = chw_tb_mode_pkg::st_fall_cycle;
      wait_pass(earlier, "selftest_periodic idle", st);
      if (i > 0) begin
        int gap;
        gap = int'(chw_tb_mode_pkg::st_rise_cycle - fell);
        chw_log::note($sformatf("selftest_periodic: %0d cycles from a pass end to the next start",
                                gap));
        chw_log::check(gap >= interval && gap <= interval + 16, $sformatf(
                       "selftest_periodic: a pass started %0d cycles after the last, interval %0d",
                       gap, interval));
      end
      chw_log::check(st[1] == 1'b0, "selftest_periodic: a periodic pass failed");
    end

    // Jobs in between: no pass meets a job
    passes = chw_tb_mode_pkg::st_passes;
    for (int i = 0; i < 4; i++) begin
      chw_job j;
      submit_layer(l, $sformatf("selftest_periodic job %0d", i), j);
      env.collect(j);
      env.cycles($urandom_range(500, 2500));
    end
    chw_log::check(chw_tb_mode_pkg::st_passes > passes,
                   "selftest_periodic: no pass ran between the jobs");
    chw_log::check(chw_tb_mode_pkg::st_job_overlap == 0, $sformatf(
                   "selftest_periodic: a pass and a job were active together for %0d cycles",
                   chw_tb_mode_pkg::st_job_overlap));

    // Clearing PERIODIC stops the passes
    env.axil.wr(REG_SELFTEST_CTRL, 32'h0);
    env.cycles(4200);
    passes = chw_tb_mode_pkg::st_passes;
    env.cycles(2 * interval + 4200);
    chw_log::check(chw_tb_mode_pkg::st_passes == passes,
                   "selftest_periodic: a pass ran after PERIODIC was cleared");
    env.axil.rd(REG_SELFTEST_STATUS, st);
    chw_log::check(st[1] == 1'b0 && int'(st[15:8]) == (chw_tb_mode_pkg::st_passes > 255 ? 255 :
                   chw_tb_mode_pkg::st_passes), $sformatf(
                   "selftest_periodic: SELFTEST_STATUS 0x%08h after %0d passes", st,
                   chw_tb_mode_pkg::st_passes));
    store_and_check(l, "selftest_periodic");
  endtask
endclass

// The fault level from the mismatch rate raises the mode in mid-layer
class test_fault_rate extends chw_guard_test;
  function new(chw_env env);
    super.new(env, "fault_rate");
  endfunction

  // Return the index of the first tile taken at the position of a tile, in a later epoch
  task replay_of(int earlier, output int index);
    chw_pkg::tile_tag_t t;
    t = chw_tb_mon_pkg::history[earlier];
    index = -1;
    for (int c = 0; c < 50000 && index < 0; c++) begin
      for (int i = earlier + 1; i < chw_tb_mon_pkg::history.size(); i++)
      if (chw_tb_mon_pkg::history[i].epoch != t.epoch &&
          chw_tb_mon_pkg::history[i].pixel_base == t.pixel_base &&
          chw_tb_mon_pkg::history[i].band_base == t.band_base) begin
        index = i;
        break;
      end
      if (index < 0) tick();
    end
  endtask

  // Run the layer with an accumulator flip in each of several tiles at new positions
  task flipped_run(chw_layer_cfg l, int flips, string tag, output int triple_from);
    chw_job j;
    bit ok;
    bit valid;
    int target;
    submit_layer(l, tag, j);
    wait_first_tile(chw_tb_mon_pkg::executions, ok);
    target = 1;
    for (int k = 0; k < flips && target >= 0; k++) begin
      while (chw_tb_mon_pkg::pe_firsts <= target) tick();
      env.cycles(tile_time(l) / 2);
      flip(0, 0, chw_tb_pe_pkg::FLIP_ACC, 10 + k, valid);

      // Flip next a tile two places after the replay, so that each failure is a first one
      if (k + 1 < flips) begin
        replay_of(target, target);
        if (target >= 0) target += 2;
      end
    end
    env.collect(j);
    triple_from = -1;
    foreach (chw_tb_mon_pkg::history[i])
    if (chw_tb_mon_pkg::history[i].mode == chw_pkg::MODE_TRIPLE && triple_from < 0)
      triple_from = i;
  endtask

  task run();
    bit alive;
    chw_layer_cfg l;
    int prior[5];
    int later[5];
    int triple_from;
    int faults;
    int fault_modes[$];
    bit [31:0] fault_tiles[$];
    int tiles;
    up(alive);
    if (!alive) return;
    l = plain_layer(3, 3, 0, 16, 16, 32, 32, 0, 2, 1, 1, 1, 1);
    l.min_mode = 2'd1;
    tiles = tiles_in(l, 1);
    env.run_layer(l, "fault_rate load");

    // Two mismatched tiles in one window raise the level to TRIPLE
    env.axil.wr(REG_FAULT_WINDOW, 32'd100000);
    env.axil.wr(REG_FAULT_THRESHOLD, 32'h0000_0200);
    read_counters(prior);
    flipped_run(l, 2, "fault_rate threshold 2", triple_from);
    read_counters(later);
    pop_faults(faults, fault_modes, fault_tiles);
    chw_log::note($sformatf("fault_rate threshold 2: %0d tiles, TRIPLE from tile %0d, %0d faults",
                            chw_tb_mon_pkg::history.size(), triple_from, faults));
    chw_log::check(later[2] - prior[2] == 2 && later[3] == prior[3], $sformatf(
                   "fault_rate: CNT_REPLAY grew by %0d and CNT_ESCALATE by %0d, expected 2 and 0",
                   later[2] - prior[2], later[3] - prior[3]));
    chw_log::check(triple_from > 0 && last_mode() == 2, $sformatf(
                   "fault_rate: the layer did not rise to TRIPLE after two mismatches (first TRIPLE tile %0d)",
                   triple_from));
    check_rest("fault_rate threshold 2");
    store_and_check(l, "fault_rate threshold 2");

    // The level falls at the end of a quiet window and applies at the next layer start
    env.axil.wr(REG_FAULT_WINDOW, 32'd3000);
    begin
      bit [31:0] v;
      int n;
      n = 0;
      do begin
        env.cycles(1000);
        n += 1000;
        env.axil.rd(REG_STATUS, v);
      end while (v[5:4] == 2'd2 && n < 20000);
      chw_log::note($sformatf("fault_rate: STATUS.EFF_MODE fell to %0d after %0d quiet cycles",
                              v[5:4], n));
    end
    begin
      chw_job j;
      submit_layer(l, "fault_rate after quiet windows", j);
      env.collect(j);
      chw_log::check(chw_tb_mon_pkg::history.size() > 0 && chw_tb_mon_pkg::history[0].mode ==
                     chw_pkg::MODE_DUAL, $sformatf(
                     "fault_rate: the layer after quiet windows started in mode %0d, expected DUAL",
                     chw_tb_mon_pkg::history.size() > 0 ? chw_tb_mon_pkg::history[0].mode : 0));
    end

    // Thresholds of zero leave the level off
    env.axil.wr(REG_FAULT_WINDOW, 32'd100000);
    env.axil.wr(REG_FAULT_THRESHOLD, 32'h0);
    flipped_run(l, 3, "fault_rate thresholds off", triple_from);
    chw_log::check(triple_from < 0, $sformatf(
                   "fault_rate: the mode rose with both thresholds at zero (TRIPLE from tile %0d)",
                   triple_from));
    pop_faults(faults, fault_modes, fault_tiles);
    store_and_check(l, "fault_rate thresholds off");
  endtask
endclass

// Scrub: plant flips through the RAM probe and watch the scrub find them
class chw_scrub_test extends chw_guard_test;
  chw_ram_probe banks[$];

  function new(chw_env env, string name);
    super.new(env, name);
  endfunction

  // Find the scratchpad banks; returns 0 when they are not there
  function bit find_banks();
    find(72, 6144, banks);
    chw_log::check(banks.size() == 16, $sformatf(
                   "%s: found %0d scratchpad RAM wrappers of 72 x 6144 bits, expected 16", name,
                   banks.size()));
    return banks.size() == 16;
  endfunction

  // Load random bytes into a scratchpad range, planting a flip in chosen rows
  task load_planted(bit [19:0] spad, int bytes, int rows[$], int bits_per_word, string tag);
    chw_job j;
    byte unsigned b[];
    bit [39:0] m;
    foreach (rows[i]) begin
      bit [127:0] mask;
      int first;
      first = $urandom_range(0, 71 - bits_per_word);
      mask = 0;
      for (int k = 0; k < bits_per_word; k++) mask[first+k*($urandom_range(1, 2))] = 1'b1;
      banks[i%16].arm(rows[i], mask);
    end
    env.random_bytes(b, bytes);
    m = env.alloc_mem(bytes);
    env.mem_write(m, b);
    j = new();
    j.name = tag;
    j.add_xfer(env.xfer(0, m, spad, bytes, 1, 1, 0, 0, 0, 0), 0);
    env.run_job(j);
    foreach (rows[i]) begin
      chw_log::check(banks[i%16].flips > 0, $sformatf("%s: no flip planted in row %0d", tag,
                                                       rows[i]));
      banks[i%16].flips = 0;
      banks[i%16].disarm();
    end
  endtask

  // Wait until the scrub has finished a given number of further sweeps
  task wait_sweeps(int count, int limit, string tag, output bit ok);
    int target;
    int n;
    target = chw_tb_scrub_pkg::sweeps + count;
    n = 0;
    while (chw_tb_scrub_pkg::sweeps < target && n < limit) begin
      env.cycles(64);
      n += 64;
    end
    ok = chw_tb_scrub_pkg::sweeps >= target;
    chw_log::check(ok, $sformatf("%s: %0d of %0d sweeps in %0d cycles", tag,
                                 chw_tb_scrub_pkg::sweeps - target + count, count, n));
  endtask

  // Store a scratchpad range and compare it with the model
  task store_range(bit [19:0] spad, int bytes, string tag);
    chw_job j;
    bit [39:0] m;
    m = env.alloc_mem(bytes);
    j = new();
    j.name = tag;
    j.add_xfer(env.xfer(1, m, spad, bytes, 1, 1, 0, 0, 0, 0), 0);
    env.run_job(j);
    env.check_memory(tag);
  endtask
endclass

// Single-bit flips are corrected and counted by the scrub alone
class test_scrub_correct extends chw_scrub_test;
  function new(chw_env env);
    super.new(env, "scrub_correct");
  endfunction

  task run();
    bit alive;
    bit ok;
    bit [31:0] v;
    int rows[$];
    int count;
    bit [19:0] base;
    up(alive);
    if (!alive || !find_banks()) return;
    env.axil.wr(REG_SCRUB_INTERVAL, 32'd0);
    base = 20'h40000;
    for (int i = 0; i < 6; i++) rows.push_back(int'(base / 128) + 3 + 5 * i);
    load_planted(base, 4096, rows, 1, "scrub_correct load");
    env.axil.wr(REG_CNT_ECC_CORR, 32'd0);
    env.axil.wr(REG_IRQ_STATUS, 32'h18);
    count_pulses();

    // One sweep at the shortest interval finds every flip
    env.axil.wr(REG_SCRUB_INTERVAL, 32'd1);
    wait_sweeps(2, 600000, "scrub_correct", ok);
    counting = 0;
    counter(REG_CNT_ECC_CORR, count);
    chw_log::note($sformatf("scrub_correct: %0d corrected words, %0d pulses", count,
                            correctable_pulses));
    chw_log::check(count == rows.size(), $sformatf(
                   "scrub_correct: CNT_ECC_CORR reads %0d after two sweeps, %0d flips planted",
                   count, rows.size()));
    chw_log::check(correctable_pulses == rows.size() && uncorrectable_pulses == 0, $sformatf(
                   "scrub_correct: %0d correctable and %0d uncorrectable pulses, expected %0d and 0",
                   correctable_pulses, uncorrectable_pulses, rows.size()));
    env.axil.rd(REG_ECC_ADDR, v);
    chw_log::check(v[31] == 1'b0 && int'(v[16:4]) inside {rows}, $sformatf(
                   "scrub_correct: ECC_ADDR 0x%08h names no planted row", v));
    env.axil.rd(REG_IRQ_STATUS, v);
    chw_log::check(v[3] == 1'b1 && v[4] == 1'b0, $sformatf(
                   "scrub_correct: IRQ_STATUS 0x%08h, expected ECC_CORR alone", v));
    env.axil.rd(REG_SCRUB_SWEEPS, v);
    chw_log::check(int'(v) == chw_tb_scrub_pkg::sweeps, $sformatf(
                   "scrub_correct: SCRUB_SWEEPS reads %0d, %0d sweep pulses seen", v,
                   chw_tb_scrub_pkg::sweeps));

    // The words were written back, so a further sweep finds nothing
    env.axil.wr(REG_CNT_ECC_CORR, 32'd0);
    wait_sweeps(1, 300000, "scrub_correct second", ok);
    counter(REG_CNT_ECC_CORR, count);
    chw_log::check(count == 0, $sformatf(
                   "scrub_correct: %0d corrections in a sweep after the write-back", count));
    env.axil.wr(REG_SCRUB_INTERVAL, 32'h400);
    store_range(base, 4096, "scrub_correct data");
    counter(REG_CNT_ECC_CORR, count);
    chw_log::check(count == 0, $sformatf("scrub_correct: the store corrected %0d words", count));
  endtask
endclass

// Double-bit flips are poisoned by the scrub and abort a later compute read
class test_scrub_double extends chw_scrub_test;
  function new(chw_env env);
    super.new(env, "scrub_double");
  endfunction

  task run();
    bit alive;
    bit ok;
    bit [31:0] v;
    int rows[$];
    int count;
    chw_layer_cfg l;
    chw_layer_cfg other;
    chw_job j;
    up(alive);
    if (!alive || !find_banks()) return;
    env.axil.wr(REG_SCRUB_INTERVAL, 32'd0);

    // Operands of a layer, with two-bit flips in rows of its weights
    l = plain_layer(3, 3, 0, 8, 8, 32, 32, 0, 0, 1, 1, 1, 1);
    l.choose_pitches(0);
    env.place_layer(l);
    for (int i = 0; i < 3; i++) rows.push_back(int'((l.wgt_base + 20'd255) / 128) + 2 * i);
    foreach (rows[i]) banks[i].arm(rows[i], 128'h3 << (2 * i + 7));
    j = new();
    j.name = "scrub_double load";
    env.add_loads(j, l);
    env.run_job(j);
    foreach (rows[i]) begin
      chw_log::check(banks[i].flips > 0, $sformatf("scrub_double: no flip planted in row %0d",
                                                   rows[i]));
      banks[i].disarm();
    end
    env.axil.wr(REG_CNT_ECC_UNCORR, 32'd0);
    count_pulses();

    // A sweep reports every poisoned word and aborts no job
    // A job beside the sweep, placed away from the poisoned rows
    other = plain_layer(3, 3, 0, 10, 10, 16, 24, 0, 0, 1, 1, 1, 1);
    other.choose_pitches(1);
    env.place_layer(other, 20'h60000);
    j = new();
    j.name = "scrub_double job during the sweep";
    env.add_loads(j, other);
    j.add_layer(other, 1);
    void'(env.add_store(j, other));
    env.axil.wr(REG_SCRUB_INTERVAL, 32'd1);
    env.run_job(j);
    env.check_memory(j.name);
    wait_sweeps(1, 600000, "scrub_double", ok);
    env.axil.wr(REG_SCRUB_INTERVAL, 32'd0);
    env.cycles(100);
    counting = 0;
    counter(REG_CNT_ECC_UNCORR, count);
    chw_log::note($sformatf("scrub_double: %0d uncorrectable words, %0d pulses", count,
                            uncorrectable_pulses));
    chw_log::check(count >= rows.size() && count % rows.size() == 0, $sformatf(
                   "scrub_double: CNT_ECC_UNCORR reads %0d, %0d poisoned words planted", count,
                   rows.size()));
    chw_log::check(uncorrectable_pulses >= rows.size(), $sformatf(
                   "scrub_double: %0d uncorrectable pulses for %0d poisoned words",
                   uncorrectable_pulses, rows.size()));
    env.axil.rd(REG_ECC_ADDR, v);
    chw_log::check(v[31] == 1'b1 && int'(v[16:4]) inside {rows}, $sformatf(
                   "scrub_double: ECC_ADDR 0x%08h, expected a planted row with bit 31", v));

    // A compute read of a poisoned word aborts with POISON
    j = new();
    j.name = "scrub_double conv";
    j.add_layer(l, 1);
    env.place(j);
    env.predict(j);
    j.exp_status = ST_POISON;
    j.exp_index = 0;
    j.addr_in_range = 1;
    j.addr_lo = 40'(rows[0] * 128);
    j.addr_hi = 40'(rows[$] * 128 + 128);
    begin
      bit [1:0] resp;
      env.push(j, resp);
      j.pushed = resp == 2'b00;
    end
    env.collect(j);
    env.axil.wr(REG_SCRUB_INTERVAL, 32'h400);
    env.run_layer(l, "scrub_double rerun after reload");
  endtask
endclass

// Scrub write-backs racing partial writes of the DMA to the same words
class test_scrub_partial extends chw_scrub_test;
  function new(chw_env env);
    super.new(env, "scrub_partial");
  endfunction

  task run();
    bit alive;
    bit [19:0] base;
    up(alive);
    if (!alive || !find_banks()) return;
    base = 20'h60000;
    env.axil.wr(REG_SCRUB_INTERVAL, 32'd1);
    for (int round = 0; round < 8; round++) begin
      int rows[$];
      for (int i = 0; i < 8; i++) rows.push_back(int'(base / 128) + i);
      load_planted(base, 1024, rows, 1, $sformatf("scrub_partial plant %0d", round));

      // Partial words of the same rows, many times over while the scrub runs
      for (int k = 0; k < 6; k++) begin
        chw_job j;
        byte unsigned b[];
        bit [39:0] m;
        int off;
        int run;
        off = $urandom_range(0, 200);
        run = $urandom_range(1, 7);
        env.random_bytes(b, 64 * run);
        m = env.alloc_mem(b.size());
        env.mem_write(m, b);
        j = new();
        j.name = $sformatf("scrub_partial round %0d write %0d", round, k);
        j.add_xfer(env.xfer(0, m, base + 20'(off), run, 64, 1, run, 0, run + 1 + 8 * (k % 2), 0),
                   0);
        env.run_job(j);
      end
    end
    env.axil.wr(REG_SCRUB_INTERVAL, 32'h400);
    store_range(base, 2048, "scrub_partial data");
  endtask
endclass

// Sweep length, stop and alert interval
class test_scrub_sweep extends chw_scrub_test;
  function new(chw_env env);
    super.new(env, "scrub_sweep");
  endfunction

  // Return the cycles of the last sweep, from the pulse before it
  function int last_sweep();
    int n;
    n = chw_tb_scrub_pkg::sweep_cycles.size();
    if (n < 2) return 0;
    return int'(chw_tb_scrub_pkg::sweep_cycles[n-1] - chw_tb_scrub_pkg::sweep_cycles[n-2]);
  endfunction

  task run();
    bit alive;
    bit ok;
    bit [31:0] v;
    int interval;
    int length;
    int earlier;
    up(alive);
    if (!alive || !find_banks()) return;

    // Idle sweeps take 6,144 intervals
    interval = 4;
    env.axil.wr(REG_SCRUB_INTERVAL, 32'(interval));
    wait_sweeps(2, 400000, "scrub_sweep idle", ok);
    length = last_sweep();
    chw_log::note($sformatf("scrub_sweep: idle sweep at interval %0d took %0d cycles", interval,
                            length));
    chw_log::check(length >= 6144 * interval && length <= 6144 * 43, $sformatf(
                   "scrub_sweep: idle sweep of %0d cycles at interval %0d", length, interval));

    // Under heavy traffic a sweep ends within 6,144 x max(I, 43) cycles
    earlier = chw_tb_scrub_pkg::sweeps;
    fork
      begin
        for (int i = 0; i < 16 && chw_tb_scrub_pkg::sweeps < earlier + 2; i++) begin
          chw_layer_cfg l;
          chw_job j;
          chw_xfer_cfg busy;
          byte unsigned b[];
          bit [39:0] m;
          l = plain_layer(1, 1, 0, 16, 16, 32, 64, 0, 2);
          l.choose_pitches(1);
          env.place_layer(l);
          j = new();
          j.name = $sformatf("scrub_sweep traffic %0d", i);
          env.add_loads(j, l);
          j.add_layer(l, 1);
          env.random_bytes(b, 24576);
          m = env.alloc_mem(b.size());
          env.mem_write(m, b);
          busy = env.xfer(0, m, 20'h90000, 512, 48, 1, 512, 0, 520, 0);
          j.add_xfer(busy, 0);
          void'(env.add_store(j, l));
          env.run_job(j);
        end
      end
    join
    length = last_sweep();
    chw_log::note($sformatf("scrub_sweep: sweep under traffic took %0d cycles, bound %0d",
                            length, 6144 * 43));
    chw_log::check(chw_tb_scrub_pkg::sweeps >= earlier + 2 && length <= 6144 * 43, $sformatf(
                   "scrub_sweep: %0d sweeps under traffic, the last of %0d cycles, bound %0d",
                   chw_tb_scrub_pkg::sweeps - earlier, length, 6144 * 43));
    env.check_memory("scrub_sweep traffic");

    // Interval 0 stops the scrub
    env.axil.wr(REG_SCRUB_INTERVAL, 32'd0);
    env.cycles(200);
    earlier = chw_tb_scrub_pkg::sweeps;
    env.axil.rd(REG_SCRUB_SWEEPS, v);
    env.cycles(6144 * interval + 1000);
    chw_log::check(chw_tb_scrub_pkg::sweeps == earlier, "scrub_sweep: a sweep ended at interval 0");

    // The alert interval applies while the alert is high
    env.axil.wr(REG_ALERT_HOLDOFF, 32'd0);
    env.axil.wr(REG_SCRUB_INTERVAL_ALERT, 32'd3);
    env.sys.rad_alert <= 1'b1;
    wait_sweeps(2, 300000, "scrub_sweep alert", ok);
    length = last_sweep();
    chw_log::note($sformatf("scrub_sweep: sweep at the alert interval 3 took %0d cycles", length));
    chw_log::check(length >= 6144 * 3 && length <= 6144 * 43, $sformatf(
                   "scrub_sweep: sweep of %0d cycles at the alert interval 3", length));
    env.sys.rad_alert <= 1'b0;
    env.cycles(300);
    earlier = chw_tb_scrub_pkg::sweeps;
    env.cycles(6144 * 3 + 1000);
    chw_log::check(chw_tb_scrub_pkg::sweeps == earlier,
                   "scrub_sweep: the scrub ran on after the alert fell with SCRUB_INTERVAL 0");
    env.axil.rd(REG_SCRUB_SWEEPS, v);
    chw_log::check(int'(v) == chw_tb_scrub_pkg::sweeps, $sformatf(
                   "scrub_sweep: SCRUB_SWEEPS reads %0d, %0d sweep pulses seen", v,
                   chw_tb_scrub_pkg::sweeps));
  endtask
endclass

// Base of the abandon tests: alert helpers and the abandoned status
class chw_abandon_test extends chw_guard_test;
  function new(chw_env env, string name);
    super.new(env, name);
  endfunction

  // Wait until the self-test takes the array, or give up
  task wait_pass_start(string tag, output bit ok);
    int n;
    n = 0;
    while (!chw_tb_mode_pkg::st_active && n < 200000) begin
      env.cycles(1);
      n++;
    end
    ok = chw_tb_mode_pkg::st_active;
    chw_log::check(ok, $sformatf("%s: no self-test pass started within %0d cycles", tag, n));
  endtask

  // Wait until the self-test hands the array back
  task wait_pass_end(string tag);
    int n;
    n = 0;
    while (chw_tb_mode_pkg::st_active && n < 200000) begin
      env.cycles(1);
      n++;
    end
    chw_log::check(!chw_tb_mode_pkg::st_active, $sformatf(
                   "%s: the self-test kept the array for %0d cycles", tag, n));
  endtask

  // Check that the last pass reads as abandoned, neither passed nor failed
  task check_abandoned(string tag, int passes_before);
    bit [31:0] st;
    env.axil.rd(REG_SELFTEST_STATUS, st);
    chw_log::note($sformatf("%s: SELFTEST_STATUS 0x%08h", tag, st));
    chw_log::check(st[7] == 1'b1 && st[1] == 1'b0 && st[2] == 1'b0 && st[3] == 1'b0, $sformatf(
                   "%s: SELFTEST_STATUS 0x%08h, expected ABANDONED without FAIL, RUNNING or TIMEOUT",
                   tag, st));
    chw_log::check(int'(st[15:8]) == passes_before, $sformatf(
                   "%s: SELFTEST_STATUS counts %0d passes, expected %0d", tag, st[15:8],
                   passes_before));
  endtask
endclass

// An alert during a pass with a job queued: the pass is abandoned and the job's first TRIPLE tile
// comes within one tile time plus 100 cycles
class test_selftest_abandon extends chw_abandon_test;
  function new(chw_env env);
    super.new(env, "selftest_abandon");
  endfunction

  task run();
    bit alive;
    bit ok;
    bit [31:0] st;
    chw_layer_cfg l;
    int prior[5];
    int later[5];
    int passes;
    up(alive);
    if (!alive) return;
    env.axil.wr(REG_ALERT_MODE, 32'd2);
    env.axil.wr(REG_ALERT_HOLDOFF, 32'd0);

    // A 3x3 layer with three input channels, so K = 27 and a tile time is 32 cycles
    l = plain_layer(3, 3, 0, 10, 10, 3, 32, 0, 0, 1, 1, 1, 1);
    env.run_layer(l, "selftest_abandon load");
    pass("selftest_abandon first pass", st);
    check_clean("selftest_abandon first pass", st, 0);
    passes = 1;

    for (int i = 0; i < 3; i++) begin
      chw_job j;
      string tag;
      int latency;
      int budget;
      int handback;
      tag = $sformatf("selftest_abandon case %0d", i);
      read_counters(prior);
      count_pulses();
      env.axil.wr(REG_SELFTEST_CTRL, 32'h1);
      wait_pass_start(tag, ok);
      if (!ok) return;
      env.cycles(200 + 1000 * i);
      submit_layer(l, tag, j);
      env.cycles(i);
      env.sys.rad_alert <= 1'b1;
      env.collect(j);
      counting = 0;
      latency = int'(chw_tb_mon_pkg::first_triple_cycle - chw_tb_mon_pkg::alert_rise_cycle);
      handback = int'(chw_tb_mode_pkg::st_fall_cycle - chw_tb_mon_pkg::alert_rise_cycle);
      budget = tile_time(l) + 100;
      chw_log::note($sformatf(
                    "%s: alert to array handed back %0d cycles, to first TRIPLE tile %0d cycles, budget %0d",
                    tag, handback, latency, budget));
      chw_log::check(chw_tb_mon_pkg::first_triple_cycle != 0 && latency <= budget, $sformatf(
                     "%s: alert to first TRIPLE tile %0d cycles, budget %0d", tag, latency, budget));
      chw_log::check(handback <= 16 + 3, $sformatf(
                     "%s: array handed back %0d cycles after the alert, limit 16 after its synchronizer",
                     tag, handback));
      check_abandoned(tag, passes);
      read_counters(later);
      chw_log::check(later == prior && uncorrectable_pulses == 0, $sformatf(
                     "%s: counters moved from %p to %p or %0d uncorrectable pulses on an abandon",
                     tag, prior, later, uncorrectable_pulses));

      // The pass is requested again once the alert level falls
      alert_off();
      wait_pass(chw_tb_mode_pkg::st_passes, tag, st);
      check_clean($sformatf("%s pass after the alert", tag), st, passes);
      passes++;
    end
    chw_log::check(chw_tb_mode_pkg::st_job_overlap == 0, $sformatf(
                   "selftest_abandon: a pass and a job were active together for %0d cycles",
                   chw_tb_mode_pkg::st_job_overlap));
    store_and_check(l, "selftest_abandon");
  endtask
endclass

// Periodic passes under a long alert with jobs arriving: no request blocks a job
class test_selftest_alert_periodic extends chw_abandon_test;
  function new(chw_env env);
    super.new(env, "selftest_alert_periodic");
  endfunction

  task run();
    bit alive;
    bit ok;
    bit [31:0] st;
    chw_layer_cfg l;
    int handbacks;
    int ended;
    int abandons;
    int passes;
    up(alive);
    if (!alive) return;
    env.axil.wr(REG_ALERT_MODE, 32'd2);
    env.axil.wr(REG_ALERT_HOLDOFF, 32'd64);
    l = plain_layer(3, 3, 0, 10, 10, 8, 32, 0, 0, 1, 1, 1, 1);
    env.run_layer(l, "selftest_alert_periodic load");
    env.axil.wr(REG_SELFTEST_INTERVAL, 32'd600);
    env.axil.wr(REG_SELFTEST_CTRL, 32'h2);
    env.sys.rad_alert <= 1'b1;
    env.cycles(8);

    // Jobs arrive at random times during the alert, some of them during a pass. The probe counts
    // every hand-back and SELFTEST_STATUS every pass that ran to its end, so their difference
    // counts the abandons. The clear source also pulses in every pass, so its count does not.
    handbacks = chw_tb_mode_pkg::st_passes;
    env.axil.rd(REG_SELFTEST_STATUS, st);
    ended = int'(st[15:8]);
    for (int i = 0; i < 6; i++) begin
      chw_job j;
      string tag;
      longint unsigned pushed;
      tag = $sformatf("selftest_alert_periodic job %0d", i);
      if (i % 2 == 0) begin
        wait_pass_start(tag, ok);
        if (!ok) return;
        env.cycles($urandom_range(10, 1500));
      end else begin
        env.cycles($urandom_range(0, 800));
      end
      pushed = chw_tb_mon_pkg::cycle;
      submit_layer(l, tag, j);
      env.collect(j);
      chw_log::note($sformatf("%s: first tile %0d cycles after the push began", tag,
                              int'(chw_tb_mon_pkg::start_cycle - pushed)));
      chw_log::check(last_mode() == 2, $sformatf("%s: ran in mode %0d under the alert", tag,
                                                 last_mode()));
      // Re-arm the periodic request, which an abandon holds until the alert level falls
      if (i % 2 == 1) begin
        alert_off();
        env.cycles(80);
        env.sys.rad_alert <= 1'b1;
        env.cycles(8);
      end
    end
    env.axil.rd(REG_SELFTEST_STATUS, st);
    abandons = chw_tb_mode_pkg::st_passes - handbacks - (int'(st[15:8]) - ended);
    chw_log::note($sformatf("selftest_alert_periodic: %0d passes abandoned during the alert",
                            abandons));
    chw_log::check(abandons >= 3, $sformatf(
                   "selftest_alert_periodic: only %0d passes abandoned by arriving jobs", abandons));
    chw_log::check(chw_tb_mode_pkg::st_job_overlap == 0, $sformatf(
                   "selftest_alert_periodic: a pass and a job were active together for %0d cycles",
                   chw_tb_mode_pkg::st_job_overlap));

    // After the alert a periodic pass runs to its end
    alert_off();
    env.axil.rd(REG_SELFTEST_STATUS, st);
    passes = int'(st[15:8]);
    wait_pass(chw_tb_mode_pkg::st_passes, "selftest_alert_periodic after the alert", st);
    wait_pass_end("selftest_alert_periodic after the alert");
    env.axil.rd(REG_SELFTEST_STATUS, st);
    chw_log::check(st[7] == 1'b0 && st[1] == 1'b0 && int'(st[15:8]) == passes + 1, $sformatf(
                   "selftest_alert_periodic: SELFTEST_STATUS 0x%08h after the alert", st));
    env.axil.wr(REG_SELFTEST_CTRL, 32'h0);
    wait_pass_end("selftest_alert_periodic stop");
    store_and_check(l, "selftest_alert_periodic");
  endtask
endclass

// A job pushed around the start cycle of a pass under the alert level
class test_selftest_push_start extends chw_abandon_test;
  function new(chw_env env);
    super.new(env, "selftest_push_start");
  endfunction

  // Return the cycle in which the tile with an index of the running execution starts at PE (0, 0)
  task wait_pe_start(int index, output longint unsigned at);
    int n;
    at = 0;
    for (n = 0; n < 200000 && chw_tb_mon_pkg::pe_firsts <= index && !env.axil.dead; n++) tick();
    if (chw_tb_mon_pkg::pe_firsts > index) at = chw_tb_mon_pkg::cycle;
  endtask

  // Run job A with a pass requested behind it and push job B a number of cycles after A's last
  // tile has started at PE (0, 0). From there to the end of A nothing waits on the bus or on the
  // scrub, and the push is one write without random delays, so every step is a fixed number of
  // cycles. Returns B's queue cycle less the pass's first cycle, and the two steps.
  task round(chw_layer_cfg l, int push_at, string tag, output int offset, output bit abandoned,
             output int pass_after, output int queue_after);
    chw_job a;
    chw_job b;
    bit [1:0] resp;
    bit [31:0] st;
    bit ok;
    longint unsigned last_start;
    longint unsigned pushed;
    int passes;
    int executions;
    passes = chw_tb_mode_pkg::st_passes;
    executions = chw_tb_mon_pkg::executions;
    submit_layer(l, {tag, " A"}, a);
    env.axil.wr(REG_SELFTEST_CTRL, 32'h1);
    wait_first_tile(executions, ok);
    if (!ok) return;

    // Write B's address ahead, so that only the push itself is timed
    b = new();
    b.name = {tag, " B"};
    b.add_layer(l, 1);
    env.place(b);
    env.predict(b);
    env.axil.wr(REG_JOB_ADDR_LO, b.addr[31:0]);
    env.axil.wr(REG_JOB_ADDR_HI, {24'd0, b.addr[39:32]});
    wait_pe_start(tiles_in(l, 2) - 1, last_start);
    chw_log::check(last_start != 0, $sformatf("%s: A's last tile never started", tag));
    while (chw_tb_mon_pkg::cycle < last_start + longint'(push_at)) tick();
    pushed = chw_tb_mon_pkg::cycle;
    env.axil.write(REG_JOB_PUSH, {8'd0, b.id, 16'(b.descs.size())}, resp);
    b.pushed = resp == 2'b00;
    env.collect(a);
    env.collect(b);
    wait_pass(passes, tag, st);
    abandoned = st[7];
    offset = int'(chw_tb_mode_pkg::st_queue_cycle) - int'(chw_tb_mode_pkg::st_rise_cycle);
    pass_after = int'(chw_tb_mode_pkg::st_rise_cycle - last_start);
    queue_after = int'(chw_tb_mode_pkg::st_queue_cycle - pushed);
    chw_log::note($sformatf(
                  "%s: pass took the array %0d cycles after A's last tile started, B queued %0d cycles after its push began",
                  tag, pass_after, queue_after));
    if (abandoned) begin
      chw_log::note($sformatf("%s: B queued %0d cycles after the pass took the array, abandoned %0d cycles later",
                              tag, offset, int'(chw_tb_mode_pkg::st_clear_cycle -
                                                chw_tb_mode_pkg::st_queue_cycle)));
      chw_log::check(chw_tb_mode_pkg::st_clear_cycle - chw_tb_mode_pkg::st_queue_cycle <= 2,
                     $sformatf("%s: abandon %0d cycles after the job was queued", tag, int'(
                               chw_tb_mode_pkg::st_clear_cycle - chw_tb_mode_pkg::st_queue_cycle)));
      check_abandoned(tag, int'(st[15:8]));
      // The abandoned pass runs after a short fall of the alert
      alert_off();
      wait_pass(chw_tb_mode_pkg::st_passes, tag, st);
      wait_pass_end(tag);
      env.sys.rad_alert <= 1'b1;
      env.cycles(8);
    end else begin
      chw_log::note($sformatf("%s: B queued %0d cycles after the pass took the array, no abandon",
                              tag, offset));
      chw_log::check(offset < 0, $sformatf(
                     "%s: a pass kept the array with a job queued %0d cycles into it", tag, offset));
      wait_pass_end(tag);
    end
    env.axil.rd(REG_SELFTEST_STATUS, st);
    chw_log::check(st[1] == 1'b0, $sformatf("%s: SELFTEST_STATUS 0x%08h shows a failure", tag, st));
  endtask

  task run();
    bit alive;
    bit abandoned;
    bit landed;
    chw_layer_cfg l;
    int offset;
    int pass_after;
    int queue_after;
    int push_at;
    up(alive);
    if (!alive) return;
    env.axil.wr(REG_ALERT_MODE, 32'd2);
    env.axil.wr(REG_ALERT_HOLDOFF, 32'd0);

    // Stop the scrub under the alert too. Its steps come every 64 cycles from reset, and a locked
    // scrub access that meets A's last tiles delays the pass by a few cycles in a round whose
    // phase the earlier traffic has set, so the step measured in one round would miss in another.
    env.axil.wr(REG_SCRUB_INTERVAL_ALERT, 32'd0);
    env.axil.aw_delay_max = 0;
    env.axil.w_delay_max = 0;
    l = plain_layer(1, 1, 0, 8, 8, 32, 32);
    env.run_layer(l, "selftest_push_start load");
    env.sys.rad_alert <= 1'b1;
    env.cycles(8);

    // Measure both steps with B pushed long after the pass has started
    round(l, 1000, "selftest_push_start steps", offset, abandoned, pass_after, queue_after);

    // Aim B's queue cycle at the pass's first cycle, and one cycle to either side of it
    push_at = pass_after - queue_after;
    landed = 0;
    for (int k = 0; k < 3 && !env.axil.dead; k++) begin
      int shift;
      string tag;
      shift = k == 0 ? 0 : (k == 1 ? -1 : 1);
      tag = $sformatf("selftest_push_start shift %0d", shift);
      if (push_at + shift < 0) continue;
      round(l, push_at + shift, tag, offset, abandoned, pass_after, queue_after);

      // A job queued in the cycle before keeps the pass from starting, so it runs behind B
      if (shift < 0) begin
        chw_log::check(!abandoned, $sformatf("%s: the pass started with B already queued", tag));
      end else begin
        chw_log::check(offset == shift && abandoned, $sformatf(
                       "%s: B queued %0d cycles after the pass's first cycle (aimed at %0d), abandon %0d",
                       tag, offset, shift, abandoned));
      end
      if (shift == 0) begin
        landed = offset == 0 && abandoned;
        chw_log::note($sformatf("%s: the aim %s", tag, landed ? "landed" : "missed"));
      end
    end
    chw_log::check(landed, "selftest_push_start: no push was queued in a pass's first cycle");
    chw_log::check(chw_tb_mode_pkg::st_job_overlap == 0, $sformatf(
                   "selftest_push_start: a pass and a job were active together for %0d cycles",
                   chw_tb_mode_pkg::st_job_overlap));
    alert_off();
    store_and_check(l, "selftest_push_start");
  endtask
endclass

// The clear step of a clean pass, abandons aimed around it, a suppressed clear, and upsets of the
// pass-active and grant registers during a pass
class test_selftest_clear_step extends chw_abandon_test;
  int clear_source;
  int active;
  int grant;

  function new(chw_env env);
    super.new(env, "selftest_clear_step");
  endfunction

  // Run a pass cycle by cycle; returns the pass's clear pulses and their cycles from its start,
  // and the cycles of its tile starts at PE (0, 0)
  task watched_pass(string tag, output bit [31:0] st, ref int clear_at[$], ref int starts_at[$]);
    int passes;
    int clears;
    int starts;
    int n;
    clear_at.delete();
    starts_at.delete();
    passes = chw_tb_mode_pkg::st_passes;
    env.axil.wr(REG_SELFTEST_CTRL, 32'h1);
    for (n = 0; n < 20000 && !chw_tb_mode_pkg::st_active; n++) tick();
    clears = chw_tb_mode_pkg::st_clears;
    starts = chw_tb_mon_pkg::pe_starts;
    for (n = 0; n < 20000 && chw_tb_mode_pkg::st_passes == passes; n++) begin
      tick();
      if (chw_tb_mode_pkg::st_clears != clears)
        clear_at.push_back(int'(chw_tb_mode_pkg::st_clear_cycle - chw_tb_mode_pkg::st_rise_cycle));
      if (chw_tb_mon_pkg::pe_starts != starts)
        starts_at.push_back(int'(chw_tb_mon_pkg::cycle - chw_tb_mode_pkg::st_rise_cycle));
      clears = chw_tb_mode_pkg::st_clears;
      starts = chw_tb_mon_pkg::pe_starts;
    end
    wait_pass(passes, tag, st);
  endtask

  // Check a failed pass and its report, then clear the floor and pass again
  task check_failed(string tag, bit [31:0] st, int passes, int fails_before);
    bit [31:0] v;
    int fails;
    int faults;
    int fault_modes[$];
    bit [31:0] fault_tiles[$];
    counting = 0;
    chw_log::note($sformatf("%s: SELFTEST_STATUS 0x%08h (failing sub-pass %0d, time-out %0d)", tag,
                            st, st[6:4], st[3]));
    chw_log::check(st[0] == 1'b1 && st[1] == 1'b1 && st[7] == 1'b0 &&
                   int'(st[15:8]) == passes + 1, $sformatf(
                   "%s: SELFTEST_STATUS 0x%08h, expected DONE and FAIL", tag, st));
    counter(REG_CNT_SELFTEST_FAIL, fails);
    chw_log::check(fails == fails_before + 1 && uncorrectable_pulses >= 1, $sformatf(
                   "%s: CNT_SELFTEST_FAIL went from %0d to %0d, %0d uncorrectable pulses", tag,
                   fails_before, fails, uncorrectable_pulses));
    pop_faults(faults, fault_modes, fault_tiles);
    chw_log::check(faults == 1 && fault_tiles[0][31:16] == 16'hFFFF, $sformatf(
                   "%s: %0d fault records, expected one of layer 0xFFFF", tag, faults));
    env.axil.rd(REG_MODE_FLOOR, v);
    chw_log::check(v == 2, $sformatf("%s: MODE_FLOOR reads %0d after a failed pass", tag, v));
    env.axil.wr(REG_MODE_FLOOR, 32'd0);
    env.axil.wr(REG_IRQ_STATUS, 32'h4);
    pass({tag, ", pass after it"}, st);
    check_clean({tag, ", pass after it"}, st, passes + 1);
  endtask

  task run();
    bit alive;
    bit ok;
    bit held;
    bit [31:0] st;
    int clear_at[$];
    int starts_at[$];
    int prior[5];
    int later[5];
    int offset;
    int passes;
    int fails;
    int aims[8] = '{-40, -6, -4, -3, -2, -1, 0, 2};
    up(alive);
    if (!alive) return;
    clear_source = find_keep("u_safety.u_clear");
    active = find_keep("u_safety.u_active");
    grant = find_keep("u_cmd.u_st_grant");
    if (clear_source < 0 || active < 0 || grant < 0) return;
    env.axil.wr(REG_ALERT_MODE, 32'd2);
    env.axil.wr(REG_ALERT_HOLDOFF, 32'd0);
    env.axil.wr(REG_SCRUB_INTERVAL_ALERT, 32'd0);

    // A clean pass has one clear pulse, between the clear tile's start and tile 16's
    watched_pass("selftest_clear_step clean", st, clear_at, starts_at);
    check_clean("selftest_clear_step clean", st, 0);
    passes = 1;
    chw_log::note($sformatf(
                  "selftest_clear_step: %0d tile starts at PE (0, 0), clear pulses at cycles %p of the pass",
                  starts_at.size(), clear_at));
    chw_log::check(starts_at.size() == 97 && clear_at.size() == 1, $sformatf(
                   "selftest_clear_step: %0d tile starts and %0d clear pulses in a pass, expected 97 and 1",
                   starts_at.size(), clear_at.size()));
    if (starts_at.size() != 97 || clear_at.size() != 1) return;
    offset = clear_at[0];
    chw_log::note($sformatf(
                  "selftest_clear_step: the clear tile starts at PE (0, 0) in cycle %0d, the clear source pulses %0d cycles later, tile 16 starts %0d cycles after the pulse",
                  starts_at[16], offset - starts_at[16], starts_at[17] - offset));
    chw_log::check(offset > starts_at[16] && offset < starts_at[17], $sformatf(
                   "selftest_clear_step: clear pulse at cycle %0d, outside the clear tile (%0d to %0d)",
                   offset, starts_at[16], starts_at[17]));

    // Abandons by the alert around the clear step, each followed by a clean pass
    foreach (aims[k]) begin
      string tag;
      int handback;
      int clears;
      tag = $sformatf("selftest_clear_step alert %0d cycles from the clear", aims[k]);
      read_counters(prior);
      count_pulses();
      clears = chw_tb_mode_pkg::st_clears;
      env.axil.wr(REG_SELFTEST_CTRL, 32'h1);
      wait_pass_start(tag, ok);
      if (!ok) return;
      alert_at(chw_tb_mode_pkg::st_rise_cycle + longint'(offset + aims[k]));
      wait_pass_end(tag);
      counting = 0;
      handback = int'(chw_tb_mode_pkg::st_fall_cycle - chw_tb_mon_pkg::alert_rise_cycle);
      chw_log::note($sformatf("%s: array handed back %0d cycles after the alert, %0d clear pulses",
                              tag, handback, chw_tb_mode_pkg::st_clears - clears));
      chw_log::check(handback <= 16 + 3, $sformatf(
                     "%s: array handed back %0d cycles after the alert, limit 16 after its synchronizer",
                     tag, handback));
      check_abandoned(tag, passes);
      read_counters(later);
      chw_log::check(later == prior && uncorrectable_pulses == 0, $sformatf(
                     "%s: counters moved from %p to %p or %0d uncorrectable pulses on an abandon",
                     tag, prior, later, uncorrectable_pulses));
      alert_off();
      wait_pass(chw_tb_mode_pkg::st_passes, tag, st);
      check_clean({tag, ", pass after the alert"}, st, passes);
      passes++;
    end

    // A clear source flipped off in its pulse leaves the clear tile in flight, so the pass fails
    begin
      string tag;
      int n;
      tag = "selftest_clear_step clear suppressed";
      counter(REG_CNT_SELFTEST_FAIL, fails);
      count_pulses();
      env.axil.wr(REG_SELFTEST_CTRL, 32'h1);
      wait_pass_start(tag, ok);
      if (!ok) return;

      // Look at the register between two edges, and flip it there in the cycle it is set
      held = 0;
      for (n = 0; n < 20000 && !held; n++) begin
        @(negedge env.sys.clk);
        chw_tb_keep_pkg::nonzero.delete();
        ->chw_tb_keep_pkg::sample;
        #0;
        held = chw_tb_keep_pkg::nonzero.exists(clear_source);
      end
      chw_log::check(held, $sformatf("%s: the clear source was never set", tag));
      chw_tb_keep_pkg::flip_index = '{clear_source};
      chw_tb_keep_pkg::flip_bits = '{0};
      ->chw_tb_keep_pkg::kick;
      #1;
      chw_tb_keep_pkg::flip_index.delete();
      chw_log::note($sformatf("%s: clear source flipped off %0d cycles into the pass", tag,
                              int'(chw_tb_mon_pkg::cycle - chw_tb_mode_pkg::st_rise_cycle)));
      wait_pass(chw_tb_mode_pkg::st_passes, tag, st);
      check_failed(tag, st, passes, fails);
      passes += 2;
    end

    // One-cycle upsets of pass-active and of the grant during a pass. The safety probe counts a
    // flipped pass-active as a hand-back, so the end of the pass is taken from SELFTEST_STATUS.
    for (int k = 0; k < 4; k++) begin
      string tag;
      int at;
      int index;
      int handbacks;
      int n;
      index = k < 2 ? active : grant;
      at = $urandom_range(20, 3200);
      tag = $sformatf("selftest_clear_step %s flipped %0d cycles into a pass", k < 2 ?
                      "pass-active" : "grant", at);
      counter(REG_CNT_SELFTEST_FAIL, fails);
      count_pulses();
      env.axil.wr(REG_SELFTEST_CTRL, 32'h1);
      wait_pass_start(tag, ok);
      if (!ok) return;
      while (chw_tb_mon_pkg::cycle < chw_tb_mode_pkg::st_rise_cycle + longint'(at)) tick();
      handbacks = chw_tb_mode_pkg::st_passes;
      flip_keep(index, 0, held);
      chw_log::check(held, $sformatf("%s: the register was not set in the flipped cycle", tag));

      // Wait until a pass has been counted, which an abandoned pass is not
      n = 0;
      do begin
        env.cycles(32);
        n += 32;
        env.axil.rd(REG_SELFTEST_STATUS, st);
      end while (int'(st[15:8]) == passes && n < 20000 && !env.axil.dead);
      wait_pass_end(tag);
      env.axil.rd(REG_SELFTEST_STATUS, st);
      counting = 0;
      chw_log::note($sformatf("%s: SELFTEST_STATUS 0x%08h after %0d hand-backs", tag, st,
                              chw_tb_mode_pkg::st_passes - handbacks));
      chw_log::check(!st[1], $sformatf("%s: the pass failed instead of being abandoned", tag));
      if (st[1]) begin
        check_failed(tag, st, passes, fails);
        passes += 2;
      end else begin
        check_clean(tag, st, passes);
        passes++;
      end

      // A pass that finds pass-active or the grant low is abandoned and runs again
      chw_log::check(chw_tb_mode_pkg::st_passes - handbacks >= 2, $sformatf(
                     "%s: the pass was not abandoned and run again (%0d hand-backs)", tag,
                     chw_tb_mode_pkg::st_passes - handbacks));
    end
    chw_log::check(chw_tb_mode_pkg::st_job_overlap == 0, $sformatf(
                   "selftest_clear_step: a pass and a job were active together for %0d cycles",
                   chw_tb_mode_pkg::st_job_overlap));
  endtask
endclass

// Upsets of the self-test controls in DUAL, TRIPLE and PERF jobs. The array's test preload, the
// chain-lane steering and the array clear act only while the safety unit's pass state and the
// command processor's grant agree, so one flipped register must change no output.
class test_selftest_ctl_flip extends chw_guard_test;
  string target_names[3] = '{"pass state", "array grant", "clear source"};
  string target_paths[3] = '{"u_safety.u_active", "u_cmd.u_st_grant", "u_safety.u_clear"};
  int targets[3];

  function new(chw_env env);
    super.new(env, "selftest_ctl_flip");
  endfunction

  // Count the memory bytes that differ from the model, without failing
  function int memory_differences();
    int bad;
    bad = 0;
    foreach (env.model.mem.lines[k]) begin
      bit [255:0] got;
      bit [255:0] exp;
      got = env.axi.mem.get_line(k);
      exp = env.model.mem.get_line(k);
      if (got == exp) continue;
      for (int i = 0; i < 32; i++)
      if (got[i*8+:8] != exp[i*8+:8] && !env.mem_unknown.exists({k, 5'd0} + 40'(i))) bad++;
    end
    return bad;
  endfunction

  // Run one job of a mode with one flip of a register at a random cycle of its tiles, then a pass
  task flip_case(chw_layer_cfg l, int mode, int target, string tag);
    string mode_name[3] = '{"PERF", "DUAL", "TRIPLE"};
    chw_job j;
    bit ok;
    bit [31:0] st;
    bit [31:0] idx;
    bit [39:0] fa;
    bit [31:0] v;
    int prior[5];
    int later[5];
    int faults;
    int fault_modes[$];
    bit [31:0] fault_tiles[$];
    int wrong_before;
    int delay;
    int span;
    int bit_index;
    int passes;
    int fails_before;
    int fails_after;
    int executions;
    int overlap;
    int differ;
    bit held;
    l.min_mode = 2'(mode);
    overlap = chw_tb_mode_pkg::st_job_overlap;
    read_counters(prior);
    counter(REG_CNT_SELFTEST_FAIL, fails_before);
    wrong_before = chw_tb_mon_pkg::wrong_bytes;
    span = tiles_in(l, mode) * tile_time(l);
    delay = $urandom_range(0, span);
    bit_index = $urandom_range(0, chw_tb_keep_pkg::widths[targets[target]] - 1);

    // Flip while the job's tiles run. A PERF job is judged by its stored outputs alone.
    differ = 0;
    executions = chw_tb_mon_pkg::executions;
    submit_layer(l, tag, j);
    if (mode == 0) env.monitor_job_aborted(j);
    wait_first_tile(executions, ok);
    if (!ok) return;
    env.cycles(delay);
    chw_tb_ctl_pkg::quiet = target != 2;
    flip_keep(targets[target], bit_index, held);
    env.cycles(2);
    chw_tb_ctl_pkg::quiet = 0;
    chw_log::note($sformatf(
                  "%s: %s bit %0d flipped from %0d, %0d cycles after the first tile (%0d cycles of tiles)",
                  tag, target_names[target], bit_index, held, delay, span));

    // The job must end, and in DUAL and TRIPLE end correctly
    if (mode == 0) begin
      env.wait_record(ok, st, idx, fa);
      chw_log::check(ok, $sformatf("%s: no completion record within %0d cycles", tag,
                                   env.job_timeout));
      if (!ok) return;
      if (st[3:0] != 0) begin
        env.forget_job(j);
        env.axil.wr(REG_CTRL, CTRL_ENABLE | CTRL_RESUME);
      end else begin
        chw_job s;
        differ = memory_differences();
        s = new();
        s.name = {tag, " store"};
        void'(env.add_store(s, l));
        env.run_job(s);
        differ = memory_differences() - differ;
      end
      $display("%s: PERF job ended with status %0d, %0d stored output bytes differ from the model",
               tag, st[3:0], differ);
    end else begin
      env.collect(j);
      chw_log::check(chw_tb_mon_pkg::wrong_bytes == wrong_before, $sformatf(
                     "%s: %0d wrong output bytes in %s", tag,
                     chw_tb_mon_pkg::wrong_bytes - wrong_before, mode_name[mode]));
    end
    read_counters(later);
    pop_faults(faults, fault_modes, fault_tiles);
    counter(REG_CNT_SELFTEST_FAIL, fails_after);
    env.axil.rd(REG_SELFTEST_STATUS, st);
    $display(
        "%s: mismatches +%0d, votes +%0d, replays +%0d, escalations +%0d, uncorrectable +%0d, %0d fault records, failed passes +%0d, SELFTEST_STATUS 0x%08h",
        tag, later[0] - prior[0], later[1] - prior[1], later[2] - prior[2], later[3] - prior[3],
        later[4] - prior[4], faults, fails_after - fails_before, st);
    if (mode != 0)
      chw_log::check(later[3] == prior[3] && later[4] == prior[4], $sformatf(
                     "%s: one flip escalated or made a tile uncorrectable", tag));

    // A pass afterwards must be clean
    env.axil.wr(REG_MODE_FLOOR, 32'd0);
    env.axil.rd(REG_SELFTEST_STATUS, st);
    passes = int'(st[15:8]);
    pass({tag, " pass"}, st);
    check_clean({tag, " pass"}, st, passes);

    // The safety probe sees a flipped pass-active as one cycle of a pass during the job
    chw_log::check(chw_tb_mode_pkg::st_job_overlap - overlap <= (target == 0 ? 1 : 0), $sformatf(
                   "%s: a pass and a job were active together for %0d cycles", tag,
                   chw_tb_mode_pkg::st_job_overlap - overlap));
  endtask

  task run();
    bit alive;
    bit ok;
    chw_layer_cfg l;
    int flips[3];
    string mode_name[3] = '{"PERF", "DUAL", "TRIPLE"};
    up(alive);
    if (!alive) return;
    if (!$value$plusargs("ctl_flips=%d", flips[1])) flips[1] = 2;
    flips[2] = flips[1];
    flips[0] = 1;

    // Find the three registers through the keep probe
    ok = 1;
    foreach (target_paths[t]) begin
      targets[t] = find_keep(target_paths[t]);
      if (targets[t] < 0) ok = 0;
    end
    if (!ok) return;

    // A layer with tiles of 144 cycles, 8 DUAL, 14 TRIPLE and 4 PERF tiles
    l = plain_layer(3, 3, 0, 10, 10, 16, 32, 0, 0, 1, 1, 1, 1);
    env.run_layer(l, "selftest_ctl_flip load");
    foreach (targets[t])
    for (int m = 1; m <= 3; m++) begin
      int mode;
      mode = m % 3;
      for (int k = 0; k < flips[mode] && !env.axil.dead; k++)
      flip_case(l, mode, t, $sformatf("selftest_ctl_flip %s %s %0d", target_names[t],
                                      mode_name[mode], k));
      if (mode == 0) begin
        chw_job j;
        l.min_mode = 2'd0;
        submit_layer(l, "selftest_ctl_flip PERF clean", j);
        env.collect(j);
      end
      store_and_check(l, $sformatf("selftest_ctl_flip %s %s", target_names[t], mode_name[mode]));
    end
  endtask
endclass

// Return the mode, self-test or scrub test of a name
function automatic chw_test create_safety(string name, chw_env env);
  test_selftest_clean t_clean;
  test_selftest_jobs t_jobs;
  test_selftest_reset t_reset;
  test_selftest_stuck t_stuck;
  test_selftest_periodic t_periodic;
  test_selftest_abandon t_abandon;
  test_selftest_alert_periodic t_alert_periodic;
  test_selftest_push_start t_push_start;
  test_selftest_ctl_flip t_ctl_flip;
  test_selftest_clear_step t_clear_step;
  test_fault_rate t_rate;
  test_scrub_correct t_correct;
  test_scrub_double t_double;
  test_scrub_partial t_partial;
  test_scrub_sweep t_sweep;
  case (name)
    "selftest_clean": begin
      t_clean = new(env);
      return t_clean;
    end
    "selftest_jobs": begin
      t_jobs = new(env);
      return t_jobs;
    end
    "selftest_reset": begin
      t_reset = new(env);
      return t_reset;
    end
    "selftest_stuck": begin
      t_stuck = new(env);
      return t_stuck;
    end
    "selftest_periodic": begin
      t_periodic = new(env);
      return t_periodic;
    end
    "selftest_abandon": begin
      t_abandon = new(env);
      return t_abandon;
    end
    "selftest_alert_periodic": begin
      t_alert_periodic = new(env);
      return t_alert_periodic;
    end
    "selftest_push_start": begin
      t_push_start = new(env);
      return t_push_start;
    end
    "selftest_clear_step": begin
      t_clear_step = new(env);
      return t_clear_step;
    end
    "selftest_ctl_flip": begin
      t_ctl_flip = new(env);
      return t_ctl_flip;
    end
    "fault_rate": begin
      t_rate = new(env);
      return t_rate;
    end
    "scrub_correct": begin
      t_correct = new(env);
      return t_correct;
    end
    "scrub_double": begin
      t_double = new(env);
      return t_double;
    end
    "scrub_partial": begin
      t_partial = new(env);
      return t_partial;
    end
    "scrub_sweep": begin
      t_sweep = new(env);
      return t_sweep;
    end
    default: return create_mode(name, env);
  endcase
endfunction
