// Depthwise engine tests

  // Depthwise helpers
  class chw_dw_test extends chw_safety_test;
    string mode_name[3] = '{"PERF", "DUAL", "TRIPLE"};

    function new(chw_env env, string name);
      super.new(env, name);
    endfunction

    // Return a depthwise layer with plain post-processing
    function chw_layer_cfg dw_layer(bit s2, int in_h, int in_w, int channels, int fmt = 0,
                                    int pt = 1, int pb = 1, int pl = 1, int pr = 1);
      chw_layer_cfg l;
      l = plain_layer(3, 3, s2, in_h, in_w, channels, channels, 0, fmt, pt, pb, pl, pr);
      l.depthwise = 1;
      dw_params(l);
      return l;
    endfunction

    // Size the parameters for a reduction of 9 products, not 9 per input channel
    function void dw_params(chw_layer_cfg l);
      int channels;
      channels = l.c_in;
      l.c_in = 1;
      l.choose_params();
      l.c_in = channels;
    endfunction

    // Pixels and channels of a depthwise tile in one mode
    function int dw_pixels(int mode);
      return mode == 2 ? 16 : 32;
    endfunction

    function int dw_channels(int mode);
      return mode == 0 ? 32 : mode == 1 ? 16 : 8;
    endfunction

    function int dw_tiles(chw_layer_cfg l, int mode);
      return l.out_h * ((l.out_w + dw_pixels(mode) - 1) / dw_pixels(mode)) *
          ((l.c_out + dw_channels(mode) - 1) / dw_channels(mode));
    endfunction

    // Check that the depthwise engine's fault injection probe is bound
    function bit lanes_bound();
      chw_log::check(chw_tb_dw_pkg::lanes_found == chw_tb_dw_pkg::LANES, $sformatf(
                     "%s: %0d depthwise lane probes bound, expected %0d; the testbench was built without the depthwise engine's probe",
                     name,
                     chw_tb_dw_pkg::lanes_found,
                     chw_tb_dw_pkg::LANES
                     ));
      return chw_tb_dw_pkg::lanes_found == chw_tb_dw_pkg::LANES;
    endfunction

    // Flip one lane register bit at the next falling clock edge
    task dw_flip(int lane, chw_tb_dw_pkg::dw_flip_kind_e kind, int bit_index);
      bit found;
      @(negedge env.sys.clk);
      chw_tb_dw_pkg::flip(lane, kind, bit_index, found);
      chw_log::check(found, $sformatf("%s: no probe answered for lane %0d", name, lane));
    endtask

    // Count the tiles of the running execution by mode
    function void tiles_of_execution(output int count[3]);
      count = '{0, 0, 0};
      foreach (chw_tb_mon_pkg::history[i]) count[int'(chw_tb_mon_pkg::history[i].mode)%3]++;
    endfunction

    // Return whether a path holds a key
    function bit path_has(string path, string key);
      for (int i = 0; i + key.len() <= path.len(); i++)
      if (path.substr(i, i + key.len() - 1) == key) return 1;
      return 0;
    endfunction

    // Raise the alert once the running execution has taken some tiles
    task alert_after_tiles(int executions_before, int tiles, int high_cycles);
      wait (chw_tb_mon_pkg::executions != executions_before &&
            chw_tb_mon_pkg::history.size() >= tiles);
      env.sys.rad_alert <= 1'b1;
      env.cycles(high_cycles);
      env.sys.rad_alert <= 1'b0;
    endtask
  endclass

  // Random depthwise layers in every mode
  class test_dw_random extends chw_dw_test;
    function new(chw_env env);
      super.new(env, "dw_random");
    endfunction

    // Return a random depthwise layer, or null where the solver refuses it
    function chw_layer_cfg random_dw(int id);
      chw_layer_cfg l;
      l = new();
      l.layer_id = 16'(id);
      l.max_hw = 45;
      l.max_c_in = 75;
      l.max_c_out = 75;
      if (!l.randomize() with {
            kh == 3;
            kw == 3;
            int4 == 0;
            c_out == c_in;
            in_h <= 9;
            pad_top <= 1;
            pad_bottom <= 1;
            pad_left <= 1;
            pad_right <= 1;
            c_in % 8 != 0;
          } || !l.post_drawn) begin
        chw_log::check(0, $sformatf(
                       "dw_random: layer %0d refused by the solver, so the test stops", id));
        return null;
      end
      l.depthwise = 1;
      l.pad_value = 8'($urandom);
      dw_params(l);
      return l;
    endfunction

    task run();
      bit alive;
      int n;
      int i;
      string profiles[3] = '{"fast", "default", "slow"};
      up(alive);
      if (!alive) return;
      if (!$value$plusargs("layers=%d", n)) n = 15;
      i = 0;
      while (i < n && !env.axil.dead) begin
        chw_job jobs[$];
        chw_layer_cfg l;
        int group;
        group = $urandom_range(1, 3);
        env.axi.profile(profiles[$urandom_range(0, 2)]);
        l = null;
        for (int g = 0; g < group && i < n; g++) begin
          chw_job j;
          l = random_dw(i);
          if (l == null) break;
          l.min_mode = 2'(i % 3);
          j = env.layer_job(l, $sformatf("dw_random %0d", i));
          env.submit(j);
          jobs.push_back(j);
          i++;
        end
        foreach (jobs[k]) env.collect(jobs[k]);
        if (l == null) return;
        env.check_memory($sformatf("dw_random up to %0d", i - 1));
      end
      for (int m = 0; m < 3; m++)
        chw_log::check(chw_tb_mon_pkg::tiles_by_mode[m] > 0, $sformatf(
                       "dw_random: no tile ran in %s", mode_name[m]));
    endtask
  endclass

  // Convolution and depthwise layers chained in one job
  class test_dw_network extends chw_dw_test;
    function new(chw_env env);
      super.new(env, "dw_network");
    endfunction

    // Make a layer read the output of the one before
    function void chain(chw_layer_cfg prev, chw_layer_cfg next);
      next.in_base = prev.out_base;
      next.in_pitch = prev.out_pitch;
      next.in_row_pitch = prev.out_row_pitch;
    endfunction

    task run();
      bit alive;
      up(alive);
      if (!alive) return;
      for (int m = 0; m < 3 && !env.axil.dead; m++) begin
        chw_layer_cfg ls[$];
        chw_job j;
        bit [19:0] a;
        string tag;
        tag = $sformatf("dw_network %s", mode_name[m]);
        env.axil.wr(REG_MODE_FLOOR, 32'(m));

        // Convolution, two depthwise layers, a pointwise convolution and a depthwise layer
        ls.push_back(plain_layer(3, 3, 0, 12, 13, 8, 24, 0, 0, 1, 1, 1, 1));
        ls.push_back(dw_layer(0, 12, 13, 24));
        ls.push_back(dw_layer(1, 12, 13, 24));
        ls.push_back(plain_layer(1, 1, 0, 6, 7, 24, 40));
        ls.push_back(dw_layer(0, 6, 7, 40, 0, 1, 0, 0, 1));
        ls[4].pool = 1;
        a = 20'h00100;
        foreach (ls[k]) begin
          ls[k].layer_id = 16'(16 * m + k);
          ls[k].choose_pitches(1);
          if (k > 0) chain(ls[k-1], ls[k]);
          else begin
            ls[k].in_base = a;
            a += 20'(ls[k].in_h * ls[k].in_row_pitch);
          end
          ls[k].wgt_base = a;
          a += 20'(ls[k].c_out * ls[k].wgt_pitch + 64);
          ls[k].param_base = a;
          a += 20'((ls[k].param_table_bytes() + 7) / 8 * 8 + 64);
          ls[k].out_base = a;
          a += 20'(ls[k].final_h() * ls[k].out_row_pitch + 64);
        end

        // Load every operand, run the layers in order, store the last output
        j = new();
        j.name = tag;
        env.add_loads(j, ls[0]);
        for (int k = 1; k < ls.size(); k++) begin
          chw_job w;
          w = new();
          env.add_loads(w, ls[k]);
          for (int d = 1; d < w.descs.size(); d++) j.descs.push_back(w.descs[d]);
        end
        foreach (ls[k]) begin
          j.add_layer(ls[k], 1);
          chw_log::note($sformatf("%s layer %0d: %s", tag, k, ls[k].describe()));
        end
        void'(env.add_store(j, ls[ls.size()-1]));
        env.run_job(j);
        env.check_memory(tag);
      end
      env.axil.wr(REG_MODE_FLOOR, 32'd0);
    endtask
  endclass

  // Alert in mid-layer and in the last drain cycle of a depthwise layer
  class test_dw_alert extends chw_dw_test;
    function new(chw_env env);
      super.new(env, "dw_alert");
    endfunction

    task run();
      bit alive;
      chw_layer_cfg l;
      chw_job j;
      int executions_before;
      int count[3];
      longint unsigned offset;
      bit landed;
      up(alive);
      if (!alive) return;
      env.axil.wr(REG_ALERT_HOLDOFF, 32'd100);

      // Alert in mid-layer, from PERF and from DUAL
      for (int m = 0; m < 2 && !env.axil.dead; m++) begin
        l = dw_layer(0, 10, 40, 44);
        l.min_mode = 2'(m);
        env.run_layer(l, $sformatf("dw_alert %s load", mode_name[m]));
        executions_before = chw_tb_mon_pkg::executions;
        fork
          alert_after_tiles(executions_before, 5, 300);
        join_none
        submit_layer(l, $sformatf("dw_alert %s mid-layer", mode_name[m]), j);
        env.collect(j);
        tiles_of_execution(count);
        chw_log::check(count[m] > 0 && count[2] > 0, $sformatf(
                       "dw_alert %s mid-layer: tiles PERF %0d, DUAL %0d, TRIPLE %0d",
                       mode_name[m],
                       count[0],
                       count[1],
                       count[2]
                       ));
        env.cov.sample_alert(0);
        store_and_check(l, $sformatf("dw_alert %s mid-layer", mode_name[m]));
      end

      // Alert while tiles wait fetched, measured to the first TRIPLE tile issued, against one tile
      // time (the steady issue interval of 32 cycles) plus 100
      begin
        int cancelled_runs;
        int worst;
        cancelled_runs = 0;
        worst = 0;
        for (int m = 0; m < 2 && !env.axil.dead; m++) begin
          for (int s2 = 0; s2 < 2 && !env.axil.dead; s2++) begin
            int cancels_before;
            int latency;
            bit ok;
            string tag;
            tag = $sformatf("dw_alert queued %s stride %0d", mode_name[m], s2 + 1);
            l = dw_layer(s2, 12, 64, 64);
            l.min_mode = 2'(m);
            env.run_layer(l, {tag, " load"});
            executions_before = chw_tb_mon_pkg::executions;
            cancels_before = chw_tb_dw_pkg::cancels;
            submit_layer(l, tag, j);
            wait_first_tile(executions_before, ok);
            if (!ok) break;
            env.cycles($urandom_range(40, 400));
            while (chw_tb_dw_pkg::queued == 0) env.cycles(1);
            chw_tb_dw_pkg::triple_issue_cycle = 0;
            chw_tb_dw_pkg::triple_issue_after = chw_tb_mon_pkg::cycle;
            env.sys.rad_alert <= 1'b1;
            env.cycles(300);
            env.sys.rad_alert <= 1'b0;
            env.collect(j);
            latency = int'(chw_tb_dw_pkg::triple_issue_cycle - chw_tb_mon_pkg::alert_rise_cycle);
            if (chw_tb_dw_pkg::cancels != cancels_before) cancelled_runs++;
            if (latency > worst) worst = latency;
            $display("  %s: %0d cancels, first TRIPLE tile issued %0d cycles after the alert",
                     tag, chw_tb_dw_pkg::cancels - cancels_before, latency);
            chw_log::check(chw_tb_dw_pkg::triple_issue_cycle != 0 && latency <= 32 + 100,
                           $sformatf("%s: alert to first TRIPLE tile %0d cycles, budget %0d", tag,
                                     latency, 32 + 100));
            store_and_check(l, tag);
          end
        end
        chw_log::check(cancelled_runs > 0, "dw_alert: no alert met a fetched tile to cancel");
        $display("dw_alert: alert to first TRIPLE tile with tiles queued, worst %0d cycles, budget 132",
                 worst);
      end

      // Find the last drain cycle of a clean run, then aim the alert at it
      l = dw_layer(1, 9, 30, 20);
      env.run_layer(l, "dw_alert last drain load");
      submit_layer(l, "dw_alert last drain clean", j);
      env.collect(j);
      offset = chw_tb_mon_pkg::last_drain_cycle - chw_tb_mon_pkg::start_cycle;
      landed = 0;
      for (int attempt = 0; attempt < 4 && !landed && !env.axil.dead; attempt++) begin
        chw_layer_cfg next;
        executions_before = chw_tb_mon_pkg::executions;
        fork
          begin
            wait (chw_tb_mon_pkg::executions != executions_before);
            while (chw_tb_mon_pkg::cycle + 1 < chw_tb_mon_pkg::start_cycle + offset)
              @(posedge env.sys.clk);
            env.sys.rad_alert <= 1'b1;
          end
        join_none
        submit_layer(l, $sformatf("dw_alert last drain %0d", attempt), j);
        env.collect(j);
        landed = chw_tb_mon_pkg::alert_rise_cycle == chw_tb_mon_pkg::last_drain_cycle;
        offset = offset + chw_tb_mon_pkg::last_drain_cycle - chw_tb_mon_pkg::alert_rise_cycle;
        chw_log::note($sformatf("dw_alert: alert rose at cycle %0d, last drain cycle %0d",
                                chw_tb_mon_pkg::alert_rise_cycle, chw_tb_mon_pkg::last_drain_cycle));

        // The next layer must start in TRIPLE
        next = dw_layer(0, 6, 20, 12);
        env.run_layer(next, $sformatf("dw_alert after last drain %0d", attempt));
        env.sys.rad_alert <= 1'b0;
        chw_log::check(chw_tb_mon_pkg::history.size() > 0 &&
                       chw_tb_mon_pkg::history[0].mode == chw_pkg::MODE_TRIPLE,
                       "dw_alert: the layer after the alert did not start in TRIPLE");
        env.cycles(400);
      end
      chw_log::check(landed, "dw_alert: the alert never landed in the last drain cycle");
      if (landed) env.cov.sample_alert(1);
      store_and_check(l, "dw_alert last drain");
    endtask
  endclass

  // Depthwise layers raised to TRIPLE in mid-layer from PERF and from a 16-channel DUAL band
  class test_dw_escalate extends chw_dw_test;
    function new(chw_env env);
      super.new(env, "dw_escalate");
    endfunction

    task run();
      bit alive;
      up(alive);
      if (!alive) return;
      env.axil.wr(REG_ALERT_HOLDOFF, 32'd100);
      for (int m = 0; m < 2 && !env.axil.dead; m++)
        for (int k = 0; k < 3 && !env.axil.dead; k++) begin
          chw_layer_cfg l;
          chw_job j;
          int count[3];
          int executions_before;
          int narrow;
          string tag;
          tag = $sformatf("dw_escalate %s %0d", mode_name[m], k);
          l = dw_layer(k % 2, 8, 36 + 5 * k, 40 + 3 * k);
          l.min_mode = 2'(m);
          env.run_layer(l, {tag, " load"});
          executions_before = chw_tb_mon_pkg::executions;
          fork
            alert_after_tiles(executions_before, 2 + 3 * k, 400);
          join_none
          submit_layer(l, tag, j);
          env.collect(j);
          tiles_of_execution(count);
          narrow = 0;
          foreach (chw_tb_mon_pkg::history[i])
          if (chw_tb_mon_pkg::history[i].mode == chw_pkg::MODE_TRIPLE &&
              (chw_tb_mon_pkg::history[i].band_width > 8 ||
               chw_tb_mon_pkg::history[i].channels > 8 || chw_tb_mon_pkg::history[i].pixels > 16))
            narrow++;
          chw_log::check(count[m] > 0 && count[2] > 0 && narrow == 0, $sformatf(
                         "%s: tiles PERF %0d, DUAL %0d, TRIPLE %0d, TRIPLE tiles wider than 16x8 %0d",
                         tag,
                         count[0],
                         count[1],
                         count[2],
                         narrow
                         ));
          env.cov.sample_rise(0);
          store_and_check(l, tag);
        end
    endtask
  endclass

  // A mismatch on the replay of a DUAL depthwise tile
  class test_dw_replay extends chw_dw_test;
    function new(chw_env env);
      super.new(env, "dw_replay");
    endfunction

    task run();
      bit alive;
      chw_layer_cfg l;
      bit done;
      up(alive);
      if (!alive || !lanes_bound()) return;
      l = dw_layer(0, 6, 40, 16, 2);
      l.min_mode = 2'd1;
      env.run_layer(l, "dw_replay load");
      done = 0;
      for (int attempt = 0; attempt < 6 && !done && !env.axil.dead; attempt++) begin
        chw_job j;
        int prior[5];
        int later[5];
        int faults;
        int fault_modes[$];
        bit [31:0] fault_tiles[$];
        int executions_before;
        int lane;
        int epoch;
        bit ok;
        read_counters(prior);
        executions_before = chw_tb_mon_pkg::executions;
        lane = $urandom_range(0, 15);
        submit_layer(l, $sformatf("dw_replay %0d", attempt), j);
        wait_first_tile(executions_before, ok);
        if (!ok) break;

        // Corrupt a tile, then its replay once a tile of the next epoch is seen
        env.cycles($urandom_range(40, 120));
        epoch = int'(chw_tb_mon_pkg::history[chw_tb_mon_pkg::history.size()-1].epoch);
        dw_flip(lane, chw_tb_dw_pkg::DW_FLIP_ACC, 20);
        for (int n = 0; n < 3000; n++) begin
          env.cycles(1);
          if (int'(chw_tb_mon_pkg::history[chw_tb_mon_pkg::history.size()-1].epoch) != epoch) break;
        end
        env.cycles($urandom_range(2, 20));
        dw_flip(lane, chw_tb_dw_pkg::DW_FLIP_ACC, 21);
        env.collect(j);
        read_counters(later);
        pop_faults(faults, fault_modes, fault_tiles);
        chw_log::note($sformatf(
                      "dw_replay %0d: lane %0d, replays +%0d, escalations +%0d, uncorrectable +%0d, %0d fault records",
                      attempt,
                      lane,
                      later[2] - prior[2],
                      later[3] - prior[3],
                      later[4] - prior[4],
                      faults
                      ));
        chw_log::check(later[4] == prior[4], "dw_replay: a tile was uncorrectable");
        if (later[2] - prior[2] >= 2) begin
          done = 1;
          chw_log::check(later[3] - prior[3] == 1 && faults >= 2 && fault_modes[0] == 1 &&
                         fault_modes[1] == 1, $sformatf(
                         "dw_replay: escalations +%0d, %0d fault records, expected one escalation after two DUAL records",
                         later[3] - prior[3],
                         faults
                         ));
        end
      end
      chw_log::check(done, "dw_replay: no replay was corrupted in six attempts");
      store_and_check(l, "dw_replay");
    endtask
  endclass

  // Single bit flips in the depthwise lane registers
  class test_dw_fault_inject extends chw_dw_test;
    function new(chw_env env);
      super.new(env, "dw_fault_inject");
    endfunction

    int default_flips[2] = '{6, 6};

    // Return the layer that takes the flips of one mode
    virtual function chw_layer_cfg flip_layer(int mode);
      return dw_layer(0, 8, 40, 32, 2);
    endfunction

    task run();
      bit alive;
      int mode_mask;
      int flips_of[3];
      string kind_name[4] = '{"window", "weight", "product", "accumulator"};
      int injected[3][4];
      int effect[3][4];
      int wrong_sum[3][4];
      up(alive);
      if (!alive || !lanes_bound()) return;
      if ($value$plusargs("injections=%d", flips_of[0]))
        default_flips = '{flips_of[0], flips_of[0]};
      if (!$value$plusargs("modes=%d", mode_mask)) mode_mask = 7;
      if (!$value$plusargs("perf_flips=%d", flips_of[0])) flips_of[0] = default_flips[0];
      if (!$value$plusargs("redundant_flips=%d", flips_of[1])) flips_of[1] = default_flips[1];
      flips_of[2] = flips_of[1];

      // Hold the fault-rate level at PERF, so that DUAL flips stay compared, not voted
      env.axil.wr(REG_FAULT_WINDOW, 32'd0);
      for (int m = 0; m < 3 && !env.axil.dead; m++) begin
        chw_layer_cfg l;
        int span;
        if (!mode_mask[m]) continue;
        l = flip_layer(m);
        l.min_mode = 2'(m);
        span = dw_tiles(l, m) * 32;
        env.run_layer(l, $sformatf("dw_fault_inject %s load", mode_name[m]));
        chw_tb_mon_pkg::measuring = m == 0;
        for (int k = 0; k < 4 * flips_of[m] && !env.axil.dead; k++) begin
          chw_job j;
          int prior[5];
          int later[5];
          int faults;
          int fault_modes[$];
          bit [31:0] fault_tiles[$];
          int executions_before;
          int lane;
          int kind;
          int bit_index;
          int delay;
          int wrong;
          bit ok;
          bit hit;
          kind = k % 4;
          lane = $urandom_range(0, m == 2 ? 23 : 31);
          bit_index = $urandom_range(0, chw_tb_dw_pkg::WIDTH[kind] - 1);
          read_counters(prior);
          chw_tb_mon_pkg::measured_wrong_words.delete();
          executions_before = chw_tb_mon_pkg::executions;
          submit_layer(l, $sformatf("dw_fault_inject %s %0d", mode_name[m], k), j);
          wait_first_tile(executions_before, ok);
          if (!ok) break;
          delay = $urandom_range(4, span);
          env.cycles(delay);
          dw_flip(lane, chw_tb_dw_pkg::dw_flip_kind_e'(kind), bit_index);
          env.collect(j);
          read_counters(later);
          pop_faults(faults, fault_modes, fault_tiles);
          injected[m][kind]++;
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
                             "dw DUAL %s lane %0d bit %0d: mismatches +%0d, replays +%0d, records %0d",
                             kind_name[kind],
                             lane,
                             bit_index,
                             later[0] - prior[0],
                             later[2] - prior[2],
                             faults
                             ));
              chw_log::check(later[3] == prior[3] && later[4] == prior[4], $sformatf(
                             "dw DUAL %s lane %0d: one flip escalated or was uncorrectable",
                             kind_name[kind],
                             lane
                             ));
            end
            default: begin
              hit = later[1] != prior[1];
              chw_log::check(later[0] == prior[0] && later[2] == prior[2] && later[4] == prior[4],
                             $sformatf(
                             "dw TRIPLE %s lane %0d bit %0d: mismatches +%0d, replays +%0d",
                             kind_name[kind],
                             lane,
                             bit_index,
                             later[0] - prior[0],
                             later[2] - prior[2]
                             ));
            end
          endcase
          if (hit) effect[m][kind]++;
          $display("  dw flip %0d %s int8 %s lane %0d bit %0d after %0d cycles: %s, wrong %0d", k,
                   mode_name[m], kind_name[kind], lane, bit_index, delay,
                   hit ? "effect" : "no effect", wrong);
        end
        chw_tb_mon_pkg::measuring = 0;
        if (m == 0) begin
          chw_job j;
          submit_layer(l, "dw_fault_inject PERF clean", j);
          env.collect(j);
        end
        store_and_check(l, $sformatf("dw_fault_inject %s", mode_name[m]));
      end
      $display("%s results (%0d PERF and %0d DUAL and TRIPLE flips per class)", name, flips_of[0],
               flips_of[1]);
      for (int m = 0; m < 3; m++) begin
        if (!mode_mask[m]) continue;
        for (int c = 0; c < 4; c++)
          $display("  %7s %12s flips %3d effect %3d wrong %0d", mode_name[m], kind_name[c],
                   injected[m][c], effect[m][c], wrong_sum[m][c]);
      end
      if (mode_mask[0])
        for (int c = 0; c < 4; c++) begin
          real lo;
          real hi;
          wilson(effect[0][c], injected[0][c], lo, hi);
          $display(
              "  PERF vulnerability of the depthwise %s register: %0d of %0d, %0.3f (95%% interval %0.3f to %0.3f)",
              kind_name[c], effect[0][c], injected[0][c],
              injected[0][c] > 0 ? real'(effect[0][c]) / injected[0][c] : 0.0, lo, hi);
        end
    endtask
  endclass

  // The depthwise flips of dw_fault_inject in campaign numbers
  class test_dw_fault_campaign extends test_dw_fault_inject;
    function new(chw_env env);
      super.new(env);
      name = "dw_fault_campaign";
      default_flips = '{200, 50};
    endfunction

    // Take one tile column of exactly the channels that fill every lane of the mode, so that a
    // job costs few cycles beyond its flip
    virtual function chw_layer_cfg flip_layer(int mode);
      return dw_layer(0, 2, 32, dw_channels(mode), 2);
    endfunction
  endclass

  // Bit flips in the lane control copies of the depthwise stream, in DUAL and TRIPLE
  class test_dw_stream_flip extends chw_dw_test;
    function new(chw_env env);
      super.new(env, "dw_stream_flip");
    endfunction

    task run();
      bit alive;
      int per_mode;
      int copies[$];
      int injected[3];
      int effect[3];
      up(alive);
      if (!alive) return;
      if (!$value$plusargs("injections=%d", per_mode)) per_mode = 24;

      // Find the two control registers of every copy
      foreach (chw_tb_keep_pkg::paths[i]) begin
        if (path_has(chw_tb_keep_pkg::paths[i], "u_stream.g_ctl_copy[")) copies.push_back(i);
      end
      chw_log::check(copies.size() == 2 * chw_dw_pkg::DW_CTL_COPIES, $sformatf(
                     "dw_stream_flip: %0d lane control registers found, expected %0d",
                     copies.size(), 2 * chw_dw_pkg::DW_CTL_COPIES));
      if (copies.size() == 0) return;
      chw_tb_dw_pkg::ctl_flips = 1'b1;

      for (int m = 1; m < 3 && !env.axil.dead; m++) begin
        chw_layer_cfg l;
        int span;
        l = dw_layer(m == 1, 8, 40, 32, 2);
        l.min_mode = 2'(m);
        span = dw_tiles(l, m) * 32;
        env.run_layer(l, $sformatf("dw_stream_flip %s load", mode_name[m]));
        for (int k = 0; k < per_mode && !env.axil.dead; k++) begin
          chw_job j;
          int prior[5];
          int later[5];
          int faults;
          int fault_modes[$];
          bit [31:0] fault_tiles[$];
          int executions_before;
          int reg_index;
          int bit_index;
          bit ok;
          bit hit;
          reg_index = copies[$urandom_range(0, copies.size() - 1)];
          bit_index = $urandom_range(0, chw_tb_keep_pkg::widths[reg_index] - 1);
          read_counters(prior);
          executions_before = chw_tb_mon_pkg::executions;
          submit_layer(l, $sformatf("dw_stream_flip %s %0d", mode_name[m], k), j);
          wait_first_tile(executions_before, ok);
          if (!ok) break;
          env.cycles($urandom_range(4, span));
          for (int w = 0; w < span && !chw_tb_dw_pkg::streaming; w++) env.cycles(1);
          @(negedge env.sys.clk);
          chw_tb_keep_pkg::flip_index.delete();
          chw_tb_keep_pkg::flip_bits.delete();
          chw_tb_keep_pkg::flip_index.push_back(reg_index);
          chw_tb_keep_pkg::flip_bits.push_back(bit_index);
          ->chw_tb_keep_pkg::kick;
          #1;
          chw_tb_keep_pkg::flip_index.delete();
          env.collect(j);
          read_counters(later);
          pop_faults(faults, fault_modes, fault_tiles);
          injected[m]++;
          if (m == 1) begin
            hit = later[0] != prior[0] || later[2] != prior[2];
            chw_log::check(!hit || (later[2] > prior[2] && faults > 0), $sformatf(
                           "dw_stream_flip DUAL %s bit %0d: mismatches +%0d, replays +%0d, records %0d",
                           chw_tb_keep_pkg::paths[reg_index], bit_index, later[0] - prior[0],
                           later[2] - prior[2], faults));
            chw_log::check(later[3] == prior[3] && later[4] == prior[4], $sformatf(
                           "dw_stream_flip DUAL %s bit %0d: one flip escalated or was uncorrectable",
                           chw_tb_keep_pkg::paths[reg_index], bit_index));
          end else begin
            hit = later[1] != prior[1];
            chw_log::check(later[0] == prior[0] && later[2] == prior[2] && later[4] == prior[4],
                           $sformatf("dw_stream_flip TRIPLE %s bit %0d: mismatches +%0d, replays +%0d",
                                     chw_tb_keep_pkg::paths[reg_index], bit_index,
                                     later[0] - prior[0], later[2] - prior[2]));
          end
          if (hit) effect[m]++;
          $display("  dw_stream_flip %s %s bit %0d: %s", mode_name[m],
                   chw_tb_keep_pkg::paths[reg_index], bit_index, hit ? "effect" : "no effect");
        end
        store_and_check(l, $sformatf("dw_stream_flip %s", mode_name[m]));
      end
      $display("dw_stream_flip results: DUAL %0d flips, %0d detected and replayed; TRIPLE %0d flips, %0d voted",
               injected[1], effect[1], injected[2], effect[2]);
    endtask
  endclass

  // A double-bit error in depthwise weights aborts the job with POISON
  class test_dw_ecc_double extends chw_dw_test;
    function new(chw_env env);
      super.new(env, "dw_ecc_double");
    endfunction

    task run();
      bit alive;
      chw_ram_probe banks[$];
      chw_layer_cfg l;
      chw_job ld;
      chw_job cv;
      int row;
      int flips;
      up(alive);
      if (!alive) return;
      find(72, 6144, banks);
      chw_log::check(banks.size() == 16, $sformatf(
                     "dw_ecc_double: found %0d scratchpad RAM wrappers, expected 16", banks.size()));
      if (banks.size() == 0) return;
      for (int m = 1; m < 3 && !env.axil.dead; m++) begin
        l = dw_layer(0, 8, 12, 40);
        l.min_mode = 2'(m);
        l.choose_pitches(0);
        env.place_layer(l);
        row = (l.wgt_base + 20'd255) / 128;
        flips = 0;
        foreach (banks[i]) flips -= banks[i].flips;
        foreach (banks[i]) banks[i].arm(row, 128'h6);
        ld = new();
        ld.name = "dw_ecc_double load";
        env.add_loads(ld, l);
        env.run_job(ld);
        foreach (banks[i]) begin
          flips += banks[i].flips;
          banks[i].disarm();
        end
        chw_log::check(flips == 16, $sformatf("dw_ecc_double: %0d of 16 bank words corrupted",
                                              flips));
        cv = new();
        cv.name = $sformatf("dw_ecc_double %s", mode_name[m]);
        cv.add_layer(l, 1);
        env.place(cv);
        env.predict(cv);
        cv.exp_status = ST_POISON;
        cv.exp_index = 0;
        cv.addr_in_range = 1;
        cv.addr_lo = 40'(row * 128);
        cv.addr_hi = 40'(row * 128 + 128);
        begin
          bit [1:0] resp;
          bit ok;
          bit [31:0] st;
          bit [31:0] idx;
          bit [39:0] fa;
          env.push(cv, resp);
          env.wait_record(ok, st, idx, fa);
          chw_log::check(ok, "dw_ecc_double: no completion record");
          if (!ok) return;
          env.check_record(cv, st, idx, fa);
        end
        env.forget_job(cv);
        env.axil.wr(REG_CTRL, CTRL_ENABLE | CTRL_RESUME);

        // Overwrite the poisoned words whole, because a partial write keeps their poison
        begin
          chw_job clean;
          byte unsigned zero[];
          bit [39:0] m;
          zero = new[128];
          foreach (zero[i]) zero[i] = 0;
          m = env.alloc_mem(128);
          env.mem_write(m, zero);
          clean = new();
          clean.name = "dw_ecc_double clean";
          clean.add_xfer(env.xfer(0, m, 20'(row * 128), 128, 1, 1, 0, 0, 0, 0), 0);
          env.run_job(clean);
        end
        env.run_layer(l, $sformatf("dw_ecc_double %s rerun", mode_name[m]));
      end
    endtask
  endclass

  // A padded stride-2 depthwise layer whose last TRIPLE tile is partial
  class test_dw_padded_s2_narrow extends chw_dw_test;
    function new(chw_env env);
      super.new(env, "dw_padded_s2_narrow");
    endfunction

    task run();
      bit alive;
      up(alive);
      if (!alive) return;
      env.axil.wr(REG_ALERT_HOLDOFF, 32'd100);
      for (int m = 0; m < 3 && !env.axil.dead; m++) begin
        chw_layer_cfg l;
        chw_job j;
        chw_pkg::tile_tag_t last;
        int executions_before;
        string tag;
        tag = $sformatf("dw_padded_s2_narrow from %s", mode_name[m]);
        l = dw_layer(1, 9, 42, m == 1 ? 20 : 36, 0, 1, 1, 1, 0);
        l.min_mode = 2'(m);
        env.run_layer(l, {tag, " load"});
        executions_before = chw_tb_mon_pkg::executions;
        if (m < 2)
          fork
            alert_after_tiles(executions_before, 3, 20000);
          join_none
        submit_layer(l, tag, j);
        env.collect(j);
        env.sys.rad_alert <= 1'b0;
        last = chw_tb_mon_pkg::history[chw_tb_mon_pkg::history.size()-1];
        chw_log::check(last.mode == chw_pkg::MODE_TRIPLE && last.pixels < 16 && last.channels < 8,
                       $sformatf(
                       "%s: last tile mode %0d, %0d pixels, %0d channels; expected a partial TRIPLE tile",
                       tag,
                       last.mode,
                       last.pixels,
                       last.channels
                       ));
        store_and_check(l, tag);
        env.cycles(500);
      end
    endtask
  endclass

  // Share of peak depthwise MACs on a resident 56x56, 64-channel layer
  class test_dw_perf extends chw_dw_test;
    function new(chw_env env);
      super.new(env, "dw_perf");
    endfunction

    task run();
      bit alive;
      chw_layer_cfg l;
      chw_job ld;
      chw_job cv;
      bit [31:0] layer_cycles;
      longint unsigned tb_cycles;
      longint unsigned macs;
      real peak;
      up(alive);
      if (!alive) return;
      env.axi.profile("fast");
      l = dw_layer(0, 56, 56, 64);
      l.choose_pitches(0);
      env.place_layer(l);
      ld = new();
      ld.name = "dw_perf load";
      env.add_loads(ld, l);
      env.run_job(ld);
      chw_log::note($sformatf("dw_perf: %s", l.describe()));

      // Time a job holding only the layer
      cv = new();
      cv.name = "dw_perf layer";
      cv.add_layer(l, 1);
      env.place(cv);
      env.predict(cv);
      begin
        bit [1:0] resp;
        bit ok;
        bit [31:0] st;
        bit [31:0] idx;
        bit [39:0] fa;
        env.axi.ar_seen = 0;
        env.push(cv, resp);
        env.wait_record(ok, st, idx, fa);
        tb_cycles = env.irq_cycle - env.axi.first_ar_cycle;
        chw_log::check(ok, "dw_perf: no completion record");
        if (!ok) return;
        env.check_record(cv, st, idx, fa);
      end
      env.axil.rd(REG_PERF_LAYER_CYCLES, layer_cycles);
      macs = longint'(l.out_h) * l.out_w * l.c_out * 9;
      peak = real'(macs) / 288.0;
      chw_log::note($sformatf(
                    "dw_perf: %0d MACs, %0.0f cycles at 288 MACs per cycle; PERF_LAYER_CYCLES %0d (%0.1f%% of peak), testbench count from the first descriptor read to o_irq %0d (%0.1f%%)",
                    macs,
                    peak,
                    layer_cycles,
                    100.0 * peak / real'(layer_cycles == 0 ? 1 : layer_cycles),
                    tb_cycles,
                    100.0 * peak / real'(tb_cycles == 0 ? 1 : tb_cycles)
                    ));
      chw_log::check(layer_cycles != 0 && layer_cycles <= tb_cycles, $sformatf(
                     "dw_perf: PERF_LAYER_CYCLES %0d against the testbench count %0d",
                     layer_cycles,
                     tb_cycles
                     ));
      store_and_check(l, "dw_perf");
    endtask
  endclass

  // Depthwise cases from onnxruntime on the design
  class test_dw_onnx extends test_onnx;
    function new(chw_env env);
      super.new(env, 0);
      name = "dw_onnx";
      lists.delete();
      lists.push_back("cases_dw.lst");
    endfunction
  endclass


  // Return a test of the depthwise, reduced build or fault campaign files
  function automatic chw_test create_dw_min(string name, chw_env env);
    test_dw_random t_dw_random;
    test_dw_network t_dw_network;
    test_dw_alert t_dw_alert;
    test_dw_escalate t_dw_escalate;
    test_dw_replay t_dw_replay;
    test_dw_fault_inject t_dw_fault_inject;
    test_dw_stream_flip t_dw_stream_flip;
    test_dw_ecc_double t_dw_ecc_double;
    test_dw_padded_s2_narrow t_dw_padded_s2_narrow;
    test_dw_perf t_dw_perf;
    test_dw_onnx t_dw_onnx;
    test_min_random t_min_random;
    test_min_modes t_min_modes;
    test_min_refused t_min_refused;
    test_min_xfer_int4 t_min_xfer_int4;
    test_min_int4_out t_min_int4_out;
    test_fault_campaign t_fault_campaign;
    test_dw_fault_campaign t_dw_fault_campaign;
    test_feed_mode_flip t_feed_mode_flip;
    case (name)
      "dw_random": begin
        t_dw_random = new(env);
        return t_dw_random;
      end
      "dw_network": begin
        t_dw_network = new(env);
        return t_dw_network;
      end
      "dw_alert": begin
        t_dw_alert = new(env);
        return t_dw_alert;
      end
      "dw_escalate": begin
        t_dw_escalate = new(env);
        return t_dw_escalate;
      end
      "dw_replay": begin
        t_dw_replay = new(env);
        return t_dw_replay;
      end
      "dw_fault_inject": begin
        t_dw_fault_inject = new(env);
        return t_dw_fault_inject;
      end
      "dw_stream_flip": begin
        t_dw_stream_flip = new(env);
        return t_dw_stream_flip;
      end
      "dw_ecc_double": begin
        t_dw_ecc_double = new(env);
        return t_dw_ecc_double;
      end
      "dw_padded_s2_narrow": begin
        t_dw_padded_s2_narrow = new(env);
        return t_dw_padded_s2_narrow;
      end
      "dw_perf": begin
        t_dw_perf = new(env);
        return t_dw_perf;
      end
      "dw_onnx": begin
        t_dw_onnx = new(env);
        return t_dw_onnx;
      end
      "min_random": begin
        t_min_random = new(env);
        return t_min_random;
      end
      "min_modes": begin
        t_min_modes = new(env);
        return t_min_modes;
      end
      "min_refused": begin
        t_min_refused = new(env);
        return t_min_refused;
      end
      "min_xfer_int4": begin
        t_min_xfer_int4 = new(env);
        return t_min_xfer_int4;
      end
      "min_int4_out": begin
        t_min_int4_out = new(env);
        return t_min_int4_out;
      end
      "fault_campaign": begin
        t_fault_campaign = new(env);
        return t_fault_campaign;
      end
      "dw_fault_campaign": begin
        t_dw_fault_campaign = new(env);
        return t_dw_fault_campaign;
      end
      "feed_mode_flip": begin
        t_feed_mode_flip = new(env);
        return t_feed_mode_flip;
      end
      default: return null;
    endcase
  endfunction
