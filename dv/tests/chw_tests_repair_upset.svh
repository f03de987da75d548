// Spare-column repair under upsets, resets, alerts and job streams

// Repair registers, their fields and the map set-up
class chw_upset_repair;
  localparam bit [11:0] REG_FAULT_PASS = 12'h06C;
  localparam bit [11:0] REG_CNT_REPAIR = 12'h0A8;
  localparam bit [11:0] REG_CNT_MAP_CORR = 12'h0AC;
  localparam bit [11:0] REG_REPAIR_CTRL = 12'h110;
  localparam bit [11:0] REG_REPAIR_STATUS = 12'h114;
  localparam bit [11:0] REG_REPAIR_FAIL_MAP = 12'h118;
  localparam bit [11:0] REG_REPAIR_LAST_FAIL = 12'h11C;
  localparam int STATUS_MAP_ERROR = 7;

  localparam bit [31:0] REPAIR_AUTO = 32'h0000_0001;
  localparam bit [31:0] REPAIR_MAP_SKIP = 32'h0000_0002;
  localparam bit [31:0] REPAIR_MAP_WRITE = 32'h0001_0000;
  localparam bit [31:0] REPAIR_CLEAR = 32'h0002_0000;
  localparam bit [31:0] IRQ_REPAIR_DONE = 32'h40;
  localparam bit [31:0] IRQ_REPAIR_FAIL = 32'h80;

  localparam int SOURCE_AUTO = 1;
  localparam int SOURCE_SOFTWARE = 2;

  // REPAIR_STATUS fields of the map in use (IN_USE, SOURCE, PAIR)
  localparam bit [31:0] MAP_FIELDS = 32'h0000_1F07;

  // Return REPAIR_STATUS as text
  static function string describe(bit [31:0] s);
    return $sformatf(
        "0x%08h (in use %0d, source %0d, pair %0d, pending %0d skip %0d source %0d pair %0d, confirming %0d, spare bad %0d, failed %0d, dropped %0d, map error %0d)",
        s, s[0], s[2:1], s[12:8], s[3], s[13], s[15:14], s[20:16], s[4], s[5], s[6], s[7], s[30]);
  endfunction

  // Return the REPAIR_CTRL word of a software map write
  static function bit [31:0] map_word(bit skip, int pair, bit auto_en);
    return REPAIR_MAP_WRITE | (skip ? REPAIR_MAP_SKIP : 32'h0) | (32'(pair) << 8) |
        (auto_en ? REPAIR_AUTO : 32'h0);
  endfunction

  // Return whether a text holds a key
  static function bit has_text(string s, string key);
    for (int i = 0; i + key.len() <= s.len(); i++)
    if (s.substr(i, i + key.len() - 1) == key) return 1;
    return 0;
  endfunction

  // Return the array dimension from CAPS
  static task array_dim(chw_env env, output int n);
    bit [31:0] v;
    env.axil.rd(REG_CAPS, v);
    n = int'(v[7:0]);
    chw_log::check(v[11] == 1'b1, $sformatf("CAPS 0x%08h does not report the spare pair", v));
  endtask

  // Wait until no change is pending or confirming; returns REPAIR_STATUS
  static task wait_settled(chw_env env, string tag, output bit [31:0] s);
    int waited;
    waited = 0;
    do begin
      env.cycles(64);
      waited += 64;
      env.axil.rd(REG_REPAIR_STATUS, s);
    end while ((s[3] || s[4]) && waited < 60000 && !env.axil.dead);
    chw_log::check(!s[3] && !s[4], $sformatf("%s: change still pending %0d cycles later, %s", tag,
                                             waited, describe(s)));
  endtask

  // Write a software map on an idle block and wait until its confirm pass commits it
  static task install_map(chw_env env, bit skip, int pair, bit auto_en, string tag, output bit ok);
    bit [31:0] s;
    bit [1:0] resp;
    chw_log::note($sformatf("%s: software map %s written", tag,
                            skip ? $sformatf("skipping physical pair %0d", pair) : "without a skip"));
    env.axil.write(REG_REPAIR_CTRL, map_word(skip, pair, auto_en), resp);
    chw_log::check(resp == 2'b00, $sformatf("%s: REPAIR_CTRL map write answered %0d", tag, resp));
    wait_settled(env, tag, s);
    ok = skip ? s[0] && int'(s[12:8]) == pair && int'(s[2:1]) == SOURCE_SOFTWARE : !s[0];
    chw_log::check(ok, $sformatf("%s: the map was not committed, %s", tag, describe(s)));
    chw_log::note($sformatf("%s: REPAIR_STATUS %s", tag, describe(s)));
  endtask
endclass

// Base test with repair helpers
class chw_repair_upset_test extends chw_abandon_test;
  int n;
  int pairs;
  int copies[$];
  int loads[$];
  int applies[$];
  int grant;
  bit auto_en;

  // Watcher results
  bit watching;
  longint unsigned copies_changed_cycle;
  longint unsigned irq_rise_cycle;

  function new(chw_env env, string name);
    super.new(env, name);
  endfunction

  // Bring the block up, read the array size and find the map registers
  task up(output bit alive);
    super.up(alive);
    if (!alive) return;
    chw_upset_repair::array_dim(env, n);
    pairs = n / 2;
    copies.delete();
    loads.delete();
    applies.delete();
    find_keeps("u_map_copy", copies);
    find_keeps("u_map_load", loads);
    find_keeps("u_map_apply", applies);
    chw_log::check(copies.size() == 4, $sformatf("%s: %0d map copies found, expected 4", name,
                                                 copies.size()));
    chw_log::check(loads.size() > 0, $sformatf("%s: no load-path register found", name));
    chw_log::check(applies.size() > 0, $sformatf("%s: no apply register found", name));
    grant = find_keep("u_cmd.u_st_grant");
    chw_log::note($sformatf(
                  "%s: N = %0d, %0d map copies, %0d load-path registers, %0d apply registers, grant probe %0d",
                  name, n, copies.size(), loads.size(), applies.size(), grant));
  endtask

  // Collect the keep probes whose register path holds a key
  function void find_keeps(string key, ref int found[$]);
    foreach (chw_tb_keep_pkg::paths[i])
    if (chw_upset_repair::has_text(chw_tb_keep_pkg::paths[i], {".", key}))
      found.push_back(i);
  endfunction

  task repair_status(output bit [31:0] s);
    env.axil.rd(chw_upset_repair::REG_REPAIR_STATUS, s);
  endtask

  // Write a software map; returns the write response
  task request_map(bit skip, int pair, output bit [1:0] resp);
    env.axil.write(chw_upset_repair::REG_REPAIR_CTRL, chw_upset_repair::map_word(skip, pair,
                                                                                 auto_en), resp);
  endtask

  task install_map(bit skip, int pair, string tag);
    bit ok;
    chw_upset_repair::install_map(env, skip, pair, auto_en, tag, ok);
  endtask

  // Check the map in use in REPAIR_STATUS
  function void check_map(string tag, bit [31:0] s, bit skip, int pair, int source);
    if (skip)
      chw_log::check(s[0] && int'(s[12:8]) == pair && int'(s[2:1]) == source, $sformatf(
                     "%s: expected pair %0d skipped by a map of source %0d, REPAIR_STATUS %s", tag,
                     pair, source, chw_upset_repair::describe(s)));
    else
      chw_log::check(!s[0], $sformatf("%s: expected no map in use, REPAIR_STATUS %s", tag,
                                      chw_upset_repair::describe(s)));
  endfunction

  // Check a pending change in REPAIR_STATUS
  function void check_pending(string tag, bit [31:0] s, bit skip, int pair, int source);
    chw_log::check(s[3] && s[13] == skip && (!skip || int'(s[20:16]) == pair) &&
                   int'(s[15:14]) == source, $sformatf(
                   "%s: expected a pending change of source %0d %s, REPAIR_STATUS %s", tag, source,
                   skip ? $sformatf("skipping pair %0d", pair) : "without a skip",
                   chw_upset_repair::describe(s)));
  endfunction

  // Count the map copies that hold a nonzero value at the next falling edge
  task copies_set(output int count);
    @(negedge env.sys.clk);
    chw_tb_keep_pkg::nonzero.delete();
    ->chw_tb_keep_pkg::sample;
    #0;
    count = 0;
    foreach (copies[i]) if (chw_tb_keep_pkg::nonzero.exists(copies[i])) count++;
  endtask

  // Note the first cycle in which the copies differ from a count and the first o_irq rise,
  // until watching is cleared
  task watch(int copies_before);
    copies_changed_cycle = 0;
    irq_rise_cycle = 0;
    watching = 1;
    fork
      while (watching) begin
        @(posedge env.sys.clk);
        if (env.sys.irq === 1'b1 && irq_rise_cycle == 0) irq_rise_cycle = chw_tb_mon_pkg::cycle;
      end
      while (watching) begin
        int c;
        copies_set(c);
        if (c != copies_before && copies_changed_cycle == 0)
          copies_changed_cycle = chw_tb_mon_pkg::cycle;
      end
    join_none
  endtask

  task stop_watch();
    watching = 0;
    env.cycles(2);
  endtask

  // Return the tiles of a layer in one mode for this array
  function int tiles_of(chw_layer_cfg l, int mode);
    int px;
    int ch;
    px = mode == 2 ? n / 2 : n;
    ch = mode == 0 ? n : n / 2;
    return ((l.out_h * l.out_w + px - 1) / px) * ((l.c_out + ch - 1) / ch);
  endfunction

  // Count the tiles of the newest execution taken after a cycle, and those of them not in TRIPLE
  function void tiles_after(longint unsigned from, output int all, output int other);
    all   = 0;
    other = 0;
    foreach (chw_tb_mon_pkg::history[i]) begin
      if (chw_tb_mon_pkg::history_cycle[i] <= from) continue;
      all++;
      if (chw_tb_mon_pkg::history[i].mode != chw_pkg::MODE_TRIPLE) other++;
    end
  endfunction

  // Reset the block for a number of cycles and bring the environment's view back to reset
  task reset_block(int length);
    env.sys.rst_n <= 1'b0;
    env.sys.rad_alert <= 1'b0;
    env.cycles(length);
    env.sys.rst_n <= 1'b1;
  endtask

  task forget_reset();
    env.model.reset_spad();
    env.spad_unknown.delete();
    env.irq_enabled = 0;
    env.irq_clear_cycle = env.sys.cycle;
    env.irq_covered = 0;
  endtask
endclass

// A software map written while a job runs, and after reset with jobs queued
class test_repair_write_job extends chw_repair_upset_test;
  function new(chw_env env);
    super.new(env, "repair_write_job");
  endfunction

  // Write a map one tile into a job: the job keeps the old map and the confirm pass follows it
  task write_during_job(chw_layer_cfg l, bit skip, int pair, string tag);
    chw_job j;
    bit ok;
    bit [1:0] resp;
    bit [31:0] prior_status;
    bit [31:0] s;
    bit [31:0] st;
    bit [31:0] v;
    int repairs_before;
    int repairs_after;
    int passes;
    int st_before;
    int copies_before;
    int copies_after;
    int late;
    int late_other;
    int bound;
    longint unsigned write_cycle;
    longint unsigned done_cycle;
    bit asks;

    // A skip of the spare pair asks for no map
    asks = skip && pair < pairs;
    repair_status(prior_status);
    counter(chw_upset_repair::REG_CNT_REPAIR, repairs_before);
    env.axil.rd(REG_SELFTEST_STATUS, st);
    passes = int'(st[15:8]);
    st_before = chw_tb_mode_pkg::st_passes;
    copies_set(copies_before);
    env.axil.wr(REG_IRQ_STATUS, chw_upset_repair::IRQ_REPAIR_DONE);
    count_pulses();

    // Write the map one to two tiles into the job
    submit_layer(l, tag, j);
    wait_first_tile(chw_tb_mon_pkg::executions, ok);
    if (!ok) return;
    env.cycles(tile_time(l) + $urandom_range(0, tile_time(l)));
    watch(copies_before);
    request_map(skip, pair, resp);
    write_cycle = chw_tb_mon_pkg::cycle;
    chw_log::check(resp == 2'b00, $sformatf("%s: map write during a job answered %0d", tag, resp));
    repair_status(s);
    chw_log::note($sformatf("%s: map written at cycle %0d, REPAIR_STATUS %s", tag, write_cycle,
                            chw_upset_repair::describe(s)));
    check_pending(tag, s, asks, pair, chw_upset_repair::SOURCE_SOFTWARE);
    chw_log::check(!s[4] && (s & chw_upset_repair::MAP_FIELDS) == (prior_status &
                                                                    chw_upset_repair::MAP_FIELDS),
                   $sformatf("%s: the map in use changed with the write, %s before", tag,
                             chw_upset_repair::describe(prior_status)));

    // The job ends under the old map with the model's values
    env.collect(j);
    done_cycle = chw_tb_mon_pkg::last_done_cycle;
    bound = tile_time(l) + 100;
    tiles_after(write_cycle + longint'(bound), late, late_other);
    chw_log::note($sformatf(
                  "%s: %0d tiles taken from %0d cycles after the write, %0d of them not in TRIPLE",
                  tag, late, bound, late_other));
    chw_log::check(late > 0 && late_other == 0, $sformatf(
                   "%s: a pending change must hold the tiles at TRIPLE from the next tile boundary",
                   tag));

    // The confirm pass follows the completion record and commits the map
    wait_pass(st_before, tag, st);
    stop_watch();
    counting = 0;
    chw_log::note($sformatf(
                  "%s: layer done at cycle %0d, o_irq at %0d, confirm pass from %0d to %0d, copies first changed at %0d",
                  tag, done_cycle, irq_rise_cycle, chw_tb_mode_pkg::st_rise_cycle,
                  chw_tb_mode_pkg::st_fall_cycle, copies_changed_cycle));
    chw_log::check(chw_tb_mode_pkg::st_rise_cycle > done_cycle &&
                   chw_tb_mode_pkg::st_rise_cycle > write_cycle, $sformatf(
                   "%s: the confirm pass took the array at cycle %0d, before the job ended at %0d",
                   tag, chw_tb_mode_pkg::st_rise_cycle, done_cycle));
    chw_log::check(copies_changed_cycle == 0 ||
                   copies_changed_cycle >= chw_tb_mode_pkg::st_rise_cycle, $sformatf(
                   "%s: the map copies changed at cycle %0d, before the confirm pass took the array at %0d",
                   tag, copies_changed_cycle, chw_tb_mode_pkg::st_rise_cycle));
    check_clean({tag, " confirm pass"}, st, passes);
    repair_status(s);
    check_map(tag, s, asks, pair, chw_upset_repair::SOURCE_SOFTWARE);
    chw_log::check(!s[3] && !s[4] && !s[6], $sformatf("%s: after the confirm pass, %s", tag,
                                                      chw_upset_repair::describe(s)));
    counter(chw_upset_repair::REG_CNT_REPAIR, repairs_after);
    chw_log::check(repairs_after == repairs_before + 1, $sformatf(
                   "%s: CNT_REPAIR went from %0d to %0d", tag, repairs_before, repairs_after));
    env.axil.rd(REG_IRQ_STATUS, v);
    chw_log::check(v[6] == 1'b1, $sformatf("%s: IRQ_STATUS 0x%08h without REPAIR_DONE", tag, v));
    chw_log::check(correctable_pulses == 1 && uncorrectable_pulses == 0, $sformatf(
                   "%s: %0d correctable and %0d uncorrectable pulses, expected 1 and 0", tag,
                   correctable_pulses, uncorrectable_pulses));
    // A copy of a skip of the spare pair may hold either form, since both route as no map
    copies_set(copies_after);
    if (asks || !skip)
      chw_log::check(copies_after == (asks ? 4 : 0), $sformatf(
                     "%s: %0d map copies hold a skip after the commit", tag, copies_after));

    // The next job runs in PERF under the new map
    submit_layer(l, {tag, " next job"}, j);
    env.collect(j);
    chw_log::check(chw_tb_mon_pkg::history.size() > 0 && chw_tb_mon_pkg::history[0].mode == 0 &&
                   last_mode() == 0, $sformatf("%s: the job after the commit left PERF", tag));
  endtask

  // Reset, then queue jobs and write a map in either order: the confirm pass runs first
  task queue_after_reset(bit write_first, bit skip, int pair, string tag);
    chw_job js[$];
    bit [1:0] resp;
    bit [31:0] s;
    bit [31:0] st;
    int executions;
    int overlap;
    int repairs;
    longint unsigned reset_cycle;
    longint unsigned first_start;
    reset_block($urandom_range(1, 12));
    reset_cycle = chw_tb_mon_pkg::cycle;
    forget_reset();
    executions = chw_tb_mon_pkg::executions;
    overlap = chw_tb_mode_pkg::st_job_overlap;
    if (write_first) begin
      request_map(skip, pair, resp);
      chw_log::check(resp == 2'b00, $sformatf("%s: map write after reset answered %0d", tag, resp));
    end
    for (int k = 0; k < 3; k++) begin
      chw_job j;
      j = env.layer_job(plain_layer(3, 3, 0, 8 + k, 9, 16, 24 + 8 * k, 0, 0, 1, 1, 1, 1),
                        $sformatf("%s job %0d", tag, k));
      env.place(j);
      env.push(j, resp);
      j.pushed = resp == 2'b00;
      chw_log::check(j.pushed, $sformatf("%s: push of job %0d answered %0d", tag, k, resp));
      js.push_back(j);
    end

    // Predict once the monitors have seen the reset end, since they drop their images in reset
    foreach (js[k]) env.predict(js[k]);
    if (!write_first) begin
      request_map(skip, pair, resp);
      chw_log::check(resp == 2'b00, $sformatf("%s: map write with jobs queued answered %0d", tag,
                                              resp));
    end
    repair_status(s);
    chw_log::note($sformatf("%s: %s, three jobs queued, REPAIR_STATUS %s", tag,
                            write_first ? "map written before the pushes" :
                            "map written after the pushes", chw_upset_repair::describe(s)));
    env.enable();

    // Note when the first layer starts
    first_start = 0;
    fork
      begin
        while (chw_tb_mon_pkg::executions == executions && !env.axil.dead) env.cycles(1);
        first_start = chw_tb_mon_pkg::cycle;
      end
    join_none
    foreach (js[k]) env.collect(js[k]);
    env.check_memory(tag);
    chw_log::note($sformatf(
                  "%s: reset released at cycle %0d, confirm pass from %0d to %0d, first layer at %0d",
                  tag, reset_cycle, chw_tb_mode_pkg::st_rise_cycle,
                  chw_tb_mode_pkg::st_fall_cycle, first_start));
    chw_log::check(chw_tb_mode_pkg::st_rise_cycle > reset_cycle && first_start != 0 &&
                   chw_tb_mode_pkg::st_fall_cycle < first_start, $sformatf(
                   "%s: the confirm pass must run before the first queued job", tag));
    chw_log::check(chw_tb_mode_pkg::st_job_overlap == overlap, $sformatf(
                   "%s: a pass and a job were active together for %0d cycles", tag,
                   chw_tb_mode_pkg::st_job_overlap - overlap));
    env.axil.rd(REG_SELFTEST_STATUS, st);
    check_clean({tag, " confirm pass"}, st, 0);
    repair_status(s);
    check_map(tag, s, skip, pair, chw_upset_repair::SOURCE_SOFTWARE);
    counter(chw_upset_repair::REG_CNT_REPAIR, repairs);
    chw_log::check(repairs == 1, $sformatf("%s: CNT_REPAIR reads %0d, expected 1", tag, repairs));
    chw_log::check(last_mode() == 0, $sformatf("%s: the last queued job left PERF", tag));
  endtask

  task run();
    bit alive;
    chw_layer_cfg l;
    int p;
    up(alive);
    if (!alive) return;
    l = long_layer();
    env.run_layer(l, "repair_write_job load");

    // During a job: a first map, a different one over it, and no map
    p = $urandom_range(1, pairs - 1);
    write_during_job(l, 1, p, "repair_write_job first map");
    write_during_job(l, 1, (p + 1 + $urandom_range(0, pairs - 2)) % pairs,
                     "repair_write_job second map");
    write_during_job(l, 0, 0, "repair_write_job no map");
    write_during_job(l, 1, pairs, "repair_write_job spare skipped, which asks for no map");
    store_and_check(l, "repair_write_job");

    // After reset with jobs queued
    queue_after_reset(1, 1, $urandom_range(0, pairs - 1), "repair_write_job reset, write, push");
    queue_after_reset(0, 1, $urandom_range(0, pairs - 1), "repair_write_job reset, push, write");
  endtask
endclass

// An alert during a confirm pass: abandoned, previous map back, change still pending
class test_repair_alert_confirm extends chw_repair_upset_test;
  int worst;
  int worst_budget;

  function new(chw_env env);
    super.new(env, "repair_alert_confirm");
  endfunction

  // Abandon a confirm pass by the alert, with a job pushed or not, then confirm after the alert
  task alert_case(chw_layer_cfg l, bit had_map, int old_pair, bit skip, int pair, int delay,
                  bit with_job, string tag);
    chw_job j;
    bit ok;
    bit [1:0] resp;
    bit [31:0] prior_status;
    bit [31:0] s;
    bit [31:0] st;
    int prior[5];
    int later[5];
    int passes;
    int repairs_before;
    int repairs_after;
    int copies_before;
    int copies_after;
    int handback;
    int latency;
    int budget;
    int st_after_abandon;
    if (had_map) install_map(1, old_pair, {tag, " previous map"});
    else install_map(0, 0, {tag, " previous map"});
    repair_status(prior_status);
    copies_set(copies_before);
    counter(chw_upset_repair::REG_CNT_REPAIR, repairs_before);
    env.axil.rd(REG_SELFTEST_STATUS, st);
    passes = int'(st[15:8]);
    read_counters(prior);
    count_pulses();

    // Start the confirm pass and let the alert rise in it
    request_map(skip, pair, resp);
    chw_log::check(resp == 2'b00, $sformatf("%s: map write answered %0d", tag, resp));
    wait_pass_start(tag, ok);
    if (!ok) return;
    repair_status(s);
    chw_log::check(s[4] == 1'b1, $sformatf("%s: no confirm pass shown while it runs, %s", tag,
                                           chw_upset_repair::describe(s)));
    env.cycles(delay);
    if (with_job) begin
      submit_layer(l, tag, j);
      env.cycles($urandom_range(0, 2));
    end
    env.sys.rad_alert <= 1'b1;
    wait_pass_end(tag);
    env.cycles(4);
    handback = int'(chw_tb_mode_pkg::st_fall_cycle - chw_tb_mon_pkg::alert_rise_cycle);
    chw_log::check(handback >= 0 && handback <= 16 + 3, $sformatf(
                   "%s: array handed back %0d cycles after the alert, limit 16 after its synchronizer",
                   tag, handback));
    st_after_abandon = chw_tb_mode_pkg::st_passes;

    // The previous map is back and the change still pending, read before any pass can run again
    repair_status(s);
    copies_set(copies_after);
    chw_log::note($sformatf("%s: alert %0d cycles into the confirm pass, array handed back %0d cycles later, REPAIR_STATUS %s",
                            tag, delay, handback, chw_upset_repair::describe(s)));
    chw_log::check(!chw_tb_mode_pkg::st_active && chw_tb_mode_pkg::st_passes == st_after_abandon,
                   $sformatf("%s: a pass took the array again under the high alert level", tag));
    check_abandoned(tag, passes);
    chw_log::check((s & chw_upset_repair::MAP_FIELDS) == (prior_status & chw_upset_repair::MAP_FIELDS),
                   $sformatf("%s: the map in use before the pass is not back, %s before", tag,
                             chw_upset_repair::describe(prior_status)));
    check_pending(tag, s, skip, pair, chw_upset_repair::SOURCE_SOFTWARE);
    chw_log::check(!s[4], $sformatf("%s: CONFIRMING still set after the abandon", tag));
    chw_log::check(copies_after == copies_before, $sformatf(
                   "%s: %0d map copies hold a skip after the abandon, %0d before the pass", tag,
                   copies_after, copies_before));

    // The job runs in TRIPLE within the alert bound
    if (with_job) begin
      env.collect(j);
      budget  = tile_time(l) + 100;
      latency = int'(chw_tb_mon_pkg::first_triple_cycle - chw_tb_mon_pkg::alert_rise_cycle);
      chw_log::note($sformatf("%s: first TRIPLE tile %0d cycles after the alert, budget %0d", tag,
                              latency, budget));
      chw_log::check(chw_tb_mon_pkg::first_triple_cycle != 0 && latency <= budget, $sformatf(
                     "%s: alert to first TRIPLE tile %0d cycles, budget %0d", tag, latency, budget));
      chw_log::check(chw_tb_mon_pkg::history.size() > 0 &&
                     chw_tb_mon_pkg::history[0].mode == chw_pkg::MODE_TRIPLE, $sformatf(
                     "%s: the job during the alert did not start in TRIPLE", tag));
      if (latency - budget > worst - worst_budget || worst == 0) begin
        worst = latency;
        worst_budget = budget;
      end
    end
    // The change waits while the alert level stays high, with no job queued
    env.cycles(1500);
    chw_log::check(!chw_tb_mode_pkg::st_active && chw_tb_mode_pkg::st_passes == st_after_abandon,
                   $sformatf("%s: a pass ran while the alert level stayed high", tag));
    read_counters(later);
    counter(chw_upset_repair::REG_CNT_REPAIR, repairs_after);
    chw_log::check(later == prior && repairs_after == repairs_before && uncorrectable_pulses == 0,
                   $sformatf(
                   "%s: counters moved from %p to %p, CNT_REPAIR from %0d to %0d, %0d uncorrectable pulses",
                   tag, prior, later, repairs_before, repairs_after, uncorrectable_pulses));

    // The confirm pass runs again once the alert has fallen and commits the change
    alert_off();
    wait_pass(st_after_abandon, tag, st);
    counting = 0;
    check_clean({tag, " confirm pass after the alert"}, st, passes);
    repair_status(s);
    check_map({tag, " after the alert"}, s, skip, pair, chw_upset_repair::SOURCE_SOFTWARE);
    chw_log::check(!s[3] && !s[4], $sformatf("%s: change still pending, %s", tag,
                                             chw_upset_repair::describe(s)));
    counter(chw_upset_repair::REG_CNT_REPAIR, repairs_after);
    chw_log::check(repairs_after == repairs_before + 1, $sformatf(
                   "%s: CNT_REPAIR went from %0d to %0d", tag, repairs_before, repairs_after));
    chw_log::check(correctable_pulses == 1, $sformatf(
                   "%s: %0d correctable pulses for one commit", tag, correctable_pulses));
  endtask

  task run();
    bit alive;
    chw_layer_cfg l;
    int a;
    up(alive);
    if (!alive) return;
    env.axil.wr(REG_ALERT_MODE, 32'd2);
    env.axil.wr(REG_ALERT_HOLDOFF, 32'd0);

    // A 3x3 layer with three input channels, so K = 27 and a tile time is 32 cycles
    l = plain_layer(3, 3, 0, 10, 10, 3, 32, 0, 0, 1, 1, 1, 1);
    env.run_layer(l, "repair_alert_confirm load");
    a = $urandom_range(0, pairs - 1);
    alert_case(l, 0, 0, 1, a, 200, 1, "repair_alert_confirm no map to a map, job");
    alert_case(l, 1, a, 1, (a + 1) % pairs, 1200, 1, "repair_alert_confirm map to map, job");
    alert_case(l, 1, a, 0, 0, 2200, 1, "repair_alert_confirm map to no map, job");
    alert_case(l, 0, 0, 1, pairs - 1, 3500, 1, "repair_alert_confirm late in the pass, job");
    alert_case(l, 1, a, 1, (a + pairs - 1) % pairs, 700, 0, "repair_alert_confirm alert alone");
    chw_log::check(chw_tb_mode_pkg::st_job_overlap == 0, $sformatf(
                   "repair_alert_confirm: a pass and a job were active together for %0d cycles",
                   chw_tb_mode_pkg::st_job_overlap));
    chw_log::note($sformatf("repair_alert_confirm: worst latency %0d cycles against a budget of %0d",
                            worst, worst_budget));
    store_and_check(l, "repair_alert_confirm");
  endtask
endclass

// A stuck-at fault found and repaired while the job queue never empties
class test_repair_stream extends chw_repair_upset_test;
  chw_job jobs[$];
  int pushed;
  int started_at[4];
  int queued_at[4];
  longint unsigned pass_rise[2];
  longint unsigned pass_fall[2];
  int executions_base;

  function new(chw_env env);
    super.new(env, "repair_stream");
  endfunction

  // Plant the fault when the first pass takes the array and note both passes
  task watch_passes(int row, int col, int bit_index, bit value);
    fork
      for (int p = 0; p < 2; p++) begin
        while (!chw_tb_mode_pkg::st_active && !env.axil.dead) env.cycles(1);
        pass_rise[p] = chw_tb_mon_pkg::cycle;
        started_at[2*p] = chw_tb_mon_pkg::executions - executions_base;
        queued_at[2*p] = pushed - started_at[2*p];
        if (p == 0) begin
          chw_tb_stuck_pkg::pe_row = row;
          chw_tb_stuck_pkg::pe_col = col;
          chw_tb_stuck_pkg::pe_bit = bit_index;
          chw_tb_stuck_pkg::pe_value = value;
        end
        while (chw_tb_mode_pkg::st_active && !env.axil.dead) env.cycles(1);
        pass_fall[p] = chw_tb_mon_pkg::cycle;
        started_at[2*p+1] = chw_tb_mon_pkg::executions - executions_base;
        queued_at[2*p+1] = pushed - started_at[2*p+1];
      end
    join_none
  endtask

  task run();
    bit alive;
    chw_layer_cfg l;
    bit [31:0] s;
    bit [31:0] st;
    bit [31:0] v;
    bit [31:0] pass_word;
    int total;
    int collected;
    int q;
    int row;
    int col;
    int bit_index;
    int fails;
    int repairs;
    int faults;
    int fault_modes[$];
    bit [31:0] fault_tiles[$];
    int between;
    int after;
    int load_id;
    int last_id;
    up(alive);
    if (!alive) return;
    if (!$value$plusargs("stream_jobs=%d", total)) total = 16;
    auto_en = 1;
    env.axil.wr(chw_upset_repair::REG_REPAIR_CTRL, chw_upset_repair::REPAIR_AUTO);

    // A middle pair, a random PE of it and a random accumulator bit
    q = pairs / 2 - 1;
    row = $urandom_range(0, n - 1);
    col = 2 * q + $urandom_range(0, 1);
    bit_index = $urandom_range(4, 14);
    l = plain_layer(3, 3, 0, 8, 8, 16, 32, 0, 0, 1, 1, 1, 1);
    env.run_layer(l, "repair_stream load");
    load_id = int'(env.next_id) - 1;
    chw_log::note($sformatf(
                  "repair_stream: %0d jobs, accumulator bit %0d of PE (%0d, %0d) stuck once the first pass starts",
                  total, bit_index, row, col));
    count_pulses();
    executions_base = chw_tb_mon_pkg::executions;
    pushed = 0;
    watch_passes(row, col, bit_index, $urandom_range(0, 1));

    // Keep three jobs outstanding, and request a pass behind the third
    collected = 0;
    while (collected < total && !env.axil.dead) begin
      while (pushed < total && pushed - collected < 3) begin
        chw_job j;
        submit_layer(l, $sformatf("repair_stream job %0d", pushed), j);
        jobs.push_back(j);
        pushed++;
        if (pushed == 3) env.axil.wr(REG_SELFTEST_CTRL, 32'h1);
      end
      env.collect(jobs[collected]);
      collected++;
    end
    counting = 0;
    chw_log::note($sformatf(
                  "repair_stream: failing pass from %0d to %0d after %0d jobs with %0d queued, confirm pass from %0d to %0d after %0d jobs with %0d queued",
                  pass_rise[0], pass_fall[0], started_at[0], queued_at[0], pass_rise[1],
                  pass_fall[1], started_at[2], queued_at[2]));

    // The failing pass: uncorrectable, diagnosed pair, last completed job
    chw_log::check(pass_rise[1] > pass_fall[0], "repair_stream: no confirm pass followed the failed one");
    between = started_at[2] - started_at[1];
    after = total - started_at[3];
    chw_log::check(between <= 1, $sformatf(
                   "repair_stream: %0d jobs started between the failed pass and the confirm pass, at most one allowed",
                   between));
    chw_log::check(queued_at[2] > 0, "repair_stream: the queue was empty when the confirm pass started");
    chw_log::check(after >= 3, $sformatf("repair_stream: only %0d jobs ran after the repair", after));
    counter(REG_CNT_SELFTEST_FAIL, fails);
    chw_log::check(fails == 1, $sformatf("repair_stream: CNT_SELFTEST_FAIL reads %0d, expected 1",
                                         fails));
    chw_log::check(uncorrectable_pulses == 1, $sformatf(
                   "repair_stream: %0d uncorrectable pulses, expected 1 for the failed pass",
                   uncorrectable_pulses));
    env.axil.rd(chw_upset_repair::REG_FAULT_PASS, pass_word);
    env.axil.rd(chw_upset_repair::REG_REPAIR_LAST_FAIL, v);
    chw_log::check(v == pass_word, $sformatf(
                   "repair_stream: REPAIR_LAST_FAIL 0x%08h differs from FAULT_PASS 0x%08h", v,
                   pass_word));
    pop_faults(faults, fault_modes, fault_tiles);
    chw_log::note($sformatf("repair_stream: FAULT_PASS 0x%08h, %0d fault records", pass_word, faults));
    chw_log::check(faults == 1 && fault_tiles[0][31:16] == 16'hFFFF, $sformatf(
                   "repair_stream: %0d fault records, expected the failed pass's alone", faults));
    chw_log::check(pass_word[21] && int'(pass_word[20:16]) == q, $sformatf(
                   "repair_stream: FAULT_PASS 0x%08h does not name pair %0d", pass_word, q));
    last_id = started_at[0] > 0 ? int'(jobs[started_at[0]-1].id) : load_id;
    chw_log::check(pass_word[8] && int'(pass_word[7:0]) == last_id, $sformatf(
                   "repair_stream: FAULT_PASS 0x%08h, the last job completed before the pass had id %0d",
                   pass_word, last_id));

    // The repair: committed automatically, the floor back and the jobs in PERF again
    repair_status(s);
    chw_log::note($sformatf("repair_stream: REPAIR_STATUS %s", chw_upset_repair::describe(s)));
    check_map("repair_stream", s, 1, q, chw_upset_repair::SOURCE_AUTO);
    chw_log::check(!s[3] && !s[6], "repair_stream: change pending or failed after the confirm pass");
    counter(chw_upset_repair::REG_CNT_REPAIR, repairs);
    chw_log::check(repairs == 1, $sformatf("repair_stream: CNT_REPAIR reads %0d", repairs));
    env.axil.rd(REG_SELFTEST_STATUS, st);
    chw_log::check(st[0] && !st[1], $sformatf(
                   "repair_stream: SELFTEST_STATUS 0x%08h, the confirm pass must pass", st));
    env.axil.rd(chw_upset_repair::REG_REPAIR_FAIL_MAP, v);
    chw_log::check(v == 0, $sformatf("repair_stream: REPAIR_FAIL_MAP 0x%08h after the confirm pass",
                                     v));
    env.axil.rd(REG_MODE_FLOOR, v);
    chw_log::check(v == 0, $sformatf("repair_stream: MODE_FLOOR reads %0d after the repair", v));
    env.axil.rd(REG_IRQ_STATUS, v);
    chw_log::check(v[6] && v[2], $sformatf("repair_stream: IRQ_STATUS 0x%08h", v));
    chw_log::check(last_mode() == 0, "repair_stream: the last job of the stream left PERF");

    // The fault stays: outputs still equal the model
    store_and_check(l, "repair_stream");
    chw_tb_stuck_pkg::pe_row = -1;
  endtask
endclass

// Reset during a confirm pass, then an access and a job push in the first cycle after it
class test_repair_reset_confirm extends chw_repair_upset_test;
  function new(chw_env env);
    super.new(env, "repair_reset_confirm");
  endfunction

  task run();
    bit alive;
    bit ok;
    up(alive);
    if (!alive) return;
    for (int i = 0; i < 3 && !env.axil.dead; i++) begin
      chw_job j;
      bit [1:0] resp;
      bit [31:0] s;
      bit [31:0] v;
      int delay;
      int length;
      int count;
      int repairs;
      int aw_delay;
      int w_delay;
      longint unsigned reset_cycle;
      string tag;
      tag = $sformatf("repair_reset_confirm %0d", i);

      // A map in use before the second case, so that reset must clear it as well
      if (i == 1) install_map(1, $urandom_range(0, pairs - 1), {tag, " map before"});
      request_map(1, $urandom_range(0, pairs), resp);
      chw_log::check(resp == 2'b00, $sformatf("%s: map write answered %0d", tag, resp));
      wait_pass_start(tag, ok);
      if (!ok) return;
      delay = i == 0 ? 5 : $urandom_range(100, 3500);
      length = $urandom_range(1, 12);
      env.cycles(delay);
      repair_status(s);
      chw_log::note($sformatf("%s: reset of %0d cycles, %0d cycles into the confirm pass, REPAIR_STATUS %s",
                              tag, length, delay, chw_upset_repair::describe(s)));
      reset_block(length);
      reset_cycle = chw_tb_mon_pkg::cycle;

      // In the first cycle: read REPAIR_STATUS and start a job push; both must be answered
      forget_reset();
      j = env.layer_job(plain_layer(3, 3, 0, 9, 9, 16, 24, 0, 0, 1, 1, 1, 1), {tag, " job"});
      env.place(j);
      aw_delay = env.axil.aw_delay_max;
      w_delay = env.axil.w_delay_max;
      env.axil.aw_delay_max = 0;
      env.axil.w_delay_max = 0;
      fork
        env.axil.rd(chw_upset_repair::REG_REPAIR_STATUS, s);
        env.push(j, resp);
      join
      env.axil.aw_delay_max = aw_delay;
      env.axil.w_delay_max = w_delay;
      env.predict(j);
      j.pushed = resp == 2'b00;
      chw_log::check(s == 0, $sformatf("%s: REPAIR_STATUS %s in the first cycle after reset", tag,
                                       chw_upset_repair::describe(s)));
      chw_log::check(j.pushed, $sformatf("%s: push after reset answered %0d", tag, resp));
      copies_set(count);
      chw_log::check(count == 0, $sformatf("%s: %0d map copies hold a skip after reset", tag, count
                     ));
      env.axil.rd(REG_SELFTEST_STATUS, v);
      chw_log::check(v == 0, $sformatf("%s: SELFTEST_STATUS 0x%08h after reset", tag, v));
      env.axil.rd(REG_MODE_FLOOR, v);
      chw_log::check(v == 0, $sformatf("%s: MODE_FLOOR reads %0d after reset", tag, v));
      env.axil.rd(chw_upset_repair::REG_REPAIR_FAIL_MAP, v);
      chw_log::check(v == 0, $sformatf("%s: REPAIR_FAIL_MAP 0x%08h after reset", tag, v));
      counter(chw_upset_repair::REG_CNT_REPAIR, repairs);
      chw_log::check(repairs == 0, $sformatf("%s: CNT_REPAIR reads %0d after reset", tag, repairs));

      // The queued job runs in PERF without a map and no pass follows the reset
      env.enable();
      env.collect(j);
      env.check_memory(j.name);
      chw_log::check(last_mode() == 0, $sformatf("%s: the job after reset left PERF", tag));
      chw_log::check(!chw_tb_mode_pkg::st_active &&
                     chw_tb_mode_pkg::st_rise_cycle < reset_cycle, $sformatf(
                     "%s: a pass ran after reset at cycle %0d without a request", tag,
                     chw_tb_mode_pkg::st_rise_cycle));
      repair_status(s);
      chw_log::check(s == 0, $sformatf("%s: REPAIR_STATUS %s after the job", tag,
                                       chw_upset_repair::describe(s)));
      copies_set(count);
      chw_log::check(count == 0, $sformatf("%s: %0d map copies hold a skip after the job", tag,
                                           count));
    end
  endtask
endclass

// Map copies, load-path registers, the apply register and the grant flipped during jobs
class test_repair_map_flip extends chw_repair_upset_test;
  string kind_name[4] = '{"map copy", "load path", "apply", "grant"};

  function new(chw_env env);
    super.new(env, "repair_map_flip");
  endfunction

  // Count the memory bytes that differ from the model, then leave them out of later comparisons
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
      if (got[i*8+:8] != exp[i*8+:8] && !env.mem_unknown.exists({k, 5'd0} + 40'(i))) begin
        bad++;
        env.mem_unknown[{k, 5'd0}+40'(i)] = 1;
      end
    end
    return bad;
  endfunction

  // Return a layer whose tiles fill the array in every mode
  function chw_layer_cfg flip_layer();
    if (n >= 32) return plain_layer(3, 3, 0, 10, 10, 16, 32, 0, 0, 1, 1, 1, 1);
    return plain_layer(3, 3, 0, 6, 6, 16, 2 * n, 0, 0, 1, 1, 1, 1);
  endfunction

  // Flip one register once in one job; with pending set, a change is written first
  task flip_case(chw_layer_cfg l, int kind, int target, int mode, bit pending, string tag);
    string mode_name[3] = '{"PERF", "DUAL", "TRIPLE"};
    chw_job j;
    bit ok;
    bit held;
    bit [1:0] resp;
    bit [31:0] prior_status;
    bit [31:0] s;
    bit [31:0] st;
    int prior[5];
    int later[5];
    int faults;
    int fault_modes[$];
    bit [31:0] fault_tiles[$];
    int corrections_before;
    int corrections;
    int repairs_before;
    int repairs_after;
    int wrong_before;
    int st_before;
    int passes;
    int bit_index;
    int delay;
    int tt;
    int new_pair;
    int copies_after;
    longint unsigned write_cycle;
    bit [31:0] record;
    bit [31:0] index;
    bit [39:0] address;
    bit map_error;
    l.min_mode = 2'(mode);
    tt = tile_time(l);
    repair_status(prior_status);
    new_pair = (int'(prior_status[12:8]) + 1 + $urandom_range(0, pairs - 2)) % pairs;
    read_counters(prior);
    counter(chw_upset_repair::REG_CNT_MAP_CORR, corrections_before);
    counter(chw_upset_repair::REG_CNT_REPAIR, repairs_before);
    env.axil.rd(REG_SELFTEST_STATUS, st);
    passes = int'(st[15:8]);
    st_before = chw_tb_mode_pkg::st_passes;
    wrong_before = chw_tb_mon_pkg::wrong_bytes;
    bit_index = $urandom_range(0, chw_tb_keep_pkg::widths[target] - 1);
    count_pulses();

    // Flip while tiles are in the array; with a change pending, once its TRIPLE tiles run
    submit_layer(l, tag, j);
    if (mode == 0) env.monitor_job_aborted(j);
    wait_first_tile(chw_tb_mon_pkg::executions, ok);
    if (!ok) return;
    if (pending) begin
      env.cycles(8);
      request_map(1, new_pair, resp);
      write_cycle = chw_tb_mon_pkg::cycle;
      chw_log::check(resp == 2'b00, $sformatf("%s: map write answered %0d", tag, resp));
      for (int w = 0; w < 20 * tt && (last_mode() != 2 ||
                                      chw_tb_mon_pkg::history_cycle[$] <= write_cycle); w++)
        env.cycles(1);
      delay = $urandom_range(tt / 2, 2 * tt);
    end else delay = $urandom_range(tt / 2, tiles_of(l, mode) * tt - tt / 2);
    env.cycles(delay);
    chw_tb_ctl_pkg::quiet = kind == 3;
    chw_tb_ctl_pkg::quiet_apply = kind == 2;
    flip_keep(target, bit_index, held);
    env.cycles(2);
    chw_tb_ctl_pkg::quiet = 0;
    chw_tb_ctl_pkg::quiet_apply = 0;
    chw_log::note($sformatf("%s: %s bit %0d flipped from %0d, %0d cycles on, in a %s tile", tag,
                            chw_tb_keep_pkg::paths[target], bit_index, held, delay,
                            mode_name[last_mode() < 0 ? 0 : last_mode()]));

    // Every job must end. DUAL and TRIPLE end OK with the model's values. A PERF job may instead
    // end with MAP_ERROR where a judged tile still had results in the array.
    env.wait_record(ok, record, index, address);
    chw_log::check(ok, $sformatf("%s: no completion record within %0d cycles", tag,
                                 env.job_timeout));
    if (!ok) return;
    map_error = mode == 0 && int'(record[3:0]) == chw_upset_repair::STATUS_MAP_ERROR;
    if (map_error) begin
      chw_log::check(record[23:16] == j.id, $sformatf("%s: completion id %0d, expected %0d", tag,
                                                      record[23:16], j.id));
    end else env.check_record(j, record, index, address);
    if (record[3:0] != 0) begin
      env.forget_job(j);
      env.axil.wr(REG_CTRL, CTRL_ENABLE | CTRL_RESUME);
    end
    read_counters(later);
    pop_faults(faults, fault_modes, fault_tiles);
    counter(chw_upset_repair::REG_CNT_MAP_CORR, corrections);
    corrections -= corrections_before;
    $display(
        "%s: status %0d, map corrections +%0d, mismatches +%0d, votes +%0d, replays +%0d, escalations +%0d, uncorrectable +%0d, %0d fault records, %0d and %0d error pulses",
        tag, record[3:0], corrections, later[0] - prior[0], later[1] - prior[1],
        later[2] - prior[2], later[3] - prior[3], later[4] - prior[4], faults, correctable_pulses,
        uncorrectable_pulses);
    chw_log::check(chw_tb_mon_pkg::wrong_bytes == wrong_before, $sformatf(
                   "%s: %0d wrong output bytes in %s", tag,
                   chw_tb_mon_pkg::wrong_bytes - wrong_before, mode_name[mode]));
    chw_log::check(later[3] == prior[3] && later[4] == prior[4], $sformatf(
                   "%s: one flip escalated or made a tile uncorrectable", tag));
    chw_log::check(corrections <= 1, $sformatf("%s: CNT_MAP_CORR rose by %0d for one flip", tag,
                                               corrections));

    // A map error: one uncorrectable pulse, REPAIR_FAIL, and MAP_ERROR until the restore step
    if (map_error) begin
      int waited;
      chw_log::check(uncorrectable_pulses == 1, $sformatf(
                     "%s: %0d uncorrectable pulses for one map error", tag, uncorrectable_pulses));
      env.axil.rd(REG_IRQ_STATUS, s);
      chw_log::check(s[7] == 1'b1, $sformatf("%s: IRQ_STATUS 0x%08h without REPAIR_FAIL", tag, s
                     ));
      env.axil.wr(REG_IRQ_STATUS, chw_upset_repair::IRQ_REPAIR_FAIL);
      waited = 0;
      do begin
        repair_status(s);
        env.cycles(32);
        waited += 32;
      end while (s[30] && waited < 4000);
      chw_log::check(!s[30], $sformatf("%s: MAP_ERROR still set %0d cycles after the abort", tag,
                                       waited));
    end else begin
      chw_log::check(uncorrectable_pulses == 0, $sformatf(
                     "%s: %0d uncorrectable pulses", tag, uncorrectable_pulses));

      // A copy that differs is corrected once and marks the tiles in flight; nothing else counts
      if (kind == 0)
        chw_log::check(corrections == 1, $sformatf(
                       "%s: CNT_MAP_CORR rose by %0d for one flipped copy, expected 1", tag,
                       corrections));
      if (corrections > 0)
        chw_log::check(later[2] > prior[2] && faults > 0, $sformatf(
                       "%s: a corrected copy must replay the tiles in flight, replays +%0d, %0d records",
                       tag, later[2] - prior[2], faults));
      else
        chw_log::check(later[2] == prior[2] && later[0] == prior[0], $sformatf(
                       "%s: replays +%0d and mismatches +%0d without a map correction", tag,
                       later[2] - prior[2], later[0] - prior[0]));
      chw_log::check(correctable_pulses == corrections, $sformatf(
                     "%s: %0d correctable pulses for %0d map corrections", tag, correctable_pulses,
                     corrections));

      // A PERF job is judged by its stored outputs
      if (mode == 0) begin
        chw_job store;
        int differ;
        store = new();
        store.name = {tag, " store"};
        void'(env.add_store(store, l));
        env.run_job(store);
        differ = memory_differences();
        chw_log::check(differ == 0, $sformatf(
                       "%s: %0d stored output bytes differ from the model after a PERF job that ended OK",
                       tag, differ));
      end
    end
    repair_status(s);
    chw_log::check(!s[30] && (s & chw_upset_repair::MAP_FIELDS) ==
                   (prior_status & chw_upset_repair::MAP_FIELDS) || pending && !s[30], $sformatf(
                   "%s: REPAIR_STATUS %s after the job, %s before", tag,
                   chw_upset_repair::describe(s), chw_upset_repair::describe(prior_status)));

    // A pending change is confirmed after the job, with a clean pass
    if (pending) begin
      wait_pass(st_before, tag, st);
      check_clean({tag, " confirm pass"}, st, passes);
      repair_status(s);
      check_map({tag, " confirm pass"}, s, 1, new_pair, chw_upset_repair::SOURCE_SOFTWARE);
      counter(chw_upset_repair::REG_CNT_REPAIR, repairs_after);
      chw_log::check(repairs_after == repairs_before + 1, $sformatf(
                     "%s: CNT_REPAIR went from %0d to %0d", tag, repairs_before, repairs_after));
    end else begin
      chw_log::check(!s[3], $sformatf("%s: a change is pending after the flip, %s", tag,
                                      chw_upset_repair::describe(s)));
    end
    counting = 0;
    copies_set(copies_after);
    chw_log::check(copies_after == 4, $sformatf(
                   "%s: %0d map copies hold the skip after the job, expected 4", tag,
                   copies_after));
  endtask

  task run();
    bit alive;
    bit short_form;
    chw_layer_cfg l;
    int targets[$];
    int kinds[$];
    string mode_name[3] = '{"PERF", "DUAL", "TRIPLE"};
    up(alive);
    if (!alive) return;
    short_form = $test$plusargs("flip_short");

    // Every register of each kind, or the first of each in the short form
    foreach (copies[i]) if (!short_form || i == 0) begin
      targets.push_back(copies[i]);
      kinds.push_back(0);
    end
    foreach (loads[i]) if (!short_form || i == 0) begin
      targets.push_back(loads[i]);
      kinds.push_back(1);
    end
    foreach (applies[i]) if (!short_form || i == 0) begin
      targets.push_back(applies[i]);
      kinds.push_back(2);
    end
    if (grant >= 0) begin
      targets.push_back(grant);
      kinds.push_back(3);
    end
    l = flip_layer();
    env.run_layer(l, "repair_map_flip load");
    install_map(1, $urandom_range(0, pairs - 1), "repair_map_flip map");
    foreach (targets[t])
    for (int m = 0; m < 3; m++)
    for (int pending = 0; pending < 2; pending++) begin
      if (short_form && (m == 0 || m == 1 && pending == 1 || m == 2 && pending == 0)) continue;
      if (env.axil.dead) return;
      flip_case(l, kinds[t], targets[t], m, pending[0], $sformatf(
                "repair_map_flip %s %0d %s%s", kind_name[kinds[t]], t, mode_name[m],
                pending ? " with a change pending" : ""));
    end
    store_and_check(l, "repair_map_flip");
  endtask
endclass

// The fault campaign with a map in use: flips land on the physical PEs that compute
class test_fault_campaign_map extends test_fault_campaign;
  function new(chw_env env);
    super.new(env);
    name = "fault_campaign_map";
  endfunction

  task run();
    bit alive;
    bit ok;
    bit int4;
    bit [31:0] s;
    int mode_mask;
    int flips_of[3];
    int n;
    int pair;
    int corrections;
    string format;
    string kind_name[4] = '{"activation", "weight", "product", "accumulator"};
    string mode_name[3] = '{"PERF", "DUAL", "TRIPLE"};
    int injected[3][4];
    int idle[3][4];
    int effect[3][4];
    int wrong_sum[3][4];
    up(alive);
    if (!alive) return;
    if (!$value$plusargs("format=%s", format)) format = "int8";
    int4 = format == "int4";
    if (!$value$plusargs("modes=%d", mode_mask)) mode_mask = 7;
    if (!$value$plusargs("perf_flips=%d", flips_of[0])) flips_of[0] = 200;
    if (!$value$plusargs("redundant_flips=%d", flips_of[1])) flips_of[1] = 50;
    flips_of[2] = flips_of[1];
    chw_upset_repair::array_dim(env, n);
    if (!$value$plusargs("map_pair=%d", pair)) pair = $urandom_range(0, n / 2 - 1);
    chw_log::check(chw_tb_pe_pkg::probes_found == n * (n + 2), $sformatf(
                   "fault_campaign_map: %0d PE probes bound, expected %0d", chw_tb_pe_pkg::probes_found,
                   n * (n + 2)));
    env.axil.wr(REG_FAULT_WINDOW, 32'd0);
    chw_upset_repair::install_map(env, 1, pair, 0, "fault_campaign_map", ok);
    if (!ok) return;
    chw_log::note($sformatf("fault_campaign_map: map skipping physical pair %0d in use", pair));

    for (int m = 0; m < 3 && !env.axil.dead; m++) begin
      chw_layer_cfg l;
      int tt;
      if (!mode_mask[m]) continue;
      l  = campaign_layer(int4, m);
      tt = tile_time(l);
      env.run_layer(l, $sformatf("fault_campaign_map %s %s load", mode_name[m], format));
      chw_tb_mon_pkg::measuring = m == 0;

      for (int k = 0; k < 4 * flips_of[m] && !env.axil.dead; k++) begin
        chw_job j;
        int prior[5];
        int later[5];
        int faults;
        int fault_modes[$];
        bit [31:0] fault_tiles[$];
        int executions_before;
        int row;
        int logical;
        int col;
        int bit_index;
        int delay;
        int kind;
        int wrong;
        bit valid;
        bit hit;

        // Draw a logical column and flip the physical PE that computes it under the map
        kind = k % 4;
        row = $urandom_range(0, n - 1);
        logical = $urandom_range(0, n - 1);
        col = logical / 2 < pair ? logical : logical + 2;
        bit_index = $urandom_range(0, kind == 3 ? 31 : kind == 2 ? 15 : 7);
        read_counters(prior);
        chw_tb_mon_pkg::measured_wrong_words.delete();
        executions_before = chw_tb_mon_pkg::executions;
        submit_layer(l, $sformatf("fault_campaign_map %s %0d", mode_name[m], k), j);
        wait_first_tile(executions_before, ok);
        if (!ok) break;
        delay = $urandom_range(tt / 2, tiles_in(l, m) * tt - tt / 2);
        env.cycles(delay);
        flip(row, col, chw_tb_pe_pkg::flip_kind_e'(kind), bit_index, valid);
        env.collect(j);
        read_counters(later);
        pop_faults(faults, fault_modes, fault_tiles);
        injected[m][kind]++;
        if (!valid) idle[m][kind]++;

        // Judge the flip by its mode
        hit = 0;
        wrong = 0;
        case (m)
          0: begin
            wrong = chw_tb_mon_pkg::measured_wrong_words.size();
            hit = wrong > 0;
            wrong_sum[m][kind] += wrong;
          end
          1: begin
            hit = later[0] != prior[0] || later[2] != prior[2];
            chw_log::check(!hit || (later[2] > prior[2] && faults > 0), $sformatf(
                           "DUAL %s PE (%0d, %0d) bit %0d: mismatches +%0d, replays +%0d, records %0d",
                           kind_name[kind], row, col, bit_index, later[0] - prior[0],
                           later[2] - prior[2], faults));
            chw_log::check(later[3] == prior[3] && later[4] == prior[4], $sformatf(
                           "DUAL %s PE (%0d, %0d) bit %0d: escalated or uncorrectable",
                           kind_name[kind], row, col, bit_index));
          end
          default: begin
            hit = later[1] != prior[1];
            chw_log::check(later[0] == prior[0] && later[2] == prior[2] && later[4] == prior[4],
                           $sformatf("TRIPLE %s PE (%0d, %0d) bit %0d: mismatches +%0d, replays +%0d",
                           kind_name[kind], row, col, bit_index, later[0] - prior[0],
                           later[2] - prior[2]));
          end
        endcase
        if (hit) effect[m][kind]++;
        $display("  flip %0d %s %s %s PE (%0d, %0d) bit %0d after %0d cycles: %s, wrong %0d%s", k,
                 mode_name[m], format, kind_name[kind], row, col, bit_index, delay,
                 hit ? "effect" : "no effect", wrong, valid ? "" : " (idle)");
      end

      // Rewrite the outputs without a fault, then compare them with the model
      chw_tb_mon_pkg::measuring = 0;
      if (m == 0) begin
        chw_job j;
        submit_layer(l, "fault_campaign_map PERF clean", j);
        env.collect(j);
      end
      store_and_check(l, $sformatf("fault_campaign_map %s %s", mode_name[m], format));
    end

    // The map stays in use and no flip of a PE reaches its copies
    env.axil.rd(chw_upset_repair::REG_REPAIR_STATUS, s);
    chw_log::check(s[0] && int'(s[12:8]) == pair && !s[3], $sformatf(
                   "fault_campaign_map: REPAIR_STATUS %s at the end", chw_upset_repair::describe(s)));
    env.axil.rd(chw_upset_repair::REG_CNT_MAP_CORR, s);
    corrections = int'(s);
    chw_log::check(corrections == 0, $sformatf(
                   "fault_campaign_map: %0d map corrections from PE flips", corrections));

    // Print one tally line per mode and class, then the PERF intervals
    $display("fault_campaign_map tally (%s operands, INT32 outputs, physical pair %0d skipped)",
             format, pair);
    for (int m = 0; m < 3; m++) begin
      if (!mode_mask[m]) continue;
      for (int c = 0; c < 4; c++)
        $display("tally %s %s %s flips %0d idle %0d effect %0d wrong %0d", mode_name[m], format,
                 kind_name[c], injected[m][c], idle[m][c], effect[m][c], wrong_sum[m][c]);
    end
    if (mode_mask[0])
      for (int c = 0; c < 4; c++) begin
        real lo;
        real hi;
        wilson(effect[0][c], injected[0][c], lo, hi);
        $display("  PERF vulnerability of %s: %0d of %0d, %0.3f (95%% interval %0.3f to %0.3f)",
                 kind_name[c], effect[0][c], injected[0][c],
                 injected[0][c] > 0 ? real'(effect[0][c]) / injected[0][c] : 0.0, lo, hi);
      end
  endtask
endclass

// The target layer with a map in use
class test_perf_target_map extends test_perf_target;
  int pair;

  function new(chw_env env);
    super.new(env);
    name = "perf_target_map";
  endfunction

  // Bring the block up and commit a map before the layer runs
  task up(output bit alive);
    int n;
    super.up(alive);
    if (!alive) return;
    chw_upset_repair::array_dim(env, n);
    if (!$value$plusargs("map_pair=%d", pair)) pair = $urandom_range(0, n / 2 - 1);
    chw_upset_repair::install_map(env, 1, pair, 0, name, alive);
  endtask

  task run();
    bit [31:0] s;
    super.run();
    if (env.axil.dead) return;
    env.axil.rd(chw_upset_repair::REG_REPAIR_STATUS, s);
    chw_log::check(s[0] && int'(s[12:8]) == pair, $sformatf(
                   "perf_target_map: REPAIR_STATUS %s after the runs", chw_upset_repair::describe(s)));
    chw_log::note($sformatf(
                  "perf_target_map: runs above made with physical pair %0d skipped; the release gives 97.5%% without a map (top/perf_target)",
                  pair));
  endtask
endclass

// Return the repair upset test of a name, or null
function automatic chw_test create_repair_upset(string name, chw_env env);
  test_repair_write_job t_write_job;
  test_repair_alert_confirm t_alert_confirm;
  test_repair_stream t_stream;
  test_repair_reset_confirm t_reset_confirm;
  test_repair_map_flip t_map_flip;
  test_fault_campaign_map t_campaign_map;
  test_perf_target_map t_perf_target_map;
  case (name)
    "repair_write_job": begin
      t_write_job = new(env);
      return t_write_job;
    end
    "repair_alert_confirm": begin
      t_alert_confirm = new(env);
      return t_alert_confirm;
    end
    "repair_stream": begin
      t_stream = new(env);
      return t_stream;
    end
    "repair_reset_confirm": begin
      t_reset_confirm = new(env);
      return t_reset_confirm;
    end
    "repair_map_flip": begin
      t_map_flip = new(env);
      return t_map_flip;
    end
    "fault_campaign_map": begin
      t_campaign_map = new(env);
      return t_campaign_map;
    end
    "perf_target_map": begin
      t_perf_target_map = new(env);
      return t_perf_target_map;
    end
    default: return null;
  endcase
endfunction
