// Top-level tests

package chw_tests_pkg;
  import chw_model_pkg::*;
  import chw_repair_model_pkg::*;
  import chw_tb_pkg::*;
  import chw_tb_probe_pkg::*;

  // Base test with layer helpers
  class chw_test;
    chw_env env;
    string  name;

    function new(chw_env env, string name);
      this.env  = env;
      this.name = name;
    endfunction

    virtual task run();
    endtask

    // Bring the block up; returns 0 when it does not answer
    virtual task up(output bit alive);
      env.bring_up();
      alive = !env.axil.dead;
    endtask

    // Return a layer with plain post-processing
    function chw_layer_cfg plain_layer(int kh, int kw, bit s2, int in_h, int in_w, int c_in,
                                       int c_out, bit int4 = 0, int fmt = 0, int pt = 0, int pb = 0,
                                       int pl = 0, int pr = 0);
      chw_layer_cfg l;
      l = new();
      l.kh = 3'(kh);
      l.kw = 3'(kw);
      l.stride2 = s2;
      l.in_h = in_h;
      l.in_w = in_w;
      l.c_in = c_in;
      l.c_out = c_out;
      l.int4 = int4;
      l.out_fmt = 2'(fmt);
      l.pad_top = 2'(pt);
      l.pad_bottom = 2'(pb);
      l.pad_left = 2'(pl);
      l.pad_right = 2'(pr);
      l.pad_value = 8'($urandom);
      l.out_h = (in_h + pt + pb - kh) / (s2 ? 2 : 1) + 1;
      l.out_w = (in_w + pl + pr - kw) / (s2 ? 2 : 1) + 1;
      l.out_zp = byte'($urandom_range(0, 20) - 10);
      l.clamp_lo = -128;
      l.clamp_hi = 127;
      l.layer_id = 16'($urandom);
      l.choose_params();
      return l;
    endfunction

    // Run a list of layers, each in its own job
    task run_layers(chw_layer_cfg ls[$]);
      foreach (ls[i]) begin
        if (env.axil.dead) return;
        env.run_layer(ls[i], $sformatf("%s layer %0d", name, i));
      end
    endtask
  endclass

  // One load, one small convolution, one store
  class test_smoke extends chw_test;
    function new(chw_env env);
      super.new(env, "smoke");
    endfunction

    task run();
      bit alive;
      chw_layer_cfg l;
      chw_job j;
      byte unsigned blob[];
      byte unsigned params[];
      bit [39:0] m;
      int in_bytes;
      int wgt_bytes;
      up(alive);
      if (!alive) return;

      // Lay input, weights and parameters out back to back
      l = plain_layer(3, 3, 0, 8, 8, 16, 16, 0, 0, 1, 1, 1, 1);
      l.in_pitch = 16;
      l.in_row_pitch = 128;
      l.wgt_pitch = 144;
      l.out_pitch = 16;
      l.out_row_pitch = 128;
      l.in_base = 20'h01000;
      in_bytes = 8 * 128;
      wgt_bytes = 16 * 144;
      l.wgt_base = l.in_base + 20'(in_bytes);
      l.param_base = l.wgt_base + 20'(wgt_bytes);
      l.out_base = 20'h03000;
      l.param_bytes(params);
      env.random_bytes(blob, in_bytes + wgt_bytes + params.size());
      foreach (params[i]) blob[in_bytes+wgt_bytes+i] = params[i];
      m = env.alloc_mem(blob.size());
      env.mem_write(m, blob);

      j = new();
      j.name = "smoke";
      j.add_xfer(env.xfer(0, m, l.in_base, blob.size(), 1, 1, 0, 0, 0, 0), 0);
      j.add_layer(l, 1);
      void'(env.add_store(j, l));
      chw_log::note($sformatf("smoke: %s", l.describe()));
      env.run_job(j);
      env.check_memory("smoke");
    endtask
  endclass


  // Self-test passes on an idle block and between jobs, through the registers alone
  class test_selftest_smoke extends chw_test;
    localparam bit [11:0] REG_SELFTEST_CTRL = 12'h0E0;
    localparam bit [11:0] REG_SELFTEST_STATUS = 12'h0E8;
    localparam bit [11:0] REG_SELFTEST_SIG = 12'h0EC;
    localparam bit [11:0] REG_CNT_SELFTEST_FAIL = 12'h09C;
    localparam int PASS_TIMEOUT = 50000;

    function new(chw_env env);
      super.new(env, "selftest_smoke");
    endfunction

    // Return the pass signature from the reference model's generated constants
    function bit [31:0] expected_sig();
      bit [31:0] v = '0;
      for (int s = 0; s < 6; s++) v ^= chw_selftest_sig_pkg::SELFTEST_SIGNATURE[s];
      return v;
    endfunction

    // Wait until SELFTEST_STATUS counts the given passes and check the outcome
    task wait_pass(int passes, string what);
      bit [31:0] st;
      bit [31:0] sig;
      int waited = 0;
      do begin
        env.cycles(100);
        waited += 100;
        env.axil.rd(REG_SELFTEST_STATUS, st);
      end while (int'(st[15:8]) < passes && waited < PASS_TIMEOUT && !env.axil.dead);
      chw_log::note($sformatf("%s: SELFTEST_STATUS 0x%08h after about %0d cycles", what, st, waited));
      chw_log::check(int'(st[15:8]) == passes, $sformatf(
                     "%s: %0d passes counted, expected %0d", what, st[15:8], passes));
      chw_log::check(st[0] && !st[2], $sformatf("%s: pass done and not running", what));
      chw_log::check(!st[3], $sformatf("%s: pass ended without time-out", what));
      chw_log::check(!st[1], $sformatf("%s: pass failed in sub-pass %0d", what, st[6:4]));
      env.axil.rd(REG_SELFTEST_SIG, sig);
      chw_log::check(sig == expected_sig(), $sformatf(
                     "%s: SELFTEST_SIG 0x%08h, expected 0x%08h", what, sig, expected_sig()));
    endtask

    task run();
      bit alive;
      bit [31:0] v;
      chw_layer_cfg l;
      chw_job j;
      up(alive);
      if (!alive) return;

      // Pass on an idle block
      chw_log::note("selftest_smoke: pass on an idle block");
      env.axil.wr(REG_SELFTEST_CTRL, 32'h1);
      env.axil.rd(REG_STATUS, v);
      chw_log::check(v[23], "STATUS.SELFTEST_BUSY during the pass");
      wait_pass(1, "idle pass");
      env.axil.rd(REG_STATUS, v);
      chw_log::check(!v[23], "STATUS.SELFTEST_BUSY clear after the pass");

      // A job after the pass
      chw_log::note("selftest_smoke: a job after the pass");
      l = plain_layer(3, 3, 0, 10, 10, 24, 40, 0, 0, 1, 1, 1, 1);
      env.run_layer(l, "selftest_smoke after a pass");

      // A job pushed while a pass runs waits for it
      chw_log::note("selftest_smoke: a job pushed during a pass");
      env.axil.wr(REG_SELFTEST_CTRL, 32'h1);
      l = plain_layer(3, 3, 1, 12, 12, 16, 32, 0, 0, 1, 1, 1, 1);
      j = env.layer_job(l, "selftest_smoke pushed during a pass");
      env.submit(j);
      env.collect(j);
      env.check_memory("selftest_smoke pushed during a pass");
      wait_pass(2, "pass with a job pushed");

      // A pass requested while a job runs follows it
      chw_log::note("selftest_smoke: a pass requested while a job runs");
      l = plain_layer(1, 1, 0, 16, 16, 32, 48);
      j = env.layer_job(l, "selftest_smoke during a job");
      env.submit(j);
      env.axil.wr(REG_SELFTEST_CTRL, 32'h1);
      env.collect(j);
      env.check_memory("selftest_smoke during a job");
      wait_pass(3, "pass after a job");

      // Nothing was reported as a fault
      env.axil.rd(REG_CNT_SELFTEST_FAIL, v);
      chw_log::check(v == 0, $sformatf("CNT_SELFTEST_FAIL %0d after clean passes", v));
      env.axil.rd(REG_MODE_FLOOR, v);
      chw_log::check(v == 0, $sformatf("MODE_FLOOR %0d after clean passes", v));
      env.axil.rd(REG_STATUS, v);
      chw_log::check(v[19:16] == 0, "no fault record after clean passes");
    endtask
  endclass

  // Random layers under random memory timing
  class test_random_layers extends chw_test;
    function new(chw_env env);
      super.new(env, "random_layers");
    endfunction

    // Return a random layer, or null where the solver refuses it
    function chw_layer_cfg random_layer(int id);
      chw_layer_cfg l;
      l = new();
      l.layer_id = 16'(id);
      if (!l.randomize() || !l.post_drawn) begin
        chw_log::check(0, $sformatf(
                       "random_layers: layer %0d refused by the solver, so the test stops", id));
        return null;
      end
      l.pad_value = 8'($urandom);
      l.choose_params();
      return l;
    endfunction

    task run();
      bit alive;
      int n;
      int i;
      string profiles[3] = '{"fast", "default", "slow"};
      up(alive);
      if (!alive) return;
      if (!$value$plusargs("layers=%d", n)) n = 16;
      i = 0;
      while (i < n && !env.axil.dead) begin
        chw_job jobs[$];
        chw_layer_cfg l;
        int group;

        // Queue one to four jobs back to back, then collect their records in order
        group = $urandom_range(1, 4);
        env.axi.profile(profiles[$urandom_range(0, 2)]);
        l = null;
        for (int g = 0; g < group && i < n; g++) begin
          chw_job j;
          l = random_layer(i);
          if (l == null) break;
          j = env.layer_job(l, $sformatf("random_layers %0d", i));
          env.submit(j);
          jobs.push_back(j);
          i++;
        end
        foreach (jobs[k]) env.collect(jobs[k]);
        if (l == null) return;
        env.check_memory($sformatf("random_layers up to %0d", i - 1));
      end
    endtask
  endclass

  // Random 3-D transfers in and out
  class test_random_xfer extends chw_test;
    function new(chw_env env);
      super.new(env, "random_xfer");
    endfunction

    task run();
      bit alive;
      int n;
      up(alive);
      if (!alive) return;
      if (!$value$plusargs("xfers=%d", n)) n = 24;
      for (int i = 0; i < n && !env.axil.dead; i++) begin
        chw_xfer_cfg ld;
        chw_xfer_cfg st;
        chw_job j;
        byte unsigned b[];
        ld = new();
        if (!ld.randomize() with {store == 0;}) chw_log::check(0, "transfer randomization failed");
        env.random_bytes(b, 40000);
        env.mem_write(ld.mem_addr, b);
        st = new();
        if (!st.randomize() with {
              store == 1;
              spad_lo == ld.spad_lo;
            })
          chw_log::check(0, "transfer randomization failed");
        st.mem_addr = ld.mem_addr + 40'h20_0000 + 40'($urandom_range(0, 31));
        env.axi.profile(i % 3 == 0 ? "slow" : "default");
        j = new();
        j.name = $sformatf("random_xfer %0d", i);
        j.add_xfer(ld, 0);
        j.add_xfer(st, 1);
        chw_log::note($sformatf("%s: %s; %s", j.name, ld.describe(), st.describe()));
        env.run_job(j);
        env.check_memory(j.name);
      end
    endtask
  endclass

  // INT4 operands with odd channel counts
  class test_int4_odd extends chw_test;
    function new(chw_env env);
      super.new(env, "int4_odd");
    endfunction

    task run();
      bit alive;
      chw_layer_cfg ls[$];
      int c[6] = '{1, 3, 5, 15, 33, 63};
      up(alive);
      if (!alive) return;
      foreach (c[i]) begin
        chw_layer_cfg l;
        l = plain_layer(3, 3, i % 2, 7, 9, c[i], 2 * i + 3, 1, i % 2, 1, 1, 1, 1);
        l.pad_value = 8'h0a + 8'(i);
        ls.push_back(l);
      end
      ls.push_back(plain_layer(1, 1, 0, 6, 6, 7, 33, 1, 2));
      ls.push_back(plain_layer(5, 5, 1, 11, 11, 9, 17, 1, 1, 2, 2, 2, 2));
      run_layers(ls);
    endtask
  endclass

  // Small channel counts
  class test_cin_small extends chw_test;
    function new(chw_env env);
      super.new(env, "cin_small");
    endfunction

    task run();
      bit alive;
      chw_layer_cfg ls[$];
      int c[3] = '{1, 3, 12};
      up(alive);
      if (!alive) return;
      foreach (c[i]) begin
        ls.push_back(plain_layer(1, 1, 0, 8, 8, c[i], 32));
        ls.push_back(plain_layer(3, 3, 0, 10, 10, c[i], 40, 0, 0, 1, 1, 1, 1));
        ls.push_back(plain_layer(7, 7, 1, 19, 19, c[i], 24, 0, 0, 3, 3, 3, 3));
      end
      run_layers(ls);
    endtask
  endclass

  // Every kernel size, both strides and padding on each side
  class test_kernel_sweep extends chw_test;
    function new(chw_env env);
      super.new(env, "kernel_sweep");
    endfunction

    task run();
      bit alive;
      chw_layer_cfg ls[$];
      up(alive);
      if (!alive) return;
      for (int k = 1; k <= 7; k++)
        for (int s = 0; s < 2; s++) ls.push_back(plain_layer(k, k, s, k + 6, k + 5, 5 + k, 20 + k));
      for (int side = 0; side < 5; side++) begin
        int p[4] = '{0, 0, 0, 0};
        if (side < 4) p[side] = 1 + side % 3;
        else p = '{3, 3, 3, 3};
        ls.push_back(plain_layer(5, 5, side % 2, 9, 10, 6, 33, 0, 0, p[0], p[1], p[2], p[3]));
      end
      ls.push_back(plain_layer(7, 3, 1, 12, 9, 4, 17, 0, 0, 3, 2, 1, 0));
      ls.push_back(plain_layer(2, 6, 0, 5, 13, 8, 9, 0, 0, 0, 1, 2, 3));
      run_layers(ls);
    endtask
  endclass

  // Max and average pooling of each size and stride
  class test_pool extends chw_test;
    function new(chw_env env);
      super.new(env, "pool");
    endfunction

    task run();
      bit alive;
      chw_layer_cfg ls[$];
      up(alive);
      if (!alive) return;
      for (int kind = 1; kind <= 2; kind++)
        for (int size3 = 0; size3 < 2; size3++)
          for (int ps2 = 0; ps2 < 2; ps2++) begin
            chw_layer_cfg l;
            l = plain_layer(3, 3, 0, 11, 13, 8, 40, (kind + size3) % 2 == 1 && ps2 == 1, 0, 1, 1, 1,
                            1);
            l.out_fmt = l.int4 ? 2'd1 : 2'd0;
            l.pool = 2'(kind);
            l.pool3 = size3;
            l.pool_stride2 = ps2;
            l.choose_params();
            ls.push_back(l);
          end
      run_layers(ls);
    endtask
  endclass

  // Residual add with clamps
  class test_residual extends chw_test;
    function new(chw_env env);
      super.new(env, "residual");
    endfunction

    task run();
      bit alive;
      chw_layer_cfg ls[$];
      up(alive);
      if (!alive) return;
      for (int i = 0; i < 6; i++) begin
        chw_layer_cfg l;
        l = plain_layer(
            i % 2 ? 3 : 1,
            i % 2 ? 3 : 1,
            0,
            8,
            9,
            16 + i,
            30 + 3 * i,
            0,
            i == 4,
            i % 2,
            i % 2,
            i % 2,
            i % 2
        );
        l.res_en = 1;
        if (i == 2) begin
          l.clamp_lo = 0;
          l.clamp_hi = 6;
        end
        if (i == 3) l.clamp_lo = 0;
        if (i == 5) begin
          l.pool = 1;
          l.pool_stride2 = 1;
        end
        l.choose_params();
        ls.push_back(l);
      end
      run_layers(ls);
    endtask
  endclass

  // Raw INT32 and residual layers with K = 32 while a transfer competes for the banks
  class test_raw_int32 extends chw_test;
    function new(chw_env env);
      super.new(env, "raw_int32");
    endfunction

    task run_contended(chw_layer_cfg l, string tag);
      chw_job j;
      chw_xfer_cfg busy;
      byte unsigned b[];
      bit [39:0] m;
      l.choose_pitches(1);
      env.place_layer(l);
      j = new();
      j.name = tag;
      env.add_loads(j, l);
      j.add_layer(l, 1);

      // Load an unrelated block while the layer computes
      env.random_bytes(b, 24576);
      m = env.alloc_mem(b.size());
      env.mem_write(m, b);
      busy = env.xfer(0, m, 20'h90000 + 20'($urandom_range(0, 63)), 512, 48, 1, 512, 0, 520, 0);
      j.add_xfer(busy, 0);
      void'(env.add_store(j, l));
      chw_log::note($sformatf("%s: %s", tag, l.describe()));
      env.run_job(j);
      env.check_memory(tag);
    endtask

    task run();
      bit alive;
      chw_layer_cfg l;
      up(alive);
      if (!alive) return;
      run_contended(plain_layer(1, 1, 0, 16, 16, 32, 64, 0, 2), "raw_int32 1x1 C32");
      run_contended(plain_layer(2, 2, 0, 17, 17, 8, 96, 0, 2), "raw_int32 2x2 C8");
      run_contended(plain_layer(1, 1, 0, 12, 20, 64, 48, 1, 2), "raw_int32 INT4 1x1 C64");
      l = plain_layer(1, 1, 0, 16, 16, 32, 64, 0, 0);
      l.res_en = 1;
      l.choose_params();
      run_contended(l, "raw_int32 residual 1x1 C32");
    endtask
  endclass

  // Target layer throughput
  class test_perf_target extends chw_test;
    function new(chw_env env);
      super.new(env, "perf_target");
    endfunction

    task run();
      bit alive;
      chw_layer_cfg l;
      byte unsigned in_b[];
      byte unsigned wgt_b[];
      byte unsigned par_b[];
      bit [39:0] in_m;
      bit [39:0] wgt_m;
      bit [39:0] par_m;
      int in_off[4] = '{0, 8, 40, 0};
      int wgt_off[4] = '{0, 24, 8, 56};
      int pitch[6] = '{64, 72, 128, 256, 512, 648};
      int runs;
      int placement;
      int first;
      int count;
      up(alive);
      if (!alive) return;
      env.axi.profile("fast");

      // Take a share of the nine placements, so that the sweep can run as several tests
      if (!$value$plusargs("perf_first=%d", first)) first = 0;
      if (!$value$plusargs("perf_runs=%d", count)) count = 9;
      chw_log::note($sformatf("perf_target: placements %0d to %0d of 0 to 8", first,
                              first + count - 1));

      // Stage the operands once
      l = plain_layer(3, 3, 0, 28, 28, 64, 64, 0, 0, 1, 1, 1, 1);
      l.choose_params(0);
      env.random_bytes(in_b, 28 * 28 * 64);
      env.random_bytes(wgt_b, 64 * 576);
      l.param_bytes(par_b);
      in_m = env.alloc_mem(in_b.size(), 1);
      env.mem_write(in_m, in_b);
      wgt_m = env.alloc_mem(wgt_b.size(), 1);
      env.mem_write(wgt_m, wgt_b);
      par_m = env.alloc_mem(par_b.size(), 1);
      env.mem_write(par_m, par_b);

      runs = 0;
      placement = -1;
      for (int p = 0; p < 6; p++)
        for (int a = 0; a < 4; a++) begin
          chw_job ld;
          chw_job cv;
          chw_job st;
          real pct;
          bit [31:0] cyc;
          longint unsigned tb_cycles;
          if (env.axil.dead) return;
          if (p > 0 && a > 0) continue;
          placement++;
          if (placement < first || placement >= first + count) continue;

          // Place the layer
          l.in_pitch = 16'(pitch[p]);
          l.in_row_pitch = 20'(28 * pitch[p]);
          l.wgt_pitch = 20'd576;
          l.out_pitch = 16'd64;
          l.out_row_pitch = 20'(28 * 64);
          l.in_base = 20'h00000 + 20'(in_off[a]);
          l.wgt_base = l.in_base + 20'(28 * 28 * pitch[p]) + 20'(wgt_off[a]);
          l.param_base = l.wgt_base + 20'(64 * 576 + 64);
          l.out_base = l.param_base + 20'h1000;

          // Load the operands
          ld = new();
          ld.name = $sformatf("perf_target load pitch %0d align %0d/%0d", pitch[p], in_off[a],
                              wgt_off[a]);
          ld.add_xfer(env.xfer(0, in_m, l.in_base, 64, 28, 28, 64, 28 * 64, pitch[p], 28 * pitch[p]
                      ), 0);
          ld.add_xfer(env.xfer(0, wgt_m, l.wgt_base, 576, 64, 1, 576, 0, 576, 0), 1);
          ld.add_xfer(env.xfer(0, par_m, l.param_base, par_b.size(), 1, 1, 0, 0, 0, 0), 1);
          env.run_job(ld);

          // Time a job holding only the layer
          cv = new();
          cv.name = $sformatf("perf_target conv pitch %0d align %0d/%0d", pitch[p], in_off[a],
                              wgt_off[a]);
          cv.add_layer(l, 1);
          env.place(cv);
          cv.exp_status = ST_OK;
          cv.exp_index  = 0;
          void'(env.model.conv(l, runs > 0));
          env.cov.sample_layer(l, 0);
          begin
            bit [1:0] resp;
            bit ok;
            bit [31:0] s;
            bit [31:0] idx;
            bit [39:0] fa;
            env.axi.ar_seen = 0;
            env.push(cv, resp);
            env.wait_record(ok, s, idx, fa);
            tb_cycles = env.irq_cycle - env.axi.first_ar_cycle;
            chw_log::check(ok, $sformatf("%s: no completion record", cv.name));
            if (!ok) return;
            env.check_record(cv, s, idx, fa);
          end
          env.axil.rd(REG_PERF_JOB_CYCLES, cyc);
          pct = 100.0 * 28224.0 / real'(cyc == 0 ? 1 : cyc);
          chw_log::note(
              $sformatf(
              "%s: %0d cycles, %0.1f%% of peak (limit 33205 cycles, 85%%)", cv.name, cyc, pct));
          chw_log::check(cyc != 0 && cyc <= 33205, $sformatf(
                         "%s: %0d cycles is below 85%% of peak", cv.name, cyc));

          // Check the register against the testbench's own count, which ends at o_irq
          chw_log::note($sformatf(
                        "%s: testbench count %0d cycles from the first descriptor read to o_irq",
                        cv.name,
                        tb_cycles
                        ));
          chw_log::check(tb_cycles <= 33205 + 2, $sformatf(
                         "%s: testbench count %0d cycles is below 85%% of peak", cv.name, tb_cycles
                         ));
          chw_log::check(cyc <= tb_cycles + 16 && cyc + 16 >= tb_cycles, $sformatf(
                         "%s: PERF_JOB_CYCLES %0d disagrees with the testbench count %0d",
                         cv.name,
                         cyc,
                         tb_cycles
                         ));
          runs++;

          // Store the outputs and compare
          st = new();
          st.name = $sformatf("perf_target store pitch %0d", pitch[p]);
          void'(env.add_store(st, l));
          env.run_job(st);
          env.check_memory(st.name);
        end
      chw_log::check(runs > 0, "perf_target: no placement in the range asked for");
    endtask
  endclass

  // Bus error on a descriptor read
  class test_err_desc_read extends chw_test;
    function new(chw_env env);
      super.new(env, "err_desc_read");
    endfunction

    task run();
      bit alive;
      up(alive);
      if (!alive) return;
      for (int i = 0; i < 4 && !env.axil.dead; i++) begin
        chw_job j;
        chw_layer_cfg l;
        int bad;
        bit [1:0] resp;
        resp = (i % 2) ? 2'b11 : 2'b10;
        l = plain_layer(1, 1, 0, 4, 4, 8, 8);
        l.choose_pitches(0);
        env.place_layer(l);
        j = new();
        j.name = $sformatf("err_desc_read %0d", i);
        env.add_loads(j, l);
        j.add_layer(l, 1);
        void'(env.add_store(j, l));
        bad = (i < 2) ? 0 : $urandom_range(1, j.descs.size() - 1);
        env.place(j);
        env.predict(j);
        j.exp_status = ST_BUS_ERROR;
        j.exp_index = bad;
        j.addr_from_bus = 1;
        env.axi.clear_errors();
        begin
          chw_err_rule r;
          r = new(0, j.addr + 40'(64 * bad), j.addr + 40'(64 * bad + 64), resp);
          env.axi.rules.push_back(r);
        end
        submit(j);
        env.axi.clear_errors();
        env.check_memory(j.name);
      end
      env.run_layer(plain_layer(3, 3, 0, 6, 6, 8, 8, 0, 0, 1, 1, 1, 1), "err_desc_read recovery");
    endtask

    task submit(chw_job j);
      bit [1:0] resp;
      bit ok;
      bit [31:0] st;
      bit [31:0] idx;
      bit [39:0] fa;
      env.push(j, resp);
      env.wait_record(ok, st, idx, fa);
      chw_log::check(ok, $sformatf("%s: no completion record", j.name));
      if (!ok) return;
      env.check_record(j, st, idx, fa);
      env.forget_job(j);
      env.axil.wr(REG_CTRL, CTRL_ENABLE | CTRL_RESUME);
    endtask
  endclass

  // Bus error on the reads of a load or the writes of a store
  class test_err_xfer extends chw_test;
    bit on_store;

    function new(chw_env env, bit on_store);
      super.new(env, "err_load");
      this.on_store = on_store;
      if (on_store) name = "err_store";
    endfunction

    task run();
      bit alive;
      up(alive);
      if (!alive) return;
      for (int i = 0; i < 4 && !env.axil.dead; i++) begin
        chw_job j;
        chw_xfer_cfg x;
        byte unsigned b[];
        bit [39:0] m;
        bit [39:0] lo;
        int n;
        env.axi.profile(i % 2 ? "slow" : "default");
        n = 3000 + $urandom_range(0, 2000);
        env.random_bytes(b, n);
        m = env.alloc_mem(n);
        env.mem_write(m, b);
        j = new();
        j.name = $sformatf("%s %0d", name, i);
        j.add_xfer(env.xfer(0, m, 20'h20000 + 20'($urandom_range(0, 31)), n, 1, 1, 0, 0, 0, 0), 0);
        x = env.xfer(1, env.alloc_mem(n), 20'h20000 + 20'($urandom_range(0, 31)), n, 1, 1, 0, 0, 0,
                     0);
        j.add_xfer(x, 1);
        env.place(j);
        env.predict(j);
        j.exp_status = ST_BUS_ERROR;
        j.exp_index = on_store ? 1 : 0;
        j.addr_from_bus = 1;
        env.axi.clear_errors();
        lo = on_store ? x.mem_addr : m;
        lo = lo + 40'($urandom_range(0, n - 1));
        begin
          chw_err_rule r;
          r = new(on_store, lo, lo + 1, (i < 2) ? 2'b10 : 2'b11);
          env.axi.rules.push_back(r);
        end
        begin
          bit [1:0] resp;
          bit ok;
          bit [31:0] st;
          bit [31:0] idx;
          bit [39:0] fa;
          env.push(j, resp);
          env.wait_record(ok, st, idx, fa);
          chw_log::check(ok, $sformatf("%s: no completion record", j.name));
          if (!ok) return;
          env.check_record(j, st, idx, fa);
        end
        env.forget_job(j);
        env.axi.clear_errors();
        env.axil.wr(REG_CTRL, CTRL_ENABLE | CTRL_RESUME);
        env.check_memory(j.name);
      end
      env.run_layer(plain_layer(3, 3, 0, 6, 6, 8, 8, 0, 0, 1, 1, 1, 1), {name, " recovery"});
    endtask
  endclass

  // Descriptor validation
  class test_err_desc extends chw_test;
    function new(chw_env env);
      super.new(env, "err_desc");
    endfunction

    // Corrupt one field of a valid layer descriptor
    function void mutate(chw_desc d, int kind, output string what);
      d.freeze();
      case (kind)
        0: begin
          d.raw[0][3:0] = 4'd0;
          what = "opcode 0";
        end
        1: begin
          d.raw[0][3:0] = 4'd5;
          what = "opcode 5";
        end
        2: begin
          d.raw[0][6:5] = 2'd3;
          what = "MIN_MODE 3";
        end
        3: begin
          d.raw[5][2:0] = 3'd0;
          what = "KH 0";
        end
        4: begin
          d.raw[5][5:3] = 3'd0;
          what = "KW 0";
        end
        5: begin
          d.raw[2][9:0] = 10'd0;
          what = "IN_H 0";
        end
        6: begin
          d.raw[2][25:16] = 10'd0;
          what = "IN_W 0";
        end
        7: begin
          d.raw[4][27:16] = 12'd0;
          what = "C_IN 0";
        end
        8: begin
          d.raw[7][11:0] = 12'd0;
          what = "C_OUT 0";
        end
        9: begin
          d.raw[6][9:0] = d.raw[6][9:0] + 10'd1;
          what = "OUT_H off by one";
        end
        10: begin
          d.raw[6][25:16] = d.raw[6][25:16] - 10'd1;
          what = "OUT_W off by one";
        end
        11: begin
          d.raw[1][2:0] = 3'd4;
          what = "IN_BASE unaligned";
        end
        12: begin
          d.raw[4][2:0] = 3'd2;
          what = "IN_PITCH unaligned";
        end
        13: begin
          d.raw[3][2:0] = 3'd1;
          what = "IN_ROW_PITCH unaligned";
        end
        14: begin
          d.raw[8][2:0] = 3'd4;
          what = "WGT_BASE unaligned";
        end
        15: begin
          d.raw[9][2:0] = 3'd4;
          what = "WGT_PITCH unaligned";
        end
        16: begin
          d.raw[10][2:0] = 3'd4;
          what = "OUT_BASE unaligned";
        end
        17: begin
          d.raw[11][2:0] = 3'd4;
          what = "OUT_PITCH unaligned";
        end
        18: begin
          d.raw[12][2:0] = 3'd4;
          what = "OUT_ROW_PITCH unaligned";
        end
        19: begin
          d.raw[13][2:0] = 3'd4;
          what = "PARAM_BASE unaligned";
        end
        20: begin
          d.raw[14][25:24] = 2'd3;
          what = "OUT_FMT 3";
        end
        21: begin
          d.raw[14][27:26] = 2'd3;
          what = "POOL 3";
        end
        22: begin
          d.raw[14][25:24] = 2'd2;
          d.raw[14][27:26] = 2'd1;
          what = "INT32 with pooling";
        end
        23: begin
          d.raw[14][25:24] = 2'd2;
          d.raw[14][30] = 1'b1;
          what = "INT32 with residual";
        end
        24: begin
          d.raw[14][27:26] = 2'd2;
          d.raw[14][28] = 1'b1;
          what = "3x3 pool on a 2-pixel output";
        end
        25: begin
          d.raw[0][3:0] = 4'd4;
          what = "DWCONV 1x1";
        end
        26: begin
          d.raw[0][3:0] = 4'd15;
          what = "opcode 15";
        end
        default: begin
          d.raw[5][8] = 1'b0;
          d.raw[5][10] = 1'b0;
          d.raw[5][2:0] = 3'd7;
          what = "kernel taller than the padded input";
        end
      endcase
    endfunction

    task run();
      bit alive;
      up(alive);
      if (!alive) return;
      for (int kind = 0; kind < 28 && !env.axil.dead; kind++) begin
        chw_job j;
        chw_layer_cfg l;
        string what;
        bit [31:0] w[16];
        l = plain_layer(1, 1, 0, 2, 3, 8, 8);
        l.choose_pitches(0);
        env.place_layer(l);
        j = new();
        env.add_loads(j, l);
        j.add_layer(l, 1);
        mutate(j.descs[j.descs.size()-1], kind, what);
        j.name = $sformatf("err_desc %s", what);
        j.descs[j.descs.size()-1].words(w);
        if (desc_valid(w))
          chw_log::check(0, $sformatf("%s: the model accepts the mutated descriptor", j.name));
        env.run_job(j);
        chw_log::check(
            j.status == ST_DESC_ERROR && j.fail_addr == j.addr + 40'(64 * (j.descs.size() - 1)),
            $sformatf("%s: record status %0d address 0x%010h", j.name, j.status, j.fail_addr));
      end

      // Transfers with a zero dimension
      for (int kind = 0; kind < 3 && !env.axil.dead; kind++) begin
        chw_job j;
        chw_xfer_cfg x;
        x = env.xfer(0, env.alloc_mem(64), 20'h1000, 64, 1, 1, 64, 64, 64, 64);
        if (kind == 0) x.run_bytes = 0;
        if (kind == 1) x.count1 = 0;
        if (kind == 2) x.count2 = 0;
        j = new();
        j.name = $sformatf("err_desc transfer zero field %0d", kind);
        j.add_xfer(x, 0);
        env.run_job(j);
      end
      env.check_memory("err_desc");
    endtask
  endclass

  // Scratchpad accesses beyond the 768 KiB
  class test_err_range extends chw_test;
    function new(chw_env env);
      super.new(env, "err_range");
    endfunction

    task run();
      bit alive;
      chw_job j;
      chw_layer_cfg l;
      byte unsigned b[];
      bit [39:0] m;
      up(alive);
      if (!alive) return;

      // Load and store that run past the end
      env.random_bytes(b, 256);
      m = env.alloc_mem(256);
      env.mem_write(m, b);
      j = new();
      j.name = "err_range load";
      j.add_xfer(env.xfer(0, m, 20'hBFFC0 + 20'($urandom_range(0, 40)), 256, 1, 1, 0, 0, 0, 0), 0);
      env.run_job(j);
      j = new();
      j.name = "err_range store";
      j.add_xfer(env.xfer(1, env.alloc_mem(512), 20'hBFF00, 512, 1, 1, 0, 0, 0, 0), 0);
      env.run_job(j);

      // Layer whose output runs past the end
      l = plain_layer(1, 1, 0, 4, 4, 8, 16);
      l.choose_pitches(0);
      env.place_layer(l);
      l.out_base = 20'hBFF80;
      j = new();
      j.name = "err_range layer output";
      env.add_loads(j, l);
      j.add_layer(l, 1);
      env.run_job(j);
      env.check_memory("err_range");
      env.run_layer(plain_layer(3, 3, 0, 6, 6, 8, 8, 0, 0, 1, 1, 1, 1), "err_range recovery");
    endtask
  endclass

  // Push to a full queue
  class test_queue_full extends chw_test;
    function new(chw_env env);
      super.new(env, "queue_full");
    endfunction

    task run();
      bit alive;
      chw_job jobs[$];
      bit [1:0] resp;
      bit [31:0] v;
      chw_job extra;
      up(alive);
      if (!alive) return;
      env.axil.wr(REG_CTRL, 32'd0);
      env.axil.wr(REG_IRQ_ENABLE, IRQ_JOB_DONE | IRQ_JOB_ABORT | IRQ_QUEUE_REFUSED);
      env.axil.wr(REG_CNT_QUEUE_REFUSED, 32'd0);

      // Refuse a job of zero descriptors
      extra = new();
      extra.name = "queue_full empty job";
      env.place(extra);
      env.push(extra, resp);
      chw_log::check(resp == 2'b10, $sformatf(
                     "push of a zero-count job returned %0d, expected SLVERR", resp));
      env.axil.rd(REG_IRQ_STATUS, v);
      chw_log::check(v[5] === 1'b1, "IRQ_STATUS.QUEUE_REFUSED not set after a refused push");
      env.axil.wr(REG_IRQ_STATUS, IRQ_QUEUE_REFUSED);

      // Fill the queue while the block is disabled
      for (int i = 0; i < 8; i++) begin
        chw_job j;
        byte unsigned b[];
        bit [39:0] m;
        env.random_bytes(b, 256);
        m = env.alloc_mem(256);
        env.mem_write(m, b);
        j = new();
        j.name = $sformatf("queue_full job %0d", i);
        j.add_xfer(env.xfer(0, m, 20'(20'h8000 + 512 * i), 256, 1, 1, 0, 0, 0, 0), 0);
        j.add_xfer(env.xfer(1, env.alloc_mem(256), 20'(20'h8000 + 512 * i), 256, 1, 1, 0, 0, 0, 0),
                   1);
        env.place(j);
        env.predict(j);
        env.push(j, resp);
        chw_log::check(resp == 2'b00, $sformatf("%s: push returned %0d", j.name, resp));
        jobs.push_back(j);
      end
      env.axil.rd(REG_STATUS, v);
      chw_log::check(v[11:8] == 4'd8, $sformatf("STATUS queue level %0d, expected 8", v[11:8]));

      // Push to the full queue
      extra = new();
      extra.name = "queue_full ninth job";
      extra.add_xfer(env.xfer(0, env.alloc_mem(64), 20'h1000, 64, 1, 1, 0, 0, 0, 0), 0);
      env.place(extra);
      env.push(extra, resp);
      chw_log::check(resp == 2'b10, $sformatf(
                     "push to a full queue returned %0d, expected SLVERR", resp));
      env.cycles(4);
      env.axil.rd(REG_IRQ_STATUS, v);
      chw_log::check(v[5] === 1'b1,
                     "IRQ_STATUS.QUEUE_REFUSED not set after a push to a full queue");
      chw_log::check(env.sys.irq === 1'b1,
                     "o_irq low after a refused push with the interrupt enabled");
      env.axil.rd(REG_CNT_QUEUE_REFUSED, v);
      chw_log::check(v == 32'd2, $sformatf("CNT_QUEUE_REFUSED reads %0d, expected 2", v));
      env.axil.rd(REG_STATUS, v);
      chw_log::check(v[11:8] == 4'd8, $sformatf(
                     "STATUS queue level %0d after the refusal, expected 8", v[11:8]));
      env.axil.wr(REG_IRQ_STATUS, IRQ_QUEUE_REFUSED);
      env.cycles(3);
      chw_log::check(env.sys.irq === 1'b0, "o_irq still high after clearing QUEUE_REFUSED");
      env.axil.wr(REG_CNT_QUEUE_REFUSED, 32'd0);
      env.axil.rd(REG_CNT_QUEUE_REFUSED, v);
      chw_log::check(v == 32'd0, $sformatf("CNT_QUEUE_REFUSED reads %0d after a clearing write", v
                     ));

      // Run the queued jobs
      env.axil.wr(REG_CTRL, CTRL_ENABLE);
      foreach (jobs[i]) begin
        bit ok;
        bit [31:0] st;
        bit [31:0] idx;
        bit [39:0] fa;
        env.wait_record(ok, st, idx, fa);
        chw_log::check(ok, $sformatf("%s: no completion record", jobs[i].name));
        if (!ok) return;
        env.check_record(jobs[i], st, idx, fa);
      end
      env.check_memory("queue_full");
    endtask
  endclass

  // Double-bit scratchpad error in the weights
  class test_ecc_double extends chw_test;
    function new(chw_env env);
      super.new(env, "ecc_double");
    endfunction

    task run();
      bit alive;
      chw_ram_probe banks[$];
      chw_layer_cfg l;
      chw_job ld;
      chw_job cv;
      int row;
      int flips;
      int pulses;
      bit [31:0] v;
      up(alive);
      if (!alive) return;
      find(72, 6144, banks);
      chw_log::check(banks.size() == 16, $sformatf(
                     {
                       "found %0d scratchpad RAM wrappers of 72 x 6144 bits, expected 16; the bind in ",
                       "the RAM probe file sees no scratchpad bank"
                     },
                     banks.size()
                     ));
      if (banks.size() == 0) return;

      // Load the operands with one weight row corrupted in every bank
      l = plain_layer(3, 3, 0, 8, 8, 32, 32, 0, 0, 1, 1, 1, 1);
      l.choose_pitches(0);
      env.place_layer(l);
      row = (l.wgt_base + 20'd255) / 128;
      chw_log::note($sformatf(
                    "ecc_double: weights at 0x%05h, corrupting scratchpad row %0d", l.wgt_base, row
                    ));
      foreach (banks[i]) banks[i].arm(row, 128'h3);
      ld = new();
      ld.name = "ecc_double load";
      env.add_loads(ld, l);
      env.run_job(ld);
      flips = 0;
      foreach (banks[i]) begin
        flips += banks[i].flips;
        banks[i].disarm();
      end
      chw_log::check(flips == 16, $sformatf("ecc_double: %0d of 16 bank words corrupted", flips));

      // Compute must abort with POISON
      fork
        begin
          forever begin
            @(posedge env.sys.clk);
            if (env.sys.err_uncorrectable === 1'b1) pulses++;
          end
        end
      join_none
      cv = new();
      cv.name = "ecc_double conv";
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
        chw_log::check(ok, "ecc_double: no completion record");
        if (!ok) return;
        env.check_record(cv, st, idx, fa);
      end
      env.forget_job(cv);
      env.axil.rd(REG_CNT_ECC_UNCORR, v);
      chw_log::check(v != 0, "ecc_double: CNT_ECC_UNCORR is zero after a poisoned read");
      chw_log::check(pulses != 0, "ecc_double: o_err_uncorrectable never pulsed");
      env.axil.rd(REG_STATUS, v);
      chw_log::check(v[1] === 1'b1, "ecc_double: STATUS.HALTED not set after the abort");
      env.axil.wr(REG_CTRL, CTRL_ENABLE | CTRL_RESUME);

      // Reload the weights and run the layer again
      env.run_layer(l, "ecc_double rerun");
    endtask
  endclass

  // Reset in mid-traffic with the memory reset alongside
  class test_reset_mid extends chw_test;
    function new(chw_env env);
      super.new(env, "reset_mid");
    endfunction

    task run();
      bit alive;
      up(alive);
      if (!alive) return;
      for (int i = 0; i < 4 && !env.axil.dead; i++) begin
        chw_layer_cfg l;
        chw_job j;
        bit [1:0] resp;
        bit [31:0] v;
        int delay;

        // Start a long job
        env.axi.profile(i % 2 ? "slow" : "default");
        l = plain_layer(3, 3, 0, 20, 20, 32, 48, 0, 0, 1, 1, 1, 1);
        l.choose_pitches(1);
        env.place_layer(l);
        j = new();
        j.name = $sformatf("reset_mid victim %0d", i);
        env.add_loads(j, l);
        j.add_layer(l, 1);
        void'(env.add_store(j, l));
        env.place(j);
        env.predict(j);
        env.push(j, resp);
        delay = (i == 0) ? 0 : $urandom_range(50, 4000 * i);
        env.cycles(delay);
        env.cov.sample_reset(i);
        chw_log::note(
            $sformatf(
            "reset_mid: reset %0d cycles after the push, AXI busy %0d", delay, env.axi.busy()));

        // Reset and read ID in the first cycle after it
        env.sys.rst_n <= 1'b0;
        env.cycles($urandom_range(1, 12));
        env.sys.rst_n <= 1'b1;
        env.axil.rd(REG_ID, v);
        chw_log::check(v == ID_VALUE, $sformatf("ID reads 0x%08h in the first cycle after reset", v
                       ));
        chw_log::check(!env.axi.busy(), "memory model still holds transactions after reset");
        env.model.reset_spad();
        env.spad_unknown.delete();
        env.forget_job(j);
        env.irq_enabled = 0;
        env.axil.rd(REG_STATUS, v);
        chw_log::check(v[11:8] == 0 && v[15:12] == 0, $sformatf(
                       "queues not empty after reset: STATUS 0x%08h", v));
        env.wait_init();
        env.enable();

        // Run a full job afterwards
        env.axi.profile("default");
        env.run_layer(plain_layer(3, 3, 1, 9, 9, 16, 24, 0, 0, 1, 1, 1, 1), $sformatf(
                      "reset_mid after %0d", i));
      end
    endtask
  endclass

  // STOP during traffic, wait for IDLE, then continue or reset
  class test_stop_idle extends chw_test;
    function new(chw_env env);
      super.new(env, "stop_idle");
    endfunction

    task stop_and_wait(string tag);
      bit [31:0] v;
      int n;
      longint unsigned rd;
      longint unsigned wr;
      env.axil.wr(REG_CTRL, CTRL_ENABLE | CTRL_STOP);
      n = 0;
      do begin
        env.axil.rd(REG_STATUS, v);
        n += 10;
      end while (v[0] !== 1'b1 && n < 200000 && !env.axil.dead);
      chw_log::check(v[0] === 1'b1, $sformatf("%s: STATUS.IDLE not set after STOP", tag));
      chw_log::check(!env.axi.busy(), $sformatf("%s: AXI transactions outstanding while IDLE", tag
                     ));
      rd = env.axi.rd_bursts;
      wr = env.axi.wr_bursts;
      env.cycles(500);
      chw_log::check(env.axi.rd_bursts == rd && env.axi.wr_bursts == wr, $sformatf(
                     "%s: bursts issued while STOP is set", tag));
    endtask

    task run();
      bit alive;
      chw_layer_cfg l;
      chw_job j;
      bit [1:0] resp;
      bit ok;
      bit [31:0] st;
      bit [31:0] idx;
      bit [39:0] fa;
      up(alive);
      if (!alive) return;
      env.axi.profile("slow");

      // Stop and continue
      l = plain_layer(3, 3, 0, 16, 16, 32, 40, 0, 0, 1, 1, 1, 1);
      l.choose_pitches(1);
      env.place_layer(l);
      j = new();
      j.name = "stop_idle continue";
      env.add_loads(j, l);
      j.add_layer(l, 1);
      void'(env.add_store(j, l));
      env.place(j);
      env.predict(j);
      env.push(j, resp);
      env.cycles(600);
      stop_and_wait(j.name);
      env.axil.wr(REG_CTRL, CTRL_ENABLE);
      env.wait_record(ok, st, idx, fa);
      chw_log::check(ok, "stop_idle: no completion record after clearing STOP");
      if (ok) env.check_record(j, st, idx, fa);
      env.check_memory(j.name);

      // Stop, reset and start again
      l = plain_layer(3, 3, 0, 16, 16, 32, 40, 0, 0, 1, 1, 1, 1);
      l.choose_pitches(1);
      env.place_layer(l);
      j = new();
      j.name = "stop_idle reset";
      env.add_loads(j, l);
      j.add_layer(l, 1);
      void'(env.add_store(j, l));
      env.place(j);
      env.predict(j);
      env.push(j, resp);
      env.cycles(1500);
      stop_and_wait(j.name);
      env.forget_job(j);
      env.bring_up();
      env.axi.profile("default");
      env.run_layer(plain_layer(3, 3, 0, 8, 8, 16, 16, 0, 0, 1, 1, 1, 1), "stop_idle after reset");
    endtask
  endclass

  // Start from a random state
  class test_random_init extends chw_test;
    function new(chw_env env);
      super.new(env, "random_init");
    endfunction

    task run();
      bit alive;
      up(alive);
      chw_log::check(!$isunknown({env.sys.irq, env.sys.err_correctable, env.sys.err_uncorrectable}),
                     "interrupt or error outputs unknown after reset");
      if (!alive) return;
      env.run_layer(plain_layer(3, 3, 0, 8, 8, 16, 16, 0, 0, 1, 1, 1, 1), "random_init layer");
    endtask
  endclass

  // Same results in every mode
  class test_modes extends chw_test;
    bit watching;
    int highest;

    function new(chw_env env);
      super.new(env, "modes");
    endfunction

    // Run a layer while sampling STATUS.EFF_MODE
    task run_watched(chw_layer_cfg l, string tag, int expected);
      bit done;
      watching = 1;
      highest = -1;
      done = 0;
      fork
        begin
          bit [31:0] v;
          while (watching) begin
            env.axil.rd(REG_STATUS, v);
            if (v[6] === 1'b1 && int'(v[5:4]) > highest) highest = int'(v[5:4]);
            env.cycles(20);
          end
          done = 1;
        end
      join_none
      env.run_layer(l, tag);
      watching = 0;
      wait (done);
      chw_log::check(
          highest == expected, $sformatf(
          "%s: highest STATUS.EFF_MODE seen while busy is %0d, expected %0d", tag, highest, expected
          ));
    endtask

    task run();
      bit alive;
      bit [31:0] v;
      int alert_size;
      if (!$value$plusargs("modes_alert_size=%d", alert_size)) alert_size = 24;
      up(alive);
      if (!alive) return;
      for (int m = 0; m < 3 && !env.axil.dead; m++) begin
        chw_layer_cfg l;
        l = plain_layer(3, 3, m == 2, 14, 13, 20, 40, 0, 0, 1, 1, 1, 1);
        l.min_mode = 2'(m);
        run_watched(l, $sformatf("modes MIN_MODE %0d", m), m);
      end
      for (int m = 1; m < 3 && !env.axil.dead; m++) begin
        env.axil.wr(REG_MODE_FLOOR, 32'(m));
        run_watched(plain_layer(5, 5, 0, 12, 12, 12, 48, 1, 1, 2, 2, 2, 2), $sformatf(
                    "modes MODE_FLOOR %0d", m), m);
      end
      env.axil.wr(REG_MODE_FLOOR, 32'd0);

      // Alert in mid-layer
      env.axil.wr(REG_ALERT_HOLDOFF, 32'd200);
      fork
        begin
          env.cycles(3000);
          env.sys.rad_alert <= 1'b1;
          env.cycles(2500);
          env.sys.rad_alert <= 1'b0;
        end
      join_none
      run_watched(plain_layer(3, 3, 0, alert_size, alert_size, 32, 64, 0, 0, 1, 1, 1, 1),
                  "modes alert in mid-layer", 2);
      env.axil.rd(REG_CNT_MISMATCH, v);
      chw_log::check(v == 0, $sformatf("modes: CNT_MISMATCH reads %0d with no injected fault", v));
    endtask
  endclass

  // Layers from the independent ONNX cases
  class test_onnx extends chw_test;
    bit model_only;
    string lists[$];

    function new(chw_env env, bit model_only);
      super.new(env, "onnx_cases");
      this.model_only = model_only;
      lists.push_back("cases.lst");
      if (model_only) begin
        name = "onnx_model";
        lists.push_back("cases_dw.lst");
      end
    endfunction

    // Read a hex file of bytes, one a line
    function bit read_bytes(string path, ref byte unsigned b[], input int n);
      int fd;
      int v;
      int k;
      b  = new[n];
      fd = $fopen(path, "r");
      if (fd == 0) return 0;
      k = 0;
      while (k < n && $fscanf(
          fd, "%h", v
      ) == 1) begin
        b[k] = 8'(v);
        k++;
      end
      $fclose(fd);
      return k == n;
    endfunction

    task run();
      string dir;
      string list;
      int fd;
      string case_name;
      bit alive;
      if (!$value$plusargs("cases=%s", dir)) dir = "build/dv/cases";
      if (!model_only) begin
        up(alive);
        if (!alive) return;
      end
      foreach (lists[i]) begin
        list = {dir, "/", lists[i]};
        fd   = $fopen(list, "r");
        chw_log::check(fd != 0, $sformatf(
                       "%s: no case list %s; run the case generator first", name, list));
        if (fd == 0) return;
        while ($fscanf(fd, "%s", case_name) == 1) run_case(dir, case_name);
        $fclose(fd);
      end
    endtask

    task run_case(string dir, string cname);
      int cfg[0:23];
      byte unsigned in_b[];
      byte unsigned wgt_b[];
      byte unsigned par_b[];
      byte unsigned exp_b[];
      chw_layer_cfg l;
      int tol;
      int bad;
      int worst;
      bit [39:0] stored;
      string p;
      p = {dir, "/", cname, "/"};
      foreach (cfg[i]) cfg[i] = 0;
      $readmemh({p, "cfg.hex"}, cfg);
      l = new();
      l.in_h = cfg[0];
      l.in_w = cfg[1];
      l.c_in = cfg[2];
      l.c_out = cfg[3];
      l.kh = 3'(cfg[4]);
      l.kw = 3'(cfg[5]);
      l.stride2 = cfg[6] == 2;
      l.pad_top = 2'(cfg[7]);
      l.pad_bottom = 2'(cfg[8]);
      l.pad_left = 2'(cfg[9]);
      l.pad_right = 2'(cfg[10]);
      l.pad_value = 8'(cfg[11]);
      l.int4 = cfg[12][0];
      l.out_fmt = 2'(cfg[13]);
      l.out_zp = byte'(cfg[14]);
      l.clamp_lo = byte'(cfg[15]);
      l.clamp_hi = byte'(cfg[16]);
      tol = cfg[17];
      l.depthwise = cfg[18][0];
      l.out_h = (l.in_h + l.pad_top + l.pad_bottom - l.kh) / (l.stride2 ? 2 : 1) + 1;
      l.out_w = (l.in_w + l.pad_left + l.pad_right - l.kw) / (l.stride2 ? 2 : 1) + 1;
      l.choose_pitches(1);
      if (!read_bytes(
              {p, "input.hex"}, in_b, l.in_h * l.in_w * l.pos_bytes()
          ) || !read_bytes(
              {p, "weight.hex"}, wgt_b, l.c_out * l.k_len()
          ) || !read_bytes(
              {p, "param.hex"}, par_b, 32 + 16 * l.c_out
          ) || !read_bytes(
              {p, "expect.hex"}, exp_b, l.out_h * l.out_w * l.out_pixel_bytes()
          )) begin
        chw_log::check(0, $sformatf("%s: case %s is incomplete", name, cname));
        return;
      end
      env.place_layer(l);
      chw_log::note($sformatf("%s %s: %s", name, cname, l.describe()));

      // Run on the design, or only on the model
      if (model_only) begin
        for (int i = 0; i < in_b.size(); i++)
        env.model.spad[l.in_base+(i/l.pos_bytes())/l.in_w*l.in_row_pitch+(i/l.pos_bytes())%l.in_w*l.in_pitch+
                       i%l.pos_bytes()] = in_b[i];
        for (int i = 0; i < wgt_b.size(); i++)
        env.model.spad[l.wgt_base+i/l.k_len()*l.wgt_pitch+i%l.k_len()] = wgt_b[i];
        foreach (par_b[i]) env.model.spad[l.param_base+i] = par_b[i];
        void'(env.model.conv(l));
      end else begin
        chw_job j;
        bit [39:0] m;
        j = new();
        j.name = $sformatf("%s %s", name, cname);
        m = env.alloc_mem(in_b.size());
        env.mem_write(m, in_b);
        j.add_xfer(env.xfer(
                   0,
                   m,
                   l.in_base,
                   l.pos_bytes(),
                   l.in_w,
                   l.in_h,
                   l.pos_bytes(),
                   l.in_w * l.pos_bytes(),
                   l.in_pitch,
                   l.in_row_pitch
                   ), 0);
        m = env.alloc_mem(wgt_b.size());
        env.mem_write(m, wgt_b);
        j.add_xfer(env.xfer(0, m, l.wgt_base, l.k_len(), l.c_out, 1, l.k_len(), 0, l.wgt_pitch, 0),
                   1);
        m = env.alloc_mem(par_b.size());
        env.mem_write(m, par_b);
        j.add_xfer(env.xfer(0, m, l.param_base, par_b.size(), 1, 1, 0, 0, 0, 0), 1);
        j.add_layer(l, 1);
        m = env.alloc_mem(exp_b.size());
        j.add_xfer(env.xfer(
                   1,
                   m,
                   l.out_base,
                   l.out_pixel_bytes(),
                   l.out_w,
                   l.out_h,
                   l.out_pixel_bytes(),
                   l.out_w * l.out_pixel_bytes(),
                   l.out_pitch,
                   l.out_row_pitch
                   ), 1);
        env.run_job(j);
        env.check_memory(j.name);
        stored = m;
      end

      // Compare with onnxruntime
      bad   = 0;
      worst = 0;
      for (int i = 0; i < exp_b.size(); i++) begin
        int pix;
        int off;
        int got;
        int exp;
        int d;
        pix = i / l.out_pixel_bytes();
        off = i % l.out_pixel_bytes();
        if (model_only)
          got = env.model.spad[l.out_base+pix/l.out_w*l.out_row_pitch+pix%l.out_w*l.out_pitch+off];
        else got = env.axi.mem.get_byte(stored + 40'(i));
        exp = exp_b[i];
        if (l.out_fmt == 0) begin
          got = int'($signed(8'(got)));
          exp = int'($signed(8'(exp)));
        end
        d = (got > exp) ? got - exp : exp - got;
        if (l.out_fmt != 0 || l.int4) d = (got == exp) ? 0 : 99;
        if (d > worst) worst = d;
        if (d > tol) begin
          bad++;
          if (bad <= 4)
            $display("  %s byte %0d: got 0x%02h, onnxruntime 0x%02h", cname, i, got, exp);
        end
      end
      chw_log::check(
          bad == 0, $sformatf(
          "%s %s: %0d output bytes differ from onnxruntime beyond %0d", name, cname, bad, tol));
      if (bad == 0)
        chw_log::note($sformatf(
                      "%s %s: %0d bytes match onnxruntime (largest difference %0d)",
                      name,
                      cname,
                      exp_b.size(),
                      worst
                      ));
    endtask
  endclass

  // Helpers for fault, alert and replay tests
  class chw_safety_test extends chw_test;
    function new(chw_env env, string name);
      super.new(env, name);
    endfunction

    // Read mismatch, vote, replay, escalation and uncorrectable tile counters
    task read_counters(output int c[5]);
      bit [31:0] v;
      env.axil.rd(REG_CNT_MISMATCH, v);
      c[0] = int'(v);
      env.axil.rd(REG_CNT_VOTE_CORR, v);
      c[1] = int'(v);
      env.axil.rd(REG_CNT_REPLAY, v);
      c[2] = int'(v);
      env.axil.rd(REG_CNT_ESCALATE, v);
      c[3] = int'(v);
      env.axil.rd(REG_CNT_UNCORR_TILE, v);
      c[4] = int'(v);
    endtask

    // Pop every fault record and return their modes and tile words
    task pop_faults(output int n, ref int modes[$], ref bit [31:0] tiles[$]);
      bit [31:0] info;
      bit [31:0] tile;
      n = 0;
      while (n < 64 && !env.axil.dead) begin
        env.axil.rd(REG_FAULT_INFO, info);
        if (info[31] !== 1'b1) break;
        env.axil.rd(REG_FAULT_TILE, tile);
        modes.push_back(int'(info[17:16]));
        tiles.push_back(tile);
        env.axil.wr(REG_FAULT_POP, 32'd1);
        n++;
      end
    endtask

    // Tile time of a layer in cycles
    function int tile_time(chw_layer_cfg l);
      int k;
      k = l.kh * l.kw * (l.int4 ? (l.c_in + 1) / 2 : l.c_in);
      return k > 32 ? k : 32;
    endfunction

    // Tiles of a layer in one mode
    function int tiles_in(chw_layer_cfg l, int mode);
      int pixels;
      int channels;
      pixels   = mode == 2 ? 16 : 32;
      channels = mode == 0 ? 32 : 16;
      return ((l.out_h * l.out_w + pixels - 1) / pixels) * ((l.c_out + channels - 1) / channels);
    endfunction

    // Submit a job holding only the layer, whose operands are resident
    task submit_layer(chw_layer_cfg l, string tag, output chw_job j);
      j = new();
      j.name = tag;
      j.add_layer(l, 1);
      env.submit(j);
    endtask

    // Store the layer's output and compare memory with the model
    task store_and_check(chw_layer_cfg l, string tag);
      chw_job j;
      j = new();
      j.name = tag;
      void'(env.add_store(j, l));
      env.run_job(j);
      env.check_memory(tag);
    endtask

    // Wait until a new layer execution has taken its first tile
    task wait_first_tile(int executions_before, output bit ok);
      int n;
      n = 0;
      while ((chw_tb_mon_pkg::executions == executions_before ||
              chw_tb_mon_pkg::history.size() == 0) && n < 200000) begin
        env.cycles(1);
        n++;
      end
      ok = n < 200000;
      chw_log::check(ok, $sformatf("%s: no tile taken within %0d cycles", name, n));
    endtask

    // Flip one PE register bit at the next falling clock edge
    task flip(int row, int col, chw_tb_pe_pkg::flip_kind_e kind, int bit_index,
              output bit operand_valid);
      bit found;
      @(negedge env.sys.clk);
      chw_tb_pe_pkg::flip(row, col, kind, bit_index, found, operand_valid);
      chw_log::check(found, $sformatf("%s: no probe answered for PE (%0d, %0d)", name, row, col));
    endtask
  endclass

  // Single bit flips in PE registers
  class test_fault_inject extends chw_safety_test;
    function new(chw_env env);
      super.new(env, "fault_inject");
    endfunction

    // Return whether a PE lies beyond the valid pixels or channels of the tile that PE (0, 0)
    // is computing. PE rows hold pixels and columns channels, with a copy per row or column of a
    // quad in the redundant modes. Operands reach PE (i, j) i + j cycles after PE (0, 0), so a
    // flip near a tile boundary may be classed with the wrong tile.
    function bit flip_outside(int mode, int row, int col);
      chw_pkg::tile_tag_t t;
      int index;
      int pixel;
      int channel;
      index = chw_tb_mon_pkg::pe_firsts - 1;
      if (index < 0 || index >= chw_tb_mon_pkg::history.size()) return 0;
      t = chw_tb_mon_pkg::history[index];
      pixel = mode == 2 ? row / 2 : row;
      channel = mode == 0 ? col : col / 2;
      return pixel >= int'(t.pixels) || channel >= int'(t.channels);
    endfunction

    task run();
      bit alive;
      int per_class;
      string kind_name[4] = '{"activation hop", "weight hop", "product", "accumulator"};
      string mode_name[3] = '{"PERF", "DUAL", "TRIPLE"};
      int injected[3][4];
      int idle[3][4];
      int effect[3][4];
      int wrong_sum[3][4];
      int replay_only[3][4];
      int beyond[3][4];
      up(alive);
      if (!alive) return;
      if (!$value$plusargs("injections=%d", per_class)) per_class = 6;
      chw_log::check(chw_tb_pe_pkg::probes_found == chw_pkg::ARRAY_DIM * (chw_pkg::ARRAY_DIM + 2 * chw_pkg::SPARE_PAIRS),
                     $sformatf(
                     "fault_inject: %0d PE probes bound, expected %0d",
                     chw_tb_pe_pkg::probes_found,
                     chw_pkg::ARRAY_DIM * (chw_pkg::ARRAY_DIM + 2 * chw_pkg::SPARE_PAIRS)
                     ));

      // Hold the fault-rate level at PERF, so that DUAL flips stay compared, not voted
      env.axil.wr(REG_FAULT_WINDOW, 32'd0);
      for (int m = 0; m < 3 && !env.axil.dead; m++) begin
        chw_layer_cfg l;
        int tt;
        l = plain_layer(3, 3, 0, 12, 12, 32, 32, 0, 2, 1, 1, 1, 1);
        l.min_mode = 2'(m);
        tt = tile_time(l);
        env.run_layer(l, $sformatf("fault_inject %s load", mode_name[m]));
        chw_tb_mon_pkg::measuring = m == 0;

        for (int k = 0; k < 4 * per_class && !env.axil.dead; k++) begin
          chw_job j;
          int prior[5];
          int later[5];
          int faults;
          int fault_modes[$];
          bit [31:0] fault_tiles[$];
          int wrong_before;
          int executions_before;
          int row;
          int col;
          int bit_index;
          int delay;
          bit valid;
          bit ok;
          bit outside;
          int effect_before;
          chw_tb_pe_pkg::flip_kind_e kind;
          kind = chw_tb_pe_pkg::flip_kind_e'(k % 4);
          row = $urandom_range(0, chw_pkg::ARRAY_DIM - 1);
          col = $urandom_range(0, chw_pkg::ARRAY_DIM - 1);
          bit_index = $urandom_range(
              0, kind == chw_tb_pe_pkg::FLIP_ACC ? 31 : kind == chw_tb_pe_pkg::FLIP_PROD ? 15 : 7);
          read_counters(prior);
          wrong_before = chw_tb_mon_pkg::measured_wrong_bytes;
          chw_tb_mon_pkg::measured_wrong_words.delete();
          executions_before = chw_tb_mon_pkg::executions;

          // Flip at a random cycle while the layer computes
          submit_layer(l, $sformatf("fault_inject %s %0d", mode_name[m], k), j);
          wait_first_tile(executions_before, ok);
          if (!ok) break;
          delay = $urandom_range(tt / 2, tiles_in(l, m) * tt - tt / 2);
          env.cycles(delay);
          flip(row, col, kind, bit_index, valid);
          outside = flip_outside(m, row, col);
          env.collect(j);
          read_counters(later);
          pop_faults(faults, fault_modes, fault_tiles);

          // Tally the outcome
          injected[m][k%4]++;
          if (!valid) idle[m][k%4]++;
          else if (outside) beyond[m][k%4]++;
          effect_before = effect[m][k%4];
          case (m)
            0: begin
              int wrong;
              wrong = chw_tb_mon_pkg::measured_wrong_words.size();
              if (wrong > 0) begin
                effect[m][k%4]++;
                wrong_sum[m][k%4] += wrong;
              end
              $display(
                  "  PERF %s PE (%0d, %0d) bit %0d after %0d cycles: %0d wrong outputs (%0d bytes)%s",
                  kind_name[k%4], row, col, bit_index, delay, wrong,
                  chw_tb_mon_pkg::measured_wrong_bytes - wrong_before,
                  valid ? (outside ? " (outside)" : "") : " (idle)");
            end
            1: begin
              bit grew;
              grew = later[0] != prior[0] || later[2] != prior[2];
              if (grew) effect[m][k%4]++;
              if (later[2] != prior[2] && later[0] == prior[0]) replay_only[m][k%4]++;
              chw_log::check(!grew || (later[2] > prior[2] && faults > 0), $sformatf(
                             "DUAL %s PE (%0d, %0d): mismatches %0d, replays %0d, fault records %0d",
                             kind_name[k%4],
                             row,
                             col,
                             later[0] - prior[0],
                             later[2] - prior[2],
                             faults
                             ));
              chw_log::check(later[4] == prior[4] && later[3] == prior[3], $sformatf(
                             "DUAL %s PE (%0d, %0d): one flip escalated or was uncorrectable",
                             kind_name[k%4],
                             row,
                             col
                             ));
              foreach (fault_modes[i])
              chw_log::check(fault_modes[i] == 1 && fault_tiles[i][31:16] == l.layer_id, $sformatf(
                             "DUAL fault record %0d has mode %0d and layer 0x%04h",
                             i,
                             fault_modes[i],
                             fault_tiles[i][31:16]
                             ));
              $display(
                  "  DUAL %s PE (%0d, %0d) bit %0d: mismatches +%0d, replays +%0d, %0d records%s",
                  kind_name[k%4], row, col, bit_index, later[0] - prior[0], later[2] - prior[2],
                  faults, valid ? (outside ? " (outside)" : "") : " (idle)");
            end
            default: begin
              if (later[1] != prior[1]) effect[m][k%4]++;
              chw_log::check(later[2] == prior[2] && later[4] == prior[4], $sformatf(
                             "TRIPLE %s PE (%0d, %0d): one flip caused %0d replays",
                             kind_name[k%4],
                             row,
                             col,
                             later[2] - prior[2]
                             ));
              $display("  TRIPLE %s PE (%0d, %0d) bit %0d: votes +%0d, replays +%0d%s",
                       kind_name[k%4], row, col, bit_index, later[1] - prior[1],
                       later[2] - prior[2], valid ? (outside ? " (outside)" : "") : " (idle)");
            end
          endcase
          env.cov.sample_fault(k % 4, m, !valid ? 0 : effect[m][k%4] != effect_before ? 2 : 1);
        end

        // Rewrite the outputs without a fault before the PERF comparison
        chw_tb_mon_pkg::measuring = 0;
        if (m == 0) begin
          chw_job j;
          submit_layer(l, "fault_inject PERF clean", j);
          env.collect(j);
        end
        store_and_check(l, $sformatf("fault_inject %s", mode_name[m]));
      end

      // Print the tally
      $display("fault_inject results (INT32 outputs, %0d flips per class and mode)", per_class);
      $display(
          "  mode    class            flips  idle  outside  effect  wrong outputs per effective flip");
      for (int m = 0; m < 3; m++)
        for (int c = 0; c < 4; c++)
          $display(
              "  %7s %16s %5d %5d %8d %7d  %s",
              mode_name[m],
              kind_name[c],
              injected[m][c],
              idle[m][c],
              beyond[m][c],
              effect[m][c],
              m == 0 && effect[m][c] > 0 ? $sformatf(
                  "%0.1f", real'(wrong_sum[m][c]) / effect[m][c]
              ) : "-"
          );
      $display(
          "  idle: operand valid low; outside: beyond the valid pixels or channels of the tile at PE (0, 0)");
      $display(
          "  effect: PERF output corrupted, DUAL mismatch or replay counted, TRIPLE vote counted");
      for (int c = 0; c < 4; c++)
        $display(
            "  PERF vulnerability of %s: %0.2f",
            kind_name[c],
            injected[0][c] > 0 ? real'(effect[0][c]) / injected[0][c] : 0.0
        );
    endtask
  endclass

  // Two replays, an escalation and a mismatch abort
  class test_replay_escalate extends chw_safety_test;
    int uncorrectable_pulses;
    bit watching;

    function new(chw_env env);
      super.new(env, "replay_escalate");
    endfunction

    // Wait for the tile with index n of the execution to start at PE (0, 0)
    task wait_tile_start(int n, output bit ok);
      int c;
      c = 0;
      while (chw_tb_mon_pkg::pe_firsts <= n && c < 100000) begin
        env.cycles(1);
        c++;
      end
      ok = c < 100000;
      chw_log::check(ok, $sformatf("replay_escalate: tile %0d never reached PE (0, 0)", n));
    endtask

    // Find the next tile taken at the position of a tile in a new epoch
    task wait_replay(int earlier, output int index);
      int c;
      chw_pkg::tile_tag_t t;
      t = chw_tb_mon_pkg::history[earlier];
      index = -1;
      for (c = 0; c < 100000 && index < 0; c++) begin
        for (int i = earlier + 1; i < chw_tb_mon_pkg::history.size(); i++)
        if (chw_tb_mon_pkg::history[i].epoch != t.epoch &&
            chw_tb_mon_pkg::history[i].pixel_base == t.pixel_base &&
            chw_tb_mon_pkg::history[i].band_base == t.band_base) begin
          index = i;
          break;
        end
        if (index < 0) env.cycles(1);
      end
      chw_log::check(index >= 0, $sformatf("replay_escalate: tile %0d was not replayed", earlier));
    endtask

    task run();
      bit alive;
      bit ok;
      bit valid;
      chw_layer_cfg l;
      chw_job j;
      int prior[5];
      int later[5];
      int faults;
      int fault_modes[$];
      bit [31:0] fault_tiles[$];
      int target;
      int replay;
      int tt;
      up(alive);
      if (!alive) return;

      l = plain_layer(3, 3, 0, 12, 12, 32, 32, 0, 2, 1, 1, 1, 1);
      l.min_mode = 2'd1;
      tt = tile_time(l);
      env.run_layer(l, "replay_escalate load");
      pop_faults(faults, fault_modes, fault_tiles);
      fault_modes.delete();
      fault_tiles.delete();
      read_counters(prior);

      // Count uncorrectable pulses
      watching = 1;
      fork
        while (watching) begin
          @(posedge env.sys.clk);
          if (env.sys.err_uncorrectable === 1'b1) uncorrectable_pulses++;
        end
      join_none

      submit_layer(l, "replay_escalate faults", j);
      j.exp_status = ST_MISMATCH;
      j.exp_index  = 0;
      j.exp_addr   = 0;
      wait_first_tile(chw_tb_mon_pkg::executions, ok);

      // Fail the second tile once in DUAL
      target = 1;
      wait_tile_start(target, ok);
      env.cycles(tt / 2);
      flip(0, 0, chw_tb_pe_pkg::FLIP_ACC, 12, valid);
      chw_log::note($sformatf(
                    "replay_escalate: flip 1 in tile %0d (operand valid %0d)", target, valid));

      // Fail its replay in DUAL
      wait_replay(target, replay);
      if (replay >= 0) begin
        chw_log::check(chw_tb_mon_pkg::history[replay].mode == chw_pkg::MODE_DUAL, $sformatf(
                       "replay_escalate: first replay in mode %0d, expected DUAL",
                       chw_tb_mon_pkg::history[replay].mode
                       ));
        wait_tile_start(replay, ok);
        env.cycles(tt / 2);
        flip(0, 0, chw_tb_pe_pkg::FLIP_ACC, 13, valid);
        chw_log::note($sformatf(
                      "replay_escalate: flip 2 in tile %0d (operand valid %0d)", replay, valid));
        target = replay;

        // Fail all three copies of the escalated replay in TRIPLE
        wait_replay(target, replay);
      end
      if (replay >= 0) begin
        chw_log::check(chw_tb_mon_pkg::history[replay].mode == chw_pkg::MODE_TRIPLE, $sformatf(
                       "replay_escalate: second replay in mode %0d, expected TRIPLE",
                       chw_tb_mon_pkg::history[replay].mode
                       ));
        wait_tile_start(replay, ok);
        env.cycles(tt / 2);
        @(negedge env.sys.clk);
        for (int q = 0; q < 4; q++) begin
          bit found;
          chw_tb_pe_pkg::flip(q / 2, q % 2, chw_tb_pe_pkg::FLIP_ACC, 14 + q, found, valid);
        end
        chw_log::note($sformatf("replay_escalate: flip 3 in the copies of tile %0d", replay));
        env.cov.sample_rise(2);
      end
      env.collect(j);
      env.cycles(50);
      watching = 0;

      // Check counters, fault records and the error output
      read_counters(later);
      pop_faults(faults, fault_modes, fault_tiles);
      chw_log::check(later[2] - prior[2] == 2, $sformatf(
                     "replay_escalate: CNT_REPLAY grew by %0d, expected 2", later[2] - prior[2]));
      chw_log::check(later[3] - prior[3] == 1, $sformatf(
                     "replay_escalate: CNT_ESCALATE grew by %0d, expected 1", later[3] - prior[3]));
      chw_log::check(later[4] - prior[4] == 1, $sformatf(
                     "replay_escalate: CNT_UNCORR_TILE grew by %0d, expected 1", later[4] - prior[4]
                     ));
      chw_log::check(
          later[0] - prior[0] >= 3, $sformatf(
          "replay_escalate: CNT_MISMATCH grew by %0d, expected at least 3", later[0] - prior[0]));
      chw_log::check(
          uncorrectable_pulses >= 1, $sformatf(
          "replay_escalate: o_err_uncorrectable high for %0d cycles", uncorrectable_pulses));
      chw_log::check(faults == 3, $sformatf("replay_escalate: %0d fault records, expected 3", faults
                     ));
      if (faults == 3) begin
        chw_log::check(fault_modes[0] == 1 && fault_modes[1] == 1 && fault_modes[2] == 2, $sformatf(
                       "replay_escalate: fault record modes %0d %0d %0d, expected 1 1 2",
                       fault_modes[0],
                       fault_modes[1],
                       fault_modes[2]
                       ));
        foreach (fault_tiles[i])
        chw_log::check(fault_tiles[i][31:16] == l.layer_id, $sformatf(
                       "replay_escalate: fault record %0d names layer 0x%04h, expected 0x%04h",
                       i,
                       fault_tiles[i][31:16],
                       l.layer_id
                       ));
      end

      // The next job runs normally
      env.run_layer(plain_layer(3, 3, 0, 10, 10, 16, 24, 0, 0, 1, 1, 1, 1),
                    "replay_escalate next job");
      read_counters(prior);
      chw_log::check(prior[2] == later[2] && prior[4] == later[4],
                     "replay_escalate: the next job replayed or failed a tile");
    endtask
  endclass

  // Layer restart on a mode rise
  class test_layer_replay extends chw_safety_test;
    function new(chw_env env);
      super.new(env, "layer_replay");
    endfunction

    task run_case(int rise, string tag);
      chw_layer_cfg l;
      chw_job j;
      int restarts;
      int rewritten;
      bit ok;
      int tt;
      l = plain_layer(3, 3, 0, 16, 16, 32, 48, 0, 0, 1, 1, 1, 1);
      tt = tile_time(l);
      j = env.layer_job(l, tag);
      restarts = chw_tb_mon_pkg::restarts;
      rewritten = chw_tb_mon_pkg::rewritten;
      env.submit(j);

      // Raise the mode after the layer's first tiles
      wait_first_tile(chw_tb_mon_pkg::executions, ok);
      env.cycles($urandom_range(tt, 3 * tt));
      if (rise == 0) env.sys.rad_alert <= 1'b1;
      else env.axil.wr(REG_MODE_FLOOR, 32'd1);
      env.cov.sample_rise(rise == 0 ? 3 : 4);
      env.collect(j);
      env.sys.rad_alert <= 1'b0;
      env.axil.wr(REG_MODE_FLOOR, 32'd0);
      env.check_memory(tag);

      // Check the restart and the tiles of the last execution
      chw_log::note($sformatf(
                    "%s: %0d output bytes written by both executions",
                    tag,
                    chw_tb_mon_pkg::rewritten - rewritten
                    ));
      chw_log::check(chw_tb_mon_pkg::restarts - restarts == 1, $sformatf(
                     "%s: %0d layer restarts, expected 1", tag, chw_tb_mon_pkg::restarts - restarts
                     ));
      if (chw_tb_mon_pkg::history.size() > 0) begin
        chw_pkg::mode_e expected_mode;
        int wrong_mode;
        expected_mode = rise == 0 ? chw_pkg::MODE_TRIPLE : chw_pkg::MODE_DUAL;
        wrong_mode = 0;
        foreach (chw_tb_mon_pkg::history[i])
        if (chw_tb_mon_pkg::history[i].mode != expected_mode) wrong_mode++;
        chw_log::check(
            chw_tb_mon_pkg::history[0].pixel_base == 0 &&
                       chw_tb_mon_pkg::history[0].band_base == 0 && wrong_mode == 0,
            $sformatf(
            "%s: restart began at pixel %0d channel %0d with %0d of %0d tiles in another mode",
            tag,
            chw_tb_mon_pkg::history[0].pixel_base,
            chw_tb_mon_pkg::history[0].band_base,
            wrong_mode,
            chw_tb_mon_pkg::history.size()
            ));
      end
    endtask

    task run();
      bit alive;
      up(alive);
      if (!alive) return;
      env.axil.wr(REG_CTRL, CTRL_ENABLE | CTRL_LAYER_REPLAY);
      env.axil.wr(REG_ALERT_MODE, 32'd2);
      env.axil.wr(REG_ALERT_HOLDOFF, 32'd0);
      run_case(0, "layer_replay alert");
      run_case(1, "layer_replay MODE_FLOOR");
      run_case(0, "layer_replay alert again");
    endtask
  endclass

  // Padded stride-2 layer with partial narrowed tiles
  class test_padded_s2_narrow extends chw_safety_test;
    function new(chw_env env);
      super.new(env, "padded_s2_narrow");
    endfunction

    task run_case(int c_out, bit alert, int min_mode, string tag);
      chw_layer_cfg l;
      chw_job j;
      bit ok;
      int triple;
      l = plain_layer(3, 3, 1, 23, 21, 24, c_out, 0, 0, 1, 1, 1, 1);
      l.min_mode = 2'(min_mode);
      j = env.layer_job(l, tag);
      env.submit(j);
      if (alert) begin
        wait_first_tile(chw_tb_mon_pkg::executions, ok);
        env.cycles($urandom_range(tile_time(l) / 2, 2 * tile_time(l)));
        env.sys.rad_alert <= 1'b1;
        env.cov.sample_rise(0);
      end
      env.collect(j);
      env.sys.rad_alert <= 1'b0;
      env.check_memory(tag);

      // Check that the layer ended on a partial TRIPLE tile
      triple = 0;
      foreach (chw_tb_mon_pkg::history[i])
        if (chw_tb_mon_pkg::history[i].mode == chw_pkg::MODE_TRIPLE) triple++;
      if (chw_tb_mon_pkg::history.size() > 0) begin
        chw_pkg::tile_tag_t t;
        t = chw_tb_mon_pkg::history[$];
        chw_log::check(t.mode == chw_pkg::MODE_TRIPLE && (t.pixels < 16 || t.channels < 16),
                       $sformatf(
                       "%s: last tile mode %0d with %0d pixels and %0d channels",
                       tag,
                       t.mode,
                       t.pixels,
                       t.channels
                       ));
      end
      chw_log::note($sformatf(
                    "%s: %0d tiles, %0d in TRIPLE", tag, chw_tb_mon_pkg::history.size(), triple));
    endtask

    task run();
      bit alive;
      up(alive);
      if (!alive) return;
      env.axil.wr(REG_ALERT_MODE, 32'd2);
      env.axil.wr(REG_ALERT_HOLDOFF, 32'd0);
      run_case(40, 1, 0, "padded_s2_narrow alert C_OUT 40");
      run_case(24, 1, 1, "padded_s2_narrow alert from DUAL C_OUT 24");
      run_case(40, 0, 2, "padded_s2_narrow TRIPLE C_OUT 40");
    endtask
  endclass

  // Radiation alert latency and hold-off
  class test_alert extends chw_safety_test;
    int worst;
    int worst_budget;

    function new(chw_env env);
      super.new(env, "alert");
    endfunction

    // Check the latency from the last alert rise to the first TRIPLE tile
    function void check_latency(chw_layer_cfg l, string tag, bit bounded);
      int latency;
      int budget;
      budget = tile_time(l) + 100;
      if (chw_tb_mon_pkg::first_triple_cycle == 0) begin
        chw_log::check(!bounded, $sformatf("%s: no TRIPLE tile after the alert", tag));
        return;
      end
      latency = int'(chw_tb_mon_pkg::first_triple_cycle - chw_tb_mon_pkg::alert_rise_cycle);
      chw_log::note($sformatf(
                    "%s: alert to first TRIPLE tile %0d cycles, budget %0d%s",
                    tag,
                    latency,
                    budget,
                    bounded ? "" : " (taken by the next layer)"
                    ));
      if (!bounded) return;
      chw_log::check(
          latency <= budget, $sformatf(
          "%s: alert to first TRIPLE tile took %0d cycles, budget %0d", tag, latency, budget));
      if (latency - budget > worst - worst_budget || worst == 0) begin
        worst = latency;
        worst_budget = budget;
      end
    endfunction

    // Run a resident layer with the alert raised after a delay from its first tile
    task alert_run(chw_layer_cfg l, int delay, string tag);
      chw_job j;
      bit ok;
      submit_layer(l, tag, j);
      wait_first_tile(chw_tb_mon_pkg::executions, ok);
      env.cycles(delay);
      env.sys.rad_alert <= 1'b1;
      env.cov.sample_alert(0);
      env.collect(j);
      env.sys.rad_alert <= 1'b0;
      check_latency(l, tag,
                    chw_tb_mon_pkg::alert_rise_cycle + 4 < chw_tb_mon_pkg::history_cycle[$]);
    endtask

    task run();
      bit alive;
      chw_layer_cfg ls[$];
      up(alive);
      if (!alive) return;
      env.axil.wr(REG_ALERT_MODE, 32'd2);
      env.axil.wr(REG_ALERT_HOLDOFF, 32'd0);
      ls.push_back(plain_layer(3, 3, 0, 12, 12, 8, 40, 0, 0, 1, 1, 1, 1));
      ls.push_back(plain_layer(3, 3, 0, 12, 12, 32, 32, 0, 0, 1, 1, 1, 1));
      ls.push_back(plain_layer(1, 1, 0, 14, 14, 16, 48));
      ls.push_back(plain_layer(3, 3, 0, 10, 12, 40, 32, 1, 1, 1, 1, 1, 1));
      ls.push_back(plain_layer(5, 5, 1, 19, 19, 24, 32, 0, 0, 2, 2, 2, 2));

      // Pooling, residual and a layer that starts in DUAL
      ls.push_back(plain_layer(3, 3, 0, 14, 13, 16, 40, 0, 0, 1, 1, 1, 1));
      ls[$].pool = 1;
      ls[$].pool_stride2 = 1;
      ls[$].choose_params();
      ls.push_back(plain_layer(3, 3, 0, 13, 13, 24, 24, 0, 0, 1, 1, 1, 1));
      ls[$].pool  = 2;
      ls[$].pool3 = 1;
      ls[$].choose_params();
      ls.push_back(plain_layer(3, 3, 0, 12, 12, 16, 32, 0, 0, 1, 1, 1, 1));
      ls[$].res_en = 1;
      ls[$].choose_params();
      ls.push_back(plain_layer(3, 3, 0, 12, 12, 32, 48, 0, 0, 1, 1, 1, 1));
      ls[$].min_mode = 2'd1;

      foreach (ls[n]) begin
        chw_layer_cfg l;
        int span;
        int drain;
        chw_job j;
        bit ok;
        l = ls[n];
        env.run_layer(l, $sformatf("alert layer %0d load", n));
        span = int'(chw_tb_mon_pkg::history_cycle[$] - chw_tb_mon_pkg::start_cycle);

        // Alert at random cycles while tiles issue
        for (int r = 0; r < 3; r++)
        alert_run(l, $urandom_range(0, span), $sformatf("alert layer %0d run %0d", n, r));

        // Alert in the last drain cycle of the layer, held over the next layer
        submit_layer(l, $sformatf("alert layer %0d drain", n), j);
        env.collect(j);
        drain = int'(chw_tb_mon_pkg::last_drain_cycle - chw_tb_mon_pkg::start_cycle);

        // Aim again where the alert missed the cycle, since the pin and the monitor count
        // may be a cycle apart
        for (int attempt = 0; attempt < 4; attempt++) begin
          int miss;
          submit_layer(l, $sformatf("alert layer %0d last drain cycle", n), j);
          wait_first_tile(chw_tb_mon_pkg::executions, ok);
          while (chw_tb_mon_pkg::cycle + 1 < chw_tb_mon_pkg::start_cycle + drain) env.cycles(1);
          env.sys.rad_alert <= 1'b1;
          env.collect(j);
          miss = int'(chw_tb_mon_pkg::alert_rise_cycle) - int'(chw_tb_mon_pkg::last_drain_cycle);
          chw_log::note($sformatf(
                        "alert layer %0d: alert %0d cycles after the last drain cycle", n, miss));
          if (miss == 0) env.cov.sample_alert(1);
          if (miss == 0 || attempt == 3) begin
            chw_log::check(miss == 0, $sformatf(
                           "alert layer %0d: the alert never rose in the last drain cycle", n));
            break;
          end
          env.sys.rad_alert <= 1'b0;
          env.cycles(10);
          drain -= miss;
        end
        submit_layer(l, $sformatf("alert layer %0d after drain alert", n), j);
        env.collect(j);
        chw_log::check(
            chw_tb_mon_pkg::tiles_by_mode[2] > 0 && chw_tb_mon_pkg::history.size() > 0 &&
                       chw_tb_mon_pkg::history[0].mode == chw_pkg::MODE_TRIPLE,
            $sformatf("alert layer %0d: layer after a drain-cycle alert did not start in TRIPLE", n
            ));
        env.sys.rad_alert <= 1'b0;

        store_and_check(l, $sformatf("alert layer %0d", n));
      end
      before_start();
      holdoff();
      chw_log::note($sformatf(
                    "alert: worst latency %0d cycles against a budget of %0d", worst, worst_budget
                    ));
    endtask

    // Raise the alert at a measured offset before the layer's start
    task before_start();
      chw_layer_cfg l;
      chw_job j;
      longint unsigned pushed;
      int lead;
      int leads[6] = '{1, 2, 3, 4, 5, 6};
      l = plain_layer(3, 3, 0, 12, 12, 32, 32, 0, 0, 1, 1, 1, 1);
      env.run_layer(l, "alert before start load");
      foreach (leads[k]) begin
        int executions;
        int bursts;
        int seen;

        // Measure the cycles from the descriptor's last read beat to the layer start
        executions = chw_tb_mon_pkg::executions;
        submit_layer(l, $sformatf("alert before start measure %0d", k), j);
        while (chw_tb_mon_pkg::executions == executions) env.cycles(1);
        lead = int'(chw_tb_mon_pkg::start_cycle - chw_tb_mon_pkg::read_last_cycle);
        env.collect(j);

        // Aim the alert at a few cycles before the start
        executions = chw_tb_mon_pkg::executions;
        bursts = chw_tb_mon_pkg::read_bursts;
        submit_layer(l, $sformatf("alert before start %0d", k), j);
        while (chw_tb_mon_pkg::read_bursts == bursts) env.cycles(1);
        pushed = chw_tb_mon_pkg::read_last_cycle;
        while (chw_tb_mon_pkg::cycle < pushed + lead - leads[k] &&
               chw_tb_mon_pkg::executions == executions)
        env.cycles(1);
        env.sys.rad_alert <= 1'b1;
        env.collect(j);
        env.sys.rad_alert <= 1'b0;
        seen = int'(chw_tb_mon_pkg::start_cycle) - int'(chw_tb_mon_pkg::alert_rise_cycle);
        chw_log::note($sformatf(
                      "alert before start %0d: aimed %0d, rose %0d cycles before the layer start",
                      k,
                      leads[k],
                      seen
                      ));
        if (seen > 0) env.cov.sample_alert(2);
        if (seen >= 4)
          chw_log::check(
              chw_tb_mon_pkg::history[0].mode == chw_pkg::MODE_TRIPLE, $sformatf(
              "alert before start %0d: alert %0d cycles ahead, first tile not TRIPLE", k, seen));
        check_latency(l, $sformatf("alert before start %0d", k), 1);
      end
      store_and_check(l, "alert before start");
    endtask

    // The mode falls only at a layer start after the hold-off
    task holdoff();
      chw_layer_cfg l;
      chw_job j;
      bit ok;
      int holdoff_cycles;
      longint unsigned fell;
      holdoff_cycles = 6000;
      env.axil.wr(REG_ALERT_HOLDOFF, 32'(holdoff_cycles));
      l = plain_layer(3, 3, 0, 12, 12, 32, 32, 0, 0, 1, 1, 1, 1);
      env.run_layer(l, "alert hold-off load");

      // Alert up and down inside one layer
      submit_layer(l, "alert hold-off pulse", j);
      wait_first_tile(chw_tb_mon_pkg::executions, ok);
      env.cycles(tile_time(l));
      env.sys.rad_alert <= 1'b1;
      env.cycles(tile_time(l));
      env.sys.rad_alert <= 1'b0;
      fell = chw_tb_mon_pkg::cycle;
      env.cov.sample_alert(3);
      env.collect(j);
      chw_log::check(chw_tb_mon_pkg::history[$].mode == chw_pkg::MODE_TRIPLE,
                     "alert hold-off: mode fell inside the layer after the alert fell");

      // A layer starting inside the hold-off stays in TRIPLE
      submit_layer(l, "alert hold-off inside", j);
      env.collect(j);
      chw_log::check(chw_tb_mon_pkg::start_cycle < fell + holdoff_cycles, $sformatf(
                     "alert hold-off: the second layer started %0d cycles after the fall",
                     chw_tb_mon_pkg::start_cycle - fell
                     ));
      chw_log::check(
          chw_tb_mon_pkg::history[0].mode == chw_pkg::MODE_TRIPLE &&
                     chw_tb_mon_pkg::history[$].mode == chw_pkg::MODE_TRIPLE,
          "alert hold-off: a layer inside the hold-off left TRIPLE");

      // A layer starting after the hold-off runs in PERF
      while (chw_tb_mon_pkg::cycle < fell + holdoff_cycles + 20) env.cycles(1);
      submit_layer(l, "alert hold-off after", j);
      env.collect(j);
      chw_log::check(chw_tb_mon_pkg::history[0].mode == chw_pkg::MODE_PERF,
                     "alert hold-off: a layer after the hold-off did not start in PERF");
      store_and_check(l, "alert hold-off");
      env.axil.wr(REG_ALERT_HOLDOFF, 32'd0);
    endtask
  endclass

  `include "chw_tests_min.svh"
  `include "chw_tests_fault.svh"
  `include "chw_tests_dw.svh"
  `include "chw_tests_mode.svh"
  `include "chw_tests_overlap.svh"
  `include "chw_tests_boundary.svh"
  `include "chw_tests_safety.svh"
  `include "chw_tests_repair.svh"
  `include "chw_tests_soak.svh"
  `include "chw_tests_switch.svh"
  `include "chw_tests_ecc.svh"
  `include "chw_tests_queue.svh"
  `include "chw_tests_repair_upset.svh"
  `include "chw_tests_abort_reads.svh"
  `include "chw_tests_stop_range.svh"
  `include "chw_tests_range_tail.svh"
  `include "chw_tests_stop_sweep.svh"
  `include "chw_tests_spad_post.svh"

  // Return the test of a name
  function automatic chw_test create(string name, chw_env env);
    test_smoke t_smoke;
    test_random_layers t_random_layers;
    test_random_xfer t_random_xfer;
    test_int4_odd t_int4_odd;
    test_cin_small t_cin_small;
    test_kernel_sweep t_kernel_sweep;
    test_pool t_pool;
    test_residual t_residual;
    test_raw_int32 t_raw_int32;
    test_perf_target t_perf_target;
    test_err_desc_read t_err_desc_read;
    test_err_xfer t_err_xfer;
    test_err_desc t_err_desc;
    test_queue_full t_queue_full;
    test_err_range t_err_range;
    test_ecc_double t_ecc_double;
    test_reset_mid t_reset_mid;
    test_stop_idle t_stop_idle;
    test_random_init t_random_init;
    test_modes t_modes;
    test_onnx t_onnx;
    test_fault_inject t_fault_inject;
    test_replay_escalate t_replay_escalate;
    test_layer_replay t_layer_replay;
    test_padded_s2_narrow t_padded_s2_narrow;
    test_alert t_alert;
    test_selftest_smoke t_selftest_smoke;
    case (name)
      "smoke": begin
        t_smoke = new(env);
        return t_smoke;
      end
      "random_layers": begin
        t_random_layers = new(env);
        return t_random_layers;
      end
      "random_xfer": begin
        t_random_xfer = new(env);
        return t_random_xfer;
      end
      "int4_odd": begin
        t_int4_odd = new(env);
        return t_int4_odd;
      end
      "cin_small": begin
        t_cin_small = new(env);
        return t_cin_small;
      end
      "kernel_sweep": begin
        t_kernel_sweep = new(env);
        return t_kernel_sweep;
      end
      "pool": begin
        t_pool = new(env);
        return t_pool;
      end
      "residual": begin
        t_residual = new(env);
        return t_residual;
      end
      "raw_int32": begin
        t_raw_int32 = new(env);
        return t_raw_int32;
      end
      "perf_target": begin
        t_perf_target = new(env);
        return t_perf_target;
      end
      "err_desc_read": begin
        t_err_desc_read = new(env);
        return t_err_desc_read;
      end
      "err_load": begin
        t_err_xfer = new(env, 0);
        return t_err_xfer;
      end
      "err_store": begin
        t_err_xfer = new(env, 1);
        return t_err_xfer;
      end
      "err_desc": begin
        t_err_desc = new(env);
        return t_err_desc;
      end
      "err_range": begin
        t_err_range = new(env);
        return t_err_range;
      end
      "queue_full": begin
        t_queue_full = new(env);
        return t_queue_full;
      end
      "ecc_double": begin
        t_ecc_double = new(env);
        return t_ecc_double;
      end
      "reset_mid": begin
        t_reset_mid = new(env);
        return t_reset_mid;
      end
      "stop_idle": begin
        t_stop_idle = new(env);
        return t_stop_idle;
      end
      "random_init": begin
        t_random_init = new(env);
        return t_random_init;
      end
      "modes": begin
        t_modes = new(env);
        return t_modes;
      end
      "onnx_cases": begin
        t_onnx = new(env, 0);
        return t_onnx;
      end
      "onnx_model": begin
        t_onnx = new(env, 1);
        return t_onnx;
      end
      "fault_inject": begin
        t_fault_inject = new(env);
        return t_fault_inject;
      end
      "replay_escalate": begin
        t_replay_escalate = new(env);
        return t_replay_escalate;
      end
      "layer_replay": begin
        t_layer_replay = new(env);
        return t_layer_replay;
      end
      "padded_s2_narrow": begin
        t_padded_s2_narrow = new(env);
        return t_padded_s2_narrow;
      end
      "alert": begin
        t_alert = new(env);
        return t_alert;
      end
      "selftest_smoke": begin
        t_selftest_smoke = new(env);
        return t_selftest_smoke;
      end
      default: begin
        chw_test t;
        t = create_soak(name, env);
        if (t != null) return t;
        t = create_overlap(name, env);
        if (t != null) return t;
        t = create_boundary(name, env);
        if (t != null) return t;
        t = create_switch(name, env);
        if (t != null) return t;
        t = create_ecc(name, env);
        if (t != null) return t;
        t = create_queue(name, env);
        if (t != null) return t;
        t = create_repair(name, env);
        if (t != null) return t;
        t = create_repair_upset(name, env);
        if (t != null) return t;
        t = create_abort_reads(name, env);
        if (t != null) return t;
        t = create_stop_range(name, env);
        if (t != null) return t;
        t = create_range_tail(name, env);
        if (t != null) return t;
        t = create_stop_sweep(name, env);
        if (t != null) return t;
        t = create_spad_post(name, env);
        if (t != null) return t;
        return create_safety(name, env);
      end
    endcase
  endfunction

endpackage
