// STOP, range error and self-test interval tests

// Handshake counts of the AXI4 master, and requests seen after the bus went quiet under STOP
class chw_bus_count;
  virtual chw_axi_if vif;
  virtual chw_sys_if sys;
  longint unsigned ar;
  longint unsigned r_last;
  longint unsigned aw;
  longint unsigned b;
  bit [39:0] ar_addr[$];
  longint unsigned ar_cycle[$];

  // Set by the test while STOP holds
  bit stopped;
  bit quiet_seen;
  longint unsigned quiet_cycle;
  int late_requests;
  string late_first;

  function new(virtual chw_axi_if vif, virtual chw_sys_if sys);
    this.vif = vif;
    this.sys = sys;
  endfunction

  function longint outstanding();
    return longint'(ar - r_last) + longint'(aw - b);
  endfunction

  // Start watching for quiet with STOP set
  function void arm();
    stopped = 1;
    quiet_seen = 0;
    late_requests = 0;
    late_first = "";
  endfunction

  task run();
    forever begin
      bit ar_hs;
      bit aw_hs;
      @(posedge vif.clk);
      if (!sys.rst_n) begin
        ar = 0;
        r_last = 0;
        aw = 0;
        b = 0;
        ar_addr.delete();
        ar_cycle.delete();
        continue;
      end
      ar_hs = vif.arvalid === 1'b1 && vif.arready === 1'b1;
      aw_hs = vif.awvalid === 1'b1 && vif.awready === 1'b1;

      // Note requests after the quiet point
      if (stopped && quiet_seen && (ar_hs || aw_hs)) begin
        if (late_requests == 0)
          late_first = $sformatf(
              "%s at 0x%010h in cycle %0d, %0d cycles after the bus went quiet",
              ar_hs ? "AR" : "AW",
              ar_hs ? vif.araddr : vif.awaddr,
              sys.cycle,
              sys.cycle - quiet_cycle
          );
        late_requests++;
      end

      // Count handshakes
      if (ar_hs) begin
        ar++;
        ar_addr.push_back(vif.araddr);
        ar_cycle.push_back(sys.cycle);
      end
      if (aw_hs) aw++;
      if (vif.rvalid === 1'b1 && vif.rready === 1'b1 && vif.rlast === 1'b1) r_last++;
      if (vif.bvalid === 1'b1 && vif.bready === 1'b1) b++;

      // Mark the bus quiet once nothing is outstanding or waiting
      if (stopped && !quiet_seen && outstanding() == 0 && (vif.arvalid !== 1'b1 || ar_hs) &&
          (vif.awvalid !== 1'b1 || aw_hs) && vif.wvalid !== 1'b1) begin
        quiet_seen  = 1;
        quiet_cycle = sys.cycle;
      end
    end
  endtask
endclass

// Base test with a bus counter and small LOAD jobs
class chw_stop_range_test extends chw_test;
  chw_bus_count bus;
  int failures;

  function new(chw_env env, string name);
    super.new(env, name);
    bus = new(env.axi.vif, env.sys);
  endfunction

  // Set a memory latency in cycles with no backpressure, or the default random profile
  function void latency(int cycles);
    if (cycles < 0) begin
      env.axi.profile("default");
      return;
    end
    env.axi.profile("fast");
    env.axi.lat_min = cycles;
    env.axi.lat_max = cycles;
  endfunction

  // Name a latency for the log
  function string lat_name(int cycles);
    return cycles < 0 ? "random" : $sformatf("%0d", cycles);
  endfunction

  // Return a job of one LOAD of random bytes into the scratchpad
  function chw_job load_job(string tag, bit [19:0] spad, int bytes);
    chw_job j;
    byte unsigned b[];
    bit [39:0] m;
    env.random_bytes(b, bytes);
    m = env.alloc_mem(bytes);
    env.mem_write(m, b);
    j = new();
    j.name = tag;
    j.add_xfer(env.xfer(0, m, spad, bytes, 1, 1, 0, 0, 0, 0), 0);
    return j;
  endfunction

  // Run a clean LOAD and a STORE of it back, both of which must end OK
  task clean_job(string tag);
    chw_job j;
    j = load_job({tag, " clean load"}, 20'h04000 + 20'($urandom_range(0, 63)), 100);
    j.add_xfer(env.xfer(1, env.alloc_mem(100), j.descs[0].xfer.spad_addr, 100, 1, 1, 0, 0, 0, 0),
               1);
    env.run_job(j);
    env.check_memory({tag, " clean job"});
  endtask

  // Count a case as failed where checks failed while it ran
  function void close_case(string tag, int failed_before);
    if (chw_log::failed != failed_before) begin
      failures++;
      chw_log::note($sformatf("%s: FAILED", tag));
    end else chw_log::note($sformatf("%s: passed", tag));
  endfunction

  // Report the failed cases at the end
  function void summary(int cases);
    chw_log::note($sformatf("%s: %0d of %0d cases failed", name, failures, cases));
  endfunction

  // Start the bus counter and bring the block up
  task begin_test(output bit alive);
    fork
      bus.run();
    join_none
    env.axil.aw_delay_max = 0;
    env.axil.w_delay_max  = 0;
    env.axil.b_ready_pct  = 100;
    env.axil.r_ready_pct  = 100;
    up(alive);
  endtask
endclass

// CTRL.STOP written right after a push, at delays that meet each stage of the descriptor fetch
class test_stop_fetch_idle extends chw_stop_range_test;
  localparam int IDLE_BOUND = 200;
  localparam int IDLE_WAIT = 3000;
  localparam int HOLD = 300;

  function new(chw_env env);
    super.new(env, "stop_fetch_idle");
  endfunction

  // Return a job of descriptors placed across a 4 KiB page, two below it and two above
  function chw_job straddle_job(string tag);
    chw_job j;
    j = new();
    j.name = tag;
    for (int k = 0; k < 4; k++) begin
      chw_job one;
      one = load_job(tag, 20'h02000 + 20'(256 * k), 64);
      j.add_xfer(one.descs[0].xfer, 1);
    end
    env.desc_next = 40'h00_0800_4000 - 40'd128;
    return j;
  endfunction

  // Wait for STATUS.IDLE with STOP set and check the bus around it; returns whether IDLE rose
  task wait_idle(string tag, output bit idle);
    bit [31:0] v;
    longint unsigned start;
    longint unsigned idle_cycle;
    longint unsigned busy_at_idle;
    idle  = 0;
    start = env.sys.cycle;
    bus.arm();
    do begin
      env.axil.rd(REG_STATUS, v);
      if (v[0] === 1'b1) begin
        idle = 1;
        idle_cycle = env.sys.cycle;
        busy_at_idle = bus.outstanding();
      end
    end while (!idle && !env.axil.dead && env.sys.cycle < start + IDLE_WAIT);
    if (!idle) begin
      chw_log::check(0, $sformatf(
                     "%s: STATUS.IDLE not set with STOP (STATUS 0x%08h %0d cycles after STOP, bus %s)",
                     tag,
                     v,
                     env.sys.cycle - start,
                     bus.quiet_seen ? $sformatf(
                         "quiet since cycle %0d", bus.quiet_cycle
                     ) : $sformatf(
                         "%0d outstanding", bus.outstanding()
                     )
                     ));
      return;
    end
    chw_log::note($sformatf(
                  "%s: IDLE read 1 %0d cycles after STOP, bus quiet %0d cycles before",
                  tag,
                  idle_cycle - start,
                  bus.quiet_seen ? longint'(idle_cycle) - longint'(bus.quiet_cycle) : -1
                  ));
    chw_log::check(busy_at_idle == 0 && bus.quiet_seen, $sformatf(
                   "%s: IDLE read 1 with %0d AXI transactions outstanding", tag, busy_at_idle));
    chw_log::check(!bus.quiet_seen || idle_cycle <= bus.quiet_cycle + IDLE_BOUND, $sformatf(
                   "%s: IDLE read 1 %0d cycles after the bus went quiet, bound %0d",
                   tag,
                   idle_cycle - bus.quiet_cycle,
                   IDLE_BOUND
                   ));
  endtask

  // Check that no request followed the quiet point while STOP held
  task hold_stopped(string tag);
    env.cycles(HOLD);
    chw_log::check(bus.late_requests == 0, $sformatf(
                   "%s: %0d requests with STOP set after the bus went quiet, first %s",
                   tag,
                   bus.late_requests,
                   bus.late_first
                   ));
    chw_log::check(bus.outstanding() == 0 && !env.axi.busy(), $sformatf(
                   "%s: %0d transactions outstanding after holding STOP", tag, bus.outstanding()));
  endtask

  // One case from reset: push, STOP after a delay, wait for IDLE, then continue or reset
  task stop_case(int delay, bit straddle, bit reset_form);
    chw_job j;
    bit [1:0] resp;
    bit idle;
    string tag;
    int failed_before;
    failed_before = chw_log::failed;
    tag = $sformatf(
        "stop_fetch_idle %s, STOP %0d cycles after the push%s",
        straddle ? "across a page" : "one LOAD",
        delay,
        reset_form ? ", reset" : ""
    );
    chw_log::note({tag, ": start"});
    latency(8);
    env.bring_up();
    if (env.axil.dead) return;
    j = straddle ? straddle_job(tag) : load_job(tag, 20'h02000 + 20'($urandom_range(0, 31)), 64);
    env.place(j);
    env.predict(j);

    // Push, then STOP as the next register write
    env.push(j, resp);
    j.pushed = resp == 2'b00;
    chw_log::check(j.pushed, $sformatf("%s: JOB_PUSH returned %0d", tag, resp));
    if (straddle) begin
      int ars;
      int seen;
      bit pending;
      longint unsigned boundary;
      boundary = 40'h00_0800_4000;

      // Aim between the two descriptor bursts, watching AR in this run
      ars = bus.ar_addr.size();
      seen = 0;
      for (int n = 0; n < 2000 && seen == 0; n++) begin
        foreach (bus.ar_addr[i]) if (i >= ars && bus.ar_addr[i] < boundary) seen = 1;
        if (seen == 0) env.cycles(1);
      end
      env.cycles(delay);
      env.axil.wr(REG_CTRL, CTRL_ENABLE | CTRL_STOP);
      pending = env.axi.vif.arvalid === 1'b1;
      seen = 0;
      for (int i = ars; i < bus.ar_addr.size(); i++)
      if (bus.ar_addr[i] >= j.addr && bus.ar_addr[i] < j.addr + 256) seen++;
      chw_log::note($sformatf(
                    "%s: STOP landed after %0d descriptor bursts (first below 0x%010h)%s",
                    tag,
                    seen,
                    boundary,
                    pending ? ", with a read request waiting" : ""
                    ));
    end else begin
      env.cycles(delay);
      env.axil.wr(REG_CTRL, CTRL_ENABLE | CTRL_STOP);
    end

    // Quiesce and check the bus
    wait_idle(tag, idle);
    hold_stopped(tag);
    bus.stopped = 0;
    if (reset_form) begin
      chw_log::check(
          idle && bus.outstanding() == 0 && !env.axi.busy(), $sformatf(
          "%s: reset with IDLE %0d and %0d transactions outstanding", tag, idle, bus.outstanding()
          ));
      env.forget_job(j);
      env.bring_up();
      clean_job(tag);
    end else begin
      env.axil.wr(REG_CTRL, CTRL_ENABLE);
      env.collect(j);
      env.check_memory(tag);
    end
    close_case(tag, failed_before);
  endtask

  task run();
    bit alive;
    int delays[8] = '{0, 1, 2, 3, 5, 10, 20, 40};
    int cases;
    begin_test(alive);
    if (!alive) return;
    cases = 0;
    foreach (delays[k]) begin
      stop_case(delays[k], 0, 0);
      cases++;
    end
    stop_case(0, 1, 0);
    stop_case(0, 0, 1);
    stop_case(5, 0, 1);
    cases += 3;
    summary(cases);
  endtask
endclass

// Range errors on accesses whose out-of-range part comes at the end of a transfer or layer
class test_range_tail extends chw_stop_range_test;
  int kind;

  function new(chw_env env, string name, int kind);
    super.new(env, name);
    this.kind = kind;
  endfunction

  // Expect RANGE_ERROR at a descriptor index with the first word past the end as the address
  function void expect_range(chw_job j, int index);
    chw_log::check(j.exp_status == ST_RANGE_ERROR && j.exp_index == index, $sformatf(
                   "%s: the model predicts status %0d index %0d, expected RANGE_ERROR index %0d",
                   j.name,
                   j.exp_status,
                   j.exp_index,
                   index
                   ));
    j.addr_in_range = 0;
    j.exp_addr = 40'hC0000;
  endfunction

  // Push a placed job and check its record
  task push_and_collect(chw_job j);
    bit [1:0] resp;
    env.push(j, resp);
    j.pushed = resp == 2'b00;
    chw_log::check(j.pushed, $sformatf("%s: JOB_PUSH returned %0d", j.name, resp));
    env.collect(j);
  endtask

  // A LOAD whose last bytes pass the end
  task load_case(int bytes, bit [19:0] spad, string tag);
    chw_job j;
    j = load_job(tag, spad, bytes);
    env.place(j);
    env.predict(j);
    expect_range(j, 0);
    push_and_collect(j);
  endtask

  // LOAD, LOAD past the end, STORE: the STORE must not start
  task xfer_index_case(string tag);
    chw_job j;
    chw_job second;
    longint unsigned aw_before;
    j = load_job(tag, 20'h00100, 8);
    second = load_job(tag, 20'hBFFF8, 16);
    j.add_xfer(second.descs[0].xfer, 1);
    j.add_xfer(env.xfer(1, env.alloc_mem(8), 20'h00100, 8, 1, 1, 0, 0, 0, 0), 1);
    env.place(j);
    env.predict(j);
    expect_range(j, 1);
    aw_before = bus.aw;
    push_and_collect(j);
    chw_log::check(
        bus.aw == aw_before, $sformatf(
        "%s: %0d write bursts issued, expected none after the range error", tag, bus.aw - aw_before
        ));
  endtask

  // A 1x1 layer whose last output pixels pass the end
  task conv_case(int c_out, int pitch, int beyond_pixels, string tag);
    chw_layer_cfg l;
    chw_job j;

    // Load the operands in a job of their own
    l = plain_layer(1, 1, 0, 6, 9, 8, c_out);
    l.choose_pitches(0);
    l.out_pitch = 16'(pitch);
    l.out_row_pitch = 20'(9 * pitch);
    env.place_layer(l);
    j = new();
    j.name = {tag, " operands"};
    env.add_loads(j, l);
    env.run_job(j);

    // Place the output so that only the last pixels pass 0xC0000
    if (pitch == 8) l.out_base = 20'hC0000 - 20'(8 * (54 - beyond_pixels));
    else l.out_base = 20'hBFFF8 - 20'(5 * 9 * pitch + 8 * pitch);
    chw_log::note($sformatf(
                  "%s: OUT_BASE 0x%05h, last pixel at 0x%05h",
                  tag,
                  l.out_base,
                  l.out_base + 20'(5 * 9 * pitch + 8 * pitch)
                  ));
    j = new();
    j.name = tag;
    j.add_layer(l, 1);
    env.place(j);
    env.predict(j);
    expect_range(j, 0);
    push_and_collect(j);
  endtask

  task run();
    bit alive;
    int lats  [2] = '{0, -1};
    int cases;
    begin_test(alive);
    if (!alive) return;
    cases = 0;
    foreach (lats[li]) begin
      int lat;
      lat = lats[li];
      case (kind)
        0: begin
          int bytes[4] = '{16, 9, 8, 200};
          bit [19:0] spads[4] = '{20'hBFFF8, 20'hBFFF8, 20'hBFFFC, 20'hBFFF8};
          foreach (bytes[k]) begin
            int failed_before;
            string tag;
            tag = $sformatf("range_load_tail %0d bytes at 0x%05h, latency %s", bytes[k], spads[k],
                            lat_name(lat));
            failed_before = chw_log::failed;
            latency(lat);
            env.bring_up();
            load_case(bytes[k], spads[k], tag);
            clean_job(tag);
            close_case(tag, failed_before);
            cases++;
          end
        end
        1: begin
          int failed_before;
          string tag;
          tag = $sformatf("range_xfer_index, latency %s", lat_name(lat));
          failed_before = chw_log::failed;
          latency(lat);
          env.bring_up();
          xfer_index_case(tag);
          clean_job(tag);
          close_case(tag, failed_before);
          cases++;
        end
        default: begin
          int c_outs [4] = '{8, 8, 8, 12};
          int pitches[4] = '{8, 8, 8, 16};
          int beyond [4] = '{1, 2, 3, 1};
          foreach (c_outs[k]) begin
            int failed_before;
            string tag;
            tag = $sformatf(
                "range_conv_tail %0d channels, %0d pixels beyond, latency %s",
                c_outs[k],
                beyond[k],
                lat_name(
                    lat
                )
            );
            failed_before = chw_log::failed;
            latency(lat);
            env.bring_up();
            conv_case(c_outs[k], pitches[k], beyond[k], tag);
            clean_job(tag);
            close_case(tag, failed_before);
            cases++;
          end
        end
      endcase
    end
    summary(cases);
  endtask
endclass

// PERIODIC self-tests with SELFTEST_INTERVAL of 0 and of 1
class test_selftest_interval_zero extends chw_stop_range_test;
  localparam bit [11:0] REG_SELFTEST_CTRL = 12'h0E0;
  localparam bit [11:0] REG_SELFTEST_INTERVAL = 12'h0E4;
  localparam bit [11:0] REG_SELFTEST_STATUS = 12'h0E8;
  localparam int PASS_CYCLES = 4096;
  localparam int JOB_BOUND = 6000;

  function new(chw_env env);
    super.new(env, "selftest_interval_zero");
  endfunction

  // Return the pass count of SELFTEST_STATUS
  task passes(output int n);
    bit [31:0] v;
    env.axil.rd(REG_SELFTEST_STATUS, v);
    n = int'(v[15:8]);
  endtask

  // Wait for a job's record within a bound; where none comes, clear PERIODIC and wait again
  task collect_bounded(chw_job j, int bound, string tag);
    bit ok;
    bit [31:0] st;
    bit [31:0] idx;
    bit [39:0] fa;
    int n;
    env.wait_record(ok, st, idx, fa, bound);
    if (!ok) begin
      passes(n);
      chw_log::check(0, $sformatf(
                     "%s: no completion record within %0d cycles, %0d passes counted", tag, bound, n
                     ));
      env.axil.wr(REG_SELFTEST_CTRL, 32'd0);
      env.wait_record(ok, st, idx, fa, 4 * PASS_CYCLES);
      chw_log::check(ok, $sformatf("%s: no completion record after PERIODIC was cleared", tag));
    end
    if (ok) env.check_record(j, st, idx, fa);
    env.check_memory(tag);
  endtask

  // Watch a window in which no pass may run
  task quiet_window(int cycles, string tag);
    bit [31:0] v;
    int passes_before;
    int after;
    int busy;
    int reads;
    passes(passes_before);
    busy  = 0;
    reads = 0;
    for (int n = 0; n < cycles; n += 200) begin
      env.cycles(200);
      env.axil.rd(REG_STATUS, v);
      reads++;
      if (v[23]) busy++;
    end
    passes(after);
    chw_log::note($sformatf(
                  "%s: %0d passes over %0d cycles, SELFTEST_BUSY in %0d of %0d reads",
                  tag,
                  after - passes_before,
                  cycles,
                  busy,
                  reads
                  ));
    chw_log::check(after == passes_before && busy == 0, $sformatf(
                   "%s: %0d passes ran and SELFTEST_BUSY read 1 %0d times, expected no pass",
                   tag,
                   after - passes_before,
                   busy
                   ));
  endtask

  task run();
    bit alive;
    chw_job j;
    bit [31:0] v;
    int n0;
    int n1;
    int waited;
    int failed_before;
    int cases;
    begin_test(alive);
    if (!alive) return;
    cases = 0;
    latency(-1);

    // Interval 0 with PERIODIC set requests no pass
    failed_before = chw_log::failed;
    env.axil.wr(REG_SELFTEST_INTERVAL, 32'd0);
    env.axil.wr(REG_SELFTEST_CTRL, 32'h2);
    j = load_job("selftest_interval_zero job at interval 0", 20'h03000, 64);
    env.submit(j);
    collect_bounded(j, JOB_BOUND, j.name);
    env.axil.wr(REG_SELFTEST_CTRL, 32'h2);
    quiet_window(3 * PASS_CYCLES, "selftest_interval_zero at interval 0");
    close_case("selftest_interval_zero job and quiet window at interval 0", failed_before);
    cases++;

    // START still runs exactly one pass
    failed_before = chw_log::failed;
    passes(n0);
    env.axil.wr(REG_SELFTEST_CTRL, 32'h3);
    waited = 0;
    do begin
      env.cycles(100);
      waited += 100;
      passes(n1);
      env.axil.rd(REG_STATUS, v);
    end while ((n1 == n0 || v[23]) && waited < 2 * PASS_CYCLES);
    chw_log::note($sformatf(
                  "selftest_interval_zero START: %0d passes after %0d cycles", n1 - n0, waited));
    chw_log::check(n1 == n0 + 1 && !v[23], $sformatf(
                   "selftest_interval_zero START: %0d passes and SELFTEST_BUSY %0d after %0d cycles, expected one pass ended",
                   n1 - n0,
                   v[23],
                   waited
                   ));
    quiet_window(2 * PASS_CYCLES, "selftest_interval_zero after START");
    close_case("selftest_interval_zero START at interval 0", failed_before);
    cases++;

    // Interval 1 lets a job in between passes
    failed_before = chw_log::failed;
    env.axil.wr(REG_SELFTEST_CTRL, 32'h0);
    env.axil.wr(REG_SELFTEST_INTERVAL, 32'd1);
    env.axil.wr(REG_SELFTEST_CTRL, 32'h2);
    env.cycles(500);
    j = load_job("selftest_interval_zero job at interval 1", 20'h03400, 64);
    env.submit(j);
    collect_bounded(j, 2 * PASS_CYCLES + JOB_BOUND, j.name);
    passes(n1);
    chw_log::note($sformatf("selftest_interval_zero at interval 1: %0d passes counted so far", n1));
    env.axil.wr(REG_SELFTEST_CTRL, 32'h0);
    waited = 0;
    do begin
      env.cycles(200);
      waited += 200;
      env.axil.rd(REG_STATUS, v);
    end while (v[23] && waited < 2 * PASS_CYCLES);
    chw_log::check(!v[23], "selftest_interval_zero: a pass still runs after PERIODIC was cleared");
    env.axil.rd(REG_SELFTEST_STATUS, v);
    chw_log::check(!v[1] && !v[3], $sformatf(
                   "selftest_interval_zero: SELFTEST_STATUS 0x%08h shows a failed pass", v));
    clean_job("selftest_interval_zero");
    close_case("selftest_interval_zero job at interval 1", failed_before);
    cases++;
    summary(cases);
  endtask
endclass

// Return a test of this file for its name, or null
function automatic chw_test create_stop_range(string name, chw_env env);
  test_stop_fetch_idle t_stop;
  test_range_tail t_range;
  test_selftest_interval_zero t_interval;
  case (name)
    "stop_fetch_idle": begin
      t_stop = new(env);
      return t_stop;
    end
    "range_load_tail": begin
      t_range = new(env, name, 0);
      return t_range;
    end
    "range_xfer_index": begin
      t_range = new(env, name, 1);
      return t_range;
    end
    "range_conv_tail": begin
      t_range = new(env, name, 2);
      return t_range;
    end
    "selftest_interval_zero": begin
      t_interval = new(env);
      return t_interval;
    end
    default: return null;
  endcase
endfunction
