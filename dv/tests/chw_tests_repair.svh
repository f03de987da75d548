// Spare-column repair tests

// Base test with permanent faults, pass sequences and repair register checks
class chw_repair_test extends chw_guard_test;
  localparam bit [11:0] REG_FAULT_PASS = 12'h06C;
  localparam bit [11:0] REG_CNT_REPAIR = 12'h0A8;
  localparam bit [11:0] REG_CNT_MAP_CORR = 12'h0AC;
  localparam bit [11:0] REG_REPAIR_CTRL = 12'h110;
  localparam bit [11:0] REG_REPAIR_STATUS = 12'h114;
  localparam bit [11:0] REG_REPAIR_FAIL_MAP = 12'h118;
  localparam bit [11:0] REG_REPAIR_LAST_FAIL = 12'h11C;
  localparam bit [31:0] IRQ_FAULT = 32'h04;
  localparam bit [31:0] IRQ_REPAIR_DONE = 32'h40;
  localparam bit [31:0] IRQ_REPAIR_FAIL = 32'h80;
  localparam bit [31:0] REPAIR_AUTO = 32'h0000_0001;
  localparam bit [31:0] REPAIR_MAP_SKIP = 32'h0000_0002;
  localparam bit [31:0] REPAIR_MAP_WRITE = 32'h0001_0000;
  localparam bit [31:0] REPAIR_CLEAR = 32'h0002_0000;
  localparam int PASS_LIMIT = 12000;

  chw_repair_model rmodel;
  chw_stuck_fault faults[$];
  int n;
  bit has_triple;
  bit has_dw;
  bit auto_en;

  // Repair outcomes seen with every register check of their pass passing, by cover point name
  int hits[string];

  // Error output pulses with their cycles, kept while watching is set
  bit watching;
  longint unsigned corr_cycles[$];
  longint unsigned uncorr_cycles[$];

  function new(chw_env env, string name);
    super.new(env, name);
  endfunction

  // Bring the block up from reset with no fault, and read the build from CAPS
  task up(output bit alive);
    bit [31:0] caps;
    clear_faults();
    super.up(alive);
    if (!alive) return;
    env.axil.rd(REG_CAPS, caps);
    n = int'(caps[7:0]);
    has_triple = caps[8];
    has_dw = caps[10];
    rmodel = new(n, has_triple);
    auto_en = 0;
    chw_log::check(caps[11] == 1'b1, $sformatf(
                   "%s: CAPS 0x%08h has bit 11 clear, no spare pair", name, caps));
    chw_log::check(chw_tb_stuck_pkg::pe_probes == n * (n + 2) && chw_tb_stuck_pkg::pe_cols == n + 2,
                   $sformatf(
                   "%s: %0d PE probes over %0d physical columns, expected %0d over %0d",
                   name,
                   chw_tb_stuck_pkg::pe_probes,
                   chw_tb_stuck_pkg::pe_cols,
                   n * (n + 2),
                   n + 2
                   ));
  endtask

  // Hold a permanent fault in the design and in the model
  function void hold(chw_stuck_fault f);
    chw_tb_stuck_pkg::stuck_site_e site;
    faults.push_back(f);
    chw_tb_stuck_pkg::disturbing = 1;
    chw_log::note($sformatf("%s: holding %s", name, f.describe()));
    if (f.site == SITE_VOTER) begin
      chw_tb_stuck_pkg::lane_col = f.col;
      chw_tb_stuck_pkg::lane_parity = f.row;
      chw_tb_stuck_pkg::lane_bit = f.bit_index;
      chw_tb_stuck_pkg::lane_value = f.value;
      return;
    end
    case (f.site)
      SITE_ACT:  site = chw_tb_stuck_pkg::STUCK_ACT;
      SITE_WGT:  site = chw_tb_stuck_pkg::STUCK_WGT;
      SITE_PROD: site = chw_tb_stuck_pkg::STUCK_PROD;
      SITE_ACC:  site = chw_tb_stuck_pkg::STUCK_ACC;
      default:   site = chw_tb_stuck_pkg::STUCK_DRAIN;
    endcase
    if (chw_tb_stuck_pkg::pe_row < 0) begin
      chw_tb_stuck_pkg::pe_site  = site;
      chw_tb_stuck_pkg::pe_bit   = f.bit_index;
      chw_tb_stuck_pkg::pe_value = f.value;
      chw_tb_stuck_pkg::pe_col   = f.col;
      chw_tb_stuck_pkg::pe_row   = f.row;
    end else begin
      chw_tb_stuck_pkg::pe2_site  = site;
      chw_tb_stuck_pkg::pe2_bit   = f.bit_index;
      chw_tb_stuck_pkg::pe2_value = f.value;
      chw_tb_stuck_pkg::pe2_col   = f.col;
      chw_tb_stuck_pkg::pe2_row   = f.row;
    end
  endfunction

  function void clear_faults();
    chw_tb_stuck_pkg::pe_row = -1;
    chw_tb_stuck_pkg::pe2_row = -1;
    chw_tb_stuck_pkg::lane_col = -1;
    chw_tb_stuck_pkg::disturbing = 0;
    faults.delete();
  endfunction

  // Return a PE fault of a register class in a physical pair. The shadow fault sits in the last
  // even row, whose drain stage carries its own result only, and the drain fault in row 0, whose
  // stage carries every result of the even rows of its column. Columns alternate in parity.
  function chw_stuck_fault pe_fault(fault_site_e site, int pair);
    chw_stuck_fault f;
    case (site)
      SITE_ACT: f = new(site, 2, 2 * pair + 1, 3, 1);
      SITE_WGT: f = new(site, 2, 2 * pair, 6, 0);
      SITE_PROD: f = new(site, 2, 2 * pair + 1, 9, 1);
      SITE_ACC: f = new(site, 2, 2 * pair, 20, 0);
      SITE_SHADOW: f = new(site, n - 2, 2 * pair + 1, 14, 1);
      default: f = new(SITE_DRAIN, 0, 2 * pair, 2, 0);
    endcase
    return f;
  endfunction

  // Record the error output pulses until watching is cleared
  task watch_pulses();
    corr_cycles.delete();
    uncorr_cycles.delete();
    watching = 1;
    fork
      while (watching) begin
        @(posedge env.sys.clk);
        if (env.sys.err_correctable === 1'b1) corr_cycles.push_back(env.sys.cycle);
        if (env.sys.err_uncorrectable === 1'b1) uncorr_cycles.push_back(env.sys.cycle);
      end
    join_none
  endtask

  // Clear the interrupt bits of faults and repairs, in the design and in the model
  task clear_irq();
    env.axil.wr(REG_IRQ_STATUS, IRQ_FAULT | IRQ_REPAIR_DONE | IRQ_REPAIR_FAIL);
    rmodel.irq_fault = 0;
    rmodel.irq_repair_done = 0;
    rmodel.irq_repair_fail = 0;
  endtask

  // Write REPAIR_CTRL with the automatic enable kept
  task repair_ctrl(bit [31:0] bits, output bit [1:0] resp);
    env.axil.write(REG_REPAIR_CTRL, bits | (auto_en ? REPAIR_AUTO : 32'd0), resp);
  endtask

  task set_auto(bit v);
    bit [1:0] resp;
    auto_en = v;
    rmodel.write_auto(v);
    repair_ctrl(32'd0, resp);
    chw_log::check(resp == 2'b00, $sformatf("%s: REPAIR_CTRL write answered %0d", name, resp));
  endtask

  task clear_repair_status();
    bit [1:0] resp;
    rmodel.write_clear();
    repair_ctrl(REPAIR_CLEAR, resp);
    chw_log::check(resp == 2'b00, $sformatf("%s: REPAIR_CTRL.CLEAR answered %0d", name, resp));
  endtask

  task write_floor(int v);
    rmodel.write_floor(v);
    env.axil.wr(REG_MODE_FLOOR, 32'(v));
  endtask

  // Wait until a pass has ended after a count; returns 0 on a time-out
  task wait_pass_end(int passes, string tag, output bit ok);
    int waited;
    waited = 0;
    while (chw_tb_mode_pkg::st_passes == passes && waited < PASS_LIMIT) begin
      env.cycles(8);
      waited += 8;
    end
    ok = chw_tb_mode_pkg::st_passes > passes;
    chw_log::check(ok, $sformatf("%s: no pass ended within %0d cycles", tag, waited));
    chw_log::check(!ok || chw_tb_mode_pkg::st_last_cycles <= 4096, $sformatf(
                   "%s: the pass took %0d cycles, limit 4,096", tag, chw_tb_mode_pkg::st_last_cycles
                   ));
  endtask

  // Compare REPAIR_STATUS with the model in the bits that it defines
  task check_status(string tag, bit at_rest);
    bit [31:0] v;
    bit [31:0] mask;
    bit [31:0] expected;
    env.axil.rd(REG_REPAIR_STATUS, v);
    mask = rmodel.repair_status_mask();
    if (at_rest) mask[4] = 1'b1;
    expected = rmodel.repair_status();
    chw_log::check((v & mask) == (expected & mask), $sformatf(
                   "%s: REPAIR_STATUS 0x%08h, the model gives 0x%08h in the bits 0x%08h",
                   tag,
                   v,
                   expected,
                   mask
                   ));
  endtask

  // Request a pass and follow it, and every confirm pass that the model says follows it at once,
  // checking the registers that each pass ends with
  task pass_sequence(string tag, output chw_pass_outcome outs[$]);
    int passes;
    int first;
    bit ok;
    bit [31:0] v;
    outs.delete();
    passes = chw_tb_mode_pkg::st_passes;
    first  = passes;
    env.axil.wr(REG_SELFTEST_CTRL, 32'h1);
    do begin
      chw_pass_outcome o;
      int failed_before;
      failed_before = chw_log::failed;
      wait_pass_end(passes, tag, ok);
      if (!ok) return;
      passes++;
      o = rmodel.end_pass(faults);
      outs.push_back(o);
      chw_log::note($sformatf(
                    "%s: pass %0d ended, the model gives a %s", tag, rmodel.passes, o.describe()));

      // Registers of the pass that ended, read while a confirm pass may already run
      env.axil.rd(REG_REPAIR_FAIL_MAP, v);
      chw_log::check(v == rmodel.repair_fail_map(), $sformatf(
                     "%s: REPAIR_FAIL_MAP 0x%08h after pass %0d, the model gives 0x%08h",
                     tag,
                     v,
                     rmodel.passes,
                     rmodel.repair_fail_map()
                     ));
      env.axil.rd(REG_SELFTEST_STATUS, v);
      chw_log::check(
          v[0] == 1'b1 && v[1] == o.failed && v[3] == 1'b0 && v[7] == 1'b0 &&
                     int'(v[15:8]) == rmodel.passes,
          $sformatf(
          "%s: SELFTEST_STATUS 0x%08h after pass %0d, expected DONE, FAIL %0d, no TIMEOUT or ABANDONED and %0d passes",
          tag,
          v,
          rmodel.passes,
          o.failed,
          rmodel.passes
          ));
      check_status($sformatf("%s after pass %0d", tag, rmodel.passes), 0);
      if (chw_log::failed == failed_before) cover_outcome(o);
    end while (rmodel.pass_due());
    env.cycles(16);
    chw_log::check(chw_tb_mode_pkg::st_passes - first == outs.size(), $sformatf(
                   "%s: %0d passes ran, the model expects %0d",
                   tag,
                   chw_tb_mode_pkg::st_passes - first,
                   outs.size()
                   ));
  endtask

  // Count the cover points that a pass outcome hits
  function void cover_outcome(chw_pass_outcome o);
    string names[$];
    if (o.failed && !o.confirm) names.push_back("c_repair_pass_fail");
    if (o.change_made) names.push_back("c_repair_auto_change");
    if (o.failed && !o.confirm && !o.change_made) names.push_back("c_repair_no_change");
    if (o.committed) names.push_back("c_repair_commit");
    if (o.reverted) names.push_back("c_repair_confirm_fail");
    if (o.spare_marked) names.push_back("c_repair_spare_bad");
    if (o.trial_ran && o.failed && !o.trial_fail) names.push_back("c_repair_trial_skips_fault");
    if (o.trial_ran && o.failed && o.trial_fail)
      names.push_back("c_repair_trial_fail_with_regular");
    if (!o.trial_ran && !o.confirm) names.push_back("c_repair_no_trial");
    if (o.failed && o.fault_pass[8]) names.push_back("c_repair_last_job");
    foreach (names[i]) hits[names[i]] = hits.exists(names[i]) ? hits[names[i]] + 1 : 1;
  endfunction

  // Print the cover points hit, and fail where one that the test aims at was not
  function void report_cover(string aims[$]);
    string line;
    line = "";
    foreach (hits[point]) line = {line, $sformatf(" %s %0d", point, hits[point])};
    chw_log::note($sformatf("%s: repair cover points hit:%s", name, line));
    foreach (aims[i])
    chw_log::check(hits.exists(aims[i]), $sformatf("%s: cover point %s not hit", name, aims[i]));
  endfunction

  // Check what a pass sequence leaves: status, counters, interrupts, floor, pulses and records
  task check_reports(string tag, chw_pass_outcome outs[$]);
    bit [31:0] v;
    int corr;
    int uncorr;
    int records;
    corr   = 0;
    uncorr = 0;
    foreach (outs[i]) begin
      corr += outs[i].correctable_pulses;
      uncorr += outs[i].uncorrectable_pulses;
    end
    check_status(tag, 1);
    env.axil.rd(REG_CNT_REPAIR, v);
    chw_log::check(int'(v) == rmodel.cnt_repair, $sformatf(
                   "%s: CNT_REPAIR %0d, expected %0d", tag, v, rmodel.cnt_repair));
    env.axil.rd(REG_CNT_SELFTEST_FAIL, v);
    chw_log::check(int'(v) == rmodel.cnt_selftest_fail, $sformatf(
                   "%s: CNT_SELFTEST_FAIL %0d, expected %0d", tag, v, rmodel.cnt_selftest_fail));
    env.axil.rd(REG_REPAIR_LAST_FAIL, v);
    chw_log::check(
        ((v ^ rmodel.last_fail) & (rmodel.last_fail[8] ? 32'hFFFF_FFFF : 32'hFFFF_FF00)) == 0,
        $sformatf("%s: REPAIR_LAST_FAIL 0x%08h, expected 0x%08h", tag, v, rmodel.last_fail));
    env.axil.rd(REG_CNT_MAP_CORR, v);
    chw_log::check(v == 0, $sformatf("%s: CNT_MAP_CORR %0d with no map copy upset", tag, v));
    env.axil.rd(REG_IRQ_STATUS, v);
    chw_log::check(
        v[2] == rmodel.irq_fault && v[6] == rmodel.irq_repair_done &&
                   v[7] == rmodel.irq_repair_fail,
        $sformatf(
        "%s: IRQ_STATUS 0x%08h, expected FAULT %0d, REPAIR_DONE %0d, REPAIR_FAIL %0d",
        tag,
        v,
        rmodel.irq_fault,
        rmodel.irq_repair_done,
        rmodel.irq_repair_fail
        ));
    env.axil.rd(REG_MODE_FLOOR, v);
    chw_log::check(int'(v) == rmodel.floor, $sformatf(
                   "%s: MODE_FLOOR %0d, expected %0d", tag, v, rmodel.floor));
    chw_log::check(corr_cycles.size() == corr && uncorr_cycles.size() == uncorr, $sformatf(
                   "%s: %0d correctable and %0d uncorrectable pulses, expected %0d and %0d",
                   tag,
                   corr_cycles.size(),
                   uncorr_cycles.size(),
                   corr,
                   uncorr
                   ));

    // Fault records of the failed passes, with their self-test fields
    records = 0;
    while (records < 16 && !env.axil.dead) begin
      bit [31:0] info;
      bit [31:0] tile;
      bit [31:0] pass_fields;
      env.axil.rd(REG_FAULT_INFO, info);
      if (info[31] !== 1'b1) break;
      env.axil.rd(REG_FAULT_TILE, tile);
      env.axil.rd(REG_FAULT_PASS, pass_fields);
      env.axil.wr(REG_FAULT_POP, 32'd1);
      // LAST_JOB has no stated value before the first completion record
      if (records < rmodel.records.size())
        chw_log::check(
            tile[31:16] == 16'hFFFF && ((pass_fields ^ rmodel.records[records]) &
                       (rmodel.records[records][8] ? 32'hFFFF_FFFF : 32'hFFFF_FF00)) == 0,
            $sformatf(
            "%s: fault record %0d has layer 0x%04h and FAULT_PASS 0x%08h, expected 0xFFFF and 0x%08h",
            tag,
            records,
            tile[31:16],
            pass_fields,
            rmodel.records[records]
            ));
      records++;
    end
    chw_log::check(records == rmodel.records.size(), $sformatf(
                   "%s: %0d fault records, expected %0d", tag, records, rmodel.records.size()));
    rmodel.records.delete();
  endtask

  // Run a pass sequence with the pulses watched, and check what it leaves
  task pass_and_check(string tag, output chw_pass_outcome outs[$]);
    watch_pulses();
    pass_sequence(tag, outs);
    env.cycles(4);
    watching = 0;
    check_reports(tag, outs);
  endtask

  // Run one layer and check its mode against the model, and its outputs where the specification
  // promises them
  task job(chw_layer_cfg l, int min_mode, string tag);
    job_promise_e promise;
    chw_job j;
    int mode;
    int prior[5];
    int later[5];
    l.min_mode = 2'(min_mode);
    mode = rmodel.job_mode(env.model.min_mode_taken(min_mode));
    promise = rmodel.job_promise(mode, faults);

    // Leave unchecked the outputs of a PERF job that computes on a faulty register
    read_counters(prior);
    chw_tb_mon_pkg::measuring = promise == JOB_UNSPECIFIED;
    j = env.layer_job(l, tag);
    env.run_job(j);
    chw_tb_mon_pkg::measuring = 0;
    read_counters(later);

    // With no fault in use no copy may differ, so a vote cannot hide a fault that the map should
    // have left out
    if (promise == JOB_EXACT)
      chw_log::check(later == prior, $sformatf(
                     "%s: mismatch, vote, replay, escalation and uncorrectable counts moved from %p to %p",
                     tag,
                     prior,
                     later
                     ));
    if (promise == JOB_UNSPECIFIED) env.forget_job(j);
    else env.check_memory(tag);
    if (j.done) rmodel.job_completed(int'(j.id));

    // A DUAL job that replays a permanent fault escalates to TRIPLE
    chw_log::check(last_mode() == mode || (promise == JOB_REPLAYED && last_mode() == 2), $sformatf(
                   "%s: last tile in mode %0d, the model gives %0d", tag, last_mode(), mode));
  endtask

  // PERF, DUAL, TRIPLE, INT4 and depthwise jobs, each with every output checked. Each is a band
  // of 32 channels over 64 pixels, so that every logical pair and row computes.
  task jobs_after(string tag);
    chw_layer_cfg l;
    l = plain_layer(3, 3, 0, 8, 8, 16, 32, 0, 2, 1, 1, 1, 1);
    job(l, 0, $sformatf("%s PERF job", tag));
    l = plain_layer(3, 3, 0, 8, 8, 12, 32, 0, 2, 1, 1, 1, 1);
    job(l, 1, $sformatf("%s DUAL job", tag));
    if (has_triple) begin
      l = plain_layer(3, 3, 0, 8, 8, 8, 32, 0, 0, 1, 1, 1, 1);
      job(l, 2, $sformatf("%s TRIPLE job", tag));
    end
    l = plain_layer(3, 3, 0, 8, 8, 31, 32, 1, 2, 1, 1, 1, 1);
    job(l, 0, $sformatf("%s INT4 job", tag));
    if (has_dw) begin
      l = plain_layer(3, 3, 0, 8, 10, 32, 32, 0, 0, 1, 1, 1, 1);
      l.depthwise = 1;
      l.c_in = 1;
      l.choose_params();
      l.c_in = 32;
      job(l, 0, $sformatf("%s depthwise job", tag));
    end
  endtask

  // Return the pairs named by +pairs= (first, middle, last), all three by default
  function void chosen_pairs(ref int pairs[$]);
    string s;
    pairs.delete();
    if (!$value$plusargs("pairs=%s", s)) s = "first,middle,last";
    if (has_word(s, "first")) pairs.push_back(0);
    if (has_word(s, "middle") && n / 4 != 0 && n / 4 != n / 2 - 1) pairs.push_back(n / 4);
    if (has_word(s, "last")) pairs.push_back(n / 2 - 1);
  endfunction

  function bit has_word(string s, string w);
    for (int i = 0; i + w.len() <= s.len(); i++) if (s.substr(i, i + w.len() - 1) == w) return 1;
    return 0;
  endfunction
endclass

// A permanent fault in each PE register class in pair 0, a middle pair and pair N/2 - 1: the pass
// fails, the confirm pass commits the map, the floor returns and jobs match the model
class test_repair_pe extends chw_repair_test;
  function new(chw_env env);
    super.new(env, "repair_pe");
  endfunction

  task run_case(fault_site_e site, int pair);
    bit alive;
    chw_pass_outcome outs[$];
    string tag;
    up(alive);
    if (!alive) return;
    tag = $sformatf("repair_pe %s pair %0d", site_name(site), pair);
    hold(pe_fault(site, pair));
    set_auto(1);
    clear_irq();
    pass_and_check(tag, outs);
    chw_log::check(
        outs.size() == 2 && outs[0].failed && outs[0].diag_pair == pair && outs[1].committed,
        $sformatf("%s: the model does not repair this fault; it gives %0d passes", tag, outs.size()
        ));
    chw_log::check(rmodel.floor == 0, $sformatf(
                   "%s: the model leaves the floor at %0d", tag, rmodel.floor));
    jobs_after(tag);
    check_status($sformatf("%s after the jobs", tag), 1);
  endtask

  task run();
    string s;
    int pairs[$];
    bit alive;
    fault_site_e sites[$];
    up(alive);
    if (!alive) return;
    if (!$value$plusargs("sites=%s", s)) s = "act,wgt,prod,acc,shadow,drain";
    if (has_word(s, "act")) sites.push_back(SITE_ACT);
    if (has_word(s, "wgt")) sites.push_back(SITE_WGT);
    if (has_word(s, "prod")) sites.push_back(SITE_PROD);
    if (has_word(s, "acc")) sites.push_back(SITE_ACC);
    if (has_word(s, "shadow")) sites.push_back(SITE_SHADOW);
    if (has_word(s, "drain")) sites.push_back(SITE_DRAIN);
    chosen_pairs(pairs);
    foreach (sites[k])
      foreach (pairs[p]) begin
        if (env.axil.dead) return;
        $display("repair_pe: case %s in pair %0d", site_name(sites[k]), pairs[p]);
        run_case(sites[k], pairs[p]);
      end
    report_cover('{"c_repair_pass_fail", "c_repair_auto_change", "c_repair_commit"});
  endtask
endclass

// A faulty spare alone: the trial part alone fails, the spare is marked bad, the floor stays
class test_repair_spare extends chw_repair_test;
  function new(chw_env env);
    super.new(env, "repair_spare");
  endfunction

  task run();
    bit alive;
    chw_pass_outcome outs[$];
    chw_stuck_fault f;
    chw_layer_cfg l;
    up(alive);
    if (!alive) return;
    f = new(SITE_ACC, 2, n, 11, 1);
    hold(f);
    set_auto(1);
    clear_irq();

    // The first pass brings the spare in under the trial map that skips pair 0
    pass_and_check("repair_spare first pass", outs);
    chw_log::check(outs.size() == 1 && !outs[0].failed && outs[0].spare_marked,
                   "repair_spare: the model does not mark the spare");

    // Later passes run no trial part and pass, and jobs run in PERF on the regular pairs
    clear_irq();
    pass_and_check("repair_spare second pass", outs);
    l = plain_layer(3, 3, 0, 8, 8, 16, 32, 0, 2, 1, 1, 1, 1);
    job(l, 0, "repair_spare PERF job");
    l = plain_layer(3, 3, 0, 8, 8, 12, 32, 0, 2, 1, 1, 1, 1);
    job(l, 1, "repair_spare DUAL job");

    // CLEAR brings the trial part back, with the next trial pair
    clear_repair_status();
    check_status("repair_spare after CLEAR", 1);
    clear_irq();
    pass_and_check("repair_spare pass after CLEAR", outs);
    chw_log::check(outs.size() == 1 && outs[0].trial_pair == 1 && outs[0].spare_marked,
                   "repair_spare: the model does not mark the spare again under trial pair 1");
    report_cover('{"c_repair_spare_bad", "c_repair_no_trial"});
  endtask
endclass

// A faulty spare with a faulty pair: the confirm pass fails on the spare, the map is reverted
class test_repair_spare_pair extends chw_repair_test;
  function new(chw_env env);
    super.new(env, "repair_spare_pair");
  endfunction

  task run();
    bit alive;
    chw_pass_outcome outs[$];
    chw_stuck_fault f;
    chw_layer_cfg l;
    up(alive);
    if (!alive) return;
    f = new(SITE_ACC, 2, n + 1, 11, 1);
    hold(f);
    hold(pe_fault(SITE_WGT, n / 4));
    set_auto(1);
    clear_irq();
    pass_and_check("repair_spare_pair", outs);
    chw_log::check(outs.size() == 2 && outs[1].reverted, "repair_spare_pair: the model repairs");

    // No further automatic repair: the next failed pass makes no change
    clear_irq();
    pass_and_check("repair_spare_pair after the failed confirm", outs);
    chw_log::check(outs.size() == 1 && outs[0].failed && !outs[0].change_made,
                   "repair_spare_pair: the model tries again");

    // Jobs run at the TRIPLE floor, which masks the fault
    l = plain_layer(3, 3, 0, 8, 8, 16, 32, 0, 2, 1, 1, 1, 1);
    job(l, 0, "repair_spare_pair job at the floor");
    report_cover('{"c_repair_confirm_fail", "c_repair_no_change", "c_repair_trial_fail_with_regular"
                 });
  endtask
endclass

// Two faulty pairs: the candidate skips the lower one and the confirm pass fails on the other
class test_repair_two_pairs extends chw_repair_test;
  function new(chw_env env);
    super.new(env, "repair_two_pairs");
  endfunction

  task run();
    bit alive;
    chw_pass_outcome outs[$];
    chw_layer_cfg l;
    up(alive);
    if (!alive) return;
    hold(pe_fault(SITE_PROD, 0));
    hold(pe_fault(SITE_ACC, n / 2 - 1));
    set_auto(1);
    clear_irq();
    pass_and_check("repair_two_pairs", outs);
    chw_log::check(outs.size() == 2 && outs[0].diag_pair == 0 && outs[1].reverted,
                   "repair_two_pairs: the model repairs");
    l = plain_layer(3, 3, 0, 8, 8, 16, 32, 0, 2, 1, 1, 1, 1);
    job(l, 0, "repair_two_pairs job at the floor");
    report_cover('{"c_repair_auto_change", "c_repair_confirm_fail"});
  endtask
endclass

// A fault at the voter's input lane: the confirm pass fails, the map is reverted, and no
// automatic repair is tried until CLEAR
class test_repair_voter extends chw_repair_test;
  function new(chw_env env);
    super.new(env, "repair_voter");
  endfunction

  task run();
    bit alive;
    chw_pass_outcome outs[$];
    chw_stuck_fault f;
    chw_layer_cfg l;
    up(alive);
    if (!alive) return;
    f = new(SITE_VOTER, 0, 2 * (n / 4) + 1, 4, 0);
    hold(f);
    set_auto(1);
    clear_irq();
    pass_and_check("repair_voter", outs);
    chw_log::check(outs.size() == 2 && outs[1].reverted, "repair_voter: the model repairs");

    // FAILED stops automatic repair
    clear_irq();
    pass_and_check("repair_voter while FAILED", outs);
    chw_log::check(outs.size() == 1 && !outs[0].change_made, "repair_voter: the model tries again");

    // CLEAR lets the next failed pass try again, and its confirm pass fails again
    clear_repair_status();
    clear_irq();
    pass_and_check("repair_voter after CLEAR", outs);
    chw_log::check(outs.size() == 2 && outs[1].reverted, "repair_voter: the model repairs");

    // Without the fault, a floor write and a clean pass bring PERF back
    clear_faults();
    clear_repair_status();
    write_floor(0);
    clear_irq();
    pass_and_check("repair_voter without the fault", outs);
    l = plain_layer(3, 3, 0, 8, 8, 16, 32, 0, 2, 1, 1, 1, 1);
    job(l, 0, "repair_voter PERF job");
    report_cover('{"c_repair_auto_change", "c_repair_confirm_fail", "c_repair_no_change"});
  endtask
endclass

// A fault that appears during a PERF job: the next pass reports it as uncorrectable with the
// job's id, and the repair then raises its own corrected event
class test_repair_perf_job extends chw_repair_test;
  function new(chw_env env);
    super.new(env, "repair_perf_job");
  endfunction

  task run();
    bit alive;
    bit ok;
    chw_pass_outcome outs[$];
    chw_layer_cfg l;
    chw_job j;
    int executions_before;
    int pair;
    up(alive);
    if (!alive) return;
    set_auto(1);
    clear_irq();
    pair = n / 4;

    // A clean job, then the same layer again with the fault arriving in mid-job
    l = plain_layer(3, 3, 0, 10, 10, 24, 32, 0, 2, 1, 1, 1, 1);
    job(l, 0, "repair_perf_job clean job");
    executions_before = chw_tb_mon_pkg::executions;
    submit_layer(l, "repair_perf_job faulty job", j);
    wait_first_tile(executions_before, ok);
    if (!ok) return;
    env.cycles(tile_time(l));
    chw_tb_mon_pkg::measuring = 1;
    hold(pe_fault(SITE_ACC, pair));
    env.collect(j);
    chw_tb_mon_pkg::measuring = 0;
    rmodel.job_completed(int'(j.id));
    chw_log::note($sformatf(
                  "repair_perf_job: job %0d wrote %0d wrong bytes under the fault",
                  j.id,
                  chw_tb_mon_pkg::measured_wrong_bytes
                  ));

    // The failed pass, then the repair
    pass_and_check("repair_perf_job", outs);
    chw_log::check(outs.size() == 2 && outs[1].committed,
                   "repair_perf_job: the model does not repair");
    chw_log::check(
        uncorr_cycles.size() > 0 && corr_cycles.size() > 0 && uncorr_cycles[0] < corr_cycles[0],
        $sformatf(
        "repair_perf_job: the uncorrectable pulse (cycle %0d) does not come before the corrected repair event (cycle %0d)",
        uncorr_cycles.size() > 0 ? uncorr_cycles[0] : 0,
        corr_cycles.size() > 0 ? corr_cycles[0] : 0
        ));
    jobs_after("repair_perf_job");
    report_cover('{"c_repair_last_job", "c_repair_commit"});
  endtask
endclass

// An activation fault at pair 3 over passes with the trial pair rotating: every pass names pair 3,
// the spare is never blamed, and the repair confirms once automatic repair is on
class test_repair_trial_rotate extends chw_repair_test;
  function new(chw_env env);
    super.new(env, "repair_trial_rotate");
  endfunction

  task run();
    bit alive;
    chw_pass_outcome outs[$];
    int pair;
    int rotations;
    up(alive);
    if (!alive) return;
    pair = n / 2 > 3 ? 3 : n / 2 - 1;
    rotations = n / 2 < 6 ? n / 2 : 6;
    hold(pe_fault(SITE_ACT, pair));

    // Without automatic repair every pass fails on the same pair, under a new trial pair each time
    for (int k = 0; k < rotations && !env.axil.dead; k++) begin
      string tag;
      tag = $sformatf("repair_trial_rotate pass %0d", k);
      write_floor(0);
      clear_irq();
      pass_and_check(tag, outs);
      chw_log::check(
          outs.size() == 1 && outs[0].failed && outs[0].diag_pair == pair &&
                     outs[0].trial_pair == k % (n / 2) && !outs[0].spare_marked,
          $sformatf("%s: the model does not fail pair %0d under trial pair %0d", tag, pair, k));
    end

    // With automatic repair on, the next failed pass repairs the pair
    write_floor(0);
    set_auto(1);
    clear_irq();
    pass_and_check("repair_trial_rotate repair", outs);
    chw_log::check(outs.size() == 2 && outs[1].committed,
                   "repair_trial_rotate: the model does not repair");
    jobs_after("repair_trial_rotate");
    report_cover('{"c_repair_trial_skips_fault", "c_repair_trial_fail_with_regular",
                 "c_repair_commit"});
  endtask
endclass

// Return the repair test of a name, or null
function automatic chw_test create_repair(string name, chw_env env);
  test_repair_pe t_pe;
  test_repair_spare t_spare;
  test_repair_spare_pair t_spare_pair;
  test_repair_two_pairs t_two_pairs;
  test_repair_voter t_voter;
  test_repair_perf_job t_perf_job;
  test_repair_trial_rotate t_trial_rotate;
  case (name)
    "repair_pe": begin
      t_pe = new(env);
      return t_pe;
    end
    "repair_spare": begin
      t_spare = new(env);
      return t_spare;
    end
    "repair_spare_pair": begin
      t_spare_pair = new(env);
      return t_spare_pair;
    end
    "repair_two_pairs": begin
      t_two_pairs = new(env);
      return t_two_pairs;
    end
    "repair_voter": begin
      t_voter = new(env);
      return t_voter;
    end
    "repair_perf_job": begin
      t_perf_job = new(env);
      return t_perf_job;
    end
    "repair_trial_rotate": begin
      t_trial_rotate = new(env);
      return t_trial_rotate;
    end
    default: return null;
  endcase
endfunction
