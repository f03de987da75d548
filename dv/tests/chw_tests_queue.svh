// Full record queue tests

// Base test that fails tiles of the running layer at positions not failed before
class chw_queue_test extends chw_mode_test;
  bit failed[longint];
  int target;
  longint unsigned flip_cycle;

  function new(chw_env env, string name);
    super.new(env, name);
  endfunction

  // Return a key for the output position of a tile
  function longint position(chw_pkg::tile_tag_t t);
    return (longint'(t.pixel_base) << 20) | longint'(t.band_base);
  endfunction

  // Flip an accumulator bit of PE (0, 0) halfway through the next tile at a new position, then
  // wait for that tile's replay; returns 0 where no tile or replay came
  task fail_next(int tt, string tag, output bit ok);
    int n;
    int replay;
    bit valid;
    ok = 0;
    n  = 0;
    while (n < 100000 && (chw_tb_mon_pkg::history.size() <= target || failed.exists(
        position(chw_tb_mon_pkg::history[target])
    ))) begin
      if (chw_tb_mon_pkg::history.size() > target) target++;
      else begin
        tick();
        n++;
      end
    end
    if (n >= 100000) return;
    failed[position(chw_tb_mon_pkg::history[target])] = 1;
    while (chw_tb_mon_pkg::pe_firsts <= target && n < 100000) begin
      tick();
      n++;
    end
    env.cycles(tt / 2);
    flip(0, 0, chw_tb_pe_pkg::FLIP_ACC, 12, valid);
    flip_cycle = chw_tb_mon_pkg::cycle;
    replay = -1;
    for (int c = 0; c < 20000 && replay < 0 && !env.axil.dead; c++) begin
      for (int i = target + 1; i < chw_tb_mon_pkg::history.size(); i++)
      if (chw_tb_mon_pkg::history[i].epoch != chw_tb_mon_pkg::history[target].epoch && position(
              chw_tb_mon_pkg::history[i]
          ) == position(
              chw_tb_mon_pkg::history[target]
          )) begin
        replay = i;
        break;
      end
      if (replay < 0) tick();
    end
    chw_log::check(replay >= 0, $sformatf("%s: the flip in tile %0d was not replayed", tag, target
                   ));
    if (replay < 0) return;
    target = replay + 1;
    ok = 1;
  endtask
endclass

// A full completion queue holds queued jobs back until a record is popped, also while the alert
// raises the mode, and a full fault queue drops and counts the records of further mismatched
// tiles while the layer still completes with the model's results
class test_queue_records_full extends chw_queue_test;
  chw_layer_cfg small_layer;

  function new(chw_env env);
    super.new(env, "queue_records_full");
  endfunction

  // Wait until STATUS shows a completion queue level; returns STATUS
  task wait_records(int level, string tag, output bit [31:0] v);
    int n;
    n = 0;
    do begin
      env.cycles(100);
      n += 100;
      env.axil.rd(REG_STATUS, v);
    end while (int'(v[15:12]) != level && n < 200000 && !env.axil.dead);
    chw_log::check(
        int'(v[15:12]) == level, $sformatf(
        "%s: completion queue level %0d after %0d cycles, expected %0d", tag, v[15:12], n, level));
  endtask

  // Fill the completion queue, queue two more jobs, and let them run one pop at a time
  task completion_case();
    chw_job jobs[$];
    bit [31:0] v;
    int executions;
    string tag;
    tag = "queue_records_full completion queue";
    env.irq_enabled = 0;
    for (int k = 0; k < 10; k++) begin
      chw_job j;
      j = new();
      j.name = $sformatf("%s job %0d", tag, k);
      j.add_layer(small_layer, 1);
      jobs.push_back(j);
    end

    // Eight records fill the queue, and the next two jobs must wait in the job queue
    for (int k = 0; k < 8; k++) env.submit(jobs[k]);
    wait_records(8, tag, v);
    executions = chw_tb_mon_pkg::executions;
    env.submit(jobs[8]);
    env.submit(jobs[9]);
    env.cycles(3000);
    env.axil.rd(REG_STATUS, v);
    chw_log::check(
        v[11:8] == 4'd2 && v[15:12] == 4'd8 && v[6] == 1'b0 &&
                   chw_tb_mon_pkg::executions == executions,
        $sformatf(
        "%s: STATUS 0x%08h and %0d layer starts with a full completion queue, expected two queued jobs, eight records, not busy, no start",
        tag,
        v,
        chw_tb_mon_pkg::executions - executions
        ));

    // Raise the mode while they wait, then pop one record at a time
    env.sys.rad_alert <= 1'b1;
    env.cycles(20);
    env.collect(jobs[0]);
    wait_records(8, tag, v);
    chw_log::check(chw_tb_mon_pkg::executions == executions + 1 && last_mode() == 2, $sformatf(
                   "%s: %0d layer starts after one pop, the last tile in mode %0d, expected one start in TRIPLE",
                   tag,
                   chw_tb_mon_pkg::executions - executions,
                   last_mode()
                   ));
    env.axil.rd(REG_STATUS, v);
    chw_log::check(v[11:8] == 4'd1, $sformatf(
                   "%s: STATUS 0x%08h after one pop, expected one queued job", tag, v));
    for (int k = 1; k < 10 && !env.axil.dead; k++) env.collect(jobs[k]);
    env.axil.rd(REG_STATUS, v);
    chw_log::check(v[11:8] == 0 && v[15:12] == 0 && v[6] == 1'b0, $sformatf(
                   "%s: STATUS 0x%08h at the end, expected empty queues", tag, v));
    alert_off();
    store_and_check(small_layer, tag);
    env.irq_enabled = 1;
  endtask

  // Fail ten tiles at ten positions of a DUAL layer without popping a fault record
  task fault_case();
    chw_layer_cfg l;
    chw_job j;
    bit ok;
    bit [31:0] v;
    int prior[5];
    int later[5];
    int faults;
    int fault_modes[$];
    bit [31:0] fault_tiles[$];
    int made;
    int tt;
    string tag;
    tag = "queue_records_full fault queue";
    l = plain_layer(3, 3, 0, 16, 16, 32, 32, 0, 0, 1, 1, 1, 1);
    l.min_mode = 2'd1;
    env.run_layer(l, {tag, " load"});
    pop_faults(faults, fault_modes, fault_tiles);
    fault_modes.delete();
    fault_tiles.delete();
    env.axil.wr(REG_CNT_FAULT_DROPPED, 32'd0);
    read_counters(prior);
    tt   = tile_time(l);
    made = chw_tb_mon_pkg::executions;
    submit_layer(l, tag, j);
    wait_first_tile(made, ok);

    // Flip tiles at new positions, each after the replay of the one before
    failed.delete();
    target = 1;
    made   = 0;
    while (made < 10 && ok && !env.axil.dead) begin
      fail_next(tt, tag, ok);
      if (ok) made++;
    end
    chw_log::note($sformatf("%s: %0d flips in tiles at %0d positions", tag, made, failed.size()));
    env.collect(j);
    read_counters(later);
    env.axil.rd(REG_CNT_FAULT_DROPPED, v);
    pop_faults(faults, fault_modes, fault_tiles);
    chw_log::note($sformatf(
                  "%s: %0d fault records queued, CNT_FAULT_DROPPED %0d, replays +%0d",
                  tag,
                  faults,
                  v,
                  later[2] - prior[2]
                  ));
    chw_log::check(
        made == 10 && later[2] - prior[2] == 10 && later[3] == prior[3] && later[4] == prior[4],
        $sformatf(
        "%s: %0d flips, CNT_REPLAY +%0d, CNT_ESCALATE +%0d, CNT_UNCORR_TILE +%0d, expected 10, 10, 0 and 0",
        tag,
        made,
        later[2] - prior[2],
        later[3] - prior[3],
        later[4] - prior[4]
        ));
    chw_log::check(
        faults == 8 && v == 2, $sformatf(
        "%s: %0d fault records and CNT_FAULT_DROPPED %0d, expected 8 and 2", tag, faults, v));
    foreach (fault_tiles[i]) begin
      chw_log::check(fault_tiles[i][31:16] == l.layer_id && fault_modes[i] == 1, $sformatf(
                     "%s: fault record %0d names layer 0x%04h in mode %0d, expected 0x%04h in DUAL",
                     tag,
                     i,
                     fault_tiles[i][31:16],
                     fault_modes[i],
                     l.layer_id
                     ));
      if (i > 0)
        chw_log::check(fault_tiles[i][15:0] > fault_tiles[i-1][15:0], $sformatf(
                       "%s: fault record %0d has tile %0d after tile %0d",
                       tag,
                       i,
                       fault_tiles[i][15:0],
                       fault_tiles[i-1][15:0]
                       ));
    end
    env.axil.rd(REG_IRQ_STATUS, v);
    chw_log::check(v[2] == 1'b1, $sformatf("%s: IRQ_STATUS 0x%02h lacks FAULT", tag, v));
    env.axil.wr(REG_IRQ_STATUS, 32'h4);
    store_and_check(l, tag);
  endtask

  task run();
    bit alive;
    up(alive);
    if (!alive) return;
    env.axil.wr(REG_ALERT_MODE, 32'd2);
    env.axil.wr(REG_ALERT_HOLDOFF, 32'd0);
    small_layer = plain_layer(1, 1, 0, 4, 4, 16, 16);
    env.run_layer(small_layer, "queue_records_full small layer");
    completion_case();
    fault_case();
  endtask
endclass

// CPL_POP written in the cycles around the arrival of a completion record, with one and with
// seven older records queued. Whatever the order, the oldest record must go and the new one must
// be kept, so the queue ends with the same records in push order.
class test_record_pop_race extends chw_mode_test;
  chw_layer_cfg small_layer;
  longint unsigned irq_rise;

  function new(chw_env env);
    super.new(env, "record_pop_race");
  endfunction

  // Note the cycle of the next rise of o_irq
  task watch_rise();
    bit was;
    was = env.sys.irq === 1'b1;
    irq_rise = 0;
    for (int n = 0; n < 100000 && irq_rise == 0; n++) begin
      tick();
      if (env.sys.irq === 1'b1 && !was) irq_rise = chw_tb_mon_pkg::cycle;
      was = env.sys.irq === 1'b1;
    end
  endtask

  // Return a job of the resident layer alone
  function chw_job small_job(string tag);
    chw_job j;
    j = new();
    j.name = tag;
    j.add_layer(small_layer, 1);
    return j;
  endfunction

  // Queue a number of records, then push one more job and pop at a cycle after its push; a
  // negative offset pops nothing and returns the cycles from the push to the rise of o_irq
  task race(int older, int offset, int distance, string tag, output int measured);
    chw_job jobs[$];
    chw_job last;
    bit [31:0] v;
    longint unsigned pushed;
    int records;
    measured = -1;
    for (int k = 0; k < older; k++) begin
      jobs.push_back(small_job($sformatf("%s older job %0d", tag, k)));
      env.submit(jobs[k]);
    end
    records = 0;
    for (int n = 0; n < 2000 && records < older && !env.axil.dead; n++) begin
      env.cycles(50);
      env.axil.rd(REG_STATUS, v);
      records = int'(v[15:12]);
    end
    chw_log::check(records == older, $sformatf(
                   "%s: %0d records queued, expected %0d", tag, records, older));
    env.axil.wr(REG_IRQ_STATUS, IRQ_JOB_DONE | IRQ_JOB_ABORT);
    env.cycles(4);

    // Push the last job and pop where asked
    last = small_job({tag, " last job"});
    env.submit(last);
    pushed   = chw_tb_mon_pkg::cycle;
    irq_rise = 0;
    fork
      watch_rise();
    join_none
    #0;
    if (offset >= 0) begin
      while (chw_tb_mon_pkg::cycle < pushed + longint'(distance + offset) && !env.axil.dead) tick();
      env.axil.wr(REG_CPL_POP, 32'd1);
    end
    for (int n = 0; n < 100000 && irq_rise == 0; n++) tick();
    if (offset < 0) measured = irq_rise != 0 ? int'(irq_rise - pushed) : -1;
    env.cycles(20);

    // The oldest record has gone where a pop was made, and the rest come in push order
    if (offset >= 0) begin
      jobs[0].done = 1;
      void'(jobs.pop_front());
    end
    jobs.push_back(last);
    env.axil.rd(REG_STATUS, v);
    chw_log::check(int'(v[15:12]) == jobs.size(), $sformatf(
                   "%s: completion queue level %0d, expected %0d", tag, v[15:12], jobs.size()));
    env.irq_enabled = 0;
    foreach (jobs[k]) env.collect(jobs[k]);
    env.irq_enabled = 1;
    env.axil.rd(REG_STATUS, v);
    chw_log::check(v[15:12] == 0, $sformatf(
                   "%s: completion queue level %0d after every pop", tag, v[15:12]));
  endtask

  task run();
    bit alive;
    int distance;
    int ignored;
    up(alive);
    if (!alive) return;
    env.axil.aw_delay_max = 0;
    env.axil.w_delay_max  = 0;
    env.axi.profile("fast");
    small_layer = plain_layer(1, 1, 0, 4, 4, 16, 16);
    env.run_layer(small_layer, "record_pop_race small layer");
    for (int older = 1; older <= 7; older += 6) begin
      race(older, -1, 0, $sformatf("record_pop_race %0d older, clean", older), distance);
      chw_log::note(
          $sformatf(
          "record_pop_race %0d older: o_irq rose %0d cycles after the push", older, distance));
      chw_log::check(distance > 8, "record_pop_race: no interrupt after the last job");
      if (distance <= 8) return;
      for (int offset = -8; offset <= 6 && !env.axil.dead; offset++)
      race(older, offset + 8, distance - 8, $sformatf(
           "record_pop_race %0d older, pop %0d cycles from the rise", older, offset), ignored);
    end
    store_and_check(small_layer, "record_pop_race");
  endtask
endclass

// FAULT_POP written in the cycles around the arrival of a ninth fault record, with eight records
// filling the fault queue. A pop ahead of the record lets it be stored, a pop in its cycle takes
// effect and stores it, and a pop after it finds the record dropped and counted, so the records
// kept and the records dropped must always add up to eight. A first round measures the cycles
// from the ninth flip to the record, seen as the rise of o_irq with IRQ_ENABLE.FAULT set.
class test_fault_pop_race extends chw_queue_test;
  longint unsigned irq_rise;

  function new(chw_env env);
    super.new(env, "fault_pop_race");
  endfunction

  // Note the first cycle with o_irq high
  task watch_irq();
    irq_rise = 0;
    for (int n = 0; n < 100000 && env.sys.irq !== 1'b1; n++) tick();
    irq_rise = chw_tb_mon_pkg::cycle;
  endtask

  // Fail nine tiles of the layer. In the measuring round (at below zero) one record is popped
  // ahead of the ninth failure and the cycles from its flip to the record are returned; otherwise
  // one record is popped at a cycle after the ninth flip.
  task round(chw_layer_cfg l, int at, output int kept, output int dropped, output int measured);
    chw_job j;
    bit ok;
    bit [31:0] v;
    int faults;
    int fault_modes[$];
    bit [31:0] fault_tiles[$];
    int made;
    string tag;
    tag = at < 0 ? "fault_pop_race measuring round" :
        $sformatf("fault_pop_race pop %0d cycles after the ninth flip", at);
    measured = -1;
    pop_faults(faults, fault_modes, fault_tiles);
    fault_modes.delete();
    fault_tiles.delete();
    env.axil.wr(REG_CNT_FAULT_DROPPED, 32'd0);
    made = chw_tb_mon_pkg::executions;
    submit_layer(l, tag, j);
    wait_first_tile(made, ok);
    failed.delete();
    target = 1;
    made   = 0;
    while (made < 8 && ok && !env.axil.dead) begin
      fail_next(tile_time(l), tag, ok);
      if (ok) made++;
    end
    env.axil.rd(REG_STATUS, v);
    chw_log::check(v[19:16] == 4'd8, $sformatf(
                   "%s: fault queue level %0d after eight failures", tag, v[19:16]));

    // The ninth failure, with the pop made ahead of it or aimed from its flip
    flip_cycle = 0;
    if (at < 0) begin
      env.axil.wr(REG_FAULT_POP, 32'd1);
      env.axil.wr(REG_IRQ_STATUS, 32'h4);
      env.axil.wr(REG_IRQ_ENABLE, IRQ_JOB_DONE | IRQ_JOB_ABORT | 32'h4);
      fork
        watch_irq();
      join_none
    end else
      fork
        begin
          int n;
          n = 0;
          while (flip_cycle == 0 && n < 100000) begin
            tick();
            n++;
          end
          while (chw_tb_mon_pkg::cycle < flip_cycle + longint'(at)) tick();
          env.axil.wr(REG_FAULT_POP, 32'd1);
        end
      join_none
    if (ok) fail_next(tile_time(l), tag, ok);
    if (ok) made++;
    if (at < 0) begin
      for (int n = 0; n < 20000 && irq_rise == 0; n++) tick();
      measured = irq_rise != 0 && flip_cycle != 0 ? int'(irq_rise - flip_cycle) : -1;
      env.axil.wr(REG_IRQ_ENABLE, IRQ_JOB_DONE | IRQ_JOB_ABORT);
      env.axil.wr(REG_IRQ_STATUS, 32'h4);
    end
    env.collect(j);
    env.cycles(50);
    env.axil.rd(REG_CNT_FAULT_DROPPED, v);
    dropped = int'(v);
    pop_faults(kept, fault_modes, fault_tiles);
    chw_log::note($sformatf("%s: %0d records kept, %0d dropped", tag, kept, dropped));
    chw_log::check(made == 9 && kept + dropped == 8 && dropped <= (at < 0 ? 0 : 1), $sformatf(
                   "%s: %0d failures, %0d records kept and %0d dropped, expected 9 failures and 8 records kept or dropped, at most %0d dropped",
                   tag,
                   made,
                   kept,
                   dropped,
                   at < 0 ? 0 : 1
                   ));
    foreach (fault_tiles[i])
      if (i > 0)
        chw_log::check(fault_tiles[i][15:0] > fault_tiles[i-1][15:0], $sformatf(
                       "%s: fault record %0d has tile %0d after tile %0d",
                       tag,
                       i,
                       fault_tiles[i][15:0],
                       fault_tiles[i-1][15:0]
                       ));
  endtask

  task run();
    bit alive;
    chw_layer_cfg l;
    int kept;
    int dropped;
    int distance;
    int ignored;
    int stored;
    int lost;
    up(alive);
    if (!alive) return;
    env.axil.aw_delay_max = 0;
    env.axil.w_delay_max = 0;
    l = plain_layer(3, 3, 0, 16, 16, 32, 32, 0, 0, 1, 1, 1, 1);
    l.min_mode = 2'd1;
    env.run_layer(l, "fault_pop_race load");
    round(l, -1, kept, dropped, distance);
    chw_log::note(
        $sformatf(
        "fault_pop_race: the ninth record raised o_irq %0d cycles after its flip", distance));
    chw_log::check(distance > 10, "fault_pop_race: no interrupt from the ninth record");
    if (distance <= 10) return;
    stored = 0;
    lost   = 0;
    for (int offset = -10; offset <= 6 && !env.axil.dead; offset++) begin
      round(l, distance + offset, kept, dropped, ignored);
      if (dropped == 0) stored++;
      else lost++;
    end
    chw_log::note(
        $sformatf(
        "fault_pop_race: the ninth record was stored in %0d rounds and dropped in %0d", stored, lost
        ));
    chw_log::check(stored > 0 && lost > 0, $sformatf(
                   "fault_pop_race: the pops did not straddle the record (%0d stored, %0d dropped)",
                   stored,
                   lost
                   ));
    store_and_check(l, "fault_pop_race");
  endtask
endclass

// Return a record queue test for its name, or null
function automatic chw_test create_queue(string name, chw_env env);
  test_queue_records_full t_records_full;
  test_record_pop_race t_record_pop_race;
  test_fault_pop_race t_fault_pop_race;
  case (name)
    "queue_records_full": begin
      t_records_full = new(env);
      return t_records_full;
    end
    "record_pop_race": begin
      t_record_pop_race = new(env);
      return t_record_pop_race;
    end
    "fault_pop_race": begin
      t_fault_pop_race = new(env);
      return t_fault_pop_race;
    end
    default: return null;
  endcase
endfunction
