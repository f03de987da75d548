// Range errors at the end of each access, and ignored fields

// Read and write bursts of the AXI4 master, in the order they were accepted
class chw_burst_log;
  virtual chw_axi_if vif;
  virtual chw_sys_if sys;
  bit [39:0] ar_addr[$];
  int ar_beats[$];
  bit [39:0] aw_addr[$];
  int aw_beats[$];

  function new(virtual chw_axi_if vif, virtual chw_sys_if sys);
    this.vif = vif;
    this.sys = sys;
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      if (sys.rst_n !== 1'b1) continue;
      if (vif.arvalid === 1'b1 && vif.arready === 1'b1) begin
        ar_addr.push_back(vif.araddr);
        ar_beats.push_back(int'(vif.arlen) + 1);
      end
      if (vif.awvalid === 1'b1 && vif.awready === 1'b1) begin
        aw_addr.push_back(vif.awaddr);
        aw_beats.push_back(int'(vif.awlen) + 1);
      end
    end
  endtask

  // Return how many bursts from a mark on meet a byte range
  function int meeting(bit write, int from, bit [39:0] lo, int bytes);
    bit [39:0] hi;
    int n;
    hi = lo + 40'(bytes);
    n  = 0;
    if (write) begin
      for (int i = from; i < aw_addr.size(); i++)
      if (aw_addr[i] < hi && aw_addr[i] + 40'(32 * aw_beats[i]) > lo) n++;
    end else begin
      for (int i = from; i < ar_addr.size(); i++)
      if (ar_addr[i] < hi && ar_addr[i] + 40'(32 * ar_beats[i]) > lo) n++;
    end
    return n;
  endfunction
endclass

// Tensors and transfers placed at the end of the scratchpad, with the checks of their records
class chw_tail_test extends chw_edge_test;
  chw_burst_log bursts;
  int failures;
  int cases;
  string profiles[3] = '{"fast", "default", "slow"};

  function new(chw_env env, string name);
    super.new(env, name);
    bursts = new(env.axi.vif, env.sys);
  endfunction

  // Start the burst log and bring the block up
  task begin_test(output bit alive);
    fork
      bursts.run();
    join_none
    up(alive);
  endtask

  // Count a case as failed where checks failed while it ran
  function void close_case(string tag, int failed_before);
    cases++;
    if (chw_log::failed != failed_before) begin
      failures++;
      chw_log::note($sformatf("%s: FAILED", tag));
    end else chw_log::note($sformatf("%s: passed", tag));
  endfunction

  function void summary();
    chw_log::note($sformatf("%s: %0d of %0d cases failed", name, failures, cases));
  endfunction

  // Return the base that puts the last word of a tensor's last element at an address
  function int base_for(int last_word, int last_offset, int bytes);
    return last_word - 8 * ((bytes + 7) / 8 - 1) - last_offset;
  endfunction

  // Move one tensor of a placed layer so that its last word lies at an address
  function void move_tail(chw_layer_cfg l, string what, int last_word);
    int offset;
    case (what)
      "output": begin
        offset = (l.final_h() - 1) * l.out_row_pitch + (l.final_w() - 1) * l.out_pitch;
        l.out_base = 20'(base_for(last_word, offset, l.out_pixel_bytes()));
      end
      "input": begin
        offset = (l.in_h - 1) * l.in_row_pitch + (l.in_w - 1) * l.in_pitch;
        l.in_base = 20'(base_for(last_word, offset, l.pos_bytes()));
      end
      "weight": begin
        offset = (l.c_out - 1) * l.wgt_pitch;
        l.wgt_base = 20'(base_for(last_word, offset, l.k_len()));
      end
      "param": l.param_base = 20'(base_for(last_word, 32 + 16 * (l.c_out - 1), 16));
      default: begin
        offset = (l.out_h - 1) * l.res_row_pitch + (l.out_w - 1) * l.res_pitch;
        l.res_base = 20'(base_for(last_word, offset, l.c_out));
      end
    endcase
  endfunction

  // Return the lowest byte of a tensor
  function int tensor_base(chw_layer_cfg l, string what);
    case (what)
      "output": return int'(l.out_base);
      "input": return int'(l.in_base);
      "weight": return int'(l.wgt_base);
      "param": return int'(l.param_base);
      default: return int'(l.res_base);
    endcase
  endfunction

  // Add the words at or above the scratchpad end that a byte range touches
  function void add_beyond(ref bit words[int], input int lo, input int bytes);
    if (lo + bytes <= SPAD_END) return;
    for (int a = lo; a < lo + bytes; a++) if (a >= SPAD_END) words[a/8*8] = 1;
  endfunction

  // Collect the words at or above the end that a layer touches: the pixels of its input, its
  // weight vectors, the parameter entries (the header only with RES_EN), the residual pixels
  // at their addresses without bits 2:0, and its final output pixels
  function void layer_beyond(chw_layer_cfg l, ref bit words[int]);
    int base;
    int row;
    int pitch;
    words.delete();
    base = int'(l.in_base);
    for (int y = 0; y < l.in_h; y++)
    for (int x = 0; x < l.in_w; x++)
    add_beyond(words, base + y * l.in_row_pitch + x * l.in_pitch, l.pos_bytes());
    base = int'(l.wgt_base);
    for (int c = 0; c < l.c_out; c++) add_beyond(words, base + c * l.wgt_pitch, l.k_len());
    base = int'(l.param_base);
    if (l.res_en) add_beyond(words, base, l.param_table_bytes());
    else add_beyond(words, base + 32, 16 * l.c_out);
    if (l.res_en) begin
      base  = int'(l.res_base) / 8 * 8;
      row   = int'(l.res_row_pitch) / 8 * 8;
      pitch = int'(l.res_pitch) / 8 * 8;
      for (int y = 0; y < l.out_h; y++)
      for (int x = 0; x < l.out_w; x++) add_beyond(words, base + y * row + x * pitch, l.c_out);
    end
    base = int'(l.out_base);
    for (int y = 0; y < l.final_h(); y++)
    for (int x = 0; x < l.final_w(); x++)
    add_beyond(words, base + y * l.out_row_pitch + x * l.out_pitch, l.out_pixel_bytes());
  endfunction

  // Set the record expected of a job that a range error ends at a descriptor. The failing
  // address is the one word beyond the end, or any of them where the access touches several.
  function void expect_tail(chw_job j, int index, bit words[int], bit model_index = 1);
    int lo;
    int hi;
    chw_log::check(
        j.exp_status == ST_RANGE_ERROR && (!model_index || j.exp_index == index), $sformatf(
        "%s: the model predicts status %0d at index %0d, expected RANGE_ERROR at %0d",
        j.name,
        j.exp_status,
        j.exp_index,
        index
        ));
    j.exp_status = ST_RANGE_ERROR;
    j.exp_index = index;
    lo = SPAD_SPACE;
    hi = 0;
    foreach (words[a]) begin
      if (a < lo) lo = a;
      if (a + 8 > hi) hi = a + 8;
    end
    j.addr_in_range = words.size() != 1;
    j.exp_addr = 40'(lo);
    j.addr_lo = 40'(lo);
    j.addr_hi = 40'(hi);
  endfunction

  // Check that the failing address is one of the words the job touched beyond the end
  function void check_word(chw_job j, bit words[int]);
    int a;
    if (!j.done || j.status != ST_RANGE_ERROR) return;
    a = int'(j.fail_addr[19:0]);
    chw_log::check(j.fail_addr < 40'(SPAD_SPACE) && words.exists(a), $sformatf(
                   "%s: failing address 0x%010h is no word that the job touches beyond 0xBFFFF",
                   j.name,
                   j.fail_addr
                   ));
  endfunction

  // Let the output monitor pass over the layers of an aborted job from its failing descriptor on,
  // so that it keeps its images of the jobs queued behind it
  function void expect_abandoned(chw_job j, int from);
    for (int k = from; k < j.descs.size(); k++) begin
      chw_tb_mon_pkg::chw_layer_image image;
      if (j.descs[k].layer == null) continue;
      image = new();
      image.name = $sformatf("%s descriptor %0d", j.name, k);
      image.job = j.id;
      image.layer_id = j.descs[k].layer.layer_id;
      image.out_base = j.descs[k].layer.out_base;
      image.job_aborted = 1;
      chw_tb_mon_pkg::expected.push_back(image);
    end
  endfunction

  // Keep undefined only the channel bytes of an aborted layer's outputs, since the rest of each
  // pixel's words is never written
  function void narrow_unknown(chw_layer_cfg l);
    int base;
    int span;
    int row;
    int pitch;
    int bytes;
    int fh;
    int fw;
    base = int'(l.out_base);
    row = int'(l.out_row_pitch);
    pitch = int'(l.out_pitch);
    bytes = l.out_pixel_bytes();
    fh = l.final_h();
    fw = l.final_w();
    span = (fh - 1) * row + fw * pitch;
    for (int rel = 0; rel < span; rel++) begin
      int a;
      if (rel / row < fh && rel % row / pitch < fw && rel % row % pitch < bytes) continue;
      a = (base + rel) % SPAD_SPACE;
      if (env.spad_unknown.exists(a)) env.spad_unknown.delete(a);
    end
  endfunction

  // Return the bytes from a transfer's memory address to the end of its last run
  function int mem_span(chw_xfer_cfg x);
    bit [39:0] hi;
    hi = x.mem_at(x.count1 - 1, x.count2 - 1, x.run_bytes);
    return int'(hi - x.mem_addr);
  endfunction

  // Check that a later transfer of an aborted job issued no data burst since the marks
  function void check_not_started(chw_xfer_cfg x, int ar_mark, int aw_mark, string tag);
    int n;
    n = bursts.meeting(x.store, x.store ? aw_mark : ar_mark, x.mem_addr, mem_span(x));
    chw_log::check(n == 0, $sformatf(
                   "%s: %0d %s bursts of the later %s at 0x%010h, expected none after the range error",
                   tag,
                   n,
                   x.store ? "write" : "read",
                   x.store ? "STORE" : "LOAD",
                   x.mem_addr
                   ));
  endfunction

  // Add a STORE of a scratchpad window, clipped to the scratchpad, to fresh memory
  function void add_window_store(chw_job j, int lo, int hi);
    if (lo < 0) lo = 0;
    if (hi > SPAD_END) hi = SPAD_END;
    j.add_xfer(env.xfer(1, env.alloc_mem(hi - lo), 20'(lo), hi - lo, 1, 1, 0, 0, 0, 0), 1);
  endfunction

  // Store a window and compare memory with the model
  task check_window(int lo, int hi, string tag);
    chw_job j;
    j = new();
    j.name = $sformatf("%s, store of 0x%05h..0x%05h", tag, lo, hi);
    add_window_store(j, lo, hi);
    env.run_job(j);
    env.check_memory(j.name);
  endtask

  // Return the output region of a layer
  function void output_region(chw_layer_cfg l, output int lo, output int hi);
    lo = int'(l.out_base);
    hi = lo + (l.final_h() - 1) * l.out_row_pitch + l.final_w() * l.out_pitch;
  endfunction

  // Widen every pitch by one word, so that the slack after each last element lies beyond the end
  function void widen_pitches(chw_layer_cfg l);
    l.in_pitch += 16'd8;
    l.in_row_pitch = 20'(l.in_w * l.in_pitch + 8);
    l.wgt_pitch += 20'd8;
    l.out_pitch += 16'd8;
    l.out_row_pitch = 20'(l.final_w() * l.out_pitch + 8);
    l.res_pitch += 16'd8;
    l.res_row_pitch = 20'(l.out_w * l.res_pitch + 8);
  endfunction

  // Set bits 2:0 of the residual address and pitches and stage the table again in a setup job
  function void dirty_residual(chw_job setup, chw_layer_cfg l);
    byte unsigned b[];
    bit [39:0] m;
    l.res_base |= 20'($urandom_range(1, 7));
    l.res_pitch |= 16'($urandom_range(1, 7));
    l.res_row_pitch |= 20'($urandom_range(1, 7));
    l.param_bytes(b);
    m = env.alloc_mem(b.size());
    env.mem_write(m, b);
    setup.add_xfer(env.xfer(0, m, l.param_base, b.size(), 1, 1, 0, 0, 0, 0), 1);
  endfunction

  // Return a layer of a named shape
  function chw_layer_cfg shaped(string shape);
    chw_layer_cfg l;
    case (shape)
      "int8": l = plain_layer(1, 1, 0, 6, 7, 16, 12);
      "int8_3x3": l = plain_layer(3, 3, 0, 6, 7, 12, 16, 0, 0, 1, 1, 1, 1);
      "int8_3x3s2": l = plain_layer(3, 3, 1, 9, 11, 8, 20, 0, 0, 1, 1, 1, 1);
      "pad_beyond": l = plain_layer(5, 5, 0, 6, 7, 12, 16, 0, 0, 1, 3, 2, 2);
      "int32": l = plain_layer(3, 3, 0, 5, 6, 8, 6, 0, 2, 1, 1, 1, 1);
      "int4_out": l = plain_layer(1, 1, 0, 7, 5, 16, 17, 0, 1);
      "two_bands": l = plain_layer(1, 1, 0, 5, 6, 24, 40);
      "int4_in": l = plain_layer(3, 3, 0, 6, 6, 25, 16, 1, 0, 1, 1, 1, 1);
      "residual": l = residual_layer(1, 6, 7, 16, 12);
      "residual_3x3": l = residual_layer(3, 6, 6, 12, 20);
      "max2s1", "avg3s2", "max3s1", "avg2s2": begin
        l = plain_layer(3, 3, 0, 8, 9, 8, shape == "max3s1" ? 21 : 20, 0, shape == "max3s1", 1, 1,
                        1, 1);
        l.pool = shape.substr(0, 2) == "max" ? 2'd1 : 2'd2;
        l.pool3 = shape.substr(3, 3) == "3";
        l.pool_stride2 = shape.substr(5, 5) == "2";
        l.choose_params();
      end
      "dw": l = dw_layer(0, 6, 8, 40);
      "dw_wide": l = dw_layer(0, 5, 7, 70);
      "dw_s2": l = dw_layer(1, 9, 10, 32);
      "dw_int32", "dw_int4", "dw_pool", "dw_residual": begin
        l = dw_layer(0, 6, 7, shape == "dw_int4" ? 33 : shape == "dw_int32" ? 12 : 24);
        if (shape == "dw_int32") l.out_fmt = 2'd2;
        if (shape == "dw_int4") l.out_fmt = 2'd1;
        if (shape == "dw_pool") begin
          l.pool = 2'd1;
          l.pool_stride2 = 1;
        end
        if (shape == "dw_residual") l.res_en = 1;
        l.c_in = 1;
        l.choose_params();
        l.c_in = l.c_out;
      end
      default: begin
        chw_log::check(0, $sformatf("%s: unknown layer shape %s", name, shape));
        l = plain_layer(1, 1, 0, 4, 4, 8, 8);
      end
    endcase
    return l;
  endfunction

  // Return whether the build has what a shape needs
  function bit shape_built(string shape);
    if (shape.substr(0, 1) == "dw") return env.model.has_dw;
    if (shape == "int4_in") return env.model.has_int4;
    return 1;
  endfunction

  // Run one compute layer with one tensor moved to the end of the scratchpad. With beyond set the
  // tensor's last word is 0xC0000, so the job must end with RANGE_ERROR at the layer and that word,
  // and the later transfers, which wait for it, must issue no burst. Otherwise the tensor ends at
  // 0xBFFFF with the slack of its pitches beyond, and the layer must give the model's results.
  // The window at the end is loaded first and stored after, so bytes that the layer does not
  // write are compared too.
  task tail_case(chw_layer_cfg l, string what, bit beyond, bit lead_load, bit low_bits,
                 string tag);
    chw_job setup;
    chw_job j;
    chw_xfer_cfg later_load;
    chw_xfer_cfg later_store;
    bit words[int];
    int lo;
    int out_lo;
    int out_hi;
    int index;
    int ar_mark;
    int aw_mark;
    int executions;
    int failed_before;
    failed_before = chw_log::failed;
    chw_log::note({tag, ": start"});

    // Place the layer low and move one tensor to the end. Consecutive cases take different bases,
    // since the output monitor would credit an aborted layer's writes over the outputs of the
    // layer before it to that layer.
    l.choose_pitches(1);
    if (!beyond) widen_pitches(l);
    env.place_layer(l, 20'h20000 + 20'h8000 * 20'(cases % 4));
    move_tail(l, what, beyond ? SPAD_END : SPAD_END - 8);
    lo = (tensor_base(l, what) - 64) / 8 * 8;
    chw_log::note($sformatf(
                  "%s: %s, in 0x%05h wgt 0x%05h param 0x%05h res 0x%05h out 0x%05h",
                  tag,
                  l.describe(),
                  l.in_base,
                  l.wgt_base,
                  l.param_base,
                  l.res_base,
                  l.out_base
                  ));

    // Fill the window, then load the operands inside the scratchpad
    setup = new();
    setup.name = {tag, " operands"};
    setup.add_xfer(fresh(20'(lo), SPAD_END - lo), 1);
    add_operands(setup, l);
    if (low_bits) dirty_residual(setup, l);
    layer_beyond(l, words);
    env.run_job(setup);

    // The layer, with WAIT set on the transfers behind it
    j = new();
    j.name = tag;
    if (lead_load) j.add_xfer(fresh(20'h70000 + 20'(8 * $urandom_range(0, 31)), 64), 1);
    index = j.descs.size();
    j.add_layer(l, 1);
    later_load = fresh(20'h71000 + 20'($urandom_range(0, 63)), 64);
    j.add_xfer(later_load, 1);
    later_store = env.xfer(1, env.alloc_mem(64), 20'h70000, 64, 1, 1, 0, 0, 0, 0);
    j.add_xfer(later_store, 1);
    env.place(j);
    env.predict(j);
    if (beyond) begin
      expect_tail(j, index, words);
      expect_abandoned(j, index);
    end else
      chw_log::check(j.exp_status == ST_OK && words.size() == 0, $sformatf(
                     "%s: the model predicts status %0d and %0d words beyond, expected OK and none",
                     tag,
                     j.exp_status,
                     words.size()
                     ));
    ar_mark = bursts.ar_addr.size();
    aw_mark = bursts.aw_addr.size();
    executions = chw_tb_mon_pkg::executions;
    push_placed(j);
    env.collect(j);
    chw_log::note($sformatf(
                  "%s: status %0d, index %0d, failing address 0x%010h",
                  tag,
                  j.status,
                  j.index,
                  j.fail_addr
                  ));
    chw_log::check(chw_tb_mon_pkg::executions == executions + 1, $sformatf(
                   "%s: %0d layer starts, expected one", tag, chw_tb_mon_pkg::executions - executions
                   ));
    if (beyond) begin
      check_word(j, words);
      check_not_started(later_load, ar_mark, aw_mark, tag);
      check_not_started(later_store, ar_mark, aw_mark, tag);
      if (what == "output") narrow_unknown(l);
    end

    // Compare the window, and the outputs where they lie below it
    check_window(lo, SPAD_END, tag);
    output_region(l, out_lo, out_hi);
    if (!beyond && out_hi <= lo) check_window(out_lo - 64, out_hi + 64, tag);
    close_case(tag, failed_before);
  endtask

  // Run one transfer between a LOAD and two later transfers without WAIT. With first_word set, the
  // job must end with RANGE_ERROR at the transfer and that word, and the later transfers must
  // issue no burst. With first_word negative the job must end OK.
  task xfer_case(bit store, int spad, int run, int n1, int n2, int s1, int s2, int first_word,
                 string tag);
    chw_job setup;
    chw_job j;
    chw_xfer_cfg x;
    chw_xfer_cfg later_load;
    chw_xfer_cfg later_store;
    bit words[int];
    int lo;
    int ar_mark;
    int aw_mark;
    int failed_before;
    failed_before = chw_log::failed;
    chw_log::note({tag, ": start"});

    // Fill a window below the transfer up to the end
    lo = (spad < SPAD_END - 64 ? spad - 64 : SPAD_END - 128) / 8 * 8;
    setup = new();
    setup.name = {tag, " window"};
    setup.add_xfer(fresh(20'(lo), SPAD_END - lo), 1);
    env.run_job(setup);

    // A LOAD, the transfer, and a LOAD and a STORE without WAIT behind it
    if (store)
      x = env.xfer(1, env.alloc_mem((run + 8) * n1 * n2 + 16 * n2 + 64), 20'(spad), run, n1, n2,
                   run + 8, (run + 8) * n1 + 16, s1, s2);
    else x = fresh(20'(spad), run, n1, n2, s1, s2);
    j = new();
    j.name = tag;
    j.add_xfer(fresh(20'h70000 + 20'(8 * $urandom_range(0, 31)), 64), 1);
    j.add_xfer(x, 1);
    later_load = fresh(20'h71000 + 20'($urandom_range(0, 63)), 64);
    j.add_xfer(later_load, 0);
    later_store = env.xfer(1, env.alloc_mem(64), 20'h70000, 64, 1, 1, 0, 0, 0, 0);
    j.add_xfer(later_store, 0);
    chw_log::note($sformatf("%s: %s", tag, x.describe()));
    env.place(j);
    env.predict(j);
    if (first_word >= 0) begin
      words[first_word] = 1;
      expect_tail(j, 1, words);
    end else
      chw_log::check(j.exp_status == ST_OK, $sformatf(
                     "%s: the model predicts status %0d, expected OK", tag, j.exp_status));
    ar_mark = bursts.ar_addr.size();
    aw_mark = bursts.aw_addr.size();
    push_placed(j);
    env.collect(j);
    chw_log::note($sformatf(
                  "%s: status %0d, index %0d, failing address 0x%010h",
                  tag,
                  j.status,
                  j.index,
                  j.fail_addr
                  ));
    if (first_word >= 0) begin
      check_not_started(later_load, ar_mark, aw_mark, tag);
      check_not_started(later_store, ar_mark, aw_mark, tag);
    end
    env.check_memory(tag);
    check_window(lo, SPAD_END, tag);
    close_case(tag, failed_before);
  endtask
endclass

// Transfers whose last scratchpad words lie at 0xC0000 and above: STOREs with one to three words
// beyond, a word or a byte straddling the end, and LOADs and STOREs with strides whose last run
// or row lands beyond. Each must end with RANGE_ERROR at index 1 and the first word beyond in
// transfer order, with no burst of the LOAD and STORE behind it.
class test_range_tail_xfer extends chw_tail_test;
  function new(chw_env env);
    super.new(env, "range_tail_xfer");
  endfunction

  task run();
    bit alive;
    begin_test(alive);
    if (!alive) return;
    for (int k = 1; k <= 3; k++) begin
      env.axi.profile(profiles[k-1]);
      xfer_case(1, 'hBFFE0, 32 + 8 * k, 1, 1, 0, 0, SPAD_END, $sformatf(
                "range_tail_xfer STORE with %0d words beyond", k));
    end
    env.axi.profile("default");
    xfer_case(1, 'hBFFFC, 8, 1, 1, 0, 0, SPAD_END, "range_tail_xfer STORE of a straddling word");
    env.axi.profile("fast");
    xfer_case(1, 'hBFFF9, 8, 1, 1, 0, 0, SPAD_END, "range_tail_xfer STORE with one byte beyond");
    env.axi.profile("slow");
    xfer_case(1, 'hC0080 - 2 * 'h400, 24, 2, 3, 64, 'h400, 'hC0080,
              "range_tail_xfer STORE whose last row lies beyond");
    xfer_case(0, 'hC0080 - 2 * 'h400, 24, 2, 3, 64, 'h400, 'hC0080,
              "range_tail_xfer LOAD whose last row lies beyond");
    env.axi.profile("default");
    xfer_case(0, 'hBFFE8 - 96 - 'h100, 40, 3, 2, 48, 'h100, SPAD_END,
              "range_tail_xfer LOAD whose last run straddles the end");
    env.axi.profile("fast");
    xfer_case(0, 'hC0000 - 'h1A0, 16, 4, 2, 'h80, 'h20, SPAD_END,
              "range_tail_xfer LOAD whose last inner run alone lies beyond");
    xfer_case(1, 'hBFFFE - 2 * 'h61 - 'h300, 3, 3, 2, 'h61, 'h300, SPAD_END,
              "range_tail_xfer STORE whose last run has one byte beyond");
    env.axi.profile("default");
    xfer_case(0, 'hBE800, 100, 1, 3, 0, 'h1000, 'hC0800,
              "range_tail_xfer LOAD whose last row lies far beyond");
    env.axi.profile("fast");
    xfer_case(0, 'hC0080, 16, 1, 1, 0, 0, 'hC0080, "range_tail_xfer LOAD of two words wholly beyond");
    xfer_case(1, 'hC0100, 32, 1, 1, 0, 0, 'hC0100, "range_tail_xfer STORE of four words wholly beyond");
    summary();
  endtask
endclass

// Compute layers whose last access lies at 0xC0000: outputs in INT8, INT32 and INT4, over two
// channel bands, after a stride, and after each pooling, then input pixels in INT8 and INT4,
// weight vectors, parameter entries and residual pixels. Each must end with RANGE_ERROR at the
// layer and that word, with no start of the transfers that wait behind it.
class test_range_tail_conv extends chw_tail_test;
  function new(chw_env env);
    super.new(env, "range_tail_conv");
  endfunction

  task run();
    bit alive;
    string shapes[$];
    string whats[$];
    begin_test(alive);
    if (!alive) return;
    shapes = '{"int8", "int8_3x3s2", "int32", "int4_out", "two_bands", "max2s1", "avg3s2",
               "max3s1", "avg2s2", "int8", "int8_3x3", "int4_in", "two_bands", "int8_3x3",
               "two_bands", "int4_in", "int8", "two_bands", "residual", "residual",
               "residual_3x3"};
    whats = '{"output", "output", "output", "output", "output", "output", "output", "output",
              "output", "input", "input", "input", "input", "weight", "weight", "weight", "param",
              "param", "param", "residual", "residual"};
    foreach (shapes[k]) begin
      if (!shape_built(shapes[k])) begin
        chw_log::note($sformatf(
                      "range_tail_conv: %s %s left out, since this build has no INT4 operands",
                      shapes[k],
                      whats[k]
                      ));
        continue;
      end
      env.axi.profile(profiles[k%3]);
      tail_case(shaped(shapes[k]), whats[k], 1, k % 2, 0, $sformatf(
                "range_tail_conv %s %s beyond", shapes[k], whats[k]));
    end
    summary();
  endtask
endclass

// Depthwise layers whose last access lies at 0xC0000: outputs in INT8, INT32 and INT4, after a
// stride and after pooling, then input pixels over one and three channel groups, weight vectors,
// parameter entries and residual pixels
class test_range_tail_dw extends chw_tail_test;
  function new(chw_env env);
    super.new(env, "range_tail_dw");
  endfunction

  task run();
    bit alive;
    string shapes[$];
    string whats[$];
    begin_test(alive);
    if (!alive) return;
    if (!env.model.has_dw) begin
      chw_log::check(0, "range_tail_dw: this build has no depthwise engine");
      return;
    end
    shapes = '{"dw", "dw_int32", "dw_int4", "dw_s2", "dw_pool", "dw", "dw_wide", "dw", "dw_wide",
               "dw", "dw_residual", "dw_residual"};
    whats = '{"output", "output", "output", "output", "output", "input", "input", "weight",
              "weight", "param", "residual", "param"};
    foreach (shapes[k]) begin
      env.axi.profile(profiles[k%3]);
      tail_case(shaped(shapes[k]), whats[k], 1, k % 2, 0, $sformatf(
                "range_tail_dw %s %s beyond", shapes[k], whats[k]));
    end
    summary();
  endtask
endclass

// The same tensors and transfers ending exactly at 0xBFFFF, with the slack of every pitch and the
// padding beyond the end, which no access touches. Each must complete OK with the model's results.
class test_range_tail_exact extends chw_tail_test;
  function new(chw_env env);
    super.new(env, "range_tail_exact");
  endfunction

  task run();
    bit alive;
    string shapes[$];
    string whats[$];
    begin_test(alive);
    if (!alive) return;
    shapes = '{"int8", "int32", "int4_out", "two_bands", "avg3s2", "int8_3x3", "pad_beyond",
               "int4_in", "int8_3x3", "two_bands", "residual", "residual", "dw", "dw_pool", "dw_wide",
               "dw", "dw", "dw_residual"};
    whats = '{"output", "output", "output", "output", "output", "input", "input", "input",
              "weight", "param", "param", "residual", "output", "output", "input", "weight",
              "param", "residual"};
    foreach (shapes[k]) begin
      if (!shape_built(shapes[k])) begin
        chw_log::note($sformatf(
                      "range_tail_exact: %s %s left out, since this build lacks it", shapes[k],
                      whats[k]));
        continue;
      end
      env.axi.profile(profiles[k%3]);
      tail_case(shaped(shapes[k]), whats[k], 0, k % 2, 0, $sformatf(
                "range_tail_exact %s %s ending at 0xBFFFF", shapes[k], whats[k]));
    end
    env.axi.profile("default");
    xfer_case(0, 'hBFFF9, 7, 1, 1, 0, 0, -1, "range_tail_exact LOAD ending at 0xBFFFF");
    xfer_case(1, 'hBFFE1, 31, 1, 1, 0, 0, -1, "range_tail_exact STORE ending at 0xBFFFF");
    env.axi.profile("slow");
    xfer_case(0, 'hC0000 - 24 - 80 - 'h100, 24, 3, 2, 40, 'h100, -1,
              "range_tail_exact LOAD with strides ending at 0xBFFFF");
    xfer_case(1, 'hC0000 - 5 - 2 * 'h61 - 'h300, 5, 3, 2, 'h61, 'h300, -1,
              "range_tail_exact STORE with strides ending at 0xBFFFF");
    summary();
  endtask
endclass

// A job whose last access lies beyond the end, with a second job queued behind it. The range
// error must end the first job with its own record, the block must halt with the second job still
// queued and none of its bursts issued, and after CTRL.RESUME the second job must complete OK.
class test_range_tail_jobs extends chw_tail_test;
  function new(chw_env env);
    super.new(env, "range_tail_jobs");
  endfunction

  // Stage a layer's operands low in the scratchpad in a setup job
  function chw_layer_cfg staged(chw_job setup, chw_layer_cfg l, bit [19:0] base);
    l.choose_pitches(1);
    env.place_layer(l, base);
    add_operands(setup, l);
    return l;
  endfunction

  // Run one variant of the first job
  task job_case(int v, string tag);
    chw_job setup;
    chw_job first;
    chw_job second;
    chw_layer_cfg l;
    chw_layer_cfg other;
    bit words[int];
    bit ok;
    bit [31:0] st;
    bit [31:0] idx;
    bit [39:0] fa;
    bit [31:0] v32;
    int index;
    int ar_mark;
    int failed_before;
    failed_before = chw_log::failed;
    chw_log::note({tag, ": start"});

    // Stage the operands of the first job's layers and fill the end of the scratchpad
    setup = new();
    setup.name = {tag, " operands"};
    setup.add_xfer(fresh(20'hBF000, SPAD_END - 'hBF000), 1);
    first = new();
    first.name = tag;
    case (v)
      0: begin
        first.add_xfer(fresh(20'h70000, 64), 1);
        first.add_xfer(fresh(20'hBFFF8, 16), 1);
        words[SPAD_END] = 1;
        index = 1;
      end
      1: begin
        first.add_xfer(fresh(20'h70000, 64), 1);
        first.add_xfer(env.xfer(1, env.alloc_mem(8), 20'hBFFFC, 8, 1, 1, 0, 0, 0, 0), 1);
        words[SPAD_END] = 1;
        index = 1;
      end
      2, 3, 4, 6: begin
        if (v == 4) begin
          l = staged(setup, shaped("dw"), 20'h20000);
        end else if (v == 6) begin
          l = staged(setup, shaped("residual"), 20'h20000);
          first.add_xfer(fresh(20'h70000, 64), 1);
        end else l = staged(setup, shaped(v == 3 ? "avg2s2" : "int8_3x3"), 20'h20000);
        move_tail(l, v == 6 ? "residual" : "output", SPAD_END);
        if (v == 6) begin
          byte unsigned b[];
          bit [39:0] m;
          l.param_bytes(b);
          m = env.alloc_mem(b.size());
          env.mem_write(m, b);
          setup.add_xfer(env.xfer(0, m, l.param_base, b.size(), 1, 1, 0, 0, 0, 0), 1);
        end
        index = first.descs.size();
        first.add_layer(l, 1);
        if (v == 3) begin
          other = staged(setup, shaped("int8"), 20'h40000);
          first.add_layer(other, 0);
        end
        layer_beyond(l, words);
      end
      default: begin
        // A long layer in flight while a LOAD without WAIT runs past the end
        l = staged(setup, plain_layer(3, 3, 0, 16, 16, 32, 64, 0, 0, 1, 1, 1, 1), 20'h20000);
        first.add_layer(l, 1);
        first.add_xfer(fresh(20'hBFFF8, 16), 0);
        words[SPAD_END] = 1;
        index = 0;
      end
    endcase
    env.run_job(setup);
    second = env.layer_job(plain_layer(3, 3, 0, 8, 8, 16, 24, 0, 0, 1, 1, 1, 1), {tag, " second job"});

    // Place and predict both, then push them back to back
    env.place(first);
    env.predict(first);
    expect_tail(first, index, words, v != 5);
    expect_abandoned(first, index);
    env.place(second);
    env.predict(second);
    ar_mark = bursts.ar_addr.size();
    push_placed(first);
    push_placed(second);

    // The first record, then the halt with the second job held in the queue
    env.wait_record(ok, st, idx, fa);
    chw_log::check(ok, $sformatf("%s: no completion record", tag));
    if (!ok) return;
    env.check_record(first, st, idx, fa);
    check_word(first, words);
    chw_log::note($sformatf(
                  "%s: first job status %0d, index %0d, failing address 0x%010h",
                  tag,
                  first.status,
                  first.index,
                  first.fail_addr
                  ));
    env.cycles(400);
    env.axil.rd(REG_STATUS, v32);
    chw_log::check(v32[1] === 1'b1 && v32[11:8] == 4'd1, $sformatf(
                   "%s: STATUS 0x%08h after the range error, expected HALTED and one job queued",
                   tag,
                   v32
                   ));
    env.axil.rd(REG_CPL_STATUS, v32);
    chw_log::check(v32[31] !== 1'b1, $sformatf(
                   "%s: a second completion record (0x%08h) while the block is halted", tag, v32));
    foreach (second.descs[k])
    if (second.descs[k].xfer != null && !second.descs[k].xfer.store)
      chw_log::check(
          bursts.meeting(0, ar_mark, second.descs[k].xfer.mem_addr,
                         mem_span(second.descs[k].xfer)) == 0,
          $sformatf("%s: the second job read its operands before CTRL.RESUME", tag));

    // Resume, and the second job must complete OK
    env.forget_job(first);
    if (first.status != ST_OK) env.axil.wr(REG_CTRL, CTRL_ENABLE | CTRL_RESUME);
    env.collect(second);
    env.check_memory({tag, " second job"});
    check_window('hBF000, SPAD_END, tag);
    close_case(tag, failed_before);
  endtask

  task run();
    bit alive;
    string what[7] = '{
        "LOAD past the end",
        "STORE past the end",
        "CONV output past the end",
        "pooled CONV output past the end, CONV behind it without WAIT",
        "DWCONV output past the end",
        "LOAD past the end beside a long CONV",
        "CONV residual read past the end"
    };
    begin_test(alive);
    if (!alive) return;
    for (int v = 0; v < 7 && !env.axil.dead; v++) begin
      if (v == 4 && !env.model.has_dw) begin
        chw_log::note("range_tail_jobs: the DWCONV variant left out, since this build has no depthwise engine");
        continue;
      end
      env.axi.profile(profiles[v%3]);
      job_case(v, $sformatf("range_tail_jobs %s", what[v]));
    end
    summary();
  endtask
endclass

// After a range abort of each compute kind (CONV output, CONV residual read, pooled CONV output,
// DWCONV output and DWCONV residual read) and CTRL.RESUME, a LOAD, a CONV and a DWCONV whose
// operands were staged before the abort must each complete OK with the model's results. Every
// other next job is pushed while the block is halted, so that it starts as RESUME acts.
class test_range_tail_resume extends chw_tail_test;
  function new(chw_env env);
    super.new(env, "range_tail_resume");
  endfunction

  task resume_case(string kind, string next, bit queued, string tag);
    chw_job setup;
    chw_job abort_job;
    chw_job next_job;
    chw_layer_cfg l;
    chw_layer_cfg n;
    bit words[int];
    bit ok;
    bit [31:0] st;
    bit [31:0] idx;
    bit [39:0] fa;
    int failed_before;
    failed_before = chw_log::failed;
    chw_log::note({tag, ": start"});

    // Stage both layers and fill the end of the scratchpad
    setup = new();
    setup.name = {tag, " operands"};
    setup.add_xfer(fresh(20'hBF000, SPAD_END - 'hBF000), 1);
    case (kind)
      "conv": l = shaped("int8_3x3");
      "residual": l = shaped("residual_3x3");
      "pool": l = shaped("avg3s2");
      "dw": l = shaped("dw");
      default: l = shaped("dw_residual");
    endcase
    l.choose_pitches(1);
    env.place_layer(l, 20'h20000);
    move_tail(l, l.res_en ? "residual" : "output", SPAD_END);
    add_operands(setup, l);
    layer_beyond(l, words);
    if (next != "load") begin
      n = shaped(next == "dw" ? "dw_s2" : "int8_3x3s2");
      n.choose_pitches(1);
      env.place_layer(n, 20'h40000);
      add_operands(setup, n);
    end
    env.run_job(setup);

    // The aborted job
    abort_job = new();
    abort_job.name = tag;
    abort_job.add_layer(l, 1);
    env.place(abort_job);
    env.predict(abort_job);
    expect_tail(abort_job, 0, words);
    expect_abandoned(abort_job, 0);

    // The next job: a LOAD stored back, or the staged layer and a store of its outputs
    next_job = new();
    next_job.name = {tag, " next job"};
    if (next == "load") begin
      chw_xfer_cfg x;
      x = fresh(20'h50000 + 20'($urandom_range(0, 255)), 256);
      next_job.add_xfer(x, 1);
      next_job.add_xfer(env.xfer(1, env.alloc_mem(256), x.spad_addr, 256, 1, 1, 0, 0, 0, 0), 1);
    end else begin
      next_job.add_layer(n, 1);
      void'(env.add_store(next_job, n));
    end

    // Collect the abort, and push the next job before or after RESUME
    push_placed(abort_job);
    if (queued) begin
      env.wait_record(ok, st, idx, fa);
      chw_log::check(ok, $sformatf("%s: no completion record", tag));
      if (!ok) return;
      env.check_record(abort_job, st, idx, fa);
      env.place(next_job);
      env.predict(next_job);
      push_placed(next_job);
      env.forget_job(abort_job);
      if (abort_job.status != ST_OK) env.axil.wr(REG_CTRL, CTRL_ENABLE | CTRL_RESUME);
      env.collect(next_job);
    end else begin
      env.collect(abort_job);
      env.run_job(next_job);
    end
    check_word(abort_job, words);
    chw_log::note($sformatf(
                  "%s: abort status %0d, index %0d, failing address 0x%010h; next job status %0d",
                  tag,
                  abort_job.status,
                  abort_job.index,
                  abort_job.fail_addr,
                  next_job.status
                  ));
    if (!l.res_en) narrow_unknown(l);
    env.check_memory({tag, " next job"});
    check_window('hBF000, SPAD_END, tag);
    close_case(tag, failed_before);
  endtask

  task run();
    bit alive;
    string kinds[$];
    string nexts[$];
    int n;
    begin_test(alive);
    if (!alive) return;
    kinds = '{"conv", "residual", "pool"};
    nexts = '{"load", "conv"};
    if (env.model.has_dw) begin
      kinds.push_back("dw");
      kinds.push_back("dw_residual");
      nexts.push_back("dw");
    end else chw_log::note("range_tail_resume: the DWCONV aborts and next jobs left out, since this build has no depthwise engine");
    n = 0;
    foreach (kinds[k])
    foreach (nexts[m]) begin
      env.axi.profile(profiles[n%3]);
      resume_case(kinds[k], nexts[m], n % 2 == 0, $sformatf(
                  "range_tail_resume %s abort, then %s%s",
                  kinds[k],
                  nexts[m],
                  n % 2 == 0 ? " queued while halted" : ""
                  ));
      n++;
    end
    summary();
  endtask
endclass

// Fields that the specification says are ignored and that the older tests leave alone: the INT4
// bit, MIN_MODE and LAYER_ID of transfers, PAD_VALUE[7:4] with INT4 operands, the high nibble of
// the last byte of each INT4 pixel and weight position with an odd C_IN, the residual header with
// RES_EN clear, bits 2:0 of the residual fields on a depthwise layer and at the end of the
// scratchpad, the high bits of JOB_ADDR_HI and JOB_PUSH, and the bits of CTRL without a field
class test_range_tail_ignored extends chw_tail_test;
  function new(chw_env env);
    super.new(env, "range_tail_ignored");
  endfunction

  // Compare the channel bytes of a layer's outputs in two stores of the same region
  function void same_outputs(chw_layer_cfg l, chw_xfer_cfg a, chw_xfer_cfg b, string tag);
    int bad;
    int base;
    base = int'(l.out_base) - int'(a.spad_addr);
    bad  = 0;
    for (int y = 0; y < l.final_h(); y++)
    for (int x = 0; x < l.final_w(); x++)
    for (int c = 0; c < l.out_pixel_bytes(); c++) begin
      int at;
      at = base + y * l.out_row_pitch + x * l.out_pitch + c;
      if (env.axi.mem.get_byte(a.mem_addr + 40'(at)) != env.axi.mem.get_byte(b.mem_addr + 40'(at)))
        bad++;
    end
    chw_log::check(bad == 0, $sformatf(
                   "%s: %0d output bytes differ between the runs with the bits set and clear",
                   tag,
                   bad
                   ));
  endfunction

  // Transfers with the INT4 bit, MIN_MODE, LAYER_ID and the reserved bits of word 0 set, one of
  // them beside the layer, whose tiles must all stay PERF
  task transfer_word0();
    chw_layer_cfg l;
    chw_job j;
    chw_xfer_cfg beside;
    chw_desc d;
    int triple;
    int dual;
    int failed_before;
    string tag;
    tag = "range_tail_ignored transfer word 0";
    failed_before = chw_log::failed;
    l = plain_layer(3, 3, 0, 12, 12, 32, 32, 0, 0, 1, 1, 1, 1);
    j = env.layer_job(l, tag);
    beside = fresh(20'h60000 + 20'($urandom_range(0, 63)), 2048);
    d = new();
    d.xfer = beside;
    d.wait_flag = 0;
    j.descs.insert(4, d);
    j.add_xfer(env.xfer(1, env.alloc_mem(2048), beside.spad_addr, 2048, 1, 1, 0, 0, 0, 0), 1);
    foreach (j.descs[k])
    if (j.descs[k].xfer != null) begin
      j.descs[k].freeze();
      j.descs[k].raw[0][7] = 1'b1;
      j.descs[k].raw[0][6:5] = k % 2 ? 2'd2 : 2'd1;
      j.descs[k].raw[0][15:8] = 8'($urandom);
      j.descs[k].raw[0][31:16] = 16'($urandom);
    end
    dual = chw_tb_mon_pkg::tiles_by_mode[1];
    triple = chw_tb_mon_pkg::tiles_by_mode[2];
    env.run_job(j);
    env.check_memory(tag);
    chw_log::check(
        chw_tb_mon_pkg::tiles_by_mode[1] == dual && chw_tb_mon_pkg::tiles_by_mode[2] == triple,
        $sformatf(
        "%s: %0d DUAL and %0d TRIPLE tiles, expected every tile in PERF",
        tag,
        chw_tb_mon_pkg::tiles_by_mode[1] - dual,
        chw_tb_mon_pkg::tiles_by_mode[2] - triple
        ));
    close_case(tag, failed_before);
  endtask

  // PAD_VALUE[7:4] of a padded INT4 layer, set and then clear on the same operands
  task int4_pad_nibble();
    chw_layer_cfg l;
    chw_layer_cfg clean;
    chw_job j;
    chw_xfer_cfg first;
    chw_xfer_cfg second;
    int failed_before;
    string tag;
    tag = "range_tail_ignored INT4 PAD_VALUE[7:4]";
    failed_before = chw_log::failed;
    l = plain_layer(3, 3, 1, 9, 8, 11, 20, 1, 0, 2, 1, 1, 2);
    l.pad_value = {4'($urandom_range(1, 15)), 4'($urandom)};
    j = env.layer_job(l, tag);
    env.run_job(j);
    env.check_memory(tag);
    first = j.descs[$].xfer;

    // The same layer on the same operands with the high nibble clear
    clean = new l;
    clean.pad_value[7:4] = 4'd0;
    j = new();
    j.name = {tag, " clear"};
    j.add_layer(clean, 1);
    second = env.xfer(1, env.alloc_mem(first.run_bytes), first.spad_addr, first.run_bytes, 1, 1, 0,
                      0, 0, 0);
    j.add_xfer(second, 1);
    chw_log::note($sformatf("%s: PAD_VALUE 0x%02h, then 0x%02h", tag, l.pad_value,
                            clean.pad_value));
    env.run_job(j);
    env.check_memory(j.name);
    same_outputs(l, first, second, tag);
    close_case(tag, failed_before);
  endtask

  // Set or clear the high nibble of the last byte of each staged INT4 pixel and weight position
  function void odd_nibbles(chw_job j, chw_layer_cfg l, bit set);
    bit [39:0] m;
    byte unsigned b;
    int positions;
    positions = l.kh * l.kw;
    for (int p = 0; p < l.in_h * l.in_w; p++) begin
      m = j.descs[0].xfer.mem_addr + 40'(p * l.pos_bytes() + l.pos_bytes() - 1);
      b = env.axi.mem.get_byte(m);
      b[7:4] = set ? 4'($urandom_range(1, 15)) : 4'd0;
      env.axi.mem.set_byte(m, b);
      env.model.mem.set_byte(m, b);
    end
    for (int c = 0; c < l.c_out; c++)
    for (int p = 0; p < positions; p++) begin
      m = j.descs[1].xfer.mem_addr + 40'(c * l.k_len() + p * l.pos_bytes() + l.pos_bytes() - 1);
      b = env.axi.mem.get_byte(m);
      b[7:4] = set ? 4'($urandom_range(1, 15)) : 4'd0;
      env.axi.mem.set_byte(m, b);
      env.model.mem.set_byte(m, b);
    end
  endfunction

  // INT4 operands with an odd C_IN, with the ignored nibbles set and then clear
  task int4_odd_nibbles();
    chw_layer_cfg l;
    chw_job j;
    chw_xfer_cfg first;
    chw_xfer_cfg second;
    int failed_before;
    string tag;
    tag = "range_tail_ignored INT4 nibbles past an odd C_IN";
    failed_before = chw_log::failed;
    l = plain_layer(3, 3, 0, 6, 7, 7, 18, 1, 0, 1, 1, 1, 1);
    j = env.layer_job(l, tag);
    odd_nibbles(j, l, 1);
    env.run_job(j);
    env.check_memory(tag);
    first = j.descs[$].xfer;
    odd_nibbles(j, l, 0);
    second = new first;
    second.mem_addr = env.alloc_mem(first.run_bytes);
    j.descs[$].xfer = second;
    j.name = {tag, " clear"};
    env.run_job(j);
    env.check_memory(j.name);
    same_outputs(l, first, second, tag);
    close_case(tag, failed_before);
  endtask

  // A residual header full of other values, RES_BASE beyond the end included, with RES_EN clear
  task header_unread(bit depthwise);
    chw_layer_cfg l;
    chw_job j;
    byte unsigned b[];
    int failed_before;
    string tag;
    tag = $sformatf("range_tail_ignored residual header with RES_EN clear, %s",
                    depthwise ? "DWCONV" : "CONV");
    failed_before = chw_log::failed;
    l = depthwise ? dw_layer(0, 6, 9, 36) : plain_layer(3, 3, 0, 7, 6, 20, 28, 0, 0, 1, 1, 1, 1);
    j = env.layer_job(l, tag);
    l.param_bytes(b);
    for (int i = 0; i < 32; i++) b[i] = 8'($urandom);
    b[8]  = 8'hF8;
    b[9]  = 8'hFF;
    b[10] = 8'h0F | 8'($urandom);
    env.mem_write(j.descs[2].xfer.mem_addr, b);
    env.run_job(j);
    env.check_memory(tag);
    close_case(tag, failed_before);
  endtask

  // JOB_ADDR_HI[31:8] and JOB_PUSH[31:24] set on a push
  task push_high_bits();
    chw_job j;
    bit [1:0] resp;
    int failed_before;
    string tag;
    tag = "range_tail_ignored JOB_ADDR_HI and JOB_PUSH high bits";
    failed_before = chw_log::failed;
    j = env.layer_job(plain_layer(1, 1, 0, 6, 6, 16, 24), tag);
    env.place(j);
    env.predict(j);
    env.axil.wr(REG_JOB_ADDR_LO, j.addr[31:0]);
    env.axil.wr(REG_JOB_ADDR_HI, {24'($urandom_range(1, 24'hFFFFFF)), j.addr[39:32]});
    env.axil.write(REG_JOB_PUSH, {8'($urandom_range(1, 255)), j.id, 16'(j.descs.size())}, resp);
    chw_log::check(resp == 2'b00, $sformatf("%s: JOB_PUSH returned response %0d", tag, resp));
    j.pushed = resp == 2'b00;
    env.collect(j);
    env.check_memory(tag);
    close_case(tag, failed_before);
  endtask

  // CTRL written with every bit that has no field, which must read as zero and change nothing
  task ctrl_spare_bits();
    bit [31:0] v;
    bit [31:0] spare;
    int failed_before;
    string tag;
    tag = "range_tail_ignored CTRL bits without a field";
    failed_before = chw_log::failed;
    spare = $urandom & 32'hFFFF_FCF8;
    spare[3] = 1'b1;
    env.axil.wr(REG_CTRL, CTRL_ENABLE | spare);
    env.axil.rd(REG_CTRL, v);
    chw_log::check(v == CTRL_ENABLE, $sformatf(
                   "%s: CTRL written as 0x%08h reads 0x%08h, expected 0x%08h",
                   tag,
                   CTRL_ENABLE | spare,
                   v,
                   CTRL_ENABLE
                   ));
    env.run_layer(plain_layer(3, 3, 0, 7, 7, 12, 20, 0, 0, 1, 1, 1, 1), tag);
    env.axil.wr(REG_CTRL, CTRL_ENABLE);
    close_case(tag, failed_before);
  endtask

  task run();
    bit alive;
    begin_test(alive);
    if (!alive) return;
    transfer_word0();
    if (env.model.has_int4) begin
      int4_pad_nibble();
      int4_odd_nibbles();
    end else
      chw_log::note("range_tail_ignored: the INT4 operand cases left out, since this build has no INT4 operands");
    header_unread(0);
    if (env.model.has_dw) header_unread(1);
    push_high_bits();
    ctrl_spare_bits();

    // Bits 2:0 of the residual fields where the residual ends at 0xBFFFF
    env.axi.profile("default");
    tail_case(shaped("residual"), "residual", 0, 0, 1,
              "range_tail_ignored CONV residual bits 2:0 ending at 0xBFFFF");
    if (env.model.has_dw) begin
      tail_case(shaped("dw_residual"), "residual", 0, 1, 1,
                "range_tail_ignored DWCONV residual bits 2:0 ending at 0xBFFFF");
      tail_case(shaped("dw_residual"), "residual", 1, 0, 1,
                "range_tail_ignored DWCONV residual bits 2:0 with its last word beyond");
    end
    summary();
  endtask
endclass

// Return a test of this file for its name, or null
function automatic chw_test create_range_tail(string name, chw_env env);
  test_range_tail_xfer t_xfer;
  test_range_tail_conv t_conv;
  test_range_tail_dw t_dw;
  test_range_tail_exact t_exact;
  test_range_tail_jobs t_jobs;
  test_range_tail_resume t_resume;
  test_range_tail_ignored t_ignored;
  case (name)
    "range_tail_xfer": begin
      t_xfer = new(env);
      return t_xfer;
    end
    "range_tail_conv": begin
      t_conv = new(env);
      return t_conv;
    end
    "range_tail_dw": begin
      t_dw = new(env);
      return t_dw;
    end
    "range_tail_exact": begin
      t_exact = new(env);
      return t_exact;
    end
    "range_tail_jobs": begin
      t_jobs = new(env);
      return t_jobs;
    end
    "range_tail_resume": begin
      t_resume = new(env);
      return t_resume;
    end
    "range_tail_ignored": begin
      t_ignored = new(env);
      return t_ignored;
    end
    default: return null;
  endcase
endfunction
