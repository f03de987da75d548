// Reduced build tests

  // Random layers in PERF and DUAL, with TRIPLE requests taken as DUAL. INT4 outputs are
  // left to test_min_int4_out.
  class test_min_random extends chw_test;
    function new(chw_env env);
      super.new(env, "min_random");
    endfunction

    task run();
      bit alive;
      int n;
      int i;
      int asked[3];
      string profiles[3] = '{"fast", "default", "slow"};
      up(alive);
      if (!alive) return;
      if (!$value$plusargs("layers=%d", n)) n = 12;
      i = 0;
      while (i < n && !env.axil.dead) begin
        chw_job jobs[$];
        int group;
        bit refused;

        // Queue one to three jobs, then collect their records in order
        group = $urandom_range(1, 3);
        env.axi.profile(profiles[$urandom_range(0, 2)]);
        refused = 0;
        for (int g = 0; g < group && i < n; g++) begin
          chw_layer_cfg l;
          chw_job j;
          l = new();
          l.layer_id = 16'(i);
          l.fmt_allowed[1] = 0;
          if (!l.randomize() with {int4 == 0;} || !l.post_drawn) begin
            chw_log::check(0, $sformatf(
                           "min_random: layer %0d refused by the solver, so the test stops", i));
            refused = 1;
            break;
          end
          l.min_mode = 2'(i % 3);
          asked[i%3]++;
          l.pad_value = 8'($urandom);
          l.choose_params();
          j = env.layer_job(l, $sformatf("min_random %0d", i));
          env.submit(j);
          jobs.push_back(j);
          i++;
        end
        foreach (jobs[k]) env.collect(jobs[k]);
        if (refused) return;
        env.check_memory($sformatf("min_random up to %0d", i - 1));
      end

      // Check that no tile ran in TRIPLE and that DUAL was used
      chw_log::check(chw_tb_mon_pkg::tiles_by_mode[2] == 0, $sformatf(
                     "min_random: %0d tiles ran in TRIPLE on a build without it",
                     chw_tb_mon_pkg::tiles_by_mode[2]
                     ));
      chw_log::check(chw_tb_mon_pkg::tiles_by_mode[1] > 0, "min_random: no tile ran in DUAL");
      chw_log::note($sformatf(
                    "min_random: MIN_MODE 0, 1 and 2 asked by %0d, %0d and %0d layers; tiles PERF %0d, DUAL %0d",
                    asked[0],
                    asked[1],
                    asked[2],
                    chw_tb_mon_pkg::tiles_by_mode[0],
                    chw_tb_mon_pkg::tiles_by_mode[1]
                    ));
    endtask
  endclass

  // TRIPLE requests saturating at DUAL, and the capability bits
  class test_min_modes extends test_modes;
    function new(chw_env env);
      super.new(env);
      name = "min_modes";
    endfunction

    // Write a mode register and check the value it keeps
    task check_mode_reg(bit [11:0] addr, string reg_name, bit [1:0] value);
      bit [31:0] v;
      env.axil.wr(addr, 32'(value));
      env.axil.rd(addr, v);
      chw_log::check(v[1:0] == env.model.mode_stored(value), $sformatf(
                     "min_modes: %s written %0d reads %0d, expected %0d",
                     reg_name,
                     value,
                     v[1:0],
                     env.model.mode_stored(value)
                     ));
    endtask

    // Run a layer and check that its tiles ran in DUAL only
    task run_dual(chw_layer_cfg l, string tag);
      int earlier[3];
      earlier = chw_tb_mon_pkg::tiles_by_mode;
      run_watched(l, tag, env.model.min_mode_taken(2));
      chw_log::check(chw_tb_mon_pkg::tiles_by_mode[2] == earlier[2] &&
                     chw_tb_mon_pkg::tiles_by_mode[1] > earlier[1], $sformatf(
                     "%s: tiles PERF +%0d, DUAL +%0d, TRIPLE +%0d, expected DUAL only",
                     tag,
                     chw_tb_mon_pkg::tiles_by_mode[0] - earlier[0],
                     chw_tb_mon_pkg::tiles_by_mode[1] - earlier[1],
                     chw_tb_mon_pkg::tiles_by_mode[2] - earlier[2]
                     ));
    endtask

    task run();
      bit alive;
      bit [31:0] v;
      bit [31:0] caps;
      chw_layer_cfg l;
      up(alive);
      if (!alive) return;

      // Capability bits and reset values
      env.axil.rd(REG_CAPS, caps);
      chw_log::check(caps[10:0] == env.model.caps_build()[10:0] && caps[23:20] == 4'd8,
                     $sformatf("min_modes: CAPS reads 0x%08h, build fields expected 0x%03h",
                               caps, env.model.caps_build()[10:0]));
      env.axil.rd(REG_ALERT_MODE, v);
      chw_log::check(v[1:0] == env.model.alert_mode_reset(), $sformatf(
                     "min_modes: ALERT_MODE resets to %0d, expected %0d",
                     v[1:0],
                     env.model.alert_mode_reset()
                     ));

      // Mode registers keep DUAL for a TRIPLE request
      for (int value = 0; value < 4; value++) begin
        check_mode_reg(REG_MODE_FLOOR, "MODE_FLOOR", 2'(value));
        check_mode_reg(REG_ALERT_MODE, "ALERT_MODE", 2'(value));
      end

      // MODE_FLOOR written as TRIPLE
      env.axil.wr(REG_MODE_FLOOR, 32'd2);
      run_dual(plain_layer(3, 3, 0, 10, 11, 20, 40, 0, 0, 1, 1, 1, 1), "min_modes MODE_FLOOR 2");
      env.axil.wr(REG_MODE_FLOOR, 32'd0);

      // MIN_MODE of TRIPLE in the descriptor
      l = plain_layer(3, 3, 1, 14, 13, 24, 36, 0, 0, 1, 1, 1, 1);
      l.min_mode = 2'd2;
      run_dual(l, "min_modes MIN_MODE 2");

      // Alert in mid-layer with ALERT_MODE written as TRIPLE
      env.axil.wr(REG_ALERT_MODE, 32'd2);
      env.axil.wr(REG_ALERT_HOLDOFF, 32'd200);
      fork
        begin
          int executions_before;
          executions_before = chw_tb_mon_pkg::executions;
          wait (chw_tb_mon_pkg::executions != executions_before &&
                chw_tb_mon_pkg::history.size() >= 3);
          env.sys.rad_alert <= 1'b1;
          env.cycles(2500);
          env.sys.rad_alert <= 1'b0;
        end
      join_none
      begin
        int earlier[3];
        earlier = chw_tb_mon_pkg::tiles_by_mode;
        run_watched(plain_layer(3, 3, 0, 24, 24, 32, 64, 0, 0, 1, 1, 1, 1),
                    "min_modes alert in mid-layer", env.model.min_mode_taken(2));
        chw_log::check(chw_tb_mon_pkg::tiles_by_mode[2] == earlier[2] &&
                       chw_tb_mon_pkg::tiles_by_mode[1] > earlier[1] &&
                       chw_tb_mon_pkg::tiles_by_mode[0] > earlier[0], $sformatf(
                       "min_modes alert: tiles PERF +%0d, DUAL +%0d, TRIPLE +%0d, expected PERF then DUAL",
                       chw_tb_mon_pkg::tiles_by_mode[0] - earlier[0],
                       chw_tb_mon_pkg::tiles_by_mode[1] - earlier[1],
                       chw_tb_mon_pkg::tiles_by_mode[2] - earlier[2]
                       ));
      end
      env.axil.rd(REG_CNT_MISMATCH, v);
      chw_log::check(v == 0, $sformatf("min_modes: CNT_MISMATCH reads %0d with no injected fault",
                                       v));
    endtask
  endclass

  // INT4 and depthwise descriptors refused by the reduced build
  class test_min_refused extends chw_test;
    function new(chw_env env);
      super.new(env, "min_refused");
    endfunction

    // Run a job whose last descriptor the model must refuse
    task run_refused(chw_job j, string what);
      j.name = {"min_refused ", what};
      env.place(j);
      env.predict(j);
      chw_log::check(j.exp_status == ST_DESC_ERROR && j.exp_index == j.descs.size() - 1,
                     $sformatf("%s: the model expects status %0d at index %0d", j.name,
                               j.exp_status, j.exp_index));
      begin
        bit [1:0] resp;
        bit ok;
        bit [31:0] st;
        bit [31:0] idx;
        bit [39:0] fa;
        env.push(j, resp);
        chw_log::check(resp == 2'b00, $sformatf("%s: JOB_PUSH returned response %0d", j.name,
                                                resp));
        env.wait_record(ok, st, idx, fa);
        chw_log::check(ok, $sformatf("%s: no completion record", j.name));
        if (!ok) return;
        env.check_record(j, st, idx, fa);
      end
      env.forget_job(j);
      env.axil.wr(REG_CTRL, CTRL_ENABLE | CTRL_RESUME);
    endtask

    task run();
      bit alive;
      up(alive);
      if (!alive) return;
      chw_log::check(!env.model.has_int4 && !env.model.has_dw && !env.model.has_triple,
                     "min_refused: the model does not hold the reduced build's options");
      for (int i = 0; i < 3 && !env.axil.dead; i++) begin
        chw_layer_cfg l;
        chw_job j;

        // INT4 convolution, odd and even channel counts
        l = plain_layer(3, 3, i % 2, 7, 9, i == 0 ? 5 : 16, 12, 1, 0, 1, 1, 1, 1);
        l.choose_pitches(1);
        env.place_layer(l);
        j = new();
        env.add_loads(j, l);
        j.add_layer(l, 1);
        run_refused(j, $sformatf("INT4 CONV %0d", i));

        // Depthwise convolution, stride 1 and 2
        l = plain_layer(3, 3, i % 2, 8, 10, 12 + 8 * i, 12 + 8 * i, 0, 0, 1, 1, 1, 1);
        l.depthwise = 1;
        l.choose_pitches(1);
        env.place_layer(l);
        j = new();
        env.add_loads(j, l);
        j.add_layer(l, 1);
        run_refused(j, $sformatf("DWCONV %0d", i));
      end

      // A plain layer runs after the refusals
      env.run_layer(plain_layer(3, 3, 1, 9, 9, 16, 24, 0, 0, 1, 1, 1, 1), "min_refused recovery");
    endtask
  endclass

  // The INT4 bit of a transfer is ignored in every build
  class test_min_xfer_int4 extends chw_test;
    function new(chw_env env);
      super.new(env, "min_xfer_int4");
    endfunction

    task run();
      bit alive;
      up(alive);
      if (!alive) return;
      for (int i = 0; i < 2 && !env.axil.dead; i++) begin
        chw_layer_cfg l;
        chw_job j;
        string tag;
        tag = $sformatf("min_xfer_int4 %0d", i);
        l = plain_layer(3, 3, i, 6, 7, 9, 10, 0, 0, 1, 1, 1, 1);
        j = env.layer_job(l, tag);
        foreach (j.descs[k])
        if (j.descs[k].xfer != null) begin
          j.descs[k].freeze();
          j.descs[k].raw[0][7] = 1'b1;
        end
        env.run_job(j);
        env.check_memory(tag);
      end
    endtask
  endclass

  // INT4 outputs of INT8 layers, which no build option removes
  class test_min_int4_out extends chw_test;
    function new(chw_env env);
      super.new(env, "min_int4_out");
    endfunction

    task run();
      bit alive;
      chw_layer_cfg ls[$];
      up(alive);
      if (!alive) return;
      ls.push_back(plain_layer(3, 3, 0, 8, 9, 16, 31, 0, 1, 1, 1, 1, 1));
      ls.push_back(plain_layer(1, 1, 0, 6, 6, 24, 20, 0, 1));
      ls.push_back(plain_layer(3, 3, 1, 10, 12, 30, 14, 0, 1, 1, 1, 0, 1));
      ls[2].min_mode = 2'd1;
      run_layers(ls);
    endtask
  endclass
