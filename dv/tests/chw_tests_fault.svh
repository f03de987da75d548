// Fault campaign over INT8 and INT4 layers

  // Wilson score interval of k successes in n trials at 95% confidence
  function automatic void wilson(int k, int n, output real lo, output real hi);
    real z;
    real p;
    real d;
    real c;
    real h;
    z = 1.96;
    if (n == 0) begin
      lo = 0.0;
      hi = 1.0;
      return;
    end
    p  = real'(k) / n;
    d  = 1.0 + z * z / n;
    c  = (p + z * z / (2.0 * n)) / d;
    h  = z * $sqrt(p * (1.0 - p) / n + z * z / (4.0 * n * n)) / d;
    lo = c - h;
    hi = c + h;
  endfunction

  // Many single bit flips per class, one layer execution each
  class test_fault_campaign extends test_fault_inject;
    function new(chw_env env);
      super.new(env);
      name = "fault_campaign";
    endfunction

    // Return the layer of the campaign for an operand format. Each mode gets two full tiles
    // (8x8, 4x8 and 4x4 outputs of 32 channels), so that every PE holds an operand and a flip
    // can land on either side of the tile boundary.
    function chw_layer_cfg campaign_layer(bit int4, int mode);
      chw_layer_cfg l;
      l = plain_layer(3, 3, 0, mode == 0 ? 8 : 4, mode == 2 ? 4 : 8, int4 ? 31 : 16, 32, int4, 2, 1,
                      1, 1, 1);
      l.min_mode = 2'(mode);
      return l;
    endfunction

    task run();
      bit alive;
      bit int4;
      int mode_mask;
      int flips_of[3];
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
      chw_log::check(chw_tb_pe_pkg::probes_found == chw_pkg::ARRAY_DIM * (chw_pkg::ARRAY_DIM + 2 * chw_pkg::SPARE_PAIRS),
                     $sformatf("fault_campaign: %0d PE probes bound", chw_tb_pe_pkg::probes_found));

      // Hold the fault-rate level at PERF. Its default thresholds would raise DUAL layers to
      // TRIPLE after eight mismatched tiles, so later DUAL flips would be voted, not compared.
      env.axil.wr(REG_FAULT_WINDOW, 32'd0);

      for (int m = 0; m < 3 && !env.axil.dead; m++) begin
        chw_layer_cfg l;
        int tt;
        if (!mode_mask[m]) continue;
        l  = campaign_layer(int4, m);
        tt = tile_time(l);
        env.run_layer(l, $sformatf("fault_campaign %s %s load", mode_name[m], format));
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
          int col;
          int bit_index;
          int delay;
          int kind;
          int wrong;
          bit valid;
          bit ok;
          bit hit;
          kind = k % 4;
          row = $urandom_range(0, chw_pkg::ARRAY_DIM - 1);
          col = $urandom_range(0, chw_pkg::ARRAY_DIM - 1);
          bit_index = $urandom_range(0, kind == 3 ? 31 : kind == 2 ? 15 : 7);
          read_counters(prior);
          chw_tb_mon_pkg::measured_wrong_words.delete();
          executions_before = chw_tb_mon_pkg::executions;

          // Flip at a random cycle while the layer computes
          submit_layer(l, $sformatf("fault_campaign %s %0d", mode_name[m], k), j);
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
                             kind_name[kind],
                             row,
                             col,
                             bit_index,
                             later[0] - prior[0],
                             later[2] - prior[2],
                             faults
                             ));
              chw_log::check(later[3] == prior[3] && later[4] == prior[4], $sformatf(
                             "DUAL %s PE (%0d, %0d) bit %0d: escalated or uncorrectable",
                             kind_name[kind],
                             row,
                             col,
                             bit_index
                             ));
            end
            default: begin
              hit = later[1] != prior[1];
              chw_log::check(later[0] == prior[0] && later[2] == prior[2] && later[4] == prior[4],
                             $sformatf(
                             "TRIPLE %s PE (%0d, %0d) bit %0d: mismatches +%0d, replays +%0d",
                             kind_name[kind],
                             row,
                             col,
                             bit_index,
                             later[0] - prior[0],
                             later[2] - prior[2]
                             ));
            end
          endcase
          if (hit) effect[m][kind]++;
          env.cov.sample_fault(kind, m, !valid ? 0 : hit ? 2 : 1);
          $display("  flip %0d %s %s %s PE (%0d, %0d) bit %0d after %0d cycles: %s, wrong %0d%s", k,
                   mode_name[m], format, kind_name[kind], row, col, bit_index, delay,
                   hit ? "effect" : "no effect", m == 0 ? wrong : 0, valid ? "" : " (idle)");
        end

        // Rewrite the outputs without a fault, then compare them with the model
        chw_tb_mon_pkg::measuring = 0;
        if (m == 0) begin
          chw_job j;
          submit_layer(l, "fault_campaign PERF clean", j);
          env.collect(j);
        end
        store_and_check(l, $sformatf("fault_campaign %s %s", mode_name[m], format));
      end

      // Print one tally line per mode and class, then the PERF intervals
      $display("fault_campaign tally (%s operands, INT32 outputs)", format);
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

  // One upset of the feeder's route mode register per layer, while a tile's operands stream
  class test_feed_mode_flip extends chw_safety_test;
    function new(chw_env env);
      super.new(env, "feed_mode_flip");
    endfunction

    task run();
      bit alive;
      int from_mode[4] = '{2, 2, 1, 1};
      int to_mode[4] = '{3, 0, 3, 0};
      string mode_name[4] = '{"PERF", "DUAL", "TRIPLE", "code 3"};
      up(alive);
      if (!alive) return;
      chw_log::check(chw_tb_route_pkg::probes_found == 1, $sformatf(
                     "feed_mode_flip: %0d route probes bound, expected 1",
                     chw_tb_route_pkg::probes_found
                     ));

      // Hold the fault-rate level at PERF, so that every layer keeps its own mode
      env.axil.wr(REG_FAULT_WINDOW, 32'd0);

      for (int c = 0; c < 4 && !env.axil.dead; c++) begin
        chw_layer_cfg l;
        int prior[5];
        int later[5];
        int faults;
        int fault_modes[$];
        bit [31:0] fault_tiles[$];
        int stale;
        int stale_modes[$];
        bit [31:0] stale_tiles[$];
        int m;
        int at;
        int flips_before;
        int wrong_before;
        bit unused_code;
        string tag;
        m = from_mode[c];
        unused_code = to_mode[c] == 3;
        l = plain_layer(3, 3, 0, 4, m == 2 ? 4 : 8, 16, 32, 0, 2, 1, 1, 1, 1);
        l.min_mode = 2'(m);
        at = tile_time(l) / 2;
        tag = $sformatf("feed_mode_flip %s to %s", mode_name[m], mode_name[to_mode[c]]);

        // Arm the flip in the middle of the first tile's operands
        pop_faults(stale, stale_modes, stale_tiles);
        read_counters(prior);
        flips_before = chw_tb_route_pkg::flips_done;
        wrong_before = chw_tb_mon_pkg::wrong_bytes;
        chw_tb_route_pkg::arm(at, m, to_mode[c]);
        $display("%s: layer of %0dx%0d outputs and %0d channels, flip at operand %0d", tag, l.out_h,
                 l.out_w, l.c_out, at);
        env.run_layer(l, tag);
        chw_tb_route_pkg::flip_at = -1;
        read_counters(later);
        pop_faults(faults, fault_modes, fault_tiles);
        $display(
            "%s: flipped at cycle %0d, mismatches +%0d, votes +%0d, replays +%0d, escalations +%0d, uncorrectable +%0d, records %0d",
            tag, chw_tb_route_pkg::flip_cycle, later[0] - prior[0], later[1] - prior[1],
            later[2] - prior[2], later[3] - prior[3], later[4] - prior[4], faults);

        // Check the outcome against the redundancy rules
        chw_log::check(chw_tb_route_pkg::flips_done == flips_before + 1, $sformatf(
                       "%s: the flip was not made", tag));
        chw_log::check(chw_tb_mon_pkg::wrong_bytes == wrong_before, $sformatf(
                       "%s: %0d wrong output bytes", tag, chw_tb_mon_pkg::wrong_bytes - wrong_before));
        chw_log::check(later[3] == prior[3] && later[4] == prior[4], $sformatf(
                       "%s: escalated or uncorrectable", tag));
        if (unused_code) begin
          chw_log::check(later[2] > prior[2], $sformatf(
                         "%s: no replay after a parity error on every lane", tag));
        end else if (m == 1) begin
          chw_log::check(later[2] > prior[2] && later[0] > prior[0], $sformatf(
                         "%s: the copies of column pair 0 differ, but no mismatch was replayed", tag));
        end else begin
          chw_log::check(later[1] > prior[1] || later[2] > prior[2], $sformatf(
                         "%s: no vote corrected and no replay", tag));
        end
        if (later[2] > prior[2]) begin
          chw_log::check(faults > 0, $sformatf("%s: a replay without a fault record", tag));
          foreach (fault_modes[i])
          chw_log::check(fault_modes[i] == m, $sformatf(
                         "%s: fault record %0d has mode %0d", tag, i, fault_modes[i]));
        end
      end
    endtask
  endclass
