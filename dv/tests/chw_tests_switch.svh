// Switch timing tests

// A queue flush or a STOP meeting descriptors that were read ahead: during a self-test pass, and
// behind a running job. A job pushed after the flush, also from the same descriptor address with
// new contents, must run its own descriptors, and a flushed job must leave no trace.
class test_flush_read_ahead extends chw_guard_test;
  chw_layer_cfg first;
  chw_layer_cfg second;
  chw_layer_cfg long;

  function new(chw_env env);
    super.new(env, "flush_read_ahead");
  endfunction

  // Place a job's descriptors at a given address, as software that reuses its buffer does
  function void place_at(chw_job j, bit [39:0] addr);
    j.addr = addr;
    foreach (j.descs[k]) begin
      byte unsigned b[];
      b = new[64];
      for (int i = 0; i < 16; i++)
      for (int n = 0; n < 4; n++) b[4*i+n] = j.descs[k].word(i) >> (8 * n);
      env.mem_write(j.addr + 40'(64 * k), b);
    end
    j.id = env.next_id++;
  endfunction

  // Load a layer's operands at a scratchpad base of its own, run it and check its outputs
  task load_at(chw_layer_cfg l, bit [19:0] base, string tag);
    chw_job j;
    l.choose_pitches(2);
    env.place_layer(l, base);
    j = new();
    j.name = tag;
    env.add_loads(j, l);
    j.add_layer(l, 1);
    void'(env.add_store(j, l));
    chw_log::note($sformatf("%s: %s", tag, l.describe()));
    env.run_job(j);
    env.check_memory(tag);
  endtask

  // Return a job of one resident layer and a store of its output to fresh memory
  function chw_job stored_layer(chw_layer_cfg l, string tag);
    chw_job j;
    j = new();
    j.name = tag;
    j.add_layer(l, 1);
    void'(env.add_store(j, l));
    return j;
  endfunction

  // Push a job that the model does not run, since it must be flushed
  task push_unpredicted(chw_job j, bit reuse, bit [39:0] addr);
    bit [1:0] resp;
    if (reuse) place_at(j, addr);
    else env.place(j);
    env.push(j, resp);
    chw_log::check(resp == 2'b00, $sformatf("%s: JOB_PUSH returned response %0d", j.name, resp));
  endtask

  // Push a predicted job, at the address of an earlier one where reuse is set
  task push_predicted(chw_job j, bit reuse, bit [39:0] addr);
    bit [1:0] resp;
    if (reuse) place_at(j, addr);
    else env.place(j);
    env.predict(j);
    env.push(j, resp);
    chw_log::check(resp == 2'b00, $sformatf("%s: JOB_PUSH returned response %0d", j.name, resp));
    j.pushed = resp == 2'b00;
  endtask

  // Wait until a self-test pass is running
  task wait_pass_running(string tag, output bit ok);
    int n;
    n = 0;
    while (!chw_tb_mode_pkg::st_active && n < 20000) begin
      tick();
      n++;
    end
    ok = chw_tb_mode_pkg::st_active;
    chw_log::check(ok, $sformatf("%s: no self-test pass started within %0d cycles", tag, n));
  endtask

  // Check that no record or queued job is left and that nothing else comes
  task check_quiet(string tag);
    bit [31:0] v;
    env.cycles(3000);
    env.axil.rd(REG_STATUS, v);
    chw_log::check(
        v[11:8] == 0 && v[15:12] == 0 && v[6] == 1'b0 && v[1] == 1'b0, $sformatf(
        "%s: STATUS 0x%08h, expected no queued job, no record, not busy, not halted", tag, v));
  endtask

  // Flush a job pushed during a pass, after its first descriptor may have been read ahead
  task pass_case(bit reuse);
    chw_job flushed;
    chw_job kept;
    bit ok;
    bit [31:0] st;
    int passes;
    int executions;
    longint unsigned reads;
    string tag;
    tag = $sformatf("flush_read_ahead pass, %s address", reuse ? "same" : "new");
    passes = chw_tb_mode_pkg::st_passes;
    executions = chw_tb_mon_pkg::executions;

    // Request a pass and push a job behind it
    env.axil.wr(REG_SELFTEST_CTRL, 32'h1);
    wait_pass_running(tag, ok);
    if (!ok) return;
    reads   = env.axi.rd_bursts;
    flushed = stored_layer(first, {tag, " flushed job"});
    push_unpredicted(flushed, 0, 0);
    env.cycles(300);
    chw_log::note(
        $sformatf(
        "%s: %0d read bursts while the pass ran with a job queued", tag, env.axi.rd_bursts - reads
        ));

    // Flush it, then push another job while the pass still runs
    env.axil.wr(REG_CTRL, CTRL_ENABLE | CTRL_FLUSH);
    kept = stored_layer(second, {tag, " kept job"});
    push_predicted(kept, reuse, flushed.addr);
    chw_log::check(chw_tb_mode_pkg::st_active, $sformatf(
                   "%s: the pass ended before the second push", tag));
    env.collect(kept);
    wait_pass(passes, tag, st);
    check_clean(tag, st, passes);
    chw_log::check(
        chw_tb_mon_pkg::executions == executions + 1, $sformatf(
        "%s: %0d layer executions, expected one", tag, chw_tb_mon_pkg::executions - executions));
    check_quiet(tag);
    env.check_memory(tag);
  endtask

  // Flush a job queued behind a running job, then push another in its place
  task job_case(bit reuse);
    chw_job running;
    chw_job flushed;
    chw_job kept;
    bit ok;
    int executions;
    string tag;
    tag = $sformatf("flush_read_ahead behind a job, %s address", reuse ? "same" : "new");
    running = stored_layer(long, {tag, " running job"});
    env.submit(running);
    wait_first_tile(chw_tb_mon_pkg::executions, ok);
    executions = chw_tb_mon_pkg::executions;
    flushed = stored_layer(first, {tag, " flushed job"});
    push_unpredicted(flushed, 0, 0);
    env.cycles(200);
    env.axil.wr(REG_CTRL, CTRL_ENABLE | CTRL_FLUSH);
    kept = stored_layer(second, {tag, " kept job"});
    push_predicted(kept, reuse, flushed.addr);
    env.collect(running);
    env.collect(kept);
    chw_log::check(chw_tb_mon_pkg::executions == executions + 1, $sformatf(
                   "%s: %0d layer executions after the first, expected one",
                   tag,
                   chw_tb_mon_pkg::executions - executions
                   ));
    check_quiet(tag);
    env.check_memory(tag);
  endtask

  // Set STOP during a pass, push a job, and require no bus read until STOP is cleared
  task stop_case();
    chw_job j;
    bit ok;
    bit [31:0] v;
    bit [31:0] st;
    int passes;
    int n;
    longint unsigned reads;
    string tag;
    tag = "flush_read_ahead STOP during a pass";
    passes = chw_tb_mode_pkg::st_passes;
    env.axil.wr(REG_SELFTEST_CTRL, 32'h1);
    wait_pass_running(tag, ok);
    if (!ok) return;
    env.axil.wr(REG_CTRL, CTRL_ENABLE | CTRL_STOP);
    n = 0;
    do begin
      env.axil.rd(REG_STATUS, v);
      n += 10;
    end while (v[0] !== 1'b1 && n < 20000 && !env.axil.dead);
    chw_log::check(v[0] === 1'b1, $sformatf("%s: STATUS.IDLE not set after STOP", tag));
    reads = env.axi.rd_bursts;
    j = stored_layer(second, {tag, " job"});
    push_predicted(j, 0, 0);

    // Hold STOP past the end of the pass, so that the job could be taken
    wait_pass(passes, tag, st);
    env.cycles(500);
    chw_log::check(env.axi.rd_bursts == reads && !env.axi.busy(), $sformatf(
                   "%s: %0d read bursts issued while STOP was set and IDLE had read 1",
                   tag,
                   env.axi.rd_bursts - reads
                   ));
    check_clean(tag, st, passes);
    env.axil.wr(REG_CTRL, CTRL_ENABLE);
    env.collect(j);
    check_quiet(tag);
    env.check_memory(tag);
  endtask

  task run();
    bit alive;
    up(alive);
    if (!alive) return;

    // Load the operands of three layers, each run once with its outputs checked
    first  = plain_layer(3, 3, 0, 8, 8, 16, 24, 0, 0, 1, 1, 1, 1);
    second = plain_layer(1, 1, 0, 9, 7, 24, 40);
    long   = plain_layer(3, 3, 0, 12, 12, 32, 48, 0, 0, 1, 1, 1, 1);
    load_at(first, 20'h00100, "flush_read_ahead first layer");
    load_at(second, 20'h10000, "flush_read_ahead second layer");
    load_at(long, 20'h20000, "flush_read_ahead long layer");

    pass_case(0);
    pass_case(1);
    job_case(0);
    job_case(1);
    stop_case();
    chw_log::check(chw_tb_mode_pkg::st_job_overlap == 0, $sformatf(
                   "flush_read_ahead: a pass and a job were active together for %0d cycles",
                   chw_tb_mode_pkg::st_job_overlap
                   ));
  endtask
endclass

// A mode rise that meets a rewind into the retiring layer while the issuing layer has issued
// tiles: the fault-rate level raised by the mismatch itself, or MODE_FLOOR written as the rewind
// is seen, with CTRL.LAYER_REPLAY clear and set
class test_rate_rewind_overlap extends test_overlap_faults;
  function new(chw_env env);
    super.new(env);
    name = "rate_rewind_overlap";
  endfunction

  // Fail one tile of the retiring layer and raise the mode by the rate level or the floor
  task rise_case(bit floor, int delay, bit replay);
    chw_job j;
    bit ok;
    int prior[5];
    int later[5];
    int faults;
    int fault_modes[$];
    bit [31:0] fault_tiles[$];
    int target;
    int rewinds;
    int restarts;
    int triple_before;
    string tag;
    tag = $sformatf(
        "rate_rewind_overlap %s%s%s",
        floor ? "MODE_FLOOR" : "rate level",
        floor ? $sformatf(
            " %0d cycles after the rewind", delay
        ) : "",
        replay ? ", LAYER_REPLAY" : ""
    );
    load_pair(tag, j);
    pop_faults(faults, fault_modes, fault_tiles);
    fault_modes.delete();
    fault_tiles.delete();
    read_counters(prior);

    // Let one mismatched tile raise the rate level to TRIPLE, or hold the rate level off
    if (!floor) begin
      env.axil.wr(REG_FAULT_WINDOW, 32'd1000000);
      env.axil.wr(REG_FAULT_THRESHOLD, 32'h0000_0100);
    end
    env.axil.wr(REG_CTRL, CTRL_ENABLE | (replay ? CTRL_LAYER_REPLAY : 0));
    rewinds = chw_tb_mode_pkg::rewinds;
    restarts = chw_tb_mon_pkg::restarts;
    triple_before = chw_tb_mon_pkg::tiles_by_mode[2];
    env.submit(j);

    // Fail the tile that PE (0, 0) accumulates half a tile after the second layer starts
    wait_overlap(chw_tb_mon_pkg::overlap_starts, ok);
    if (!ok) begin
      env.collect(j);
      return;
    end
    env.cycles(tile_time(a) / 2);
    target = chw_tb_mon_pkg::pe_starts - 1;
    flip(0, 0, chw_tb_pe_pkg::FLIP_ACC, 12, ok);
    chw_log::note($sformatf(
                  "%s: flip in feeder tile %0d, context %0d, %0d layers in flight",
                  tag,
                  target,
                  chw_tb_mon_pkg::array_tiles[target].ctx,
                  chw_tb_mon_pkg::in_flight()
                  ));
    if (floor) begin
      int n;
      n = 0;
      while (chw_tb_mode_pkg::rewinds == rewinds && n < 20000) begin
        tick();
        n++;
      end
      chw_log::check(chw_tb_mode_pkg::rewinds > rewinds, $sformatf(
                     "%s: no rewind within %0d cycles of the flip", tag, n));
      env.cycles(delay);
      env.axil.wr(REG_MODE_FLOOR, 32'd2);
      chw_log::note($sformatf(
                    "%s: MODE_FLOOR written %0d cycles after the rewind, state %s",
                    tag,
                    int'(chw_tb_mon_pkg::cycle - chw_tb_mode_pkg::rewind_cycle),
                    chw_tb_mode_pkg::state_name(
                        chw_tb_mode_pkg::live_state
                    )
                    ));
    end
    env.collect(j);
    read_counters(later);
    pop_faults(faults, fault_modes, fault_tiles);
    chw_log::note($sformatf(
                  "%s: %0d fault records, %0d rewinds into the older layer, %0d restarts, %0d TRIPLE tiles",
                  tag,
                  faults,
                  chw_tb_mon_pkg::reentries,
                  chw_tb_mon_pkg::restarts - restarts,
                  chw_tb_mon_pkg::tiles_by_mode[2] - triple_before
                  ));

    // One DUAL record of the retiring layer, one replay, no escalation, and TRIPLE at the end
    chw_log::check(faults == 1 && fault_tiles[0][31:16] == a.layer_id && fault_modes[0] == 1,
                   $sformatf(
                   "%s: %0d fault records, the first naming 0x%04h in mode %0d, expected one of 0x%04h in DUAL",
                   tag,
                   faults,
                   faults > 0 ? fault_tiles[0][31:16] : 16'd0,
                   faults > 0 ? fault_modes[0] : -1,
                   a.layer_id
                   ));
    chw_log::check(later[2] - prior[2] == 1 && later[3] == prior[3] && later[4] == prior[4],
                   $sformatf(
                   "%s: CNT_REPLAY +%0d, CNT_ESCALATE +%0d, CNT_UNCORR_TILE +%0d, expected 1, 0 and 0",
                   tag,
                   later[2] - prior[2],
                   later[3] - prior[3],
                   later[4] - prior[4]
                   ));
    chw_log::check(last_mode() == 2, $sformatf(
                   "%s: the last tile ran in mode %0d, expected TRIPLE", tag, last_mode()));

    // Return to PERF for the next case
    env.axil.wr(REG_FAULT_WINDOW, 32'd0);
    env.axil.wr(REG_MODE_FLOOR, 32'd0);
    env.axil.wr(REG_CTRL, CTRL_ENABLE);
    store_pair(tag);
  endtask

  task run();
    bit alive;
    up(alive);
    if (!alive) return;
    for (int r = 0; r < 2 && !env.axil.dead; r++) begin
      rise_case(0, 0, r);
      rise_case(1, 0, r);
      rise_case(1, 12, r);
      rise_case(1, 40, r);
    end

    // Escalation, an uncorrectable tile and a failure in each layer with LAYER_REPLAY set, where
    // an escalation of the retiring layer restarts the issuing one
    for (int f = 2; f <= 3 && !env.axil.dead; f++) begin
      env.axil.wr(REG_CTRL, CTRL_ENABLE | CTRL_LAYER_REPLAY);
      mismatch_case(f);
    end

    // Set the bit again, since the resume after the abort writes CTRL
    env.axil.wr(REG_CTRL, CTRL_ENABLE | CTRL_LAYER_REPLAY);
    if (!env.axil.dead) two_layer_case();
    env.axil.wr(REG_CTRL, CTRL_ENABLE);
    if (!env.axil.dead)
      env.run_layer(plain_layer(1, 1, 0, 8, 8, 16, 16), "rate_rewind_overlap clean");
  endtask
endclass

// The same mode rises on a rewind into a retiring DWCONV layer whose last tiles meet the start of
// the CONV layer behind it, retried with later flips until a depthwise tile is replayed
class test_dw_rate_rewind extends test_overlap_engines;
  function new(chw_env env);
    super.new(env, 1);
    name = "dw_rate_rewind";
  endfunction

  // Fail a tile of the retiring depthwise layer and raise the mode by the rate level or the floor
  task rise_case(bit floor, bit replay);
    bit hit;
    string what;
    what = $sformatf("%s%s", floor ? "MODE_FLOOR" : "rate level", replay ? ", LAYER_REPLAY" : "");
    hit  = 0;
    for (int n = 0; n < 6 && !hit && !env.axil.dead; n++) begin
      chw_layer_cfg a;
      chw_layer_cfg b;
      chw_job j;
      bit ok;
      bit found;
      int prior[5];
      int later[5];
      int faults;
      int fault_modes[$];
      bit [31:0] fault_tiles[$];
      int rewinds;
      int restarts;
      string tag;
      tag = $sformatf("dw_rate_rewind %s try %0d", what, n);
      make(a, b);
      a.min_mode = 2'd1;
      j = pair_job(a, b, 1, tag);
      pop_faults(faults, fault_modes, fault_tiles);
      fault_modes.delete();
      fault_tiles.delete();
      read_counters(prior);
      if (!floor) begin
        env.axil.wr(REG_FAULT_WINDOW, 32'd1000000);
        env.axil.wr(REG_FAULT_THRESHOLD, 32'h0000_0100);
      end
      env.axil.wr(REG_CTRL, CTRL_ENABLE | (replay ? CTRL_LAYER_REPLAY : 0));
      rewinds  = chw_tb_mode_pkg::rewinds;
      restarts = chw_tb_mon_pkg::restarts;
      env.submit(j);
      wait_overlap(chw_tb_mon_pkg::overlap_starts, ok);
      if (ok) begin
        env.cycles(4 + 8 * n);
        @(negedge env.sys.clk);
        chw_tb_dw_pkg::flip(0, chw_tb_dw_pkg::DW_FLIP_ACC, 9, found);
        chw_log::check(found, $sformatf("%s: no probe answered for depthwise lane 0", tag));
        if (floor) begin
          int c;
          c = 0;
          while (chw_tb_mode_pkg::rewinds == rewinds && c < 2000) begin
            tick();
            c++;
          end
          if (chw_tb_mode_pkg::rewinds > rewinds) begin
            env.axil.wr(REG_MODE_FLOOR, 32'd2);
            chw_log::note($sformatf(
                          "%s: MODE_FLOOR written %0d cycles after the rewind, state %s",
                          tag,
                          int'(chw_tb_mon_pkg::cycle - chw_tb_mode_pkg::rewind_cycle),
                          chw_tb_mode_pkg::state_name(
                              chw_tb_mode_pkg::live_state
                          )
                          ));
          end
        end
      end
      env.collect(j);
      read_counters(later);
      pop_faults(faults, fault_modes, fault_tiles);
      env.axil.wr(REG_FAULT_WINDOW, 32'd0);
      env.axil.wr(REG_MODE_FLOOR, 32'd0);
      env.axil.wr(REG_CTRL, CTRL_ENABLE);
      env.check_memory(tag);
      hit = later[2] != prior[2];
      chw_log::note($sformatf(
                    "%s: %0d replays, %0d fault records, %0d restarts, last tile in mode %0d",
                    tag,
                    later[2] - prior[2],
                    faults,
                    chw_tb_mon_pkg::restarts - restarts,
                    last_mode()
                    ));
      if (!hit) continue;

      // One DUAL record of the depthwise layer, one replay, no escalation, TRIPLE at the end
      chw_log::check(faults == 1 && fault_tiles[0][31:16] == a.layer_id && fault_modes[0] == 1,
                     $sformatf(
                     "%s: %0d fault records, the first naming 0x%04h in mode %0d, expected one of 0x%04h in DUAL",
                     tag,
                     faults,
                     faults > 0 ? fault_tiles[0][31:16] : 16'd0,
                     faults > 0 ? fault_modes[0] : -1,
                     a.layer_id
                     ));
      chw_log::check(later[2] - prior[2] == 1 && later[3] == prior[3] && later[4] == prior[4],
                     $sformatf(
                     "%s: CNT_REPLAY +%0d, CNT_ESCALATE +%0d, CNT_UNCORR_TILE +%0d, expected 1, 0 and 0",
                     tag,
                     later[2] - prior[2],
                     later[3] - prior[3],
                     later[4] - prior[4]
                     ));
      chw_log::check(last_mode() == 2, $sformatf(
                     "%s: the last tile ran in mode %0d, expected TRIPLE", tag, last_mode()));
    end
    chw_log::check(hit, $sformatf(
                   "dw_rate_rewind %s: no flip in the window failed a depthwise tile", what));
  endtask

  task run();
    bit alive;
    up(alive);
    if (!alive) return;
    for (int r = 0; r < 2 && !env.axil.dead; r++) begin
      rise_case(0, r);
      rise_case(1, r);
    end
  endtask
endclass

// A mode rise swept in steps of a few cycles across the start of a layer: a chained pair without
// WAIT, with a LOAD running beside it, across both engines and across a job boundary, and a
// self-test request and a queue flush swept across a job boundary. Each run checks the records and
// memory against the model. +sweep_part=N runs one group and +sweep_fine steps by one cycle.
class test_switch_sweep extends chw_overlap_test;
  chw_guard_test guard;
  chw_job layers_job;
  chw_job second_job;
  int met[3];
  int late;
  int passes_ended;
  bit [31:0] ctrl_bits;
  longint unsigned record_cycle;

  function new(chw_env env);
    super.new(env, "switch_sweep");
    guard = new(env, "switch_sweep");
  endfunction

  // Split a network job into a job of its loads, run at once, and a job of the rest
  task split_loads(chw_job all, string tag);
    chw_job loads;
    loads = new();
    loads.name = {tag, " loads"};
    layers_job = new();
    layers_job.name = tag;
    foreach (all.descs[k])
      if (all.descs[k].xfer != null && !all.descs[k].xfer.store)
        loads.descs.push_back(all.descs[k]);
      else layers_job.descs.push_back(all.descs[k]);
    env.run_job(loads);
  endtask

  // Return the cycle in which the execution after a count starts, or 0 on a time-out
  task wait_execution(int count, output longint unsigned at);
    int n;
    n = 0;
    while (chw_tb_mon_pkg::executions < count && n < 400000 && !env.axil.dead) begin
      tick();
      n++;
    end
    at = chw_tb_mon_pkg::executions >= count ? chw_tb_mon_pkg::start_cycle : 0;
  endtask

  // Raise the mode by a MODE_FLOOR write or the alert pin, request a self-test pass, set STOP
  // for 300 cycles with the alert, flush the job queue, write MODE_FLOOR TRIPLE and then PERF
  // back to back, or pulse the alert for two cycles
  task rise(int kind);
    case (kind)
      0: env.axil.wr(REG_MODE_FLOOR, 32'd2);
      1: env.sys.rad_alert <= 1'b1;
      2: env.axil.wr(REG_SELFTEST_CTRL, 32'h1);
      3: begin
        env.axil.wr(REG_CTRL, ctrl_bits | CTRL_STOP);
        env.sys.rad_alert <= 1'b1;
        fork
          begin
            env.cycles(300);
            env.axil.wr(REG_CTRL, ctrl_bits);
          end
        join_none
      end
      4: env.axil.wr(REG_CTRL, ctrl_bits | CTRL_FLUSH);
      5: begin
        env.axil.wr(REG_MODE_FLOOR, 32'd2);
        env.axil.wr(REG_MODE_FLOOR, 32'd0);
      end
      default: begin
        env.sys.rad_alert <= 1'b1;
        env.cycles(2);
        env.sys.rad_alert <= 1'b0;
      end
    endcase
  endtask

  // Note the first cycle with o_irq high, which the first job's completion record raises
  task watch_record();
    for (int n = 0; n < 400000 && env.sys.irq !== 1'b1; n++) tick();
    record_cycle = chw_tb_mon_pkg::cycle;
  endtask

  // Collect the second job where a flush may have removed it before its take
  task collect_flushable(string tag);
    bit ok;
    bit [31:0] st;
    bit [31:0] idx;
    bit [39:0] fa;
    bit [31:0] v;
    env.wait_record(ok, st, idx, fa, 5000);
    if (ok) begin
      env.check_record(second_job, st, idx, fa);
      late++;
      return;
    end
    env.forget_job(second_job);
    met[0]++;
    env.axil.rd(REG_STATUS, v);
    chw_log::check(v[11:8] == 0 && v[15:12] == 0 && v[6] == 1'b0, $sformatf(
                   "%s: STATUS 0x%08h with the second job neither run nor removed", tag, v));
  endtask

  // Push the job, or both jobs, and return the cycles from the first layer's start to the second's
  task run_once(int kind, int at, string tag, output int distance);
    longint unsigned first;
    longint unsigned second;
    int executions;
    int passes;
    executions = chw_tb_mon_pkg::executions;
    passes = chw_tb_mode_pkg::st_passes;
    env.submit(layers_job);
    if (second_job != null) env.submit(second_job);
    wait_execution(executions + 1, first);
    record_cycle = 0;
    fork
      watch_record();
    join_none
    if (at >= 0) begin
      while (chw_tb_mon_pkg::cycle < first + longint'(at) && !env.axil.dead) tick();
      if (kind != 2 && kind != 4)
        met[chw_tb_mon_pkg::executions-executions<2?0 : chw_tb_mon_pkg::in_flight()==2?1 : 2]++;
      rise(kind);
    end
    if (at < 0 || kind != 4) wait_execution(executions + 2, second);
    distance = first != 0 && second != 0 ? int'(second - first) : -1;

    // A flush meets the take of the second job, which follows the first job's completion record
    if (kind == 4 && distance > 0) distance = record_cycle != 0 ? int'(record_cycle - first) : -1;
    env.collect(layers_job);
    if (at >= 0 && kind == 4) collect_flushable(tag);
    else if (second_job != null) env.collect(second_job);
    if (kind == 4) begin
      env.cycles(400);
    end else if (at >= 0 && kind == 2) begin
      bit [31:0] st;
      guard.wait_pass(passes, tag, st);
      guard.check_clean(tag, st, passes_ended);
      passes_ended++;
      if (chw_tb_mode_pkg::st_rise_cycle < second) met[0]++;
      else late++;
    end
    alert_off();
    env.check_memory(tag);
    check_rest(tag);
  endtask

  // Measure the boundary in a clean run, then raise the mode at every step across it
  task sweep(int kind, bit replay, int span, int step, string tag);
    int distance;
    int ignored;
    if ($test$plusargs("sweep_fine")) step = 1;
    ctrl_bits = CTRL_ENABLE | (replay ? CTRL_LAYER_REPLAY : 0);
    env.axil.wr(REG_CTRL, ctrl_bits);
    run_once(kind, -1, {tag, " clean"}, distance);
    chw_log::check(distance > 0, $sformatf("%s: the second layer did not start", tag));
    if (distance <= 0) return;
    met  = '{0, 0, 0};
    late = 0;
    for (int offset = -span; offset <= span && !env.axil.dead; offset += step)
      run_once(kind, distance + offset > 0 ? distance + offset : 0, $sformatf(
               "%s, rise %0d cycles from the boundary", tag, offset), ignored);
    if (kind == 4)
      chw_log::note($sformatf(
                    "%s: boundary %0d cycles after the first start; the flush removed the second job %0d times and let it run %0d times",
                    tag,
                    distance,
                    met[0],
                    late
                    ));
    else if (kind == 2)
      chw_log::note($sformatf(
                    "%s: boundary %0d cycles after the first start; %0d passes started before the second job, %0d after it",
                    tag,
                    distance,
                    met[0],
                    late
                    ));
    else
      chw_log::note($sformatf(
                    "%s: boundary %0d cycles after the first start; %0d events before the second layer started, %0d with two layers in flight, %0d after the first was written",
                    tag,
                    distance,
                    met[0],
                    met[1],
                    met[2]
                    ));
    ctrl_bits = CTRL_ENABLE;
    env.axil.wr(REG_CTRL, ctrl_bits);
  endtask

  // Load a chained pair, with a LOAD between the layers where asked, and sweep it
  task pair_sweep(chw_layer_cfg a, chw_layer_cfg b, bit beside, int kind, bit replay, int span,
                  int step, string tag);
    chw_job all;
    all = pair_job(a, b, 1, tag);
    split_loads(all, tag);
    if (beside) begin
      chw_job extra;
      chw_xfer_cfg x;
      byte unsigned bytes[];
      bit [39:0] m;
      chw_desc d;
      env.random_bytes(bytes, 3000);
      m = env.alloc_mem(3000);
      env.mem_write(m, bytes);
      x = env.xfer(0, m, alloc(3000), 3000, 1, 1, 0, 0, 0, 0);
      d = new();
      d.xfer = x;
      d.wait_flag = 0;
      foreach (layers_job.descs[k])
      if (layers_job.descs[k].layer == b) begin
        layers_job.descs.insert(k, d);
        break;
      end
    end
    second_job = null;
    sweep(kind, replay, span, step, tag);
  endtask

  // Two jobs of one layer each, pushed back to back, swept across the job boundary
  task job_sweep(int kind, int span, int step);
    chw_layer_cfg a;
    chw_layer_cfg b;
    chw_job all;
    chw_job loads;
    string tag;
    tag = $sformatf("switch_sweep job boundary %s",
                    kind == 2 ? "self-test" : kind == 4 ? "flush" : "floor");
    a = plain_layer(3, 3, 0, 8, 8, 16, 48, 0, 0, 1, 1, 1, 1);
    b = plain_layer(1, 1, 0, 8, 8, 48, 24);
    all = pair_job(a, b, 0, tag);
    split_loads(all, tag);

    // Move the second layer and the store of its output into a job of their own
    second_job = new();
    second_job.name = {tag, " second job"};
    begin
      chw_desc kept  [$];
      chw_desc store;
      store = layers_job.descs[$];
      foreach (layers_job.descs[k])
      if (layers_job.descs[k].layer == b || layers_job.descs[k] == store)
        second_job.descs.push_back(layers_job.descs[k]);
      else kept.push_back(layers_job.descs[k]);
      layers_job.descs = kept;
    end
    second_job.descs[0].wait_flag = 1;
    sweep(kind, 0, span, step, tag);
    second_job = null;
  endtask

  task run();
    bit alive;
    int part;
    up(alive);
    if (!alive) return;
    env.axil.wr(REG_ALERT_MODE, 32'd2);
    env.axil.wr(REG_ALERT_HOLDOFF, 32'd0);
    env.axil.aw_delay_max = 0;
    env.axil.w_delay_max  = 0;

    if (!$value$plusargs("sweep_part=%d", part)) part = -1;

    // CONV to CONV, MODE_FLOOR without and with LAYER_REPLAY, and the alert or STOP with a LOAD
    // beside
    if (part < 0 || part == 0) begin
      pair_sweep(plain_layer(3, 3, 0, 8, 8, 16, 48, 0, 0, 1, 1, 1, 1), plain_layer(
                 1, 1, 0, 8, 8, 48, 24), 0, 0, 0, 40, 2, "switch_sweep CONV CONV floor");
      pair_sweep(plain_layer(3, 3, 0, 8, 8, 16, 48, 0, 0, 1, 1, 1, 1), plain_layer(
                 1, 1, 0, 8, 8, 48, 24), 0, 0, 1, 30, 3,
                 "switch_sweep CONV CONV floor LAYER_REPLAY");
      pair_sweep(plain_layer(3, 3, 0, 8, 8, 16, 48, 0, 0, 1, 1, 1, 1), plain_layer(
                 1, 1, 0, 8, 8, 48, 24), 1, 1, 1, 30, 3,
                 "switch_sweep CONV LOAD CONV alert LAYER_REPLAY");
      pair_sweep(plain_layer(3, 3, 0, 8, 8, 16, 48, 0, 0, 1, 1, 1, 1), plain_layer(
                 1, 1, 0, 8, 8, 48, 24), 1, 3, 0, 30, 3,
                 "switch_sweep CONV LOAD CONV STOP and alert");
    end

    // Across the engines
    if (part < 0 || part == 1) begin
      pair_sweep(dw_layer(0, 8, 12, 40), plain_layer(1, 1, 0, 8, 12, 40, 24), 0, 1, 0, 30, 3,
                 "switch_sweep DWCONV CONV alert");
      pair_sweep(dw_layer(0, 8, 12, 40), plain_layer(1, 1, 0, 8, 12, 40, 24), 0, 1, 1, 30, 3,
                 "switch_sweep DWCONV CONV alert LAYER_REPLAY");
      pair_sweep(plain_layer(1, 1, 0, 8, 12, 24, 40), dw_layer(0, 8, 12, 40), 0, 0, 1, 30, 3,
                 "switch_sweep CONV DWCONV floor LAYER_REPLAY");
    end

    // A rise that falls again within the mode change, with ALERT_HOLDOFF at zero
    if (part < 0 || part == 3) begin
      pair_sweep(plain_layer(3, 3, 0, 8, 8, 16, 48, 0, 0, 1, 1, 1, 1), plain_layer(
                 1, 1, 0, 8, 8, 48, 24), 0, 5, 1, 30, 3,
                 "switch_sweep CONV CONV floor pulse LAYER_REPLAY");
      pair_sweep(plain_layer(3, 3, 0, 8, 8, 16, 48, 0, 0, 1, 1, 1, 1), plain_layer(
                 1, 1, 0, 8, 8, 48, 24), 0, 6, 0, 30, 3, "switch_sweep CONV CONV alert pulse");
      pair_sweep(dw_layer(0, 8, 12, 40), plain_layer(1, 1, 0, 8, 12, 40, 24), 0, 6, 1, 30, 3,
                 "switch_sweep DWCONV CONV alert pulse LAYER_REPLAY");
    end

    // Across the boundary of two jobs, the flush last, since a removed job leaves its outputs
    // undefined
    if (part < 0 || part == 2) begin
      job_sweep(0, 60, 4);
      job_sweep(2, 60, 4);
      job_sweep(4, 40, 1);
    end
    chw_log::check(chw_tb_mode_pkg::st_job_overlap == 0, $sformatf(
                   "switch_sweep: a pass and a job were active together for %0d cycles",
                   chw_tb_mode_pkg::st_job_overlap
                   ));
  endtask
endclass

// Return a switch timing test for its name, or null
function automatic chw_test create_switch(string name, chw_env env);
  test_flush_read_ahead t_flush_read_ahead;
  test_rate_rewind_overlap t_rate_rewind_overlap;
  test_switch_sweep t_switch_sweep;
  test_dw_rate_rewind t_dw_rate_rewind;
  case (name)
    "flush_read_ahead": begin
      t_flush_read_ahead = new(env);
      return t_flush_read_ahead;
    end
    "rate_rewind_overlap": begin
      t_rate_rewind_overlap = new(env);
      return t_rate_rewind_overlap;
    end
    "switch_sweep": begin
      t_switch_sweep = new(env);
      return t_switch_sweep;
    end
    "dw_rate_rewind": begin
      t_dw_rate_rewind = new(env);
      return t_dw_rate_rewind;
    end
    default: return null;
  endcase
endfunction
