// Depthwise layer boundary tests

// Helpers that count depthwise tiles at their credit take and at the drain checker
class chw_boundary_test extends chw_overlap_test;
  localparam int WAIT_LIMIT = 200000;
  localparam string MODE_NAMES[3] = '{"PERF", "DUAL", "TRIPLE"};

  function new(chw_env env, string name);
    super.new(env, name);
  endfunction

  // Tiles of a depthwise layer in one mode, from the interface's tile geometry
  function int dw_tile_count(chw_layer_cfg l, int mode);
    int pixels;
    int channels;
    pixels   = mode == 2 ? 16 : 32;
    channels = mode == 0 ? 32 : mode == 1 ? 16 : 8;
    return l.out_h * ((l.out_w + pixels - 1) / pixels) * ((l.c_out + channels - 1) / channels);
  endfunction

  // Tiles of the new mode that cover one cancelled depthwise tile
  function int cover_count(chw_pkg::tile_tag_t t, int mode);
    if (mode == 2) return ((int'(t.pixels) + 15) / 16) * ((int'(t.channels) + 7) / 8);
    if (mode == 1) return (int'(t.channels) + 15) / 16;
    return 1;
  endfunction

  // Return whether a tag belongs to a context and a mode
  function bit tag_is(chw_pkg::tile_tag_t t, int ctx, int mode);
    return int'(t.ctx) == ctx && int'(t.mode) == mode;
  endfunction

  // Return the recorded depthwise tiles of a context and mode, at the credit take or at the
  // drain checker
  function void dw_tags(bit at_take, int ctx, int mode, ref chw_pkg::tile_tag_t tags[$]);
    tags.delete();
    if (at_take) begin
      foreach (chw_tb_dw_pkg::taken[i])
      if (tag_is(chw_tb_dw_pkg::taken[i], ctx, mode)) tags.push_back(chw_tb_dw_pkg::taken[i]);
    end else begin
      foreach (chw_tb_dw_pkg::streamed[i])
      if (tag_is(chw_tb_dw_pkg::streamed[i], ctx, mode)) tags.push_back(chw_tb_dw_pkg::streamed[i]);
    end
  endfunction

  // Return the tiles of a context and mode that took a credit and never reached the drain
  // checker, with the index of each among the context's takes in that mode
  function void dw_cancelled(int ctx, int mode, ref chw_pkg::tile_tag_t lost[$], ref int index[$]);
    int n;
    lost.delete();
    index.delete();
    n = 0;
    foreach (chw_tb_dw_pkg::taken[i]) begin
      bit seen;
      chw_pkg::tile_tag_t t;
      t = chw_tb_dw_pkg::taken[i];
      if (!tag_is(t, ctx, mode)) continue;
      seen = 0;
      foreach (chw_tb_dw_pkg::streamed[k])
      if (tag_is(chw_tb_dw_pkg::streamed[k], ctx, mode) && chw_tb_dw_pkg::streamed[k].epoch == t.epoch &&
          chw_tb_dw_pkg::streamed[k].seq == t.seq)
        seen = 1;
      if (!seen) begin
        lost.push_back(t);
        index.push_back(n);
      end
      n++;
    end
  endfunction

  // Mark the output pixels and channels that a list of tiles covers
  function void cover_cells(chw_pkg::tile_tag_t tags[$], ref bit cells[longint]);
    foreach (tags[i])
    for (int p = 0; p < int'(tags[i].pixels); p++)
    for (int c = 0; c < int'(tags[i].channels); c++)
    cells[(longint'(int'(tags[i].pixel_base) + p) << 12) | longint'(int'(tags[i].band_base) + c)] = 1;
  endfunction

  // Return whether two sets of output cells are equal
  function bit same_cells(bit first[longint], bit second[longint]);
    if (first.size() != second.size()) return 0;
    foreach (first[k]) if (!second.exists(k)) return 0;
    return 1;
  endfunction

  // Return the cycle of the last credit take of a context in a mode, or 0
  function longint unsigned last_take(int ctx, int mode);
    last_take = 0;
    foreach (chw_tb_dw_pkg::taken[i])
    if (tag_is(chw_tb_dw_pkg::taken[i], ctx, mode)) last_take = chw_tb_dw_pkg::taken_cycle[i];
  endfunction

  // Return the cycle of the first credit take of a context in a mode, or 0
  function longint unsigned first_take(int ctx, int mode);
    foreach (chw_tb_dw_pkg::taken[i])
    if (tag_is(chw_tb_dw_pkg::taken[i], ctx, mode)) return chw_tb_dw_pkg::taken_cycle[i];
    return 0;
  endfunction

  // Wait until the drain checker has seen a number of depthwise tags since the record started
  task wait_tags(int count, output bit ok);
    int n;
    n = 0;
    while (chw_tb_dw_pkg::streamed.size() < count && n < WAIT_LIMIT && !env.axil.dead) begin
      tick();
      n++;
    end
    ok = chw_tb_dw_pkg::streamed.size() >= count;
    chw_log::check(ok, $sformatf("%s: %0d depthwise tags seen, waited for %0d", name,
                                 chw_tb_dw_pkg::streamed.size(), count));
  endtask

  // Wait until a layer execution starts and return it
  task wait_start(int executions_before, output chw_tb_mon_pkg::chw_exec e);
    int n;
    n = 0;
    while (chw_tb_mon_pkg::executions == executions_before && n < WAIT_LIMIT && !env.axil.dead) begin
      tick();
      n++;
    end
    e = chw_tb_mon_pkg::executions != executions_before ? chw_tb_mon_pkg::newest : null;
    chw_log::check(e != null, $sformatf("%s: no layer started within %0d cycles", name, n));
  endtask

  // Check that an array layer ran once with every tile in one mode, as many as its geometry gives
  function void check_array_mode(chw_tb_mon_pkg::chw_exec e, chw_layer_cfg l, int mode,
                                 string tag);
    int wrong_mode;
    if (e == null) return;
    wrong_mode = 0;
    foreach (e.tiles[i]) if (int'(e.tiles[i].mode) != mode) wrong_mode++;
    chw_log::note($sformatf("%s: CONV layer issued %0d tiles, %0d of them in another mode than %s, expected %0d",
                            tag, e.tiles.size(), wrong_mode, MODE_NAMES[mode], tiles_in(l, mode)));
    chw_log::check(e.tiles.size() == tiles_in(l, mode) && wrong_mode == 0, $sformatf(
                   "%s: CONV layer issued %0d tiles with %0d not %s, expected %0d %s tiles", tag,
                   e.tiles.size(), wrong_mode, MODE_NAMES[mode], tiles_in(l, mode),
                   MODE_NAMES[mode]));
    chw_log::check(e.restarts == 0, $sformatf("%s: CONV layer restarted %0d times", tag,
                                              e.restarts));
  endfunction
endclass

// The alert in the first cycles of the stream of a depthwise layer's last tile, with a short
// convolution behind it and no depthwise tile queued
class test_overlap_dw_alert_stream extends chw_boundary_test;
  function new(chw_env env);
    super.new(env, "overlap_dw_alert_stream");
  endfunction

  // Run the pair with the alert a number of cycles after the last depthwise tile starts to
  // stream, moved by a correction, and return the figure and the offset seen
  task stream_case(int offset, int correction, output int latency, output int seen_offset);
    chw_layer_cfg a;
    chw_layer_cfg b;
    chw_job j;
    chw_tb_mon_pkg::chw_exec conv;
    bit ok;
    int last;
    int cancels;
    int budget;
    longint unsigned stream_start;
    string tag;
    tag = $sformatf("%s offset %0d", name, offset);
    latency = -1;
    seen_offset = -1000;

    // DWCONV A of 16 rows of one tile each, then a 1x1 CONV B with K = 32 reading its output
    a = dw_layer(0, 16, 32, 32);
    b = plain_layer(1, 1, 0, 16, 32, 32, 32);
    last = dw_tile_count(a, 0) - 1;
    budget = tile_time(b) + 100;
    j = pair_job(a, b, 1, tag);
    chw_tb_dw_pkg::record_start();
    cancels = chw_tb_dw_pkg::cancels;
    env.submit(j);
    wait_overlap(chw_tb_mon_pkg::overlap_starts, ok);
    conv = chw_tb_mon_pkg::newest;

    // Each tile starts an output row, so its stream runs 33 steps, and its tag reaches the drain
    // checker two cycles after its first step. An offset below 3 is aimed from the tag of the tile
    // before the last, and a later one from the last tile's own tag.
    if (ok) wait_tags(offset < 3 ? last : last + 1, ok);
    if (ok) begin
      if (offset < 3)
        alert_at(chw_tb_dw_pkg::streamed_cycle[last-1] - 2 + 33 + longint'(offset + correction));
      else alert_at(chw_tb_dw_pkg::streamed_cycle[last] - 2 + longint'(offset));
    end
    env.collect(j);
    env.check_memory(tag);
    chw_tb_dw_pkg::recording = 0;
    if (!ok) begin
      alert_off();
      return;
    end

    // Measure the offset from the last tile's tag
    stream_start = chw_tb_dw_pkg::streamed_cycle[last] - 2;
    seen_offset = int'(chw_tb_mon_pkg::alert_rise_cycle) - int'(stream_start);
    chw_log::check(chw_tb_dw_pkg::cancels == cancels, $sformatf(
                   "%s: %0d depthwise cancels, expected none with no tile queued", tag,
                   chw_tb_dw_pkg::cancels - cancels));
    chw_log::check(chw_tb_dw_pkg::taken.size() == last + 1 &&
                       chw_tb_dw_pkg::streamed.size() == last + 1, $sformatf(
                   "%s: %0d depthwise credit takes and %0d tags, expected %0d PERF tiles", tag,
                   chw_tb_dw_pkg::taken.size(), chw_tb_dw_pkg::streamed.size(), last + 1));

    // Check the figure from the alert to the convolution's first TRIPLE tile
    if (chw_tb_mon_pkg::first_triple_cycle != 0)
      latency = int'(chw_tb_mon_pkg::first_triple_cycle - chw_tb_mon_pkg::alert_rise_cycle);
    chw_log::note($sformatf(
                  "%s: alert %0d cycles after the last depthwise tile's stream start, its last result left the drain lanes %0d cycles after that start, first TRIPLE tile of the CONV layer %0d cycles after the alert, bound %0d",
                  tag, seen_offset, int'(chw_tb_dw_pkg::drain_last_cycle - stream_start), latency,
                  budget));
    chw_log::check(latency >= 0 && latency <= budget, $sformatf(
                   "%s: alert to first TRIPLE tile %0d cycles, bound %0d", tag, latency, budget));
    check_array_mode(conv, b, 2, tag);
    alert_off();
  endtask

  task run();
    bit alive;
    int offsets[5] = '{0, 5, 10, 20, 40};
    int figures[5];
    string line;
    up(alive);
    if (!alive) return;
    env.axil.wr(REG_ALERT_MODE, 32'd2);
    env.axil.wr(REG_ALERT_HOLDOFF, 32'd0);
    foreach (offsets[k]) begin
      int correction;
      int seen;
      correction = 0;

      // Aim again where the last tile started later or earlier than the row start predicts
      for (int attempt = 0; attempt < 3 && !env.axil.dead; attempt++) begin
        stream_case(offsets[k], correction, figures[k], seen);
        if (seen == offsets[k] || attempt == 2) begin
          chw_log::check(seen == offsets[k], $sformatf(
                         "%s offset %0d: the alert rose %0d cycles after the last depthwise tile started to stream",
                         name, offsets[k], seen));
          break;
        end
        chw_log::note($sformatf("%s offset %0d: the alert rose at offset %0d, aiming again", name,
                                offsets[k], seen));
        correction += offsets[k] - seen;
      end
    end
    line = "";
    foreach (offsets[k]) line = {line, $sformatf(" %0d:%0d", offsets[k], figures[k])};
    chw_log::note($sformatf("%s: offset:figure%s, bound %0d", name, line, 32 + 100));
  endtask
endclass

// CTRL.LAYER_REPLAY with depthwise layers: a start that waits for a higher mode behind a
// depthwise layer, a rise inside a depthwise layer, and an alert just after a CONV to DWCONV
// boundary
class test_overlap_dw_layer_replay extends chw_boundary_test;
  function new(chw_env env);
    super.new(env, "overlap_dw_layer_replay");
  endfunction

  // Set or clear CTRL.LAYER_REPLAY
  task set_replay(bit replay);
    env.axil.wr(REG_CTRL, replay ? (CTRL_ENABLE | CTRL_LAYER_REPLAY) : CTRL_ENABLE);
  endtask

  // Print and check the tiles of a depthwise layer that was restarted in a mode: every tile
  // again from its first, as many as its geometry gives, and each reaching the drain checker
  function void check_dw_restarted(chw_tb_mon_pkg::chw_exec e, chw_layer_cfg l, int mode,
                                   string tag);
    chw_pkg::tile_tag_t perf_takes[$];
    chw_pkg::tile_tag_t perf_tags[$];
    chw_pkg::tile_tag_t new_takes[$];
    chw_pkg::tile_tag_t new_tags[$];
    chw_pkg::tile_tag_t other_takes[$];
    int wrong_mode;
    if (e == null || e.ctx < 0) begin
      chw_log::check(0, $sformatf("%s: the depthwise layer's context is unknown", tag));
      return;
    end
    dw_tags(1, e.ctx, 0, perf_takes);
    dw_tags(0, e.ctx, 0, perf_tags);
    dw_tags(1, e.ctx, mode, new_takes);
    dw_tags(0, e.ctx, mode, new_tags);
    dw_tags(1, e.ctx, 3 - mode, other_takes);
    chw_log::note($sformatf(
                  "%s: depthwise layer took %0d PERF credits (%0d reached the drain checker) and %0d %s credits (%0d reached it), expected %0d %s, %0d restarts",
                  tag, perf_takes.size(), perf_tags.size(), new_takes.size(), MODE_NAMES[mode],
                  new_tags.size(), dw_tile_count(l, mode), MODE_NAMES[mode], e.restarts));
    chw_log::check(e.restarts == 1, $sformatf("%s: depthwise layer restarted %0d times, expected 1",
                                              tag, e.restarts));
    chw_log::check(new_takes.size() == dw_tile_count(l, mode) &&
                       new_tags.size() == dw_tile_count(l, mode) && other_takes.size() == 0,
                   $sformatf(
                   "%s: depthwise layer took %0d %s and %0d %s credits with %0d %s tags, expected %0d %s tiles",
                   tag, new_takes.size(), MODE_NAMES[mode], other_takes.size(),
                   MODE_NAMES[3-mode], new_tags.size(), MODE_NAMES[mode], dw_tile_count(l, mode),
                   MODE_NAMES[mode]));
    if (new_takes.size() != 0)
      chw_log::check(new_takes[0].pixel_base == 0 && new_takes[0].band_base == 0, $sformatf(
                     "%s: restarted depthwise layer began at pixel %0d channel %0d", tag,
                     new_takes[0].pixel_base, new_takes[0].band_base));
    chw_log::check(perf_tags.size() <= perf_takes.size() &&
                       perf_takes.size() - perf_tags.size() <= 2, $sformatf(
                   "%s: %0d PERF credit takes of the depthwise layer and %0d PERF tags, so %0d were cancelled, expected at most 2",
                   tag, perf_takes.size(), perf_tags.size(), perf_takes.size() - perf_tags.size()));
    wrong_mode = 0;
    foreach (e.tiles[i]) if (int'(e.tiles[i].mode) != mode) wrong_mode++;
    chw_log::check(e.tiles.size() == dw_tile_count(l, mode) && wrong_mode == 0, $sformatf(
                   "%s: restarted depthwise execution has %0d tiles, %0d not %s, expected %0d",
                   tag, e.tiles.size(), wrong_mode, MODE_NAMES[mode], dw_tile_count(l, mode)));
  endfunction

  // Print and check the tiles of a depthwise layer whose queued last tiles were cancelled for a
  // waiting start: every PERF tile once, the last one or two cancelled, then exactly the tiles of
  // the new mode that cover the cancelled ones, and no restart
  function void check_dw_recovered(chw_tb_mon_pkg::chw_exec e, chw_layer_cfg l, int mode,
                                   string tag);
    chw_pkg::tile_tag_t perf_takes[$];
    chw_pkg::tile_tag_t lost[$];
    int lost_index[$];
    chw_pkg::tile_tag_t new_takes[$];
    chw_pkg::tile_tag_t new_tags[$];
    chw_pkg::tile_tag_t other_takes[$];
    bit lost_cells[longint];
    bit new_cells[longint];
    int expected;
    bit youngest;
    dw_tags(1, e.ctx, 0, perf_takes);
    dw_cancelled(e.ctx, 0, lost, lost_index);
    dw_tags(1, e.ctx, mode, new_takes);
    dw_tags(0, e.ctx, mode, new_tags);
    dw_tags(1, e.ctx, 3 - mode, other_takes);
    expected = 0;
    youngest = 1;
    foreach (lost[i]) begin
      expected += cover_count(lost[i], mode);
      if (lost_index[i] < perf_takes.size() - lost.size()) youngest = 0;
    end
    cover_cells(lost, lost_cells);
    cover_cells(new_tags, new_cells);
    chw_log::note($sformatf(
                  "%s: depthwise layer took %0d PERF credits, %0d cancelled, then %0d %s credits (%0d tags), expected %0d PERF and %0d %s",
                  tag, perf_takes.size(), lost.size(), new_takes.size(), MODE_NAMES[mode],
                  new_tags.size(), dw_tile_count(l, 0), expected, MODE_NAMES[mode]));
    chw_log::check(perf_takes.size() == dw_tile_count(l, 0), $sformatf(
                   "%s: %0d PERF credit takes, expected %0d", tag, perf_takes.size(),
                   dw_tile_count(l, 0)));
    chw_log::check(lost.size() >= 1 && lost.size() <= 2 && youngest, $sformatf(
                   "%s: %0d PERF tiles cancelled, %s the youngest, expected the last one or two",
                   tag, lost.size(), youngest ? "all" : "not all"));
    chw_log::check(new_takes.size() == expected && new_tags.size() == expected &&
                       other_takes.size() == 0, $sformatf(
                   "%s: %0d %s and %0d %s credit takes with %0d %s tags, expected %0d %s tiles covering the cancelled ones",
                   tag, new_takes.size(), MODE_NAMES[mode], other_takes.size(), MODE_NAMES[3-mode],
                   new_tags.size(), MODE_NAMES[mode], expected, MODE_NAMES[mode]));
    chw_log::check(same_cells(lost_cells, new_cells), $sformatf(
                   "%s: the %s tiles cover %0d outputs, the cancelled tiles %0d, and the two differ",
                   tag, MODE_NAMES[mode], new_cells.size(), lost_cells.size()));
    chw_log::check(e.restarts == 0, $sformatf("%s: depthwise layer restarted %0d times", tag,
                                              e.restarts));
  endfunction

  // DWCONV A and a CONV B with a higher MIN_MODE that waits to start behind it, with the alert
  // raised as the mode change for B's start enters QUIESCE or without it
  task waiting_case(bit replay, bit alert, int mode);
    chw_layer_cfg a;
    chw_layer_cfg b;
    chw_job j;
    chw_tb_mon_pkg::chw_exec dw;
    bit ok;
    int restarts;
    int new_mode;
    longint unsigned conv_first;
    string tag;
    tag = $sformatf("%s waiting %s start, LAYER_REPLAY %0d%s", name, MODE_NAMES[mode], replay,
                    alert ? ", alert in its DRAIN" : "");
    new_mode = alert ? 2 : mode;
    a = dw_layer(0, 8, 32, 32);
    b = plain_layer(1, 1, 0, 8, 32, 32, 32);
    b.min_mode = 2'(mode);
    set_replay(replay);
    j = pair_job(a, b, 1, tag);
    restarts = chw_tb_mon_pkg::restarts;
    chw_tb_mode_pkg::clear_counts();
    chw_tb_dw_pkg::record_start();
    env.submit(j);
    wait_start(chw_tb_mon_pkg::executions, dw);
    ok = dw != null;

    // The first QUIESCE of the job is the one for B's start
    if (ok && alert) begin
      wait_state(MST_QUIESCE, WAIT_LIMIT, ok);
      chw_log::check(ok, $sformatf("%s: no mode change for the waiting start", tag));
      env.sys.rad_alert <= 1'b1;
    end
    env.collect(j);
    env.check_memory(tag);
    chw_tb_dw_pkg::recording = 0;
    conv_first = chw_tb_mon_pkg::history_cycle.size() != 0 ? chw_tb_mon_pkg::history_cycle[0] : 0;
    if (!ok || dw.ctx < 0) begin
      chw_log::check(0, $sformatf("%s: the depthwise layer never ran", tag));
      alert_off();
      return;
    end

    // The alert level must reach the state machine before DRAIN ends
    if (alert) begin
      int margin;
      margin = int'(chw_tb_mode_pkg::entered[MST_REGROUP]) - 1 -
          (int'(chw_tb_aim_pkg::alert_sync_cycle) + 1);
      chw_log::note($sformatf("%s: alert level up %0d cycles before the last cycle of DRAIN", tag,
                              margin));
      chw_log::check(margin >= 0, $sformatf("%s: the alert level missed DRAIN by %0d cycles", tag,
                                            -margin));
      check_dw_restarted(dw, a, new_mode, tag);
      chw_log::check(chw_tb_mon_pkg::restarts - restarts == 1, $sformatf(
                     "%s: %0d layer restarts, expected 1 of the depthwise layer", tag,
                     chw_tb_mon_pkg::restarts - restarts));
    end else begin
      check_dw_recovered(dw, a, new_mode, tag);
      chw_log::check(chw_tb_mon_pkg::restarts == restarts, $sformatf(
                     "%s: %0d layer restarts, expected none", tag,
                     chw_tb_mon_pkg::restarts - restarts));
    end

    // B runs every tile once in the new mode, after A's last tile has been issued
    check_array_mode(chw_tb_mon_pkg::closed_last, b, new_mode, tag);
    chw_log::check(conv_first > last_take(dw.ctx, new_mode), $sformatf(
                   "%s: the CONV layer's first tile came %0d cycles before the depthwise layer's last %s credit take",
                   tag, int'(last_take(dw.ctx, new_mode)) - int'(conv_first),
                   MODE_NAMES[new_mode]));
    alert_off();
  endtask

  // A rise after the fifth tag of a DWCONV layer with a CONV layer queued behind it, by the alert
  // to TRIPLE or by MODE_FLOOR to DUAL
  task inside_case(bit floor);
    chw_layer_cfg a;
    chw_layer_cfg b;
    chw_job j;
    chw_tb_mon_pkg::chw_exec dw;
    bit ok;
    int restarts;
    int mode;
    int latency;
    longint unsigned first;
    string tag;
    tag = $sformatf("%s %s inside the DWCONV layer", name, floor ? "MODE_FLOOR" : "alert");
    mode = floor ? 1 : 2;
    a = dw_layer(0, 10, 40, 44);
    b = plain_layer(1, 1, 0, 10, 40, 44, 16);
    set_replay(1);
    j = pair_job(a, b, 1, tag);
    restarts = chw_tb_mon_pkg::restarts;
    chw_tb_dw_pkg::record_start();
    env.submit(j);
    wait_start(chw_tb_mon_pkg::executions, dw);
    ok = dw != null;
    if (ok) wait_tags(5, ok);
    if (ok && floor) env.axil.wr(REG_MODE_FLOOR, 32'd1);
    else if (ok) env.sys.rad_alert <= 1'b1;
    env.collect(j);
    env.check_memory(tag);
    chw_tb_dw_pkg::recording = 0;
    if (!ok) begin
      alert_off();
      return;
    end
    check_dw_restarted(dw, a, mode, tag);
    chw_log::check(chw_tb_mon_pkg::restarts - restarts == 1, $sformatf(
                   "%s: %0d layer restarts, expected 1 of the depthwise layer", tag,
                   chw_tb_mon_pkg::restarts - restarts));
    check_array_mode(chw_tb_mon_pkg::closed_last, b, mode, tag);
    chw_log::check(chw_tb_mon_pkg::history_cycle.size() != 0 &&
                       chw_tb_mon_pkg::history_cycle[0] > last_take(dw.ctx, mode), $sformatf(
                   "%s: the CONV layer's first tile came before the restarted depthwise layer's last credit take",
                   tag));

    // The first TRIPLE tile counts at its credit take, against a depthwise tile time of 32
    if (!floor) begin
      first = first_take(dw.ctx, 2);
      latency = first != 0 ? int'(first - chw_tb_mon_pkg::alert_rise_cycle) : -1;
      chw_log::note($sformatf("%s: alert to first TRIPLE tile %0d cycles, bound %0d", tag,
                              latency, 32 + 100));
      chw_log::check(latency >= 0 && latency <= 32 + 100, $sformatf(
                     "%s: alert to first TRIPLE tile %0d cycles, bound %0d", tag, latency,
                     32 + 100));
    end
    alert_off();
  endtask

  // An alert a few cycles after a DWCONV layer starts behind a CONV layer, which restarts the
  // depthwise layer alone
  task boundary_case(int delay);
    chw_layer_cfg a;
    chw_layer_cfg b;
    chw_job j;
    chw_tb_mon_pkg::chw_exec conv;
    chw_tb_mon_pkg::chw_exec dw;
    bit ok;
    int restarts;
    int latency;
    int wrong_mode;
    longint unsigned first;
    string tag;
    tag = $sformatf("%s alert %0d cycles after a CONV to DWCONV boundary", name, delay);
    a = plain_layer(3, 3, 0, 10, 16, 32, 40, 0, 0, 1, 1, 1, 1);
    b = dw_layer(0, 10, 16, 40);
    set_replay(1);
    j = pair_job(a, b, 1, tag);
    restarts = chw_tb_mon_pkg::restarts;
    chw_tb_dw_pkg::record_start();
    env.submit(j);
    wait_start(chw_tb_mon_pkg::executions, conv);
    ok = conv != null;
    if (ok) wait_overlap(chw_tb_mon_pkg::overlap_starts, ok);
    if (ok) begin
      dw = chw_tb_mon_pkg::newest;
      alert_at(chw_tb_mon_pkg::overlap_start_cycle + longint'(delay));
    end
    env.collect(j);
    env.check_memory(tag);
    chw_tb_dw_pkg::recording = 0;
    if (!ok) begin
      alert_off();
      return;
    end
    chw_log::check(int'(chw_tb_mon_pkg::alert_rise_cycle - chw_tb_mon_pkg::overlap_start_cycle) ==
                   delay, $sformatf("%s: the alert rose %0d cycles after the boundary", tag, int'(
                   chw_tb_mon_pkg::alert_rise_cycle - chw_tb_mon_pkg::overlap_start_cycle)));

    // The retiring CONV layer finishes once in PERF
    wrong_mode = 0;
    foreach (conv.tiles[i]) if (conv.tiles[i].mode != chw_pkg::MODE_PERF) wrong_mode++;
    chw_log::check(conv.restarts == 0 && conv.tiles.size() == tiles_in(a, 0) && wrong_mode == 0,
                   $sformatf(
                   "%s: CONV layer restarted %0d times with %0d tiles, %0d not PERF, expected %0d PERF tiles",
                   tag, conv.restarts, conv.tiles.size(), wrong_mode, tiles_in(a, 0)));
    check_dw_restarted(dw, b, 2, tag);
    chw_log::check(chw_tb_mon_pkg::restarts - restarts == 1, $sformatf(
                   "%s: %0d layer restarts, expected 1 of the depthwise layer", tag,
                   chw_tb_mon_pkg::restarts - restarts));

    // The first TRIPLE tile counts at its credit take
    first = dw.ctx >= 0 ? first_take(dw.ctx, 2) : 0;
    latency = first != 0 ? int'(first - chw_tb_mon_pkg::alert_rise_cycle) : -1;
    chw_log::note($sformatf("%s: alert to first TRIPLE tile %0d cycles, bound %0d", tag, latency,
                            32 + 100));
    chw_log::check(latency >= 0 && latency <= 32 + 100, $sformatf(
                   "%s: alert to first TRIPLE tile %0d cycles, bound %0d", tag, latency, 32 + 100));
    alert_off();
  endtask

  task run();
    bit alive;
    int delays[3] = '{2, 4, 16};
    up(alive);
    if (!alive) return;
    env.axil.wr(REG_ALERT_MODE, 32'd2);
    env.axil.wr(REG_ALERT_HOLDOFF, 32'd0);

    // A waiting start alone, without and with LAYER_REPLAY and in both raised modes, then with
    // the alert as well
    waiting_case(0, 0, 2);
    waiting_case(1, 0, 2);
    waiting_case(1, 0, 1);
    waiting_case(1, 1, 2);

    // Rises inside a DWCONV layer and at a CONV to DWCONV boundary
    inside_case(0);
    inside_case(1);
    foreach (delays[k]) if (!env.axil.dead) boundary_case(delays[k]);
    set_replay(0);
  endtask
endclass

// Return the depthwise boundary test of a name, or null
function automatic chw_test create_boundary(string name, chw_env env);
  test_overlap_dw_alert_stream t_alert_stream;
  test_overlap_dw_layer_replay t_layer_replay;
  case (name)
    "overlap_dw_alert_stream": begin
      t_alert_stream = new(env);
      return t_alert_stream;
    end
    "overlap_dw_layer_replay": begin
      t_layer_replay = new(env);
      return t_layer_replay;
    end
    default: return null;
  endcase
endfunction
