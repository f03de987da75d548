// Cross-feature soak

localparam bit [11:0] REG_CNT_FAULT_DROPPED = 12'h0A4;

// Several rounds of queued jobs of chained CONV and DWCONV layers, with alert pulses, mode floor
// writes, STOP pulses and self-test requests running in the background, single-bit scratchpad
// upsets, PE and depthwise lane flips in redundant jobs, a full queue, a poisoned job and a flush
class test_soak extends test_overlap_random;
  chw_guard_test guard;
  chw_ram_probe banks[$];
  bit planted[int];
  bit [31:0] ctrl_bits;
  semaphore ctrl_lock;
  bit soaking;
  int threads;
  int flips_pending;
  int floor_value;
  int selftest_requests;
  int alert_pulses;
  int stop_pulses;
  int floor_writes;
  int flips_made[3];
  int lane_flips;
  int flips_skipped;
  int jobs_ok;
  int jobs_aborted;
  int jobs_flushed;
  int records_total;
  bit poisoned;

  // Keep the poisoned job's operands away from every other job's scratchpad range
  localparam bit [19:0] POISON_OFFSET = 20'h80000;

  function new(chw_env env);
    super.new(env);
    name = "soak";
    guard = new(env, "soak");
    ctrl_lock = new(1);
  endfunction

  // Write CTRL from the held bits and an action
  task ctrl_write(bit [31:0] action = 0);
    ctrl_lock.get();
    env.axil.wr(REG_CTRL, ctrl_bits | action);
    ctrl_lock.put();
  endtask

  // Wait some cycles, or less once the soak ends
  task nap(int n);
    for (int i = 0; i < n && soaking; i += 64) env.cycles(64);
  endtask

  // Pulse the radiation alert at random
  task alert_thread();
    threads++;
    while (soaking) begin
      nap($urandom_range(5000, 30000));
      if (!soaking) break;
      env.sys.rad_alert <= 1'b1;
      alert_pulses++;
      env.cycles($urandom_range(20, 2500));
      env.sys.rad_alert <= 1'b0;
    end
    threads--;
  endtask

  // Pulse CTRL.STOP at random
  task stop_thread();
    threads++;
    while (soaking) begin
      nap($urandom_range(4000, 24000));
      if (!soaking) break;
      ctrl_bits |= CTRL_STOP;
      ctrl_write();
      stop_pulses++;
      env.cycles($urandom_range(50, 1500));
      ctrl_bits &= ~CTRL_STOP;
      ctrl_write();
    end
    threads--;
  endtask

  // Write MODE_FLOOR at random, mostly PERF
  task floor_thread();
    threads++;
    while (soaking) begin
      nap($urandom_range(6000, 30000));
      if (!soaking) break;
      floor_value = $urandom_range(0, 3) == 0 ? $urandom_range(1, 2) : 0;
      env.axil.wr(REG_MODE_FLOOR, 32'(floor_value));
      floor_writes++;
    end
    threads--;
  endtask

  // Request a self-test pass at random
  task selftest_thread();
    threads++;
    while (soaking) begin
      nap($urandom_range(15000, 60000));
      if (!soaking) break;
      env.axil.wr(REG_SELFTEST_CTRL, 32'h1);
      selftest_requests++;
    end
    threads--;
  endtask

  // Arm single-bit upsets in scratchpad words that never had one. Each lands on the next write
  // of its row in that bank, so at most one upset sits in any word and every one is correctable.
  function void plant_singles(int count);
    for (int i = 0; i < count; i++) begin
      int bank;
      int row;
      bank = $urandom_range(0, 15);
      row  = $urandom_range(2, 500);
      if (planted.exists(bank * 8192 + row) || banks[bank].armed_row >= 0) continue;
      planted[bank*8192+row] = 1;
      banks[bank].arm(row, 128'h1 << $urandom_range(0, 71));
    end
  endfunction

  // Return the count of upsets that have landed so far
  function int landed();
    landed = 0;
    foreach (banks[i]) landed += banks[i].flips;
  endfunction

  // Return the newest layer execution of a job still in flight, or null
  function chw_tb_mon_pkg::chw_exec running_layer(chw_job j);
    running_layer = null;
    foreach (chw_tb_mon_pkg::open[i])
    if (!chw_tb_mon_pkg::open[i].done && !chw_tb_mon_pkg::open[i].aborted &&
        chw_tb_mon_pkg::open[i].image != null && chw_tb_mon_pkg::open[i].image.job == int'(j.id))
      running_layer = chw_tb_mon_pkg::open[i];
  endfunction

  // Flip one PE or depthwise lane bit at a random cycle while a layer of the job is in flight.
  // Every layer of the job has a MIN_MODE of DUAL or TRIPLE, so only redundant tiles are hit.
  task flip_thread(chw_job j, chw_layer_cfg ls[$], int mode);
    chw_tb_mon_pkg::chw_exec e;
    bit depthwise;
    int n;
    n = 0;
    e = null;
    while ((e == null || e.tiles.size() == 0) && !j.done && n < 400000 && !env.axil.dead) begin
      env.cycles(1);
      n++;
      e = running_layer(j);
    end
    if (e != null) env.cycles($urandom_range(0, 400));
    e = running_layer(j);
    if (e == null) begin
      flips_skipped++;
      flips_pending--;
      return;
    end
    depthwise = 0;
    foreach (ls[k]) if (ls[k].layer_id == e.layer_id) depthwise = ls[k].depthwise;
    if (depthwise && $urandom_range(0, 1) == 1) begin
      bit found;
      int lane;
      int kind;
      int bit_index;
      lane = $urandom_range(0, mode == 2 ? 23 : 31);
      kind = $urandom_range(0, 3);
      bit_index = $urandom_range(0, chw_tb_dw_pkg::WIDTH[kind] - 1);
      @(negedge env.sys.clk);
      chw_tb_dw_pkg::flip(lane, chw_tb_dw_pkg::dw_flip_kind_e'(kind), bit_index, found);
      chw_log::check(found, $sformatf("soak: no probe answered for depthwise lane %0d", lane));
      chw_log::note($sformatf(
                    "%s: flipped depthwise lane %0d register %0d bit %0d in %s",
                    j.name,
                    lane,
                    kind,
                    bit_index,
                    e.name()
                    ));
      lane_flips++;
    end else begin
      bit valid;
      int row;
      int col;
      int kind;
      int bit_index;
      row = $urandom_range(0, chw_pkg::ARRAY_DIM - 1);
      col = $urandom_range(0, chw_pkg::ARRAY_DIM - 1);
      kind = $urandom_range(0, 3);
      bit_index = $urandom_range(0, kind == 3 ? 31 : kind == 2 ? 15 : 7);
      flip(row, col, chw_tb_pe_pkg::flip_kind_e'(kind), bit_index, valid);
      chw_log::note($sformatf(
                    "%s: flipped PE (%0d, %0d) register %0d bit %0d in %s%s",
                    j.name,
                    row,
                    col,
                    kind,
                    bit_index,
                    e.name(),
                    valid ? "" : " (idle)"
                    ));
    end
    flips_made[mode]++;
    flips_pending--;
  endtask

  // Return a job of one to three compute layers, chained at random, with its loads and stores.
  // A redundant mode given is the MIN_MODE of every layer.
  function chw_job soak_job(int mode, string tag, output chw_layer_cfg ls[$]);
    bit chained[$];
    int res_from[$];
    bit waits[$];
    int layers;
    int height;
    int width;
    int channels;
    int outputs;
    bit int4;
    bit residual_block;
    layers = $urandom_range(1, 3);
    height = $urandom_range(5, 10);
    width = $urandom_range(5, 12);
    channels = $urandom_range(3, 24);
    outputs = $urandom_range(8, 40);
    int4 = $urandom_range(0, 3) == 0;
    if ($urandom_range(0, 3) == 0)
      ls.push_back(dw_layer($urandom_range(0, 1), height + 1, width * 3, channels * 2));
    else ls.push_back(plain_layer(3, 3, 0, height, width, channels, outputs, int4, 0, 1, 1, 1, 1));
    if ($urandom_range(0, 3) == 0) ls[0].min_mode = 2'($urandom_range(1, 2));
    chained.push_back(0);
    res_from.push_back(-1);
    waits.push_back(1);
    for (int k = 1; k < layers; k++) begin
      chw_layer_cfg p;
      chw_layer_cfg l;
      bit chain;
      p = ls[k-1];
      chain = p.out_fmt != 2 && $urandom_range(0, 3) != 0;
      if (chain)
        l = next_layer(p.final_h(), p.final_w(), p.c_out, p.out_fmt == 1, k == layers - 1, 1);
      else begin
        height = $urandom_range(4, 9);
        width = $urandom_range(4, 12);
        channels = $urandom_range(3, 24);
        l = next_layer(height, width, channels, 0, k == layers - 1, 1);
      end
      res_from.push_back(-1);

      // Add the output that the layer reads as its residual in some same-size layers
      residual_block = $urandom_range(0, 3) == 0;
      if (chain && !l.depthwise && p.out_fmt == 0 && p.pool == 0 && l.out_fmt != 2 &&
          residual_block) begin
        l = plain_layer(3, 3, 0, p.out_h, p.out_w, p.c_out, p.c_out, 0, l.out_fmt, 1, 1, 1, 1);
        l.res_en = 1;
        res_from[k] = k - 1;
      end else if (!l.depthwise && l.out_fmt != 2 && $urandom_range(0, 4) == 0) l.res_en = 1;
      ls.push_back(l);
      chained.push_back(chain);
      waits.push_back($urandom_range(0, 3) == 0);
    end
    if (mode > 0) foreach (ls[k]) ls[k].min_mode = 2'(mode);
    place_network(ls, chained, res_from);
    return network_job(ls, chained, res_from, waits, tag);
  endfunction

  // Return a job of two overlapped CONV layers whose second layer reads one scratchpad row of
  // weights that will be poisoned, with the row and the descriptor index of that layer
  function chw_job poison_job(string tag, output int row, output int index);
    chw_layer_cfg ls[$];
    bit chained[$];
    int res_from[$];
    bit waits[$];
    chw_job j;
    ls = '{
        plain_layer(3, 3, 0, 8, 8, 16, 32, 0, 0, 1, 1, 1, 1),
        plain_layer(3, 3, 0, 6, 6, 16, 32, 0, 0, 1, 1, 1, 1)
    };
    foreach (ls[k]) ls[k].min_mode = 2'($urandom_range(0, 2));
    chained = '{1'b0, 1'b0};
    res_from = '{-1, -1};
    waits = '{1'b1, 1'b0};
    place_network(ls, chained, res_from);
    foreach (ls[k]) begin
      ls[k].in_base += POISON_OFFSET;
      ls[k].wgt_base += POISON_OFFSET;
      ls[k].param_base += POISON_OFFSET;
      ls[k].out_base += POISON_OFFSET;
    end
    j   = network_job(ls, chained, res_from, waits, tag);
    row = (int'(ls[1].wgt_base) + 127) / 128;
    chw_log::check((row + 1) * 128 <= int'(ls[1].wgt_base) + ls[1].c_out * int'(ls[1].wgt_pitch),
                   $sformatf("%s: row %0d is not inside the weights", tag, row));
    index = -1;
    foreach (j.descs[k]) if (j.descs[k].layer == ls[1]) index = k;
    return j;
  endfunction

  // Place, predict and push a job that must abort with POISON, and arm its weight row
  task submit_poison(chw_job j, int row, int index);
    bit [1:0] resp;
    env.place(j);
    env.predict(j);
    chw_log::check(j.exp_status == ST_OK, $sformatf(
                   "%s: the model gives status %0d before the poison", j.name, j.exp_status));
    j.exp_status = ST_POISON;
    j.exp_index = index;
    j.addr_in_range = 1;
    j.addr_lo = 40'(row * 128);
    j.addr_hi = 40'(row * 128 + 128);
    env.forget_job(j);
    foreach (banks[i]) banks[i].arm(row, 128'h3);
    env.push(j, resp);
    chw_log::check(resp == 2'b00, $sformatf("%s: JOB_PUSH returned response %0d", j.name, resp));
    j.pushed = resp == 2'b00;
    chw_log::note(
        $sformatf(
        "%s: scratchpad row %0d poisoned in every bank, descriptor %0d reads it", j.name, row, index
        ));
  endtask

  // Wait for the record of a job, check it, and resume after an abort
  task collect_job(chw_job j);
    bit ok;
    bit [31:0] st;
    bit [31:0] idx;
    bit [39:0] fa;
    env.wait_record(ok, st, idx, fa);
    chw_log::check(ok, $sformatf(
                   "%s: no completion record within %0d cycles", j.name, env.job_timeout));
    if (!ok) return;
    env.check_record(j, st, idx, fa);
    records_total++;
    chw_log::note($sformatf("%s: completion status %0d, index %0d", j.name, st[3:0], idx[15:0]));
    if (j.exp_status != ST_OK || st[3:0] != 0) begin
      bit [31:0] v;
      jobs_aborted++;
      env.forget_job(j);
      env.axil.rd(REG_STATUS, v);
      chw_log::check(v[1] === 1'b1, $sformatf(
                     "%s: STATUS 0x%08h, HALTED not set after the abort", j.name, v));
      ctrl_write(CTRL_RESUME);
    end else jobs_ok++;
  endtask

  // Collect the jobs left after a flush: records come for the jobs taken before it, in push
  // order, and the queue is empty once no job runs and no record is waiting
  task collect_flushed(chw_job jobs[$], int first);
    int k;
    int quiet;
    k = first;
    quiet = 0;
    while (k < jobs.size() && quiet < 2 && !env.axil.dead) begin
      bit [31:0] v;
      env.cycles(200);
      env.axil.rd(REG_STATUS, v);
      if (v[15:12] != 0) begin
        collect_job(jobs[k]);
        k++;
        quiet = 0;
      end else if (v[6] == 1'b0 && v[11:8] == 0) quiet++;
      else quiet = 0;
    end
    chw_log::note($sformatf(
                  "soak: %0d jobs ran after the flush, %0d were removed", k - first, jobs.size() - k
                  ));
    for (; k < jobs.size(); k++) begin
      jobs[k].done = 1;
      env.forget_job(jobs[k]);
      jobs_flushed++;
    end
  endtask

  // Load fresh words over the poisoned row, so that no later job reads it
  task clean_row(int row);
    chw_job j;
    byte unsigned b[];
    bit [39:0] m;
    env.random_bytes(b, 128);
    m = env.alloc_mem(128, 1);
    env.mem_write(m, b);
    j = new();
    j.name = "soak poison clean-up";
    j.add_xfer(env.xfer(0, m, 20'(row * 128), 128, 1, 1, 0, 0, 0, 0), 1);
    env.submit(j);
    collect_job(j);
  endtask

  // Check the fault records and counters of a round against the flips it made
  task check_round(string tag, int mode, int prior[5], int flips_before);
    int later[5];
    int faults;
    int fault_modes[$];
    bit [31:0] fault_tiles[$];
    int flips;
    read_counters(later);
    pop_faults(faults, fault_modes, fault_tiles);
    flips = flips_made[mode] - flips_before;
    chw_log::note($sformatf(
                  "%s: %0d flips, %0d fault records, mismatches +%0d, votes +%0d, replays +%0d",
                  tag,
                  flips,
                  faults,
                  later[0] - prior[0],
                  later[1] - prior[1],
                  later[2] - prior[2]
                  ));
    chw_log::check(later[3] == prior[3] && later[4] == prior[4], $sformatf(
                   "%s: escalations +%0d, uncorrectable tiles +%0d, expected none from single flips",
                   tag,
                   later[3] - prior[3],
                   later[4] - prior[4]
                   ));
    foreach (fault_tiles[i])
      chw_log::check(fault_tiles[i][31:16] != 16'hFFFF, $sformatf(
                     "%s: a self-test fault record (mode %0d)", tag, fault_modes[i]));
    if (mode == 1) begin
      chw_log::check(faults <= flips && later[2] - prior[2] == faults, $sformatf(
                     "%s: %0d fault records and %0d replays from %0d DUAL flips",
                     tag,
                     faults,
                     later[2] - prior[2],
                     flips
                     ));
      foreach (fault_modes[i])
      chw_log::check(fault_modes[i] == 1, $sformatf(
                     "%s: fault record %0d has mode %0d after a single flip in a DUAL job",
                     tag,
                     i,
                     fault_modes[i]
                     ));
    end else
      chw_log::check(faults == 0 && later[0] == prior[0] && later[2] == prior[2], $sformatf(
                     "%s: %0d fault records, mismatches +%0d, replays +%0d with %s",
                     tag,
                     faults,
                     later[0] - prior[0],
                     later[2] - prior[2],
                     mode == 2 ? "every flip in a TRIPLE job" : "no flip"
                     ));
  endtask

  // Run one round of queued jobs
  task round(int r, int mode, bit fill, bit poison, bit flush);
    chw_job jobs[$];
    int prior[5];
    int flips_before;
    int count;
    int poison_at;
    int poison_row;
    int window;
    string tag;
    string mode_name[3] = '{"no", "DUAL", "TRIPLE"};
    tag = $sformatf("soak round %0d", r);

    // Pick the round's settings
    ctrl_bits = (ctrl_bits & ~CTRL_LAYER_REPLAY) |
        ($urandom_range(0, 1) == 0 ? CTRL_LAYER_REPLAY : 0);
    ctrl_write();
    env.axil.wr(REG_ALERT_MODE, $urandom_range(0, 2) == 0 ? 32'd2 : 32'd1);
    env.axil.wr(REG_ALERT_HOLDOFF, 32'($urandom_range(0, 2000)));
    window = $urandom_range(0, 3) == 0 ? 0 : $urandom_range(5000, 100000);
    env.axil.wr(REG_FAULT_WINDOW, 32'(window));
    env.axil.wr(REG_FAULT_THRESHOLD, {16'd0, 8'($urandom_range(0, 4)), 8'($urandom_range(0, 3))});
    env.axil.wr(REG_SCRUB_INTERVAL, 32'($urandom_range(50, 400)));
    env.axil.wr(REG_SCRUB_INTERVAL_ALERT, 32'($urandom_range(16, 64)));
    count = fill ? 8 : flush ? $urandom_range(4, 6) : $urandom_range(2, 5);
    poison_at = poison ? $urandom_range(0, count - 2) : -1;
    chw_log::note($sformatf(
                  "%s: %0d jobs, %s flips%s%s%s%s",
                  tag,
                  count,
                  mode_name[mode],
                  ctrl_bits & CTRL_LAYER_REPLAY ? ", LAYER_REPLAY" : "",
                  fill ? ", full queue" : "",
                  poison ? ", poisoned job" : "",
                  flush ? ", flush" : ""
                  ));
    read_counters(prior);
    flips_before = flips_made[mode];

    // Hold the queue while a full one is pushed
    if (fill) begin
      ctrl_bits &= ~CTRL_ENABLE;
      ctrl_write();
    end

    // Build, predict and push the jobs, with single-bit upsets armed ahead of some
    for (int k = 0; k < count && !env.axil.dead; k++) begin
      chw_job j;
      chw_layer_cfg ls[$];
      string job_tag;
      job_tag = $sformatf("%s job %0d", tag, k);
      if (k == poison_at) begin
        int index;
        j = poison_job({job_tag, " poisoned"}, poison_row, index);
        submit_poison(j, poison_row, index);
      end else begin
        j = soak_job(mode, job_tag, ls);
        if ($urandom_range(0, 1) == 0) plant_singles($urandom_range(1, 3));
        env.submit(j);
        if (mode > 0 && j.pushed) begin
          flips_pending++;
          fork
            automatic chw_job fj = j;
            automatic chw_layer_cfg fls[$] = ls;
            flip_thread(fj, fls, mode);
          join_none
        end
      end
      jobs.push_back(j);
      if (!fill) env.cycles($urandom_range(0, flush ? 300 : 3000));
    end

    // Push one more into the full queue, which must be refused, then change the floor
    if (fill) begin
      bit [31:0] v;
      bit [31:0] refused_before;
      bit [ 1:0] resp;
      env.axil.rd(REG_STATUS, v);
      chw_log::check(v[11:8] == 4'd8, $sformatf("%s: job queue level %0d, expected 8", tag, v[11:8]
                     ));
      env.axil.rd(REG_CNT_QUEUE_REFUSED, refused_before);
      env.push(jobs[0], resp);
      env.axil.rd(REG_CNT_QUEUE_REFUSED, v);
      chw_log::check(resp == 2'b10 && v == refused_before + 1, $sformatf(
                     "%s: push to a full queue answered %0d, CNT_QUEUE_REFUSED %0d to %0d",
                     tag,
                     resp,
                     refused_before,
                     v
                     ));
      env.axil.rd(REG_IRQ_STATUS, v);
      chw_log::check((v & IRQ_QUEUE_REFUSED) != 0, $sformatf(
                     "%s: IRQ_STATUS 0x%02h lacks QUEUE_REFUSED", tag, v));
      env.axil.wr(REG_IRQ_STATUS, IRQ_QUEUE_REFUSED);
      floor_value = $urandom_range(0, 2);
      env.axil.wr(REG_MODE_FLOOR, 32'(floor_value));
      chw_log::note($sformatf("%s: full queue refused a push, MODE_FLOOR now %0d", tag, floor_value
                    ));
      ctrl_bits |= CTRL_ENABLE;
      ctrl_write();
    end

    // Collect every record in push order, flushing after the first where asked
    for (int k = 0; k < jobs.size() && !env.axil.dead; k++) begin
      collect_job(jobs[k]);
      if (k == poison_at) begin
        foreach (banks[i]) banks[i].disarm();
        poisoned = 1;
        chw_log::note($sformatf(
                      "%s: the poison abort met %0d layers in flight",
                      jobs[k].name,
                      chw_tb_mon_pkg::abort_in_flight
                      ));
      end
      if (flush && k == 0) begin
        ctrl_write(CTRL_FLUSH);
        collect_flushed(jobs, 1);
        break;
      end
    end

    // Let the flip threads end, then check the round
    for (int n = 0; n < 10000 && flips_pending > 0; n++) env.cycles(10);
    chw_log::check(flips_pending == 0, $sformatf(
                   "%s: %0d flip threads still waiting", tag, flips_pending));
    check_round(tag, mode, prior, flips_before);
    env.check_memory(tag);
    if (poison_at >= 0) clean_row(poison_row);

    // Request a self-test pass between some rounds
    if ($urandom_range(0, 1) == 0) begin
      env.axil.wr(REG_SELFTEST_CTRL, 32'h1);
      selftest_requests++;
    end
  endtask

  task run();
    bit alive;
    int rounds;
    int offset;
    int upsets;
    bit [31:0] v;
    bit [31:0] st;
    int counts[5];
    up(alive);
    if (!alive) return;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 12;

    // Poll for completion records every 200 cycles, or wait for o_irq with +soak_irq
    if (!$test$plusargs("soak_irq")) env.irq_enabled = 0;
    chw_log::check(chw_tb_pe_pkg::probes_found == chw_pkg::ARRAY_DIM * (chw_pkg::ARRAY_DIM + 2 * chw_pkg::SPARE_PAIRS),
                   $sformatf("soak: %0d PE probes bound", chw_tb_pe_pkg::probes_found));
    chw_log::check(chw_tb_dw_pkg::lanes_found == chw_tb_dw_pkg::LANES, $sformatf(
                   "soak: %0d depthwise lane probes bound", chw_tb_dw_pkg::lanes_found));
    find(72, 6144, banks);
    chw_log::check(banks.size() == 16, $sformatf(
                   "soak: %0d scratchpad banks found, expected 16", banks.size()));
    if (banks.size() != 16) return;

    // Start the background stimulus
    ctrl_bits = CTRL_ENABLE;
    soaking   = 1;
    fork
      alert_thread();
      stop_thread();
      floor_thread();
      selftest_thread();
    join_none

    // Run the rounds, each flip kind in turn, with a full queue, a poison and a flush in every six
    offset = $urandom_range(0, 2);
    for (int r = 0; r < rounds && !env.axil.dead; r++)
      round(r, (r + offset) % 3, r % 6 == 1, r % 6 == 2, r % 6 == 5);

    // Stop the background stimulus and let the alert level fall
    soaking = 0;
    for (int n = 0; n < 2000 && threads > 0; n++) env.cycles(64);
    chw_log::check(threads == 0, $sformatf("soak: %0d background threads still running", threads));
    env.sys.rad_alert <= 1'b0;
    ctrl_bits = CTRL_ENABLE;
    ctrl_write();
    env.cycles(2200);

    // Run a last self-test pass with the alert low and check every pass
    guard.pass("soak final self-test", st);
    env.axil.rd(REG_SELFTEST_SIG, v);
    chw_log::check(st[0] == 1'b1 && st[1] == 1'b0 && st[3] == 1'b0 && st[7] == 1'b0, $sformatf(
                   "soak: SELFTEST_STATUS 0x%08h after the last pass, expected DONE alone", st));
    chw_log::check(
        v == guard.expected_sig(), $sformatf(
        "soak: SELFTEST_SIG 0x%08h, the model's signatures give 0x%08h", v, guard.expected_sig()));
    chw_log::check(chw_tb_mode_pkg::st_longest <= 4096, $sformatf(
                   "soak: the longest self-test pass took %0d cycles", chw_tb_mode_pkg::st_longest
                   ));
    chw_log::check(
        chw_tb_mode_pkg::st_job_overlap == 0, $sformatf(
        "soak: a self-test pass met a running job in %0d cycles", chw_tb_mode_pkg::st_job_overlap));
    env.axil.rd(REG_CNT_SELFTEST_FAIL, v);
    chw_log::check(v == 0, $sformatf("soak: CNT_SELFTEST_FAIL %0d", v));

    // Check the counters and registers that the whole soak leaves
    env.axil.rd(REG_MODE_FLOOR, v);
    chw_log::check(v == 32'(floor_value), $sformatf(
                   "soak: MODE_FLOOR %0d, last written %0d", v, floor_value));
    read_counters(counts);
    chw_log::check(
        counts[3] == 0 && counts[4] == 0, $sformatf(
        "soak: CNT_ESCALATE %0d and CNT_UNCORR_TILE %0d, expected zero", counts[3], counts[4]));
    env.axil.rd(REG_CNT_FAULT_DROPPED, v);
    chw_log::check(v == 0, $sformatf("soak: CNT_FAULT_DROPPED %0d", v));
    upsets = landed();
    env.axil.rd(REG_CNT_ECC_CORR, v);
    chw_log::check(upsets == 0 || v != 0, $sformatf(
                   "soak: CNT_ECC_CORR %0d after %0d single-bit upsets", v, upsets));
    env.axil.rd(REG_CNT_ECC_UNCORR, v);
    chw_log::check(!poisoned || v != 0, "soak: CNT_ECC_UNCORR is zero after the poisoned job");
    env.axil.rd(REG_STATUS, v);
    chw_log::check(v[1] == 1'b0 && v[11:8] == 0 && v[15:12] == 0 && v[19:16] == 0, $sformatf(
                   "soak: STATUS 0x%08h at the end, expected no halt and empty queues", v));
    chw_log::check(chw_tb_mode_pkg::errors.size() == 0, $sformatf(
                   "soak: %0d mode monitor errors", chw_tb_mode_pkg::errors.size()));
    chw_log::note($sformatf(
                  "soak: %0d records, %0d jobs OK, %0d aborted, %0d flushed; %0d alert pulses, %0d STOP pulses, %0d floor writes, %0d self-test requests",
                  records_total,
                  jobs_ok,
                  jobs_aborted,
                  jobs_flushed,
                  alert_pulses,
                  stop_pulses,
                  floor_writes,
                  selftest_requests
                  ));
    chw_log::note($sformatf(
                  "soak: flips DUAL %0d, TRIPLE %0d (%0d in depthwise lanes), %0d skipped; %0d single-bit upsets landed; %0d self-test passes ended",
                  flips_made[1],
                  flips_made[2],
                  lane_flips,
                  flips_skipped,
                  upsets,
                  chw_tb_mode_pkg::st_passes
                  ));
  endtask
endclass

// Return the soak test for its name, or null
function automatic chw_test create_soak(string name, chw_env env);
  test_soak t;
  if (name != "soak") return null;
  t = new(env);
  return t;
endfunction
