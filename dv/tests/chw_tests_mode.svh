// Mode state machine tests

// Registers of the safety unit and the scrub engine
localparam bit [11:0] REG_CNT_ECC_CORR = 12'h080;
localparam bit [11:0] REG_CNT_SELFTEST_FAIL = 12'h09C;
localparam bit [11:0] REG_SELFTEST_CTRL = 12'h0E0;
localparam bit [11:0] REG_SELFTEST_INTERVAL = 12'h0E4;
localparam bit [11:0] REG_SELFTEST_STATUS = 12'h0E8;
localparam bit [11:0] REG_SELFTEST_SIG = 12'h0EC;
localparam bit [11:0] REG_SCRUB_INTERVAL = 12'h0F0;
localparam bit [11:0] REG_SCRUB_INTERVAL_ALERT = 12'h0F4;
localparam bit [11:0] REG_SCRUB_SWEEPS = 12'h0F8;

localparam int MST_RUN = 0;
localparam int MST_QUIESCE = 1;
localparam int MST_DRAIN = 2;
localparam int MST_REGROUP = 3;
localparam int MST_RESUME = 4;

// Base test with mode state helpers
class chw_mode_test extends chw_safety_test;
  int status_states[$];
  bit polling;
  bit alert_armed;

  function new(chw_env env, string name);
    super.new(env, name);
  endfunction

  // Bring the block up with the scrub stopped, since its accesses move feed timing by a cycle
  // from one run to the next and the tests aim at single cycles
  task up(output bit alive);
    super.up(alive);
    if (!alive) return;
    env.axil.wr(REG_SCRUB_INTERVAL, 32'd0);

    // Hold the fault-rate level at PERF, or the planted mismatches raise the mode by themselves
    env.axil.wr(REG_FAULT_WINDOW, 32'd0);
  endtask

  // Wait for one clock edge and let the monitors sample it
  task tick();
    @(posedge env.sys.clk);
    #1;
  endtask

  // Return STATUS.MODE_STATE
  task read_mode_state(output int s);
    bit [31:0] v;
    env.axil.rd(REG_STATUS, v);
    s = int'(v[22:20]);
  endtask

  // Wait until the cycle now running is in a state; returns 0 on a time-out
  task wait_state(int s, int limit, output bit ok);
    int n;
    n = 0;
    while (chw_tb_mode_pkg::live_state != s && n < limit) begin
      tick();
      n++;
    end
    ok = chw_tb_mode_pkg::live_state == s;
  endtask

  // Raise the alert pin so that the monitor sees it in a given cycle
  task alert_at(longint unsigned at_cycle);
    while (chw_tb_mon_pkg::cycle + 1 < at_cycle) tick();
    env.sys.rad_alert <= 1'b1;
  endtask

  // Raise the alert in a given cycle unless disarmed first
  task alert_armed_at(longint unsigned at_cycle);
    alert_armed = 1;
    while (alert_armed && chw_tb_mon_pkg::cycle + 1 < at_cycle) tick();
    if (alert_armed) env.sys.rad_alert <= 1'b1;
    alert_armed = 0;
  endtask

  // Poll STATUS.MODE_STATE until polling is cleared, keeping every value read
  task poll_states();
    int s;
    int last;
    last = -1;
    status_states.delete();
    while (polling && !env.axil.dead) begin
      read_mode_state(s);
      if (s != last) status_states.push_back(s);
      last = s;
    end
  endtask

  // Check that STATUS.MODE_STATE values read in a walk are legal and in order
  function void check_status_walk(string tag);
    int order[5] = '{0, 1, 2, 3, 4};
    int position;
    bit ok;
    string seen;
    position = 0;
    ok = 1;
    seen = "";
    foreach (status_states[i]) begin
      int s;
      s = status_states[i];
      seen = {seen, " ", chw_tb_mode_pkg::state_name(s)};
      if (s > 4) ok = 0;
      else if (s == 0) position = 0;
      else if (s < position) ok = 0;
      else position = s;
    end
    chw_log::note($sformatf("%s: STATUS.MODE_STATE read as%s", tag, seen));
    chw_log::check(ok, $sformatf("%s: STATUS.MODE_STATE walked out of order:%s", tag, seen));
  endfunction

  // Check that the state machine went through one full walk per rise
  function void check_walks(string tag, int rises);
    string counts;
    counts = "";
    for (int s = 0; s < 5; s++)
    counts = {counts, $sformatf(" %s %0d", chw_tb_mode_pkg::state_name(s),
                                chw_tb_mode_pkg::entries[s])};
    chw_log::note($sformatf("%s: state entries%s, flushes %0d", tag, counts,
                            chw_tb_mode_pkg::flushes));
    chw_log::check(
        chw_tb_mode_pkg::transitions[MST_RUN][MST_QUIESCE] == rises &&
            chw_tb_mode_pkg::transitions[MST_QUIESCE][MST_DRAIN] == rises &&
            chw_tb_mode_pkg::transitions[MST_DRAIN][MST_REGROUP] == rises &&
            chw_tb_mode_pkg::transitions[MST_REGROUP][MST_RESUME] == rises &&
            chw_tb_mode_pkg::transitions[MST_RESUME][MST_RUN] == rises,
        $sformatf("%s: expected %0d walks RUN, QUIESCE, DRAIN, REGROUP, RESUME, RUN;%s", tag,
                  rises, counts));
    chw_log::check(chw_tb_mode_pkg::flushes == rises && (rises == 0 ||
                   chw_tb_mode_pkg::flush_state == MST_REGROUP), $sformatf(
                   "%s: %0d flush pulses, the last in state %s, expected %0d in REGROUP", tag,
                   chw_tb_mode_pkg::flushes, chw_tb_mode_pkg::state_name(
                   chw_tb_mode_pkg::flush_state), rises));
  endfunction

  // Check that the state machine rests in RUN, read through STATUS
  task check_rest(string tag);
    int s;
    read_mode_state(s);
    chw_log::check(s == MST_RUN, $sformatf("%s: STATUS.MODE_STATE reads %0d at rest, expected 0",
                                           tag, s));
  endtask

  // Return the cycles by which o_eff_mode follows the rise that the state machine acts on,
  // measured on the first rise from RUN: QUIESCE follows that rise by one cycle
  function int eff_lag();
    if (chw_tb_mode_pkg::rise_cycles.size() == 0) return 0;
    return chw_tb_mode_pkg::first_quiesce == chw_tb_mode_pkg::rise_cycles[0] ? 1 : 0;
  endfunction

  // Return the state that the rise with an index met, allowing for the lag of o_eff_mode
  function int rise_met(int index);
    if (chw_tb_mode_pkg::rise_states.size() <= index) return -1;
    return eff_lag() == 1 ? chw_tb_mode_pkg::rise_prev_states[index] :
        chw_tb_mode_pkg::rise_states[index];
  endfunction

  // Return the mode of the last tile taken
  function int last_mode();
    if (chw_tb_mon_pkg::history.size() == 0) return -1;
    return int'(chw_tb_mon_pkg::history[$].mode);
  endfunction

  // Return the cycles since the start of the running execution
  function int since_start();
    return int'(chw_tb_mon_pkg::cycle - chw_tb_mon_pkg::start_cycle);
  endfunction

  // Reset the alert state between cases
  task alert_off();
    env.sys.rad_alert <= 1'b0;
    env.axil.wr(REG_ALERT_HOLDOFF, 32'd0);
    env.axil.wr(REG_MODE_FLOOR, 32'd0);
    env.cycles(8);
  endtask

  // Return the last drain cycle of the tile with an index since a cycle, from the drain bursts
  function longint unsigned drain_end(longint unsigned since, int index);
    int n;
    n = 0;
    foreach (chw_tb_mon_pkg::drain_ends[i]) begin
      if (chw_tb_mon_pkg::drain_ends[i] < since) continue;
      if (n == index) return chw_tb_mon_pkg::drain_ends[i];
      n++;
    end
    return 0;
  endfunction

  // Return the cycle of the first result of the tile with an index since a cycle, watching the
  // array's drain lanes; 0 where it never drained
  task wait_drain_start(longint unsigned since, int index, output longint unsigned first);
    int bursts;
    int n;
    bit was;
    bit now;
    bursts = 0;
    was = 0;
    first = 0;
    for (n = 0; n < 400000 && !env.axil.dead; n++) begin
      tick();
      now = chw_tb_mon_pkg::cycle > since &&
          chw_tb_mon_pkg::last_drain_cycle == chw_tb_mon_pkg::cycle;
      if (now && !was) begin
        if (bursts == index) begin
          first = chw_tb_mon_pkg::cycle;
          return;
        end
        bursts++;
      end
      was = now;
    end
  endtask

  // A resident layer with 288-cycle tiles
  function chw_layer_cfg long_layer(int c_out = 48, int fmt = 0);
    return plain_layer(3, 3, 0, 14, 14, 32, c_out, 0, fmt, 1, 1, 1, 1);
  endfunction
endclass

// A full walk for each kind of rise, with STATUS.MODE_STATE read along it
class test_mode_walk extends chw_mode_test;
  function new(chw_env env);
    super.new(env, "mode_walk");
  endfunction

  task walk(chw_layer_cfg l, int min_mode, int rise, string tag);
    chw_job j;
    bit ok;
    int target;
    l.min_mode = 2'(min_mode);
    target = rise == 1 ? 1 : 2;
    chw_tb_mode_pkg::clear_counts();
    submit_layer(l, tag, j);
    wait_first_tile(chw_tb_mon_pkg::executions, ok);
    env.cycles($urandom_range(tile_time(l), 2 * tile_time(l)));
    polling = 1;
    fork
      poll_states();
    join_none
    if (rise == 1) env.axil.wr(REG_MODE_FLOOR, 32'd1);
    else env.sys.rad_alert <= 1'b1;

    // Stop reading once the walk is back in RUN, so that no read meets the completion
    for (int n = 0; n < 16 * tile_time(l) && !(chw_tb_mode_pkg::entries[MST_RESUME] > 0 &&
         chw_tb_mode_pkg::live_state == MST_RUN); n++)
    tick();
    polling = 0;
    env.collect(j);
    env.cycles(20);
    check_walks(tag, 1);
    check_status_walk(tag);
    chw_log::check(status_states.size() > 1, $sformatf(
                   "%s: STATUS.MODE_STATE never read other than RUN during the walk", tag));
    chw_log::check(last_mode() == target, $sformatf("%s: last tile in mode %0d, expected %0d",
                                                    tag, last_mode(), target));
    check_rest(tag);
    alert_off();
    store_and_check(l, tag);
  endtask

  task run();
    bit alive;
    chw_layer_cfg l;
    up(alive);
    if (!alive) return;
    env.axil.wr(REG_ALERT_MODE, 32'd2);
    env.axil.wr(REG_ALERT_HOLDOFF, 32'd0);
    check_rest("mode_walk after reset");
    l = long_layer();
    env.run_layer(l, "mode_walk load");
    walk(l, 0, 0, "mode_walk PERF to TRIPLE by the alert");
    walk(l, 1, 0, "mode_walk DUAL to TRIPLE by the alert");
    walk(l, 0, 1, "mode_walk PERF to DUAL by MODE_FLOOR");
    l = plain_layer(1, 1, 0, 16, 16, 16, 64, 0, 2);
    env.run_layer(l, "mode_walk short tiles load");
    walk(l, 0, 0, "mode_walk short tiles PERF to TRIPLE");
  endtask
endclass

// A second rise meeting QUIESCE, DRAIN or REGROUP of the first
class test_mode_rise_rise extends chw_mode_test;
  function new(chw_env env);
    super.new(env, "mode_rise_rise");
  endfunction

  // Rise to DUAL by MODE_FLOOR at a fixed cycle of the layer, and to TRIPLE by the alert at a
  // cycle from the start, or at DRAIN entry where that cycle is 0, or never where it is
  // negative; returns the state that
  // the second rise met, the first rise's cycle and the REGROUP entry, both from the start
  task attempt(chw_layer_cfg l, int offset, int alert_cycle, string tag, output int met,
               output int first_rise, output int regroup);
    chw_job j;
    bit ok;
    longint unsigned start;
    int dual_tiles;
    chw_tb_mode_pkg::clear_counts();
    submit_layer(l, tag, j);
    wait_first_tile(chw_tb_mon_pkg::executions, ok);
    start = chw_tb_mon_pkg::start_cycle;
    while (chw_tb_mon_pkg::cycle < start + longint'(offset)) tick();
    fork
      env.axil.wr(REG_MODE_FLOOR, 32'd1);
    join_none
    if (alert_cycle > 0) alert_at(start + longint'(alert_cycle));
    else if (alert_cycle == 0) begin
      wait_state(MST_DRAIN, 8 * tile_time(l), ok);
      env.sys.rad_alert <= 1'b1;
    end
    env.collect(j);
    met = rise_met(1);
    first_rise = chw_tb_mode_pkg::rise_cycles.size() > 0 ?
        int'(chw_tb_mode_pkg::rise_cycles[0] - start) : 0;
    regroup = int'(chw_tb_mode_pkg::entered[MST_REGROUP] - start);
    dual_tiles = 0;
    foreach (chw_tb_mon_pkg::history[i])
    if (chw_tb_mon_pkg::history[i].mode == chw_pkg::MODE_DUAL) dual_tiles++;
    chw_log::note($sformatf(
                  "%s: second rise met %s, %0d REGROUP entries, %0d DUAL tiles, o_eff_mode lag %0d",
                  tag, met < 0 ? "nothing" : chw_tb_mode_pkg::state_name(met),
                  chw_tb_mode_pkg::entries[MST_REGROUP], dual_tiles, eff_lag()));

    // One change to TRIPLE, or two where the second rise came in REGROUP, never a DUAL tile
    if (alert_cycle >= 0 && met >= 0) begin
      chw_log::check(last_mode() == 2, $sformatf("%s: last tile in mode %0d, expected TRIPLE",
                                                 tag, last_mode()));
      if (met != MST_RUN && met != MST_RESUME)
        chw_log::check(dual_tiles == 0, $sformatf(
                       "%s: %0d tiles issued in the intermediate mode DUAL", tag, dual_tiles));
      if (met == MST_QUIESCE || met == MST_DRAIN)
        chw_log::check(chw_tb_mode_pkg::entries[MST_REGROUP] == 1, $sformatf(
                       "%s: %0d mode changes for a second rise in %s, expected one", tag,
                       chw_tb_mode_pkg::entries[MST_REGROUP], chw_tb_mode_pkg::state_name(met)));
      if (met == MST_REGROUP)
        chw_log::check(chw_tb_mode_pkg::entries[MST_REGROUP] == 2 &&
                       chw_tb_mode_pkg::transitions[MST_RESUME][MST_QUIESCE] == 1, $sformatf(
                       "%s: %0d mode changes for a second rise in REGROUP, expected two", tag,
                       chw_tb_mode_pkg::entries[MST_REGROUP]));
    end
    chw_log::check(chw_tb_mode_pkg::errors.size() == 0, $sformatf(
                   "%s: the state machine monitor found faults", tag));
    check_rest(tag);
    alert_off();
    store_and_check(l, tag);
  endtask

  task run();
    bit alive;
    chw_layer_cfg l;
    int offset;
    int met;
    int first_rise;
    int regroup;
    int later_rise;
    int later_regroup;
    int hits[5];
    up(alive);
    if (!alive) return;
    env.axil.wr(REG_ALERT_MODE, 32'd2);
    env.axil.wr(REG_ALERT_HOLDOFF, 32'd0);
    l = long_layer();
    env.run_layer(l, "mode_rise_rise load");

    // Fixed write timing, so that each run repeats the last one's cycles
    env.axil.aw_delay_max = 0;
    env.axil.w_delay_max = 0;
    offset = tile_time(l) + 37;
    attempt(l, offset, -1, "mode_rise_rise floor alone", met, first_rise, regroup);
    chw_log::note($sformatf("mode_rise_rise: floor rise seen %0d cycles and REGROUP %0d cycles after the start",
                            first_rise, regroup));

    // The alert reaches the effective mode about three cycles after the pin
    for (int n = 0; n < 12 && !env.axil.dead; n++) begin
      int lead;
      lead = 3 + (n / 3) % 3 - (n / 9);
      case (n % 3)
        0: if (hits[MST_QUIESCE] == 0)
          attempt(l, offset, first_rise + 1 - lead, $sformatf(
                  "mode_rise_rise %0d aimed at QUIESCE", n), met, later_rise, later_regroup);
        1: if (hits[MST_DRAIN] == 0)
          attempt(l, offset, 0, $sformatf("mode_rise_rise %0d aimed at DRAIN", n), met,
                  later_rise, later_regroup);
        default: if (hits[MST_REGROUP] == 0)
          attempt(l, offset, regroup - lead, $sformatf(
                  "mode_rise_rise %0d aimed at REGROUP", n), met, later_rise, later_regroup);
      endcase
      if (met >= 0) hits[met]++;
      met = -1;
    end
    env.axil.aw_delay_max = 3;
    env.axil.w_delay_max = 3;
    for (int s = MST_QUIESCE; s <= MST_REGROUP; s++)
    chw_log::check(hits[s] > 0, $sformatf("mode_rise_rise: no second rise met %s",
                                          chw_tb_mode_pkg::state_name(s)));
  endtask
endclass

// A rewind or an escalation from the drain checker meeting the walk of an alert
class test_mode_replay_regroup extends chw_mode_test;
  function new(chw_env env);
    super.new(env, "mode_replay_regroup");
  endfunction

  // Flip the accumulator of PE (0, 0) halfway through a tile of the running execution
  task flip_tile(int index, int bit_index, int tt);
    bit ok;
    bit valid;
    while (chw_tb_mon_pkg::pe_firsts <= index) tick();
    env.cycles(tt / 2);
    flip(0, 0, chw_tb_pe_pkg::FLIP_ACC, bit_index, valid);
  endtask

  // Return the index of the next tile at the position of a tile, in a later epoch
  task next_replay(int earlier, output int index);
    chw_pkg::tile_tag_t t;
    t = chw_tb_mon_pkg::history[earlier];
    index = -1;
    for (int c = 0; c < 20000 && index < 0; c++) begin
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

  // Run the layer with one or two flips and the alert a given number of cycles before the
  // expected recovery event; returns the cycle of the event and the state it met
  task attempt(chw_layer_cfg l, int flips, int lead, longint unsigned expect_at, string tag,
               output longint unsigned event_cycle, output int met);
    chw_job j;
    bit ok;
    int prior[5];
    int later[5];
    int faults;
    int fault_modes[$];
    bit [31:0] fault_tiles[$];
    int replay;
    int tt;
    longint unsigned started;
    tt = tile_time(l);
    read_counters(prior);
    chw_tb_mode_pkg::clear_counts();
    submit_layer(l, tag, j);
    wait_first_tile(chw_tb_mon_pkg::executions, ok);
    started = chw_tb_mon_pkg::start_cycle;
    if (lead >= 0)
      fork
        alert_armed_at(started + expect_at - longint'(lead));
      join_none
    flip_tile(1, 12, tt);
    if (flips == 2) begin
      next_replay(1, replay);
      if (replay >= 0 && chw_tb_mon_pkg::history[replay].mode == chw_pkg::MODE_DUAL)
        flip_tile(replay, 13, tt);
    end
    env.collect(j);
    alert_armed = 0;
    event_cycle = (flips == 2 ? chw_tb_mode_pkg::escalations : chw_tb_mode_pkg::rewinds) > 0 ?
        chw_tb_mode_pkg::rewind_cycle - started : 0;
    met = flips == 2 ? chw_tb_mode_pkg::escalate_state : chw_tb_mode_pkg::rewind_state;
    read_counters(later);
    pop_faults(faults, fault_modes, fault_tiles);
    chw_log::note($sformatf(
                  "%s: %0d rewinds, %0d escalations, the last met %s, last tile mode %0d", tag,
                  chw_tb_mode_pkg::rewinds, chw_tb_mode_pkg::escalations,
                  chw_tb_mode_pkg::state_name(met), last_mode()));

    // Every rewind is a counted replay with a fault record, and a second failure escalates
    chw_log::check(later[2] - prior[2] == chw_tb_mode_pkg::rewinds && faults ==
                   chw_tb_mode_pkg::rewinds, $sformatf(
                   "%s: CNT_REPLAY grew by %0d and %0d fault records for %0d rewinds", tag,
                   later[2] - prior[2], faults, chw_tb_mode_pkg::rewinds));
    chw_log::check(later[3] - prior[3] == chw_tb_mode_pkg::escalations, $sformatf(
                   "%s: CNT_ESCALATE grew by %0d for %0d escalations", tag, later[3] - prior[3],
                   chw_tb_mode_pkg::escalations));
    if (flips == 2 && chw_tb_mode_pkg::rewinds == 2)
      chw_log::check(chw_tb_mode_pkg::escalations == 1, $sformatf(
                     "%s: the second failure of a DUAL tile raised %0d escalations", tag,
                     chw_tb_mode_pkg::escalations));
    chw_log::check(later[4] == prior[4], $sformatf("%s: an uncorrectable tile was counted", tag));
    if (lead >= 0)
      chw_log::check(last_mode() == 2, $sformatf("%s: last tile in mode %0d, expected TRIPLE",
                                                 tag, last_mode()));
    check_rest(tag);
    alert_off();
  endtask

  task run_case(chw_layer_cfg l, int flips, string what);
    longint unsigned at;
    longint unsigned seen;
    int met;
    int hits[5];
    int lead;
    int quiesce_leads[5] = '{4, 3, 5, 2, 6};

    // Find the cycle of the recovery event without an alert
    attempt(l, flips, -1, 0, $sformatf("mode_replay_regroup %s without alert", what), at, met);
    chw_log::check(at != 0, $sformatf("mode_replay_regroup %s: no recovery event", what));
    if (at == 0) return;

    // The alert is seen about four cycles after the pin, so a lead of four meets QUIESCE
    foreach (quiesce_leads[n]) begin
      if (hits[MST_QUIESCE] > 0 || env.axil.dead) break;
      attempt(l, flips, quiesce_leads[n], at, $sformatf("mode_replay_regroup %s lead %0d", what,
              quiesce_leads[n]), seen, met);
      if (met >= 0) hits[met]++;
    end
    for (lead = 10; lead <= 20 && hits[MST_DRAIN] == 0 && !env.axil.dead; lead += 5) begin
      attempt(l, flips, lead, at, $sformatf("mode_replay_regroup %s lead %0d", what, lead), seen,
              met);
      if (met >= 0) hits[met]++;
    end
    lead = 40;

    // REGROUP starts a fixed time after the feed of a tile ends, so lengthen the tiles by the
    // distance between REGROUP and the event until the two meet
    for (int n = 0; n < 4 && hits[MST_REGROUP] == 0 && !env.axil.dead; n++) begin
      int miss;
      attempt(l, flips, lead, at, $sformatf("mode_replay_regroup %s C_IN %0d lead %0d", what,
              l.c_in, lead), seen, met);
      if (met >= 0) hits[met]++;
      if (met == MST_REGROUP || chw_tb_mode_pkg::entries[MST_REGROUP] == 0) continue;
      miss = int'(chw_tb_mode_pkg::entered[MST_REGROUP]) - int'(chw_tb_mode_pkg::rewind_cycle);
      chw_log::note($sformatf("mode_replay_regroup %s: REGROUP began %0d cycles from the event",
                              what, miss));
      // A late REGROUP moves to the tile before once the tiles grow by the rest of one tile
      if (miss > 0) begin
        miss -= l.c_in;
        lead += l.c_in;
      end
      if (l.c_in - miss <= 64) begin
        l = plain_layer(1, 1, 0, 12, 12, l.c_in - miss, 32, 0, 2);
        l.min_mode = 2'd1;
        env.run_layer(l, $sformatf("mode_replay_regroup %s load C_IN %0d", what, l.c_in));
        attempt(l, flips, -1, 0, $sformatf("mode_replay_regroup %s C_IN %0d without alert", what,
                l.c_in), at, met);
        if (at == 0) break;
      end
    end
    for (int s = MST_QUIESCE; s <= MST_REGROUP; s++)
    chw_log::check(hits[s] > 0, $sformatf("mode_replay_regroup %s: no event met %s", what,
                                          chw_tb_mode_pkg::state_name(s)));
    store_and_check(l, $sformatf("mode_replay_regroup %s", what));
  endtask

  task run();
    bit alive;
    chw_layer_cfg l;
    up(alive);
    if (!alive) return;
    env.axil.wr(REG_ALERT_MODE, 32'd2);
    env.axil.wr(REG_ALERT_HOLDOFF, 32'd0);

    // Tiles of 32 cycles, so that a drain can end in the cycle of a verdict
    l = plain_layer(1, 1, 0, 12, 12, 32, 32, 0, 2);
    l.min_mode = 2'd1;
    env.run_layer(l, "mode_replay_regroup load");
    run_case(l, 1, "rewind");
    run_case(l, 2, "escalation");
  endtask
endclass

// The layer's last tile handed over in the cycle in which a rise is first seen
class test_mode_last_tile extends chw_mode_test;
  function new(chw_env env);
    super.new(env, "mode_last_tile");
  endfunction

  task run();
    bit alive;
    chw_layer_cfg l;
    chw_layer_cfg next;
    chw_job j;
    int last_take;
    int hits;
    int lead;
    up(alive);
    if (!alive) return;
    env.axil.wr(REG_ALERT_MODE, 32'd2);
    env.axil.wr(REG_ALERT_HOLDOFF, 32'd0);
    l = long_layer();
    next = plain_layer(3, 3, 0, 10, 10, 16, 24, 0, 0, 1, 1, 1, 1);
    env.run_layer(next, "mode_last_tile next layer load");
    env.run_layer(l, "mode_last_tile load");

    // Find the cycle of the last tile's handover in a clean run
    submit_layer(l, "mode_last_tile clean", j);
    env.collect(j);
    last_take = int'(chw_tb_mon_pkg::history_cycle[$] - chw_tb_mon_pkg::start_cycle);
    chw_log::note($sformatf("mode_last_tile: last tile taken %0d cycles after the start",
                            last_take));

    // Move the alert by the distance between the rise and the last handover of each run
    lead = 3;
    for (int n = 0; n < 6 && hits == 0 && !env.axil.dead; n++) begin
      bit ok;
      bit hit;
      int miss;
      string tag;
      tag = $sformatf("mode_last_tile lead %0d", lead);
      chw_tb_mode_pkg::clear_counts();
      submit_layer(l, tag, j);
      wait_first_tile(chw_tb_mon_pkg::executions, ok);
      alert_at(chw_tb_mon_pkg::start_cycle + longint'(last_take - lead));
      env.collect(j);
      hit = chw_tb_mode_pkg::rise_cycles.size() > 0 &&
          chw_tb_mode_pkg::rise_cycles[0] - longint'(eff_lag()) == chw_tb_mon_pkg::history_cycle[$];
      chw_log::note($sformatf(
                    "%s: rise seen %0d cycles after the last tile was taken, %0d tiles, last in mode %0d",
                    tag, chw_tb_mode_pkg::rise_cycles.size() > 0 ? int'(
                    chw_tb_mode_pkg::rise_cycles[0] - chw_tb_mon_pkg::history_cycle[$]) : 0,
                    chw_tb_mon_pkg::history.size(), last_mode()));
      miss = chw_tb_mode_pkg::rise_cycles.size() > 0 ? int'(chw_tb_mode_pkg::rise_cycles[0]) -
          eff_lag() - int'(chw_tb_mon_pkg::history_cycle[$]) : 0;
      if (last_mode() == 0) lead += miss;
      else lead -= 1;
      if (hit) begin
        hits++;
        chw_log::check(last_mode() == 0 && chw_tb_mon_pkg::tiles_by_mode[0] > 0, $sformatf(
                       "%s: the layer did not finish in PERF", tag));
      end
      chw_log::check(chw_tb_mode_pkg::errors.size() == 0, $sformatf(
                     "%s: the state machine monitor found faults", tag));
      env.cycles(50);
      check_rest(tag);

      // The next layer starts in TRIPLE
      submit_layer(next, $sformatf("%s next layer", tag), j);
      env.collect(j);
      chw_log::check(chw_tb_mon_pkg::history.size() > 0 && chw_tb_mon_pkg::history[0].mode ==
                     chw_pkg::MODE_TRIPLE, $sformatf("%s: the next layer did not start in TRIPLE",
                                                      tag));
      alert_off();
      store_and_check(l, tag);
      store_and_check(next, $sformatf("%s next layer", tag));
    end
    chw_log::check(hits > 0, "mode_last_tile: no rise was first seen in the cycle of the last tile");
  endtask
endclass

// A bus error that aborts the job while the state machine drains
class test_mode_abort_drain extends chw_mode_test;
  function new(chw_env env);
    super.new(env, "mode_abort_drain");
  endfunction

  task run();
    bit alive;
    chw_layer_cfg l;
    int hits;
    up(alive);
    if (!alive) return;
    env.axil.wr(REG_ALERT_MODE, 32'd2);
    env.axil.wr(REG_ALERT_HOLDOFF, 32'd0);
    l = long_layer();
    env.run_layer(l, "mode_abort_drain load");
    for (int attempt = 0; attempt < 4 && hits < 2 && !env.axil.dead; attempt++) begin
      chw_job j;
      chw_xfer_cfg st;
      chw_err_rule rule;
      bit ok;
      bit [31:0] v;
      string tag;
      tag = $sformatf("mode_abort_drain %0d", attempt);

      // A store beside the layer whose write response is held back and then fails
      j = new();
      j.name = tag;
      j.add_layer(l, 1);
      st = add_store_free(j, l);
      env.place(j);
      env.predict(j);
      j.exp_status = ST_BUS_ERROR;
      j.exp_index = 1;
      j.addr_from_bus = 1;
      env.axi.clear_errors();
      rule = new(1, st.mem_addr & ~40'h1f, st.mem_addr + 40'(st.run_bytes), 2'b10);
      env.axi.rules.push_back(rule);
      env.axi.b_valid_pct = 0;
      chw_tb_mode_pkg::clear_counts();
      begin
        bit [1:0] resp;
        env.push(j, resp);
        j.pushed = resp == 2'b00;
      end
      wait_first_tile(chw_tb_mon_pkg::executions, ok);
      env.cycles(tile_time(l) + attempt * tile_time(l) / 5);
      env.sys.rad_alert <= 1'b1;

      // Release the failing response in QUIESCE, since the abort follows it by some cycles
      wait_state(MST_QUIESCE, 4 * tile_time(l), ok);
      env.cycles(attempt % 3);
      env.axi.b_valid_pct = 100;
      env.collect(j);
      env.axi.clear_errors();
      env.axi.profile("default");
      chw_log::note($sformatf(
                    "%s: the layer abort met %s; DRAIN to RUN %0d, DRAIN to REGROUP %0d times", tag,
                    chw_tb_mode_pkg::state_name(chw_tb_mode_pkg::abort_state),
                    chw_tb_mode_pkg::transitions[MST_DRAIN][MST_RUN],
                    chw_tb_mode_pkg::transitions[MST_DRAIN][MST_REGROUP]));
      // Count an abort in DRAIN, or in the first cycle of the RUN that DRAIN left for it
      if (chw_tb_mode_pkg::abort_state == MST_DRAIN ||
          chw_tb_mode_pkg::transitions[MST_DRAIN][MST_RUN] > 0 &&
          chw_tb_mode_pkg::abort_state == MST_RUN &&
          chw_tb_mode_pkg::abort_cycle == chw_tb_mode_pkg::entered[MST_RUN])
        hits++;
      chw_log::check(chw_tb_mode_pkg::errors.size() == 0, $sformatf(
                     "%s: the state machine monitor found faults", tag));
      env.cycles(100);
      check_rest(tag);
      env.axil.rd(REG_STATUS, v);
      chw_log::check(v[6] == 1'b0, $sformatf("%s: STATUS.BUSY still set after the abort", tag));
      alert_off();

      // The next job runs in PERF
      env.run_layer(plain_layer(3, 3, 0, 9, 9, 16, 24, 0, 0, 1, 1, 1, 1), $sformatf(
                    "%s next job", tag));
      chw_log::check(chw_tb_mon_pkg::history.size() > 0 && chw_tb_mon_pkg::history[0].mode ==
                     chw_pkg::MODE_PERF, $sformatf("%s: the next job did not run in PERF", tag));
      env.run_layer(l, $sformatf("%s reload", tag));
    end
    chw_log::check(hits > 0, "mode_abort_drain: no abort met DRAIN");
  endtask

  // Add a store of the layer's output that runs beside the layer
  function chw_xfer_cfg add_store_free(chw_job j, chw_layer_cfg l);
    chw_xfer_cfg st;
    st = env.add_store(j, l);
    j.descs[$].wait_flag = 0;
    return st;
  endfunction
endclass

// A reset in each state of the walk, then an access in the first cycle after it
class test_mode_reset extends chw_mode_test;
  function new(chw_env env);
    super.new(env, "mode_reset");
  endfunction

  task run();
    bit alive;
    int reset_min;
    int reset_max;

    // Draw reset lengths from 1 to 12 cycles unless +reset_min or +reset_max narrow the range
    if (!$value$plusargs("reset_min=%d", reset_min)) reset_min = 1;
    if (!$value$plusargs("reset_max=%d", reset_max)) reset_max = 12;
    up(alive);
    if (!alive) return;
    for (int s = MST_RUN; s <= MST_RESUME && !env.axil.dead; s++) begin
      chw_layer_cfg l;
      chw_job j;
      bit [1:0] resp;
      bit [31:0] v;
      bit ok;
      int seen;
      int length;
      string tag;
      tag = $sformatf("mode_reset in %s", chw_tb_mode_pkg::state_name(s));
      env.axil.wr(REG_ALERT_MODE, 32'd2);
      env.axil.wr(REG_ALERT_HOLDOFF, 32'd0);

      // Load and start a layer, then raise the alert
      l = long_layer();
      j = env.layer_job(l, tag);
      env.place(j);
      env.predict(j);
      env.push(j, resp);
      wait_first_tile(chw_tb_mon_pkg::executions, ok);
      env.cycles(tile_time(l) / 2);
      if (s != MST_RUN) begin
        env.sys.rad_alert <= 1'b1;
        wait_state(s, 4 * tile_time(l), ok);
      end
      seen = chw_tb_mode_pkg::live_state;
      chw_log::check(seen == s, $sformatf("%s: the state machine never reached it", tag));

      // Reset in that state and read in the first cycle after it
      length = $urandom_range(reset_max, reset_min);
      chw_log::note($sformatf("%s: reset for %0d cycles", tag, length));
      env.sys.rst_n <= 1'b0;
      env.sys.rad_alert <= 1'b0;
      env.cycles(length);
      env.sys.rst_n <= 1'b1;
      env.axil.rd(REG_ID, v);
      chw_log::check(v == ID_VALUE, $sformatf("%s: ID reads 0x%08h in the first cycle after reset",
                                              tag, v));
      env.axil.rd(REG_STATUS, v);
      chw_log::check(v[22:20] == 3'd0 && v[11:8] == 0 && v[15:12] == 0, $sformatf(
                     "%s: STATUS 0x%08h after reset, expected RUN and empty queues", tag, v));
      chw_log::check(!env.axi.busy(), $sformatf("%s: memory model busy after reset", tag));
      env.model.reset_spad();
      env.spad_unknown.delete();
      env.forget_job(j);
      env.irq_enabled = 0;
      env.wait_init();
      env.enable();

      // A full job afterwards runs in PERF
      env.run_layer(plain_layer(3, 3, 1, 9, 9, 16, 24, 0, 0, 1, 1, 1, 1), $sformatf(
                    "%s, job after reset", tag));
      chw_log::check(chw_tb_mon_pkg::history.size() > 0 && last_mode() == 0, $sformatf(
                     "%s: the job after reset did not run in PERF", tag));
      check_rest(tag);
    end
  endtask
endclass

// An alert in the last drain cycle of a tile in mid-layer
class test_mode_last_drain extends chw_mode_test;
  function new(chw_env env);
    super.new(env, "mode_alert_last_drain");
  endfunction

  task run();
    bit alive;
    chw_layer_cfg l;
    chw_job j;
    int hits;
    up(alive);
    if (!alive) return;
    env.axil.wr(REG_ALERT_MODE, 32'd2);
    env.axil.wr(REG_ALERT_HOLDOFF, 32'd0);
    l = long_layer();
    env.run_layer(l, "mode_alert_last_drain load");

    // Aim the alert at the last drain cycle of the second and the third tile, which leaves
    // 3 * (N/2 - 1) cycles after the tile's first result by the drain timing
    for (int k = 1; k <= 2; k++) begin
      bit ok;
      bit landed;
      int latency;
      string tag;
      longint unsigned start;
      longint unsigned first;
      longint unsigned seen;
      tag = $sformatf("mode_alert_last_drain tile %0d", k);
      chw_tb_mode_pkg::clear_counts();
      submit_layer(l, tag, j);
      wait_first_tile(chw_tb_mon_pkg::executions, ok);
      start = chw_tb_mon_pkg::start_cycle;
      wait_drain_start(start, k, first);
      chw_log::check(first != 0, $sformatf("%s: the tile never drained", tag));
      if (first != 0) alert_at(first + longint'(3 * (chw_pkg::ARRAY_DIM / 2 - 1)));
      tick();
      env.collect(j);
      seen = drain_end(start, k);
      landed = first != 0 && chw_tb_mon_pkg::alert_rise_cycle == seen;
      latency = int'(chw_tb_mon_pkg::first_triple_cycle - chw_tb_mon_pkg::alert_rise_cycle);
      chw_log::note($sformatf(
                    "%s: alert %0d cycles after the start, last drain cycle at %0d, the aim %s, first TRIPLE tile %0d cycles later",
                    tag, int'(chw_tb_mon_pkg::alert_rise_cycle - start), int'(seen - start),
                    landed ? "landed" : "missed", latency));
      chw_log::check(chw_tb_mon_pkg::first_triple_cycle != 0 && latency <= tile_time(l) + 100,
                     $sformatf("%s: alert to first TRIPLE tile %0d cycles, budget %0d", tag,
                               latency, tile_time(l) + 100));
      check_walks(tag, 1);
      alert_off();
      if (landed) begin
        hits++;
        env.cov.sample_alert(1);
      end
    end
    chw_log::check(hits == 2, $sformatf(
                   "mode_alert_last_drain: the alert met the last drain cycle of %0d of 2 tiles",
                   hits));
    store_and_check(l, "mode_alert_last_drain");
  endtask
endclass


// Flips planted in the feeder's chain and skew registers in REGROUP are flushed
class test_mode_skew_flush extends chw_mode_test;
  int feeder[$];

  function new(chw_env env);
    super.new(env, "mode_skew_flush");
  endfunction

  // Return whether a path holds a key
  function bit has(string path, string key);
    for (int i = 0; i + key.len() <= path.len(); i++)
    if (path.substr(i, i + key.len() - 1) == key) return 1;
    return 0;
  endfunction

  task walk(chw_layer_cfg l, int min_mode, int rise, string tag);
    chw_job j;
    bit ok;
    int prior[5];
    int later[5];
    int planted;
    l.min_mode = 2'(min_mode);
    read_counters(prior);
    chw_tb_mode_pkg::clear_counts();
    submit_layer(l, tag, j);
    wait_first_tile(chw_tb_mon_pkg::executions, ok);
    env.cycles($urandom_range(tile_time(l), 2 * tile_time(l)));
    if (rise == 1) env.axil.wr(REG_MODE_FLOOR, 32'd1);
    else env.sys.rad_alert <= 1'b1;

    // Flip a data bit of every chain and skew register in the cycle of the flush
    wait_state(MST_REGROUP, 8 * tile_time(l), ok);
    chw_log::check(ok, $sformatf("%s: REGROUP never reached", tag));
    @(negedge env.sys.clk);
    chw_tb_keep_pkg::flip_index.delete();
    chw_tb_keep_pkg::flip_bits.delete();
    foreach (feeder[k]) begin
      chw_tb_keep_pkg::flip_index.push_back(feeder[k]);
      chw_tb_keep_pkg::flip_bits.push_back($urandom_range(0, 7));
    end
    planted = chw_tb_keep_pkg::flips_done;
    ->chw_tb_keep_pkg::kick;
    #1;
    planted = chw_tb_keep_pkg::flips_done - planted;
    chw_tb_keep_pkg::flip_index.delete();

    // Every register is clear in RESUME
    @(negedge env.sys.clk);
    chw_tb_keep_pkg::nonzero.delete();
    ->chw_tb_keep_pkg::sample;
    #1;
    begin
      int left;
      left = 0;
      foreach (feeder[k]) if (chw_tb_keep_pkg::nonzero.exists(feeder[k])) left++;
      chw_log::note($sformatf("%s: %0d flips planted in REGROUP, %0d registers not clear in %s",
                              tag, planted, left, chw_tb_mode_pkg::state_name(
                              chw_tb_mode_pkg::live_state)));
      chw_log::check(planted == feeder.size() && left == 0 && chw_tb_mode_pkg::live_state ==
                     MST_RESUME, $sformatf(
                     "%s: %0d of %0d flips planted, %0d registers not clear in %s", tag, planted,
                     feeder.size(), left, chw_tb_mode_pkg::state_name(
                     chw_tb_mode_pkg::live_state)));
    end
    env.collect(j);
    read_counters(later);
    chw_log::check(later == prior, $sformatf("%s: counters moved from %p to %p", tag, prior, later
                   ));
    check_walks(tag, 1);
    alert_off();
    store_and_check(l, tag);
  endtask

  task run();
    bit alive;
    chw_layer_cfg l;
    up(alive);
    if (!alive) return;
    env.axil.wr(REG_ALERT_MODE, 32'd2);
    env.axil.wr(REG_ALERT_HOLDOFF, 32'd0);

    // Find the feeder's keep registers
    foreach (chw_tb_keep_pkg::paths[i])
    if (has(chw_tb_keep_pkg::paths[i], "feed") && !has(chw_tb_keep_pkg::paths[i], "u_pe"))
      feeder.push_back(i);
    chw_log::note($sformatf("mode_skew_flush: %0d keep registers, %0d in the feeder",
                            chw_tb_keep_pkg::paths.size(), feeder.size()));
    for (int k = 0; k < 3 && k < feeder.size(); k++)
    chw_log::note($sformatf("  for example %s", chw_tb_keep_pkg::paths[feeder[k*feeder.size()/3]]));
    chw_log::check(feeder.size() >= 256, $sformatf(
                   "mode_skew_flush: %0d feeder keep registers found, expected at least 256",
                   feeder.size()));
    if (feeder.size() == 0) return;
    l = long_layer(48, 2);
    env.run_layer(l, "mode_skew_flush load");
    walk(l, 0, 0, "mode_skew_flush PERF to TRIPLE");
    walk(l, 1, 0, "mode_skew_flush DUAL to TRIPLE");
    walk(l, 0, 1, "mode_skew_flush PERF to DUAL");
  endtask
endclass

// Parity errors under a PERF tile and under its replay escalate the layer to DUAL
class test_mode_parity_escalate extends chw_mode_test;
  int lanes[$];
  int uncorrectable_pulses;
  bit watching;

  function new(chw_env env);
    super.new(env, "mode_parity_escalate");
  endfunction

  // Return whether a path holds a key
  function bit has(string path, string key);
    for (int i = 0; i + key.len() <= path.len(); i++)
    if (path.substr(i, i + key.len() - 1) == key) return 1;
    return 0;
  endfunction

  // Flip a data bit of every feeder lane register, or of one at random, halfway through a tile
  // at PE (0, 0). In a 288-cycle tile every chain and skew register then holds an operand of that
  // tile alone.
  task plant(int index, int tt, bit single, string tag);
    int planted;
    int wanted;
    while (chw_tb_mon_pkg::pe_firsts <= index && !env.axil.dead) tick();
    env.cycles(tt / 2);
    @(negedge env.sys.clk);
    chw_tb_keep_pkg::flip_index.delete();
    chw_tb_keep_pkg::flip_bits.delete();
    if (single) begin
      int k;
      k = $urandom_range(0, lanes.size() - 1);
      chw_tb_keep_pkg::flip_index.push_back(lanes[k]);
      chw_tb_keep_pkg::flip_bits.push_back($urandom_range(0, 7));
      chw_log::note($sformatf("%s: flipping bit %0d of %s", tag, chw_tb_keep_pkg::flip_bits[0],
                              chw_tb_keep_pkg::paths[lanes[k]]));
    end else
      foreach (lanes[k]) begin
        chw_tb_keep_pkg::flip_index.push_back(lanes[k]);
        chw_tb_keep_pkg::flip_bits.push_back($urandom_range(0, 7));
      end
    wanted = chw_tb_keep_pkg::flip_index.size();
    planted = chw_tb_keep_pkg::flips_done;
    ->chw_tb_keep_pkg::kick;
    #1;
    planted = chw_tb_keep_pkg::flips_done - planted;
    chw_tb_keep_pkg::flip_index.delete();
    chw_log::note($sformatf("%s: %0d lane flips planted in tile %0d (mode %0d) at cycle %0d", tag,
                            planted, index, chw_tb_mon_pkg::history[index].mode,
                            chw_tb_mon_pkg::cycle));
    chw_log::check(planted == wanted, $sformatf("%s: %0d of %0d lane flips planted", tag, planted,
                                                wanted));
  endtask

  // Return the index of the next tile taken at the position of a tile, in a later epoch
  task next_replay(int earlier, output int index);
    chw_pkg::tile_tag_t t;
    t = chw_tb_mon_pkg::history[earlier];
    index = -1;
    for (int c = 0; c < 40000 && index < 0 && !env.axil.dead; c++) begin
      for (int i = earlier + 1; i < chw_tb_mon_pkg::history.size(); i++)
      if (chw_tb_mon_pkg::history[i].epoch != t.epoch &&
          chw_tb_mon_pkg::history[i].pixel_base == t.pixel_base &&
          chw_tb_mon_pkg::history[i].band_base == t.band_base) begin
        index = i;
        break;
      end
      if (index < 0) tick();
    end
    chw_log::check(index >= 0, $sformatf("%s: tile %0d was not replayed", name, earlier));
  endtask

  task run();
    bit alive;
    int widths[int];
    string tag;
    chw_layer_cfg l;
    up(alive);
    if (!alive) return;
    tag = "mode_parity_escalate";

    // Find the feeder's chain and skew registers
    foreach (chw_tb_keep_pkg::paths[i])
    if (has(chw_tb_keep_pkg::paths[i], "feed") && !has(chw_tb_keep_pkg::paths[i], "u_pe")) begin
      widths[chw_tb_keep_pkg::widths[i]]++;
      if (chw_tb_keep_pkg::widths[i] >= 8) lanes.push_back(i);
    end
    foreach (widths[w]) chw_log::note($sformatf("%s: %0d feeder keep registers of %0d bits", tag,
                                                widths[w], w));
    for (int k = 0; k < 4 && k < lanes.size(); k++)
    chw_log::note($sformatf("  for example %s", chw_tb_keep_pkg::paths[lanes[k*lanes.size()/4]]));
    chw_log::check(lanes.size() >= 256, $sformatf(
                   "%s: %0d feeder lane registers found, expected at least 256", tag, lanes.size()));
    if (lanes.size() == 0) return;

    // Load a PERF layer of 288-cycle tiles, 32 pixels by 32 channels each
    l = long_layer(48, 2);
    env.run_layer(l, "mode_parity_escalate load");
    run_case(l, 0, "mode_parity_escalate every lane");
    env.run_layer(l, "mode_parity_escalate reload");
    run_case(l, 1, "mode_parity_escalate one lane");
  endtask

  // Fail the second tile of the layer and its replay by lane parity, and check the escalation
  task run_case(chw_layer_cfg l, bit single, string tag);
    bit ok;
    bit [31:0] v;
    chw_job j;
    int prior[5];
    int later[5];
    int target;
    int replay;
    int escalated;
    int tt;
    tt = tile_time(l);
    begin
      int faults;
      int fault_modes[$];
      bit [31:0] fault_tiles[$];
      pop_faults(faults, fault_modes, fault_tiles);
    end
    env.axil.wr(REG_IRQ_STATUS, 32'h4);
    read_counters(prior);
    chw_tb_mode_pkg::clear_counts();
    uncorrectable_pulses = 0;
    watching = 1;
    fork
      while (watching) begin
        @(posedge env.sys.clk);
        if (env.sys.err_uncorrectable === 1'b1) uncorrectable_pulses++;
      end
    join_none

    // Fail the second tile by lane parity, then its replay
    submit_layer(l, tag, j);
    wait_first_tile(chw_tb_mon_pkg::executions, ok);
    target = 1;
    plant(target, tt, single, {tag, " first attempt"});
    next_replay(target, replay);
    escalated = -1;
    if (replay >= 0) begin
      chw_log::check(chw_tb_mon_pkg::history[replay].mode == chw_pkg::MODE_PERF, $sformatf(
                     "%s: first replay in mode %0d, expected PERF", tag,
                     chw_tb_mon_pkg::history[replay].mode));
      plant(replay, tt, single, {tag, " replay"});
      next_replay(replay, escalated);
    end
    if (escalated >= 0) begin
      $display("[%0t] %s: escalated replay of tile %0d taken as tile %0d in mode %0d", $time, tag,
               target, escalated, chw_tb_mon_pkg::history[escalated].mode);
      chw_log::check(chw_tb_mon_pkg::history[escalated].mode == chw_pkg::MODE_DUAL, $sformatf(
                     "%s: replay after the escalation in mode %0d, expected DUAL", tag,
                     chw_tb_mon_pkg::history[escalated].mode));
    end
    env.collect(j);
    env.cycles(50);
    watching = 0;

    // Check counters, fault records and events against the model's outcome of two PERF failures
    read_counters(later);
    begin
      int replays;
      int escalations;
      int uncorrectable;
      int modes[$];
      int records;
      int mismatches;
      env.model.failure_outcome(0, 2, replays, escalations, uncorrectable);
      env.model.attempt_modes(0, 2, modes);
      records = 0;
      mismatches = 0;
      while (records < 16 && !env.axil.dead) begin
        bit [31:0] info;
        bit [31:0] tile;
        env.axil.rd(REG_FAULT_INFO, info);
        if (info[31] !== 1'b1) break;
        env.axil.rd(REG_FAULT_TILE, tile);
        chw_log::note($sformatf("%s: fault record %0d FAULT_INFO 0x%08h FAULT_TILE 0x%08h", tag,
                                records, info, tile));
        if (records < modes.size())
          chw_log::check(int'(info[17:16]) == modes[records] && tile[31:16] == l.layer_id,
                         $sformatf(
                         "%s: fault record %0d in mode %0d of layer 0x%04h, expected mode %0d of layer 0x%04h",
                         tag, records, info[17:16], tile[31:16], modes[records], l.layer_id));
        chw_log::check(info[15:0] == 0, $sformatf(
                       "%s: fault record %0d of a parity error has row %0d, column %0d, count %0d, expected zero",
                       tag, records, info[4:0], info[9:5], info[15:10]));
        mismatches += 1 + int'(info[15:10]);
        env.axil.wr(REG_FAULT_POP, 32'd1);
        records++;
      end
      chw_log::note($sformatf(
                    "%s: %0d rewinds, %0d escalations, %0d fault records, counters %p to %p", tag,
                    chw_tb_mode_pkg::rewinds, chw_tb_mode_pkg::escalations, records, prior, later));
      chw_log::check(records == modes.size(), $sformatf("%s: %0d fault records, expected %0d",
                                                        tag, records, modes.size()));
      chw_log::check(later[0] - prior[0] == mismatches, $sformatf(
                     "%s: CNT_MISMATCH grew by %0d, the fault records give %0d", tag,
                     later[0] - prior[0], mismatches));
      chw_log::check(later[1] == prior[1], $sformatf("%s: CNT_VOTE_CORR grew by %0d", tag,
                                                     later[1] - prior[1]));
      chw_log::check(later[2] - prior[2] == replays, $sformatf(
                     "%s: CNT_REPLAY grew by %0d, expected %0d", tag, later[2] - prior[2], replays));
      chw_log::check(later[3] - prior[3] == escalations, $sformatf(
                     "%s: CNT_ESCALATE grew by %0d, expected %0d", tag, later[3] - prior[3],
                     escalations));
      chw_log::check(later[4] - prior[4] == uncorrectable, $sformatf(
                     "%s: CNT_UNCORR_TILE grew by %0d, expected %0d", tag, later[4] - prior[4],
                     uncorrectable));
      chw_log::check(chw_tb_mode_pkg::rewinds == replays && chw_tb_mode_pkg::escalations ==
                     escalations && chw_tb_mode_pkg::uncorrectable_tiles == 0, $sformatf(
                     "%s: the drain checker gave %0d rewinds and %0d escalations, expected %0d and %0d",
                     tag, chw_tb_mode_pkg::rewinds, chw_tb_mode_pkg::escalations, replays,
                     escalations));
    end
    chw_log::check(uncorrectable_pulses == 0, $sformatf(
                   "%s: o_err_uncorrectable high for %0d cycles", tag, uncorrectable_pulses));
    env.axil.rd(REG_IRQ_STATUS, v);
    chw_log::check(v[2] === 1'b1, $sformatf("%s: IRQ_STATUS 0x%08h without FAULT", tag, v));
    env.axil.wr(REG_IRQ_STATUS, 32'h4);

    // Check one walk into DUAL and no PERF tile after the escalated replay
    check_walks(tag, 1);
    chw_log::check(chw_tb_mode_pkg::errors.size() == 0, $sformatf(
                   "%s: the state machine monitor found faults", tag));
    if (escalated >= 0)
      for (int i = escalated; i < chw_tb_mon_pkg::history.size(); i++)
      if (chw_tb_mon_pkg::history[i].mode != chw_pkg::MODE_DUAL) begin
        chw_log::check(0, $sformatf("%s: tile %0d after the escalation in mode %0d", tag, i,
                                    chw_tb_mon_pkg::history[i].mode));
        break;
      end
    chw_log::check(last_mode() == 1, $sformatf("%s: last tile in mode %0d, expected DUAL", tag,
                                               last_mode()));
    check_rest(tag);
    store_and_check(l, tag);

    // The fault level ends with the layer, so the next layer runs in PERF
    env.run_layer(plain_layer(3, 3, 0, 9, 9, 16, 24, 0, 0, 1, 1, 1, 1), {tag, " next job"});
    chw_log::check(chw_tb_mon_pkg::history.size() > 0 && last_mode() == 0, $sformatf(
                   "%s: the next job left PERF", tag));
  endtask
endclass

// Return the mode state machine test of a name
function automatic chw_test create_mode(string name, chw_env env);
  test_mode_walk t_walk;
  test_mode_rise_rise t_rise_rise;
  test_mode_replay_regroup t_replay_regroup;
  test_mode_last_tile t_last_tile;
  test_mode_abort_drain t_abort_drain;
  test_mode_reset t_reset;
  test_mode_last_drain t_last_drain;
  test_mode_skew_flush t_skew_flush;
  test_mode_parity_escalate t_parity_escalate;
  case (name)
    "mode_walk": begin
      t_walk = new(env);
      return t_walk;
    end
    "mode_rise_rise": begin
      t_rise_rise = new(env);
      return t_rise_rise;
    end
    "mode_replay_regroup": begin
      t_replay_regroup = new(env);
      return t_replay_regroup;
    end
    "mode_last_tile": begin
      t_last_tile = new(env);
      return t_last_tile;
    end
    "mode_abort_drain": begin
      t_abort_drain = new(env);
      return t_abort_drain;
    end
    "mode_reset": begin
      t_reset = new(env);
      return t_reset;
    end
    "mode_alert_last_drain": begin
      t_last_drain = new(env);
      return t_last_drain;
    end
    "mode_skew_flush": begin
      t_skew_flush = new(env);
      return t_skew_flush;
    end
    "mode_parity_escalate": begin
      t_parity_escalate = new(env);
      return t_parity_escalate;
    end
    default: return create_dw_min(name, env);
  endcase
endfunction
