// Layer overlap tests

// Helpers for chained layers and the window of two layers in flight
class chw_overlap_test extends chw_mode_test;
  bit [19:0] spad_next;

  function new(chw_env env, string name);
    super.new(env, name);
  endfunction

  // Return a depthwise layer with plain post-processing
  function chw_layer_cfg dw_layer(bit s2, int in_h, int in_w, int channels, int fmt = 0);
    chw_layer_cfg l;
    int channels_in;
    l = plain_layer(3, 3, s2, in_h, in_w, channels, channels, 0, fmt, 1, 1, 1, 1);
    l.depthwise = 1;
    channels_in = l.c_in;
    l.c_in = 1;
    l.choose_params();
    l.c_in = channels_in;
    return l;
  endfunction

  // Tile time of a layer, with the depthwise engine's 32 stream cycles per tile
  function int layer_tile_time(chw_layer_cfg l);
    return l.depthwise ? 33 : tile_time(l);
  endfunction

  // Reserve a scratchpad region on an 8-byte boundary
  function bit [19:0] alloc(int bytes);
    alloc = spad_next;
    spad_next += 20'((bytes + 7) / 8 * 8 + 8 * $urandom_range(1, 8));
  endfunction

  function int out_bytes(chw_layer_cfg l);
    return (l.final_h() - 1) * l.out_row_pitch + l.final_w() * l.out_pitch;
  endfunction

  // Make a layer read the output of another, with the input geometry taken from it
  function void read_from(chw_layer_cfg prev, chw_layer_cfg next);
    next.in_base = prev.out_base;
    next.in_pitch = prev.out_pitch;
    next.in_row_pitch = prev.out_row_pitch;
  endfunction

  // Place the layers of a network in the scratchpad. A layer with chained set reads the output
  // of the layer before it, and one with res_from set takes that layer's output as residual.
  function void place_network(chw_layer_cfg ls[$], bit chained[$], int res_from[$]);
    spad_next = 20'h00100 + 20'(8 * $urandom_range(0, 8));
    foreach (ls[k]) begin
      ls[k].choose_pitches(1);
      if (k > 0 && chained[k]) read_from(ls[k-1], ls[k]);
      else ls[k].in_base = alloc(ls[k].in_h * ls[k].in_row_pitch);
      ls[k].wgt_base = alloc(ls[k].c_out * ls[k].wgt_pitch);
      ls[k].param_base = alloc(ls[k].param_table_bytes());
      if (ls[k].res_en && res_from[k] >= 0) begin
        ls[k].res_base = ls[res_from[k]].out_base;
        ls[k].res_pitch = ls[res_from[k]].out_pitch;
        ls[k].res_row_pitch = ls[res_from[k]].out_row_pitch;
      end else if (ls[k].res_en) ls[k].res_base = alloc(ls[k].out_h * ls[k].res_row_pitch);
      ls[k].out_base = alloc(out_bytes(ls[k]));
    end
  endfunction

  // Build one job: the loads of every operand not made by a layer, the layers with their wait
  // flags, and a store of every layer's output
  function chw_job network_job(chw_layer_cfg ls[$], bit chained[$], int res_from[$],
                               bit waits[$], string tag);
    chw_job j;
    j = new();
    j.name = tag;
    foreach (ls[k]) begin
      chw_job w;
      w = new();
      env.add_loads(w, ls[k]);
      foreach (w.descs[d]) begin
        if (d == 0 && k > 0 && chained[k]) continue;
        if (d == 3 && res_from[k] >= 0) continue;
        j.descs.push_back(w.descs[d]);
      end
    end
    foreach (ls[k]) begin
      ls[k].layer_id = 16'($urandom);
      if (k > 0 && !waits[k]) env.cov.sample_boundary(ls[k-1].depthwise, ls[k].depthwise, chained[k]);
      j.add_layer(ls[k], k == 0 ? 1'b1 : waits[k]);
      chw_log::note($sformatf("%s layer %0d%s: %s", tag, k, k > 0 && !waits[k] ? " (no WAIT)" : "",
                              ls[k].describe()));
    end
    foreach (ls[k]) void'(env.add_store(j, ls[k]));
    return j;
  endfunction

  // Chain two layers without WAIT and return the job
  function chw_job pair_job(chw_layer_cfg a, chw_layer_cfg b, bit chained, string tag);
    chw_layer_cfg ls[$];
    bit ch[$];
    int rf[$];
    bit w[$];
    ls = '{a, b};
    ch = '{1'b0, chained};
    rf = '{-1, -1};
    w = '{1'b1, 1'b0};
    place_network(ls, ch, rf);
    return network_job(ls, ch, rf, w, tag);
  endfunction

  // Wait until a layer has started while another is in flight; returns 0 where two layers
  // started without overlapping or on a time-out
  task wait_overlap(int starts_before, output bit ok);
    int n;
    int executions;
    n = 0;
    executions = chw_tb_mon_pkg::executions;
    while (chw_tb_mon_pkg::overlap_starts == starts_before && n < 400000 && !env.axil.dead &&
           chw_tb_mon_pkg::executions < executions + 2) begin
      tick();
      n++;
    end
    ok = chw_tb_mon_pkg::overlap_starts != starts_before;
    chw_log::check(ok, $sformatf("%s: no layer started while the layer before it was in flight",
                                 name));
  endtask

  // Raise the alert, and note from now on the first TRIPLE depthwise tile that takes its credit
  task alert_on();
    chw_tb_dw_pkg::triple_issue_cycle = 0;
    chw_tb_dw_pkg::triple_issue_after = chw_tb_mon_pkg::cycle;
    env.sys.rad_alert <= 1'b1;
  endtask

  // Return the latency from the last alert rise to the first TRIPLE tile, or -1 without one. An
  // array tile is issued when the feeder takes it and a depthwise tile when it takes its issue
  // credit. The monitor notes a depthwise tile only when it reaches the drain checker, which
  // behind a convolution can be many cycles after its issue, so the credit take is used where it
  // comes first.
  function int alert_latency();
    longint unsigned first;
    first = chw_tb_mon_pkg::first_triple_cycle;
    if (chw_tb_dw_pkg::triple_issue_cycle != 0 &&
        chw_tb_dw_pkg::triple_issue_cycle >= chw_tb_mon_pkg::alert_rise_cycle &&
        (first == 0 || chw_tb_dw_pkg::triple_issue_cycle < first))
      first = chw_tb_dw_pkg::triple_issue_cycle;
    if (first == 0) return -1;
    return int'(first - chw_tb_mon_pkg::alert_rise_cycle);
  endfunction

  // Print an alert figure with its bound and check it
  function void check_alert(string tag, int budget);
    int latency;
    latency = alert_latency();
    chw_log::note($sformatf("%s: alert to first TRIPLE tile %0d cycles, bound %0d", tag, latency,
                            budget));
    if (chw_tb_mon_pkg::first_triple_cycle != 0 && latency !=
        int'(chw_tb_mon_pkg::first_triple_cycle - chw_tb_mon_pkg::alert_rise_cycle))
      chw_log::note($sformatf("%s: that depthwise tile reached the drain checker after %0d cycles",
                              tag, int'(chw_tb_mon_pkg::first_triple_cycle -
                                        chw_tb_mon_pkg::alert_rise_cycle)));
    chw_log::check(latency >= 0 && latency <= budget, $sformatf(
                   "%s: alert to first TRIPLE tile %0d cycles, bound %0d", tag, latency, budget));
  endfunction

  // Return the mean issue interval of the newest execution's tiles from an index on
  function int issue_interval(int first, int last);
    if (last >= chw_tb_mon_pkg::history_cycle.size())
      last = chw_tb_mon_pkg::history_cycle.size() - 1;
    if (last <= first) return 0;
    return int'((chw_tb_mon_pkg::history_cycle[last] - chw_tb_mon_pkg::history_cycle[first]) /
                (last - first));
  endfunction

  // Count the job's compute layers that start without WAIT after another compute layer, all of
  // them or only those with the same MIN_MODE as the layer before
  function int boundaries(chw_job j, bit same_mode);
    chw_layer_cfg previous;
    boundaries = 0;
    previous = null;
    foreach (j.descs[k]) begin
      if (j.descs[k].layer == null) continue;
      if (previous != null && !j.descs[k].wait_flag &&
          (!same_mode || previous.min_mode == j.descs[k].layer.min_mode))
        boundaries++;
      previous = j.descs[k].layer;
    end
  endfunction

  // Run a job and check its results and that each boundary without WAIT overlapped. Where the
  // tile mode changes at a boundary, the mode change sequence runs first and can let the earlier
  // layer finish, so such boundaries are counted but not required to overlap.
  task run_checked(chw_job j, string tag);
    int starts;
    int overlapped;
    starts = chw_tb_mon_pkg::overlap_starts;
    env.run_job(j);
    env.check_memory(tag);
    overlapped = chw_tb_mon_pkg::overlap_starts - starts;
    chw_log::note($sformatf("%s: %0d of %0d layer boundaries started overlapped", tag, overlapped,
                            boundaries(j, 0)));
    chw_log::check(overlapped >= boundaries(j, 1) && overlapped <= boundaries(j, 0), $sformatf(
                   "%s: %0d layers started while the layer before was in flight, expected %0d to %0d",
                   tag, overlapped, boundaries(j, 1), boundaries(j, 0)));
  endtask
endclass

// Chained pairs of CONV and DWCONV layers without WAIT
class test_overlap_chain extends chw_overlap_test;
  function new(chw_env env);
    super.new(env, "overlap_chain");
  endfunction

  task run();
    bit alive;
    chw_layer_cfg a;
    chw_layer_cfg b;
    chw_job j;
    up(alive);
    if (!alive) return;

    // CONV then CONV, reading its outputs
    a = plain_layer(3, 3, 0, 12, 12, 16, 40, 0, 0, 1, 1, 1, 1);
    b = plain_layer(1, 1, 0, 12, 12, 40, 24);
    run_checked(pair_job(a, b, 1, "overlap_chain CONV CONV"), "overlap_chain CONV CONV");

    // CONV then DWCONV
    a = plain_layer(1, 1, 0, 10, 11, 24, 40);
    b = dw_layer(0, 10, 11, 40);
    run_checked(pair_job(a, b, 1, "overlap_chain CONV DWCONV"), "overlap_chain CONV DWCONV");

    // DWCONV then CONV
    a = dw_layer(1, 14, 13, 24);
    b = plain_layer(3, 3, 0, 7, 7, 24, 36, 0, 0, 1, 1, 1, 1);
    run_checked(pair_job(a, b, 1, "overlap_chain DWCONV CONV"), "overlap_chain DWCONV CONV");

    // DWCONV then DWCONV
    a = dw_layer(0, 9, 20, 40);
    b = dw_layer(1, 9, 20, 40);
    run_checked(pair_job(a, b, 1, "overlap_chain DWCONV DWCONV"), "overlap_chain DWCONV DWCONV");

    // INT4 outputs read as INT4 operands
    a = plain_layer(3, 3, 0, 8, 9, 12, 27, 0, 1, 1, 1, 1, 1);
    b = plain_layer(3, 3, 1, 8, 9, 27, 20, 1, 0, 1, 1, 1, 1);
    run_checked(pair_job(a, b, 1, "overlap_chain INT4"), "overlap_chain INT4");

    // A predecessor of one pixel block, so the next layer's first tile reads its last tile
    a = plain_layer(1, 1, 0, 4, 8, 32, 64);
    b = plain_layer(3, 3, 0, 4, 8, 64, 32, 0, 0, 1, 1, 1, 1);
    waiting_pair(a, b);
  endtask

  // The first tile of the issuing layer must wait for the retiring layer's last tile; the alert
  // rises as the issuing layer starts
  task waiting_pair(chw_layer_cfg a, chw_layer_cfg b);
    chw_job j;
    bit ok;
    int starts;
    string tag;
    tag = "overlap_chain waiting pair";
    env.axil.wr(REG_ALERT_MODE, 32'd2);
    env.axil.wr(REG_ALERT_HOLDOFF, 32'd0);
    j = pair_job(a, b, 1, tag);
    starts = chw_tb_mon_pkg::overlap_starts;
    env.submit(j);
    wait_overlap(starts, ok);
    if (ok) begin
      alert_on();
      if (chw_tb_mon_pkg::in_flight() == 2) env.cov.sample_window(8);
    end
    env.collect(j);
    env.check_memory(tag);
    check_alert(tag, layer_tile_time(b) + 100);
    alert_off();
  endtask
endclass

// Random networks of CONV and DWCONV layers with pooling and residual, mostly without WAIT
class test_overlap_random extends chw_overlap_test;
  function new(chw_env env);
    super.new(env, "overlap_random");
  endfunction

  // Return a layer that reads a tensor of the given shape
  function chw_layer_cfg next_layer(int in_h, int in_w, int c_in, bit int4, bit last,
                                    bit allow_dw);
    chw_layer_cfg l;
    int fmt;
    int k;
    int pad;
    bit s2;
    fmt = last ? $urandom_range(0, 2) : $urandom_range(0, 3) == 0 ? 1 : 0;
    if (allow_dw && !int4 && in_w <= 256 && $urandom_range(0, 2) == 0) begin
      l = dw_layer(in_h >= 6 ? 1'($urandom_range(0, 1)) : 1'b0, in_h, in_w, c_in, fmt);
    end else begin
      k = $urandom_range(1, 3);
      if (k == 2) k = 3;
      pad = k == 3 ? 1 : 0;
      s2 = in_h >= 8 && in_w >= 8 && $urandom_range(0, 3) == 0;
      l = plain_layer(k, k, s2, in_h, in_w, c_in, $urandom_range(8, 48), int4, fmt, pad, pad, pad,
                      pad);
    end

    // Pooling on some layers that are large enough
    if (fmt != 2 && l.out_h >= 4 && l.out_w >= 4 && $urandom_range(0, 3) == 0) begin
      l.pool = 2'($urandom_range(1, 2));
      l.pool3 = $urandom_range(0, 3) == 0;
      l.pool_stride2 = $urandom_range(0, 1);
    end
    if ($urandom_range(0, 3) == 0) l.min_mode = 2'($urandom_range(1, 2));
    if ($urandom_range(0, 3) == 0) begin
      l.clamp_lo = 0;
      l.clamp_hi = $urandom_range(0, 1) ? 8'sd6 : 8'sd127;
    end
    return l;
  endfunction

  task run();
    bit alive;
    int n;
    up(alive);
    if (!alive) return;
    if (!$value$plusargs("networks=%d", n)) n = 6;
    for (int i = 0; i < n && !env.axil.dead; i++) begin
      chw_layer_cfg ls[$];
      bit chained[$];
      int res_from[$];
      bit waits[$];
      int layers;
      string tag;
      tag = $sformatf("overlap_random %0d", i);
      layers = $urandom_range(3, 5);
      ls.push_back(plain_layer(3, 3, 0, $urandom_range(6, 12), $urandom_range(6, 14),
                               $urandom_range(3, 24), $urandom_range(8, 40), 0, 0, 1, 1, 1, 1));
      chained.push_back(0);
      res_from.push_back(-1);
      waits.push_back(1);
      for (int k = 1; k < layers; k++) begin
        chw_layer_cfg p;
        chw_layer_cfg l;
        bit chain;
        p = ls[k-1];
        chain = p.out_fmt != 2 && $urandom_range(0, 4) != 0;
        if (chain)
          l = next_layer(p.final_h(), p.final_w(), p.c_out, p.out_fmt == 1, k == layers - 1, 1);
        else
          l = next_layer($urandom_range(4, 10), $urandom_range(4, 12), $urandom_range(3, 24), 0,
                         k == layers - 1, 1);

        // A residual block: a same-size layer adds the output that it reads
        res_from.push_back(-1);
        if (chain && !l.depthwise && p.out_fmt == 0 && p.pool == 0 && l.out_fmt != 2 &&
            $urandom_range(0, 2) == 0) begin
          l = plain_layer(3, 3, 0, p.out_h, p.out_w, p.c_out, p.c_out, 0, l.out_fmt, 1, 1, 1, 1);
          l.min_mode = 2'($urandom_range(0, 2));
          l.res_en = 1;
          res_from[k] = k - 1;
        end else if (!l.depthwise && l.out_fmt != 2 && $urandom_range(0, 4) == 0) l.res_en = 1;
        ls.push_back(l);
        chained.push_back(chain);
        waits.push_back($urandom_range(0, 4) == 0);
      end
      begin
        chw_job j;
        place_network(ls, chained, res_from);
        j = network_job(ls, chained, res_from, waits, tag);

        // Every other network runs as two jobs pushed back to back, whose layers must not
        // overlap and whose records come in push order
        if (i % 2 == 0) run_checked(j, tag);
        else begin
          chw_job first;
          chw_job second;
          int split;
          first = new();
          second = new();
          first.name = {tag, " first job"};
          second.name = {tag, " second job"};
          split = 0;
          foreach (j.descs[k]) if (j.descs[k].layer == ls[1]) split = k;
          foreach (j.descs[k])
          if (k < split) first.descs.push_back(j.descs[k]);
          else second.descs.push_back(j.descs[k]);
          second.descs[0].wait_flag = 1;
          env.submit(first);
          env.submit(second);
          env.collect(first);
          env.collect(second);
          env.check_memory(tag);
        end
      end
    end
  endtask
endclass

// The same network with WAIT on every layer and without, and the cycles that overlap saves
class test_overlap_network extends chw_overlap_test;
  function new(chw_env env);
    super.new(env, "overlap_network");
  endfunction

  task run();
    bit alive;
    chw_layer_cfg ls[$];
    bit chained[$];
    int res_from[$];
    int cycles[2];
    up(alive);
    if (!alive) return;
    env.axil.wr(REG_SCRUB_INTERVAL, 32'd0);

    // Small layers, where the drain and writeback at each boundary weigh most
    ls.push_back(plain_layer(3, 3, 0, 8, 8, 16, 32, 0, 0, 1, 1, 1, 1));
    ls.push_back(plain_layer(1, 1, 0, 8, 8, 32, 32));
    ls.push_back(dw_layer(0, 8, 8, 32));
    ls.push_back(plain_layer(3, 3, 1, 8, 8, 32, 48, 0, 0, 1, 1, 1, 1));
    ls.push_back(plain_layer(1, 1, 0, 4, 4, 48, 32));
    ls.push_back(dw_layer(0, 4, 4, 32));
    ls.push_back(plain_layer(1, 1, 0, 4, 4, 32, 16, 0, 2));
    chained = '{0, 1, 1, 1, 1, 1, 1};
    res_from = '{-1, -1, -1, -1, -1, -1, -1};
    for (int w = 1; w >= 0 && !env.axil.dead; w--) begin
      bit waits[$];
      chw_job j;
      chw_job c;
      bit [31:0] v;
      string tag;
      tag = w ? "overlap_network with WAIT" : "overlap_network without WAIT";
      foreach (ls[k]) waits.push_back(w);

      // Operands first, then a job of the layers alone, then the stores
      place_network(ls, chained, res_from);
      j = network_job(ls, chained, res_from, waits, tag);
      c = new();
      c.name = $sformatf("%s layers", tag);
      foreach (j.descs[k]) if (j.descs[k].layer != null) c.descs.push_back(j.descs[k]);
      begin
        chw_job loads;
        chw_job stores;
        loads = new();
        stores = new();
        loads.name = $sformatf("%s loads", tag);
        stores.name = $sformatf("%s stores", tag);
        foreach (j.descs[k])
        if (j.descs[k].xfer != null) begin
          if (j.descs[k].xfer.store) stores.descs.push_back(j.descs[k]);
          else loads.descs.push_back(j.descs[k]);
        end
        env.run_job(loads);
        run_checked(c, tag);
        env.axil.rd(REG_PERF_JOB_CYCLES, v);
        cycles[w] = int'(v);
        env.run_job(stores);
        env.check_memory(tag);
      end
      chw_log::note($sformatf("%s: %0d cycles (PERF_JOB_CYCLES)", tag, cycles[w]));
    end
    chw_log::note($sformatf(
                  "overlap_network: %0d cycles with WAIT, %0d without, %0d saved by overlap",
                  cycles[1], cycles[0], cycles[1] - cycles[0]));
    chw_log::check(cycles[0] > 0 && cycles[0] < cycles[1], $sformatf(
                   "overlap_network: %0d cycles without WAIT, not fewer than %0d with WAIT",
                   cycles[0], cycles[1]));
  endtask
endclass

// Faults, aborts and a reset while two layers are in flight
class test_overlap_faults extends chw_overlap_test;
  chw_layer_cfg a;
  chw_layer_cfg b;
  int uncorrectable_pulses;

  function new(chw_env env);
    super.new(env, "overlap_faults");
  endfunction

  // A DUAL layer with 288-cycle tiles retiring while an independent DUAL layer issues
  function void make_pair();
    a = plain_layer(3, 3, 0, 12, 12, 32, 32, 0, 0, 1, 1, 1, 1);
    b = plain_layer(3, 3, 0, 10, 10, 16, 32, 0, 0, 1, 1, 1, 1);
    a.min_mode = 2'd1;
    b.min_mode = 2'd1;
  endfunction

  // Place the pair, load its operands and return a job of the two layers, the second without WAIT
  task load_pair(string tag, output chw_job j);
    chw_layer_cfg ls[$];
    bit ch[$];
    int rf[$];
    bit w[$];
    chw_job all;
    chw_job loads;
    make_pair();
    ls = '{a, b};
    ch = '{1'b0, 1'b0};
    rf = '{-1, -1};
    w = '{1'b1, 1'b0};
    place_network(ls, ch, rf);
    all = network_job(ls, ch, rf, w, tag);
    loads = new();
    loads.name = {tag, " loads"};
    j = new();
    j.name = tag;
    foreach (all.descs[k])
    if (all.descs[k].layer != null) j.descs.push_back(all.descs[k]);
    else if (!all.descs[k].xfer.store) loads.descs.push_back(all.descs[k]);
    env.run_job(loads);
  endtask

  // Store both outputs and compare memory with the model
  task store_pair(string tag);
    chw_job s;
    s = new();
    s.name = {tag, " store"};
    void'(env.add_store(s, a));
    void'(env.add_store(s, b));
    env.run_job(s);
    env.check_memory(tag);
  endtask

  // Wait until a tile with an index in the feeder's order has started at PE (0, 0), then wait
  // half a tile and flip an accumulator bit of PE (0, 0)
  task flip_index(int index, int bit_index, int tt);
    bit valid;
    int n;
    n = 0;
    while (chw_tb_mon_pkg::pe_starts <= index && n < 200000) begin
      tick();
      n++;
    end
    env.cycles(tt / 2);
    flip(0, 0, chw_tb_pe_pkg::FLIP_ACC, bit_index, valid);
  endtask

  // Return the feeder index of the next tile at the position of a tile, in a later epoch
  task next_replay(int earlier, output int index);
    chw_pkg::tile_tag_t t;
    t = chw_tb_mon_pkg::array_tiles[earlier];
    index = -1;
    for (int c = 0; c < 200000 && index < 0 && !env.axil.dead; c++) begin
      for (int i = earlier + 1; i < chw_tb_mon_pkg::array_tiles.size(); i++)
      if (chw_tb_mon_pkg::array_tiles[i].epoch != t.epoch &&
          chw_tb_mon_pkg::array_tiles[i].ctx == t.ctx &&
          chw_tb_mon_pkg::array_tiles[i].pixel_base == t.pixel_base &&
          chw_tb_mon_pkg::array_tiles[i].band_base == t.band_base) begin
        index = i;
        break;
      end
      if (index < 0) tick();
    end
    chw_log::check(index >= 0, $sformatf("%s: feeder tile %0d was not replayed", name, earlier));
  endtask

  // Fail a tile of the retiring layer once, twice or three times
  task mismatch_case(int failures);
    chw_job j;
    bit ok;
    int prior[5];
    int later[5];
    int faults;
    int fault_modes[$];
    bit [31:0] fault_tiles[$];
    int target;
    int replay;
    int tt;
    string tag;
    tag = $sformatf("overlap_faults %0d failures", failures);
    load_pair(tag, j);
    pop_faults(faults, fault_modes, fault_tiles);
    fault_modes.delete();
    fault_tiles.delete();
    read_counters(prior);
    tt = tile_time(a);
    if (failures == 3) begin
      env.place(j);
      env.predict(j);
      j.exp_status = ST_MISMATCH;
      j.exp_index = 0;
      j.exp_addr = 0;
      begin
        bit [1:0] resp;
        env.push(j, resp);
        j.pushed = resp == 2'b00;
      end
    end else env.submit(j);

    // Fail the tile that PE (0, 0) accumulates half a tile after the second layer starts
    wait_overlap(chw_tb_mon_pkg::overlap_starts, ok);
    if (!ok) begin
      env.collect(j);
      return;
    end
    env.cycles(tt / 2);
    target = chw_tb_mon_pkg::pe_starts - 1;
    flip(0, 0, chw_tb_pe_pkg::FLIP_ACC, 12, ok);
    env.cov.sample_window(failures - 1);
    chw_log::note($sformatf("%s: flip 1 in feeder tile %0d, context %0d, %0d layers in flight",
                            tag, target, chw_tb_mon_pkg::array_tiles[target].ctx,
                            chw_tb_mon_pkg::in_flight()));
    if (failures >= 2) begin
      next_replay(target, replay);
      if (replay >= 0) begin
        flip_index(replay, 13, tt);
        target = replay;
      end
    end
    if (failures >= 3) begin
      next_replay(target, replay);
      if (replay >= 0) begin
        chw_log::check(chw_tb_mon_pkg::array_tiles[replay].mode == chw_pkg::MODE_TRIPLE, $sformatf(
                       "%s: second replay in mode %0d, expected TRIPLE", tag,
                       chw_tb_mon_pkg::array_tiles[replay].mode));
        while (chw_tb_mon_pkg::pe_starts <= replay) tick();
        env.cycles(tt / 2);
        @(negedge env.sys.clk);
        for (int q = 0; q < 4; q++) begin
          bit found;
          bit valid;
          chw_tb_pe_pkg::flip(q / 2, q % 2, chw_tb_pe_pkg::FLIP_ACC, 14 + q, found, valid);
        end
      end
    end
    env.collect(j);
    read_counters(later);
    pop_faults(faults, fault_modes, fault_tiles);
    chw_log::note($sformatf("%s: %0d fault records, %0d rewinds into the older layer", tag,
                            faults, chw_tb_mon_pkg::reentries));

    // Every record names the retiring layer, and the counters follow the attempts
    begin
      bit [15:0] ids[$];
      int modes[$];
      int replays;
      int escalations;
      int uncorrectable;
      int failing[$];
      repeat (failures) failing.push_back(0);
      env.model.fault_order('{a.layer_id, b.layer_id}, failing, ids);
      env.model.attempt_modes(1, failures, modes);
      env.model.failure_outcome(1, failures, replays, escalations, uncorrectable);
      chw_log::check(faults == ids.size(), $sformatf("%s: %0d fault records, expected %0d", tag,
                                                     faults, ids.size()));
      foreach (fault_tiles[i])
      if (i < ids.size())
        chw_log::check(fault_tiles[i][31:16] == ids[i] && fault_modes[i] == modes[i], $sformatf(
                       "%s: fault record %0d names layer 0x%04h in mode %0d, expected the retiring layer 0x%04h in mode %0d",
                       tag, i, fault_tiles[i][31:16], fault_modes[i], ids[i], modes[i]));
      chw_log::check(later[2] - prior[2] == replays, $sformatf(
                     "%s: CNT_REPLAY grew by %0d, expected %0d", tag, later[2] - prior[2], replays));
      chw_log::check(later[3] - prior[3] == escalations, $sformatf(
                     "%s: CNT_ESCALATE grew by %0d, expected %0d", tag, later[3] - prior[3],
                     escalations));
      chw_log::check(later[4] - prior[4] == uncorrectable, $sformatf(
                     "%s: CNT_UNCORR_TILE grew by %0d, expected %0d", tag, later[4] - prior[4],
                     uncorrectable));
    end
    if (failures < 3) store_pair(tag);
  endtask

  // Fail a tile of each layer: the retiring layer's record must come first
  task two_layer_case();
    chw_job j;
    bit ok;
    int prior[5];
    int later[5];
    int faults;
    int fault_modes[$];
    bit [31:0] fault_tiles[$];
    int target;
    int index;
    string tag;
    tag = "overlap_faults one failure in each layer";
    load_pair(tag, j);
    pop_faults(faults, fault_modes, fault_tiles);
    fault_modes.delete();
    fault_tiles.delete();
    read_counters(prior);
    env.submit(j);
    wait_overlap(chw_tb_mon_pkg::overlap_starts, ok);
    if (!ok) begin
      env.collect(j);
      return;
    end
    env.cycles(tile_time(a) / 2);
    target = chw_tb_mon_pkg::pe_starts - 1;
    flip(0, 0, chw_tb_pe_pkg::FLIP_ACC, 12, ok);

    // Then the first tile of the issuing layer taken after the replay of the retiring one
    next_replay(target, index);
    if (index >= 0) begin
      int n;
      n = 0;
      while (n < 200000 && !env.axil.dead) begin
        for (int i = index + 1; i < chw_tb_mon_pkg::array_tiles.size(); i++)
        if (chw_tb_mon_pkg::array_tiles[i].ctx != chw_tb_mon_pkg::array_tiles[target].ctx) begin
          index = i;
          n = 200000;
          break;
        end
        if (n < 200000) tick();
        n++;
      end
      flip_index(index, 11, tile_time(b));
    end
    env.collect(j);
    read_counters(later);
    pop_faults(faults, fault_modes, fault_tiles);
    begin
      bit [15:0] ids[$];
      env.model.fault_order('{a.layer_id, b.layer_id}, '{1, 0}, ids);
      chw_log::check(faults == 2 && fault_tiles[0][31:16] == ids[0] &&
                     fault_tiles[1][31:16] == ids[1], $sformatf(
                     "%s: %0d fault records naming 0x%04h then 0x%04h, expected 0x%04h then 0x%04h",
                     tag, faults, faults > 0 ? fault_tiles[0][31:16] : 16'd0,
                     faults > 1 ? fault_tiles[1][31:16] : 16'd0, ids[0], ids[1]));
    end
    chw_log::check(later[2] - prior[2] == 2 && later[3] == prior[3], $sformatf(
                   "%s: CNT_REPLAY grew by %0d and CNT_ESCALATE by %0d, expected 2 and 0", tag,
                   later[2] - prior[2], later[3] - prior[3]));
    store_pair(tag);
  endtask

  // Abort the job by an error while both layers are in flight
  task abort_case(int kind);
    chw_job j;
    chw_job loads;
    bit ok;
    string tag;
    string kinds[3] = '{"poisoned weights", "bus error", "descriptor error"};
    chw_ram_probe banks[$];
    int row;
    tag = $sformatf("overlap_faults %s", kinds[kind]);
    make_pair();
    a.min_mode = 2'd0;
    b.min_mode = 2'd0;

    // The second layer reads its weights only once the first layer's last tile has been fed, so
    // raw INT32 output keeps the first layer in flight while post-processing writes it
    if (kind == 0) begin
      a.out_fmt = 2'd2;
      a.choose_params();
    end
    begin
      chw_layer_cfg ls[$];
      bit ch[$];
      int rf[$];
      bit w[$];
      chw_job all;
      ls = '{a, b};
      ch = '{1'b0, 1'b0};
      rf = '{-1, -1};
      w = '{1'b1, 1'b0};
      place_network(ls, ch, rf);

      // Move the second layer's input away from the first layer's output, so that the padded
      // read span of its first tile does not reach the first layer's last rows and hold it back
      if (kind == 0) b.in_base = alloc(b.in_h * b.in_row_pitch);
      all = network_job(ls, ch, rf, w, tag);
      loads = new();
      loads.name = {tag, " loads"};
      j = new();
      j.name = tag;
      foreach (all.descs[k])
      if (all.descs[k].layer != null) j.descs.push_back(all.descs[k]);
      else if (!all.descs[k].xfer.store) loads.descs.push_back(all.descs[k]);
    end

    // Plant a double-bit error in every bank of the row that holds the first weights of the
    // second layer's channel 1. The feeder reads that word for the first operand of the second
    // layer's first tile, while the first layer's last tile is still being drained and written.
    if (kind == 0) begin
      find(72, 6144, banks);
      row = int'(b.wgt_base + b.wgt_pitch) / 128;
      foreach (banks[i]) banks[i].arm(row, 128'h3);
    end
    env.run_job(loads);
    foreach (banks[i]) banks[i].disarm();

    // A store of the first layer's input, or a load of length zero, beside the second layer
    if (kind == 1) begin
      chw_xfer_cfg x;
      x = env.xfer(1, env.alloc_mem(2048), a.in_base, 2048, 1, 1, 0, 0, 0, 0);
      j.add_xfer(x, 0);
    end
    if (kind == 2) begin
      chw_xfer_cfg x;
      x = env.xfer(0, env.alloc_mem(64), a.in_base, 64, 1, 1, 0, 0, 0, 0);
      j.add_xfer(x, 0);
      j.descs[2].freeze();
      j.descs[2].raw[4] = 32'd0;
    end
    env.place(j);
    env.predict(j);
    case (kind)
      0: begin
        j.exp_status = ST_POISON;
        j.exp_index = 1;
        j.addr_in_range = 1;
        j.addr_lo = 40'(row * 128);
        j.addr_hi = 40'(row * 128 + 128);
      end
      1: begin
        chw_err_rule r;
        j.exp_status = ST_BUS_ERROR;
        j.exp_index = 2;
        j.addr_from_bus = 1;
        env.axi.clear_errors();
        r = new(1, j.descs[2].xfer.mem_addr, j.descs[2].xfer.mem_addr + 40'd2048, 2'b10);
        env.axi.rules.push_back(r);
      end
      default: begin
        j.exp_status = ST_DESC_ERROR;
        j.exp_index = 2;
        j.exp_addr = j.addr + 40'd128;
      end
    endcase
    chw_tb_mon_pkg::abort_in_flight = 0;
    chw_tb_aim_pkg::wgt_poison_reads = 0;
    begin
      bit [1:0] resp;
      bit [31:0] st;
      bit [31:0] idx;
      bit [39:0] fa;
      env.push(j, resp);
      env.wait_record(ok, st, idx, fa);
      chw_log::check(ok, $sformatf("%s: no completion record", tag));
      if (!ok) return;
      env.check_record(j, st, idx, fa);
    end
    env.forget_job(j);
    env.axi.clear_errors();

    // The block halts with no job running and nothing left computing
    begin
      bit [31:0] v;
      env.cycles(200);
      env.status(v);
      chw_log::check(v[1] === 1'b1 && v[6] === 1'b0 && v[0] === 1'b1, $sformatf(
                     "%s: STATUS 0x%08h after the abort, expected HALTED and IDLE without BUSY",
                     tag, v));
    end
    if (kind == 0) begin
      bit landed;
      landed = chw_tb_aim_pkg::wgt_poison_reads != 0 && chw_tb_aim_pkg::wgt_poison_in_flight == 2;
      chw_log::note($sformatf("%s: first poisoned weight read with %0d layers in flight, the aim %s",
                              tag, chw_tb_aim_pkg::wgt_poison_in_flight,
                              landed ? "landed" : "missed"));
      chw_log::check(chw_tb_aim_pkg::wgt_poison_reads != 0, $sformatf(
                     "%s: no poisoned weight word was read", tag));
      chw_log::check(landed, $sformatf("%s: the poisoned weight word was read with %0d layers in flight, expected 2",
                                       tag, chw_tb_aim_pkg::wgt_poison_in_flight));
    end
    if (chw_tb_mon_pkg::abort_in_flight == 2) env.cov.sample_window(4 + kind);
    chw_log::note($sformatf("%s: %0d layers in flight at the abort", tag,
                            chw_tb_mon_pkg::abort_in_flight));
    chw_log::check(chw_tb_mon_pkg::abort_in_flight == 2, $sformatf(
                   "%s: the abort met %0d layers in flight, expected 2", tag,
                   chw_tb_mon_pkg::abort_in_flight));
    env.axil.wr(REG_CTRL, CTRL_ENABLE | CTRL_RESUME);
    env.run_layer(plain_layer(3, 3, 0, 8, 8, 16, 24, 0, 0, 1, 1, 1, 1), {tag, " next job"});
  endtask

  // Reset while both layers are in flight
  task reset_case();
    chw_job j;
    bit ok;
    bit [31:0] v;
    string tag;
    tag = "overlap_faults reset";
    load_pair(tag, j);
    env.submit(j);
    wait_overlap(chw_tb_mon_pkg::overlap_starts, ok);
    env.cycles($urandom_range(20, 200));
    chw_log::note($sformatf("%s: reset with %0d layers in flight", tag,
                            chw_tb_mon_pkg::in_flight()));
    if (chw_tb_mon_pkg::in_flight() == 2) env.cov.sample_window(7);
    env.sys.rst_n <= 1'b0;
    env.cycles($urandom_range(1, 8));
    env.sys.rst_n <= 1'b1;
    env.axil.rd(REG_ID, v);
    chw_log::check(v == ID_VALUE, $sformatf("%s: ID reads 0x%08h in the first cycle after reset",
                                            tag, v));
    env.model.reset_spad();
    env.spad_unknown.delete();
    env.forget_job(j);
    env.irq_enabled = 0;
    env.axil.rd(REG_STATUS, v);
    chw_log::check(v[11:8] == 0 && v[15:12] == 0 && v[6] == 0, $sformatf(
                   "%s: STATUS 0x%08h after reset, expected empty queues and no job", tag, v));
    env.wait_init();
    env.enable();
    env.axil.wr(REG_SCRUB_INTERVAL, 32'd0);
    env.axil.wr(REG_FAULT_WINDOW, 32'd0);
    env.run_layer(plain_layer(3, 3, 0, 8, 8, 16, 24, 0, 0, 1, 1, 1, 1), {tag, " next job"});
  endtask

  task run();
    bit alive;
    up(alive);
    if (!alive) return;
    for (int f = 1; f <= 3 && !env.axil.dead; f++) mismatch_case(f);
    if (!env.axil.dead) two_layer_case();
    if (!env.axil.dead) env.run_layer(plain_layer(1, 1, 0, 8, 8, 16, 16), "overlap_faults clean");
    for (int k = 0; k < 3 && !env.axil.dead; k++) abort_case(k);
    if (!env.axil.dead) reset_case();
  endtask
endclass

// A chained pair across engines with the alert at the boundary
class test_overlap_engines extends chw_overlap_test;
  bit dw_first;

  // A conditional string argument to super.new loses its temporary in Verilator
  static function string order_name(bit dw_first);
    return dw_first ? "overlap_dw_conv" : "overlap_conv_dw";
  endfunction

  function new(chw_env env, bit dw_first);
    super.new(env, order_name(dw_first));
    this.dw_first = dw_first;
  endfunction

  function void make(output chw_layer_cfg a, output chw_layer_cfg b);
    if (dw_first) begin
      a = dw_layer(0, 12, 40, 40);
      b = plain_layer(1, 1, 0, 12, 40, 40, 64);
    end else begin
      a = plain_layer(3, 3, 0, 12, 16, 64, 40, 0, 0, 1, 1, 1, 1);
      b = dw_layer(0, 12, 16, 40);
    end
  endfunction

  // Run the pair with the alert a number of cycles after the first layer's last tile
  task alert_case(int delay, string tag);
    chw_layer_cfg a;
    chw_layer_cfg b;
    chw_job j;
    bit ok;
    make(a, b);
    j = pair_job(a, b, 1, tag);
    env.submit(j);
    wait_overlap(chw_tb_mon_pkg::overlap_starts, ok);
    if (ok) begin
      env.cycles(delay);
      alert_on();
      if (chw_tb_mon_pkg::in_flight() == 2) env.cov.sample_window(8);
    end
    env.collect(j);
    env.check_memory(tag);
    check_alert(tag, layer_tile_time(b) + 100);
    alert_off();
  endtask

  // Fail a tile of the retiring depthwise layer by an accumulator flip in lane 0 just after the
  // convolution starts, retried with later flips until a replay is counted
  task dw_fault_case();
    bit hit;
    hit = 0;
    for (int n = 0; n < 5 && !hit && !env.axil.dead; n++) begin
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
      string tag;
      tag = $sformatf("%s depthwise mismatch try %0d", name, n);
      make(a, b);
      a.min_mode = 2'd1;
      j = pair_job(a, b, 1, tag);
      pop_faults(faults, fault_modes, fault_tiles);
      fault_modes.delete();
      fault_tiles.delete();
      read_counters(prior);
      env.submit(j);
      wait_overlap(chw_tb_mon_pkg::overlap_starts, ok);
      if (ok) begin
        env.cycles(4 + 8 * n);
        @(negedge env.sys.clk);
        chw_tb_dw_pkg::flip(0, chw_tb_dw_pkg::DW_FLIP_ACC, 9, found);
      end
      env.collect(j);
      env.check_memory(tag);
      read_counters(later);
      pop_faults(faults, fault_modes, fault_tiles);
      hit = later[2] != prior[2];
      chw_log::note($sformatf("%s: %0d replays, %0d fault records, %0d rewinds into the older layer",
                              tag, later[2] - prior[2], faults, chw_tb_mon_pkg::reentries));
      if (!hit) continue;
      env.cov.sample_window(0);
      chw_log::check(faults == 1 && fault_tiles[0][31:16] == a.layer_id, $sformatf(
                     "%s: %0d fault records, the first naming layer 0x%04h, expected one naming the depthwise layer 0x%04h",
                     tag, faults, faults > 0 ? fault_tiles[0][31:16] : 16'd0, a.layer_id));
    end
    chw_log::check(hit, $sformatf("%s: no flip in the window failed a depthwise tile", name));
  endtask

  task run();
    bit alive;
    chw_layer_cfg a;
    chw_layer_cfg b;
    up(alive);
    if (!alive) return;
    env.axil.wr(REG_ALERT_MODE, 32'd2);
    env.axil.wr(REG_ALERT_HOLDOFF, 32'd0);
    make(a, b);
    run_checked(pair_job(a, b, 1, {name, " clean"}), {name, " clean"});
    if (dw_first) dw_fault_case();
    for (int d = 0; d < 3 && !env.axil.dead; d++)
    alert_case(d * 40, $sformatf("%s alert %0d cycles after the boundary", name, d * 40));

    // Both boundaries in one job, in every starting mode
    for (int m = 0; m < 3 && !env.axil.dead; m++) begin
      chw_layer_cfg ls[$];
      bit ch[$];
      int rf[$];
      bit w[$];
      string tag;
      tag = $sformatf("%s three layers from mode %0d", name, m);
      make(a, b);
      a.min_mode = 2'(m);
      ls = '{a, b, plain_layer(1, 1, 0, b.final_h(), b.final_w(), b.c_out, 24)};
      if (dw_first) ls[2] = dw_layer(0, b.final_h(), b.final_w(), b.c_out);
      ch = '{1'b0, 1'b1, 1'b1};
      rf = '{-1, -1, -1};
      w = '{1'b1, 1'b0, 1'b0};
      place_network(ls, ch, rf);
      run_checked(network_job(ls, ch, rf, w, tag), tag);
    end
  endtask
endclass

// Boundaries after a depthwise layer where the next layer asks for a higher tile mode. The
// engine cancels the older layer's queued tiles in QUIESCE, so the mode change must still be taken
// while the start waits for them to be issued again.
class test_overlap_mode_rise extends chw_overlap_test;
  function new(chw_env env);
    super.new(env, "overlap_mode_rise");
  endfunction

  // Run a job and check that the tiles of the raised mode ran
  task rise_case(chw_layer_cfg ls[$], bit chained[$], int mode, string tag);
    int res_from[$];
    bit waits[$];
    int earlier;
    foreach (ls[k]) begin
      res_from.push_back(-1);
      waits.push_back(k == 0);
    end
    ls[ls.size()-1].min_mode = 2'(mode);
    place_network(ls, chained, res_from);
    earlier = chw_tb_mon_pkg::tiles_by_mode[mode];
    run_checked(network_job(ls, chained, res_from, waits, tag), tag);
    chw_log::check(chw_tb_mon_pkg::tiles_by_mode[mode] > earlier, $sformatf(
                   "%s: no tile ran in mode %0d", tag, mode));
  endtask

  task run();
    bit alive;
    string mode_name[3] = '{"PERF", "DUAL", "TRIPLE"};
    up(alive);
    if (!alive) return;

    // DWCONV to DWCONV at both strides, reading the older layer's output or its own input
    for (int s2 = 0; s2 < 2 && !env.axil.dead; s2++)
    for (int chain = 0; chain < 2 && !env.axil.dead; chain++)
    for (int m = 1; m < 3 && !env.axil.dead; m++) begin
      chw_layer_cfg a;
      chw_layer_cfg b;
      a = dw_layer(0, 10, 12, 24);
      if (chain) b = dw_layer(s2, a.final_h(), a.final_w(), a.c_out);
      else b = dw_layer(s2, 9, 14, 20);
      rise_case('{a, b}, '{1'b0, 1'(chain)}, m, $sformatf(
                "overlap_mode_rise DWCONV to DWCONV stride %0d %s %s", s2 + 1,
                chain ? "chained" : "apart", mode_name[m]));
    end

    // DWCONV to CONV, where the array takes the new mode
    begin
      chw_layer_cfg a;
      a = dw_layer(0, 10, 12, 24);
      rise_case('{a, plain_layer(1, 1, 0, 10, 12, 24, 32)}, '{1'b0, 1'b1}, 2,
                "overlap_mode_rise DWCONV to CONV TRIPLE");
    end

    // CONV, DWCONV with INT4 output, then a DWCONV of its own input at stride 2 in TRIPLE
    begin
      chw_layer_cfg a;
      chw_layer_cfg b;
      a = plain_layer(3, 3, 0, 12, 8, 6, 15, 0, 0, 1, 1, 1, 1);
      b = dw_layer(0, 12, 8, 15, 1);
      rise_case('{a, b, dw_layer(1, 9, 4, 5, 1)}, '{1'b0, 1'b1, 1'b0}, 2,
                "overlap_mode_rise CONV DWCONV DWCONV");
    end
  endtask
endclass

// A paced layer with raw INT32 output followed by a chained layer
class test_overlap_paced extends chw_overlap_test;
  function new(chw_env env);
    super.new(env, "overlap_paced");
  endfunction

  task run();
    bit alive;
    up(alive);
    if (!alive) return;
    env.axil.wr(REG_ALERT_MODE, 32'd2);
    env.axil.wr(REG_ALERT_HOLDOFF, 32'd0);
    for (int c = 0; c < 5 && !env.axil.dead; c++) begin
      chw_layer_cfg a;
      chw_layer_cfg b;
      chw_job j;
      bit ok;
      int interval;
      string tag;
      tag = $sformatf("overlap_paced case %0d", c);

      // A paced 1x1 layer and an independent 3x3 layer behind it
      a = plain_layer(1, 1, 0, 16, 16, 32, 64, 0, 2);
      b = plain_layer(3, 3, 0, 16, 16, 32, 32, 0, 0, 1, 1, 1, 1);
      j = pair_job(a, b, 0, tag);
      if (c == 0) begin
        run_checked(j, tag);
        continue;
      end
      env.submit(j);

      // Alert in the paced layer after tiles have settled at the credit rate, or at the boundary
      if (c < 3) begin
        wait_first_tile(chw_tb_mon_pkg::executions, ok);
        while (chw_tb_mon_pkg::history.size() < 6 && ok) tick();
        interval = issue_interval(2, 5);
        env.cycles(c);
        env.sys.rad_alert <= 1'b1;
        env.collect(j);
        env.check_memory(tag);
        chw_log::note($sformatf("%s: steady issue interval %0d cycles", tag, interval));
        check_alert(tag, (interval > tile_time(a) ? interval : tile_time(a)) + 100);
      end else begin
        // Alert as the second layer starts, or once its first tile has taken a credit, so that
        // DRAIN feeds that tile while the paced layer still holds the other credits
        wait_overlap(chw_tb_mon_pkg::overlap_starts, ok);
        if (c == 4) begin
          for (int n = 0; n < 100000 && ok && chw_tb_mon_pkg::history.size() == 0; n++) tick();
          ok = chw_tb_mon_pkg::history.size() != 0;
          chw_log::check(ok, $sformatf("%s: the second layer issued no tile", tag));
          if (ok)
            chw_log::note($sformatf("%s: alert %0d cycles after the second layer's first tile",
                                    tag, chw_tb_mon_pkg::cycle - chw_tb_mon_pkg::history_cycle[0]));
        end
        env.sys.rad_alert <= 1'b1;
        env.collect(j);
        env.check_memory(tag);
        check_alert(tag, tile_time(b) + 100);
      end
      alert_off();
    end
  endtask
endclass

// CTRL.LAYER_REPLAY with an alert while a pooled layer retires and the next one issues
class test_overlap_layer_replay extends chw_overlap_test;
  function new(chw_env env);
    super.new(env, "overlap_layer_replay");
  endfunction

  // Run a pooled layer and its successor, and raise the mode once the successor has issued tiles
  task replay_case(chw_layer_cfg a, chw_layer_cfg b, bit chained, int rise, int after,
                   string tag, output int latency);
    chw_job j;
    bit ok;
    int restarts;
    chw_tb_mon_pkg::chw_exec older;
    j = pair_job(a, b, chained, tag);
    restarts = chw_tb_mon_pkg::restarts;
    env.submit(j);
    wait_overlap(chw_tb_mon_pkg::overlap_starts, ok);
    older = chw_tb_mon_pkg::oldest();
    while (ok && chw_tb_mon_pkg::history.size() < after && chw_tb_mon_pkg::in_flight() == 2)
      tick();
    chw_log::note($sformatf("%s: mode raised with %0d layers in flight and %0d tiles of the second issued",
                            tag, chw_tb_mon_pkg::in_flight(), chw_tb_mon_pkg::history.size()));
    if (rise == 0) env.sys.rad_alert <= 1'b1;
    else env.axil.wr(REG_MODE_FLOOR, 32'd1);
    env.cov.sample_rise(rise == 0 ? 3 : 4);
    if (chw_tb_mon_pkg::in_flight() == 2) env.cov.sample_window(3);
    env.collect(j);
    env.check_memory(tag);
    latency = alert_latency();
    chw_log::check(chw_tb_mon_pkg::restarts - restarts == 1, $sformatf(
                   "%s: %0d layer restarts, expected 1 of the issuing layer", tag,
                   chw_tb_mon_pkg::restarts - restarts));
    if (older != null)
      chw_log::check(older.restarts == 0 && older.layer_id == a.layer_id, $sformatf(
                     "%s: the retiring layer 0x%04h was restarted %0d times", tag,
                     older.layer_id, older.restarts));
    if (chw_tb_mon_pkg::history.size() > 0) begin
      int wrong_mode;
      wrong_mode = 0;
      foreach (chw_tb_mon_pkg::history[i])
      if (int'(chw_tb_mon_pkg::history[i].mode) != (rise == 0 ? 2 : 1)) wrong_mode++;
      chw_log::check(chw_tb_mon_pkg::history[0].pixel_base == 0 &&
                         chw_tb_mon_pkg::history[0].band_base == 0 && wrong_mode == 0, $sformatf(
                     "%s: restart began at pixel %0d channel %0d with %0d tiles in another mode",
                     tag, chw_tb_mon_pkg::history[0].pixel_base,
                     chw_tb_mon_pkg::history[0].band_base, wrong_mode));
    end
    env.sys.rad_alert <= 1'b0;
    env.axil.wr(REG_MODE_FLOOR, 32'd0);
    env.cycles(8);
  endtask

  task run();
    bit alive;
    int latency;
    up(alive);
    if (!alive) return;
    env.axil.wr(REG_CTRL, CTRL_ENABLE | CTRL_LAYER_REPLAY);
    env.axil.wr(REG_ALERT_MODE, 32'd2);
    env.axil.wr(REG_ALERT_HOLDOFF, 32'd0);
    for (int c = 0; c < 4 && !env.axil.dead; c++) begin
      chw_layer_cfg a;
      chw_layer_cfg b;
      string tag;
      a = plain_layer(3, 3, 0, 12, 12, 16, 48, 0, 0, 1, 1, 1, 1);
      a.pool = 2'd1;
      a.pool_stride2 = c % 2;
      b = plain_layer(1, 1, 0, 12, 12, 16, 32);
      tag = $sformatf("overlap_layer_replay case %0d", c);
      replay_case(a, b, 0, c == 2 ? 1 : 0, 1 + c, tag, latency);
      if (c != 2) chw_log::note($sformatf("%s: alert to first TRIPLE tile %0d cycles", tag,
                                          latency));
    end
    env.axil.wr(REG_CTRL, CTRL_ENABLE);
  endtask
endclass

// Alerts at layer boundaries, in paced and depthwise layers, and in the last drain cycle
class test_mode_alert_boundary extends chw_overlap_test;
  function new(chw_env env);
    super.new(env, "mode_alert_boundary");
  endfunction

  // Run two layers without WAIT and raise the alert a few cycles after the first layer's last
  // tile is issued
  task boundary_case(chw_layer_cfg a, chw_layer_cfg b, bit chained, int delay, string tag,
                     bit paced = 0);
    chw_job j;
    bit ok;
    int budget;
    j = pair_job(a, b, chained, tag);
    budget = layer_tile_time(b);
    env.submit(j);

    // Behind a paced layer the issuing layer waits for the credits that the paced layer holds,
    // so the tile time in force is the paced layer's steady issue interval
    if (paced) begin
      int interval;
      wait_first_tile(chw_tb_mon_pkg::executions, ok);
      while (ok && chw_tb_mon_pkg::history.size() < 6) tick();
      interval = issue_interval(2, 5);
      chw_log::note($sformatf("%s: steady issue interval %0d cycles", tag, interval));
      if (interval > budget) budget = interval;
    end
    wait_overlap(chw_tb_mon_pkg::overlap_starts, ok);
    if (ok) begin
      env.cycles(delay);
      alert_on();
      if (chw_tb_mon_pkg::in_flight() == 2) env.cov.sample_window(8);
    end
    env.collect(j);
    env.check_memory(tag);
    check_alert(tag, budget + 100);
    alert_off();
  endtask

  // Raise the alert so that it meets the last drain cycle of the first layer's last tile, either
  // at the pin or as the synchronized alert level that the mode state machine acts on
  task last_drain_case(string tag, bit at_level, output bit landed);
    chw_layer_cfg a;
    chw_layer_cfg b;
    chw_job j;
    bit ok;
    int last;
    int lead;
    longint unsigned start;
    longint unsigned first;
    longint unsigned aim;
    longint unsigned seen;
    longint unsigned level_seen;
    a = plain_layer(1, 1, 0, 16, 16, 64, 32);
    b = plain_layer(1, 1, 0, 16, 16, 64, 32);
    last = tiles_in(a, 0) - 1;
    landed = 0;

    // The pin reaches the mode state machine's alert level after the two synchronizer stages
    // and the level register
    lead = at_level ? 3 : 0;
    chw_tb_mode_pkg::clear_counts();
    j = pair_job(a, b, 0, tag);
    env.submit(j);
    wait_first_tile(chw_tb_mon_pkg::executions, ok);
    if (!ok) return;
    start = chw_tb_mon_pkg::start_cycle;

    // The last result of a PERF tile leaves 3 * (N/2 - 1) cycles after its first (PE (31, 31)
    // against PE (0, 0) in the drain timing)
    wait_drain_start(start, last, first);
    chw_log::check(first != 0, $sformatf("%s: the last tile of the first layer never drained", tag));
    if (first == 0) return;
    aim = first + longint'(3 * (chw_pkg::ARRAY_DIM / 2 - 1));
    alert_at(aim - longint'(lead));
    env.collect(j);
    env.check_memory(tag);
    seen = drain_end(start, last);
    level_seen = chw_tb_mode_pkg::first_quiesce - 1;
    chw_log::note($sformatf(
                  "%s: last drain cycle %0d cycles after the start (aimed %0d), pin %0d, synchronized alert %0d, level seen %0d",
                  tag, int'(seen - start), int'(aim - start),
                  int'(chw_tb_mon_pkg::alert_rise_cycle - start),
                  int'(chw_tb_aim_pkg::alert_sync_cycle - start), int'(level_seen - start)));
    if (at_level) landed = chw_tb_mode_pkg::first_quiesce != 0 && level_seen == seen;
    else landed = chw_tb_mon_pkg::alert_rise_cycle == seen;
    chw_log::note($sformatf("%s: the aim %s", tag, landed ? "landed" : "missed"));
    chw_log::check(landed, $sformatf("%s: the alert%s missed the last drain cycle", tag,
                                     at_level ? " level" : ""));
    if (landed) env.cov.sample_alert(1);
    check_alert(tag, tile_time(b) + 100);
    alert_off();
  endtask

  task run();
    bit alive;
    chw_layer_cfg a;
    chw_layer_cfg b;
    up(alive);
    if (!alive) return;
    env.axil.wr(REG_ALERT_MODE, 32'd2);
    env.axil.wr(REG_ALERT_HOLDOFF, 32'd0);

    // After the last tile, INT8 and INT32 outputs, with a tile time of 32 cycles
    for (int fmt = 0; fmt <= 2; fmt += 2) begin
      a = plain_layer(1, 1, 0, 16, 16, 32, 32, 0, fmt);
      b = plain_layer(1, 1, 0, 16, 16, 32, 32);
      boundary_case(a, b, 0, 1, $sformatf("mode_alert_boundary after the last tile, %s",
                                         fmt == 0 ? "INT8" : "INT32"), fmt == 2);
    end

    // In a paced layer, with the bound from its steady issue interval
    for (int d = 0; d < 4 && !env.axil.dead; d++) begin
      chw_job j;
      bit ok;
      int interval;
      string tag;
      tag = $sformatf("mode_alert_boundary paced delay %0d", d);
      a = plain_layer(1, 1, 0, 16, 16, 32, 32, 0, 2);
      b = plain_layer(1, 1, 0, 16, 16, 32, 32);
      j = pair_job(a, b, 0, tag);
      env.submit(j);
      wait_first_tile(chw_tb_mon_pkg::executions, ok);
      while (ok && chw_tb_mon_pkg::history.size() < 6) tick();
      interval = issue_interval(2, 5);
      env.cycles(d);
      env.sys.rad_alert <= 1'b1;
      env.collect(j);
      env.check_memory(tag);
      chw_log::note($sformatf("%s: steady issue interval %0d cycles", tag, interval));
      check_alert(tag, (interval > 32 ? interval : 32) + 100);
      alert_off();
    end

    // A depthwise layer with tiles queued
    begin
      chw_job j;
      bit ok;
      string tag;
      tag = "mode_alert_boundary DWCONV mid-layer";
      a = dw_layer(0, 10, 40, 44);
      b = plain_layer(1, 1, 0, 10, 40, 44, 16);
      j = pair_job(a, b, 1, tag);
      env.submit(j);
      wait_first_tile(chw_tb_mon_pkg::executions, ok);
      while (ok && chw_tb_mon_pkg::history.size() < 5) tick();
      alert_on();
      env.collect(j);
      env.check_memory(tag);
      check_alert(tag, layer_tile_time(a) + 100);
      alert_off();
    end

    // CONV to DWCONV and DWCONV to CONV boundaries
    a = plain_layer(3, 3, 0, 10, 16, 32, 40, 0, 0, 1, 1, 1, 1);
    b = dw_layer(0, 10, 16, 40);
    boundary_case(a, b, 1, 1, "mode_alert_boundary CONV to DWCONV");
    a = dw_layer(0, 10, 16, 40);
    b = plain_layer(1, 1, 0, 10, 16, 40, 32);
    boundary_case(a, b, 1, 1, "mode_alert_boundary DWCONV to CONV");

    // LAYER_REPLAY while a pooled layer retires
    begin
      test_overlap_layer_replay replay;
      int latency;
      replay = new(env);
      env.axil.wr(REG_CTRL, CTRL_ENABLE | CTRL_LAYER_REPLAY);
      a = plain_layer(3, 3, 0, 12, 12, 16, 48, 0, 0, 1, 1, 1, 1);
      a.pool = 2'd1;
      b = plain_layer(1, 1, 0, 12, 12, 16, 32);
      replay.replay_case(a, b, 0, 0, 1, "mode_alert_boundary LAYER_REPLAY pooled", latency);
      chw_log::note($sformatf(
                    "mode_alert_boundary LAYER_REPLAY pooled: alert to first TRIPLE tile %0d cycles, bound %0d",
                    latency, tile_time(b) + 100));
      chw_log::check(latency >= 0 && latency <= tile_time(b) + 100, $sformatf(
                     "mode_alert_boundary LAYER_REPLAY pooled: alert to first TRIPLE tile %0d cycles, bound %0d",
                     latency, tile_time(b) + 100));
      env.axil.wr(REG_CTRL, CTRL_ENABLE);
    end

    // The alert in the last drain cycle of a layer, at the pin and as the alert level
    begin
      bit landed;
      last_drain_case("mode_alert_boundary last drain cycle, pin", 0, landed);
      last_drain_case("mode_alert_boundary last drain cycle, level", 1, landed);
    end
  endtask
endclass

// Padded stride-2 layers whose last tile is a partial DUAL tile
class test_padded_s2_dual extends chw_overlap_test;
  function new(chw_env env);
    super.new(env, "padded_s2_dual");
  endfunction

  // Run one layer in DUAL throughout, or from PERF with an alert that raises it to DUAL in
  // mid-layer, and check its last tile and its results
  task run_case(chw_layer_cfg l, bit alert, string tag);
    chw_job j;
    chw_pkg::tile_tag_t last;
    bit ok;
    int dual;
    int pixels;
    int channels;
    l.min_mode = alert ? 2'd0 : 2'd1;
    j = env.layer_job(l, tag);
    env.submit(j);
    if (alert) begin
      wait_first_tile(chw_tb_mon_pkg::executions, ok);
      env.cycles($urandom_range(layer_tile_time(l) / 2, 2 * layer_tile_time(l)));
      env.sys.rad_alert <= 1'b1;
    end
    env.collect(j);
    env.check_memory(tag);
    alert_off();

    // A DUAL tile holds 32 pixels by 16 channels in both engines
    pixels = 32;
    channels = 16;
    dual = 0;
    foreach (chw_tb_mon_pkg::history[i])
    if (chw_tb_mon_pkg::history[i].mode == chw_pkg::MODE_DUAL) dual++;
    chw_log::check(chw_tb_mon_pkg::history.size() != 0, $sformatf("%s: no tile seen", tag));
    if (chw_tb_mon_pkg::history.size() == 0) return;
    last = chw_tb_mon_pkg::history[$];
    chw_log::note($sformatf("%s: %0d tiles, %0d in DUAL, last tile %0d pixels by %0d channels",
                            tag, chw_tb_mon_pkg::history.size(), dual, last.pixels,
                            last.channels));
    chw_log::check(last.mode == chw_pkg::MODE_DUAL && last.layer_last &&
                   (int'(last.pixels) < pixels || int'(last.channels) < channels), $sformatf(
                   "%s: last tile mode %0d with %0d pixels and %0d channels, expected a partial DUAL tile",
                   tag, last.mode, last.pixels, last.channels));
    if (alert)
      chw_log::check(dual < chw_tb_mon_pkg::history.size(), $sformatf(
                     "%s: the alert came after the last PERF tile", tag));
  endtask

  task run();
    bit alive;
    up(alive);
    if (!alive) return;
    env.axil.wr(REG_ALERT_MODE, 32'd1);
    env.axil.wr(REG_ALERT_HOLDOFF, 32'd0);

    // 12x11 outputs (132 pixels) and 40 channels leave 4 pixels by 8 channels in the last tile
    run_case(plain_layer(3, 3, 1, 23, 21, 24, 40, 0, 0, 1, 1, 1, 1), 0, "padded_s2_dual CONV");
    run_case(plain_layer(3, 3, 1, 23, 21, 24, 40, 0, 0, 1, 1, 1, 1), 1,
             "padded_s2_dual CONV from PERF");

    // 5x21 outputs and 20 channels leave 21 pixels by 4 channels in the last depthwise tile
    run_case(dw_layer(1, 9, 42, 20), 0, "padded_s2_dual DWCONV");
    run_case(dw_layer(1, 9, 42, 20), 1, "padded_s2_dual DWCONV from PERF");
    env.axil.wr(REG_ALERT_MODE, 32'd2);
  endtask
endclass

// A padded DWCONV layer whose input lies directly above the output of the CONV layer before it.
// The depthwise layer's first tiles read no byte of that output, so they take their credits while
// the convolution is still being written.
class test_overlap_dw_span extends chw_overlap_test;
  function new(chw_env env);
    super.new(env, "overlap_dw_span");
  endfunction

  // Return a 3x3 convolution of 64 to 32 channels with 8x16 outputs, and the depthwise layer
  function void make(int min_mode, output chw_layer_cfg a, output chw_layer_cfg b);
    a = plain_layer(3, 3, 0, 8, 16, 64, 32, 0, 0, 1, 1, 1, 1);
    b = dw_layer(0, 8, 16, 32);
    a.min_mode = 2'(min_mode);
    b.min_mode = 2'(min_mode);
  endfunction

  // Build the pair without WAIT, with dense pitches and the depthwise input starting at the byte
  // after the convolution's last output byte
  function chw_job span_job(chw_layer_cfg a, chw_layer_cfg b, string tag);
    chw_layer_cfg ls[$];
    bit ch[$];
    int rf[$];
    bit w[$];
    spad_next = 20'h00100 + 20'(8 * $urandom_range(0, 8));
    a.choose_pitches(0);
    b.choose_pitches(0);
    a.in_base = alloc(a.in_h * a.in_row_pitch);
    a.wgt_base = alloc(a.c_out * a.wgt_pitch);
    a.param_base = alloc(a.param_table_bytes());
    b.wgt_base = alloc(b.c_out * b.wgt_pitch);
    b.param_base = alloc(b.param_table_bytes());
    b.out_base = alloc(out_bytes(b));
    a.out_base = alloc(out_bytes(a));
    b.in_base = a.out_base + 20'(out_bytes(a));
    chw_log::note($sformatf(
                  "%s: convolution writes 0x%05h to 0x%05h, depthwise input from 0x%05h, pitches %0d and %0d",
                  tag, a.out_base, b.in_base - 1'b1, b.in_base, b.in_pitch, b.in_row_pitch));
    ls = '{a, b};
    ch = '{1'b0, 1'b0};
    rf = '{-1, -1};
    w = '{1'b1, 1'b0};
    return network_job(ls, ch, rf, w, tag);
  endfunction

  // Run the pair and find the first TRIPLE tile of the depthwise layer that takes its credit,
  // with the alert a number of cycles after the boundary or with both layers at MIN_MODE TRIPLE.
  // That credit must come before the convolution's last output byte is written.
  task span_case(bit alert, int delay, string tag);
    chw_layer_cfg a;
    chw_layer_cfg b;
    chw_job j;
    chw_tb_mon_pkg::chw_exec conv;
    bit ok;
    int n;
    int written;
    int total;
    longint unsigned boundary;
    longint unsigned first;
    make(alert ? 0 : 2, a, b);
    j = span_job(a, b, tag);
    env.submit(j);
    wait_overlap(chw_tb_mon_pkg::overlap_starts, ok);
    conv = chw_tb_mon_pkg::oldest();
    boundary = chw_tb_mon_pkg::overlap_start_cycle;
    if (ok && alert) begin
      env.cycles(delay);
      alert_on();
    end else if (ok) begin
      chw_tb_dw_pkg::triple_issue_cycle = 0;
      chw_tb_dw_pkg::triple_issue_after = boundary;
    end

    // Count the convolution's output bytes written when that credit is taken
    n = 0;
    while (ok && chw_tb_dw_pkg::triple_issue_cycle == 0 && n < 20000 && !env.axil.dead) begin
      tick();
      n++;
    end
    first = chw_tb_dw_pkg::triple_issue_cycle;
    written = -1;
    total = 0;
    if (conv != null && conv.layer_id == a.layer_id && conv.image != null) begin
      written = conv.written.size();
      total = conv.image.value.size();
    end
    env.collect(j);
    env.check_memory(tag);
    chw_log::note($sformatf(
                  "%s: first TRIPLE depthwise credit %0d cycles after the boundary, with %0d of %0d convolution bytes written",
                  tag, first == 0 ? -1 : int'(first - boundary), written, total));
    if (conv != null && conv.done && first != 0 && conv.done_cycle >= first)
      chw_log::note($sformatf("%s: the convolution's last write came %0d cycles after that credit",
                              tag, int'(conv.done_cycle - first)));
    else if (conv != null && conv.done && first != 0)
      chw_log::note($sformatf("%s: the convolution's last write came %0d cycles before that credit",
                              tag, int'(first - conv.done_cycle)));
    chw_log::check(first != 0 && written >= 0 && written < total, $sformatf(
                   "%s: the first depthwise tile took no credit before the convolution's last write (%0d of %0d bytes written)",
                   tag, written, total));
    if (alert) check_alert(tag, layer_tile_time(b) + 100);
    alert_off();
  endtask

  task run();
    bit alive;
    chw_layer_cfg a;
    chw_layer_cfg b;
    up(alive);
    if (!alive) return;
    env.axil.wr(REG_ALERT_MODE, 32'd2);
    env.axil.wr(REG_ALERT_HOLDOFF, 32'd0);
    make(0, a, b);
    run_checked(span_job(a, b, {name, " clean"}), {name, " clean"});
    span_case(0, 0, {name, " TRIPLE without alert"});
    for (int d = 1; d <= 41 && !env.axil.dead; d += 40)
    span_case(1, d, $sformatf("%s alert %0d cycles after the boundary", name, d));
  endtask
endclass

// Unchained CONV pairs whose activation fetch walks differ in words per pixel or kernel width.
// The older layer's last tile is still walked when the newer layer's first tile is loaded into
// the same fetch lanes.
class test_overlap_fetch_walk extends chw_overlap_test;
  function new(chw_env env);
    super.new(env, "overlap_fetch_walk");
  endfunction

  // Run two layers without WAIT, apart in the scratchpad, in one mode
  task walk_case(chw_layer_cfg a, chw_layer_cfg b, int mode, string tag);
    a.min_mode = 2'(mode);
    b.min_mode = 2'(mode);
    run_checked(pair_job(a, b, 0, tag), tag);
  endtask

  task run();
    bit alive;
    up(alive);
    if (!alive) return;

    // One word per pixel, then three
    walk_case(plain_layer(7, 7, 0, 8, 8, 3, 24, 0, 0, 3, 3, 3, 3),
              plain_layer(3, 3, 0, 9, 7, 18, 32, 0, 0, 1, 1, 1, 1), 0,
              "overlap_fetch_walk one word to three");

    // A kernel of seven columns, then one
    walk_case(plain_layer(7, 7, 0, 8, 8, 1, 24, 0, 0, 3, 3, 3, 3),
              plain_layer(1, 1, 0, 9, 7, 8, 32), 0, "overlap_fetch_walk 7x7 to 1x1");

    // One word per pixel, then three, in TRIPLE
    walk_case(plain_layer(7, 7, 0, 8, 8, 3, 24, 0, 0, 3, 3, 3, 3),
              plain_layer(3, 3, 0, 9, 7, 18, 32, 0, 0, 1, 1, 1, 1), 2,
              "overlap_fetch_walk TRIPLE one word to three");
  endtask
endclass

// Return the overlap test of a name, or null
function automatic chw_test create_overlap(string name, chw_env env);
  test_overlap_fetch_walk t_fetch_walk;
  test_padded_s2_dual t_padded_s2_dual;
  test_overlap_chain t_chain;
  test_overlap_random t_random;
  test_overlap_network t_network;
  test_overlap_faults t_faults;
  test_overlap_engines t_engines;
  test_overlap_paced t_paced;
  test_overlap_layer_replay t_layer_replay;
  test_mode_alert_boundary t_alert_boundary;
  test_overlap_mode_rise t_mode_rise;
  test_overlap_dw_span t_dw_span;
  case (name)
    "padded_s2_dual": begin
      t_padded_s2_dual = new(env);
      return t_padded_s2_dual;
    end
    "overlap_chain": begin
      t_chain = new(env);
      return t_chain;
    end
    "overlap_fetch_walk": begin
      t_fetch_walk = new(env);
      return t_fetch_walk;
    end
    "overlap_random": begin
      t_random = new(env);
      return t_random;
    end
    "overlap_network": begin
      t_network = new(env);
      return t_network;
    end
    "overlap_faults": begin
      t_faults = new(env);
      return t_faults;
    end
    "overlap_conv_dw": begin
      t_engines = new(env, 0);
      return t_engines;
    end
    "overlap_dw_conv": begin
      t_engines = new(env, 1);
      return t_engines;
    end
    "overlap_paced": begin
      t_paced = new(env);
      return t_paced;
    end
    "overlap_layer_replay": begin
      t_layer_replay = new(env);
      return t_layer_replay;
    end
    "mode_alert_boundary": begin
      t_alert_boundary = new(env);
      return t_alert_boundary;
    end
    "overlap_mode_rise": begin
      t_mode_rise = new(env);
      return t_mode_rise;
    end
    "overlap_dw_span": begin
      t_dw_span = new(env);
      return t_dw_span;
    end
    default: return null;
  endcase
endfunction
