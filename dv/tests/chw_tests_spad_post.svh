// Scratchpad, post-processing and throughput tests

// Base of the scratchpad and post-processing tests: bank layouts and job builders
class chw_spad_post_test extends chw_test;
  localparam int PIXEL_STEP = 8 * 'h110;
  localparam int ROW_STEP4 = 8 * 'h440;
  localparam int ROW_STEP8 = 8 * 'h1001;
  int spad_next;
  int spad_limit;

  // Read bursts counted by count_reads
  int reads_seen;
  bit watch_stop;

  function new(chw_env env, string name);
    super.new(env, name);
    dense_area();
  endfunction

  // Return the bank of a word address by the scratchpad's hash
  static function int bank_of(int word);
    return (word ^ (word >> 4) ^ (word >> 8) ^ (word >> 12)) & 15;
  endfunction

  // Return the byte base of a 4x4 block of one-word pixels in one bank. Pixel (x, y) sits at
  // word base + (x + 4y) x 0x110, which moves nibbles 1 and 2 alike and so keeps the bank.
  static function int block4(int bank, int high, int region);
    return 8 * (high * 'h10000 + region * 'h1000 + (bank ^ region));
  endfunction

  // Return the byte base of an 8x8 block in bank 0 or 8, pixel (x, y) at base + x x 0x110 + y x 0x1001
  static function int block8(int high, int a, int b, int c);
    return 8 * (high * 'h10000 + 8 * a + 'h80 * b + 'h800 * c);
  endfunction

  // Allocate from bytes 0x40000 to 0x7FFFF, which no block uses
  function void dense_area();
    spad_next  = 'h40000;
    spad_limit = 'h80000;
  endfunction

  // Allocate from the whole scratchpad, for tests without blocks
  function void flat_area();
    spad_next  = 'h00100;
    spad_limit = 'hBF000;
  endfunction

  // Return an 8-byte aligned scratchpad range, wrapping to the area start when full
  function bit [19:0] alloc(int bytes);
    int a;
    a = spad_next + 8 * $urandom_range(0, 3);
    if (a + bytes + 64 > spad_limit) begin
      a = (spad_limit == 'h80000) ? 'h40000 : 'h00100;
      chw_log::note($sformatf("%s: scratchpad area wrapped", name));
    end
    spad_next = (a + bytes + 7) / 8 * 8;
    return 20'(a);
  endfunction

  // Check that every pixel word of a tensor lies in the given bank
  function void check_bank(bit [19:0] base, int pitch, int row_pitch, int w, int h, int bank,
                           string what);
    int bad;
    bad = 0;
    for (int y = 0; y < h; y++)
    for (int x = 0; x < w; x++)
    if (bank_of((int'(base) + y * row_pitch + x * pitch) / 8) != bank) bad++;
    chw_log::check(bad == 0, $sformatf("%s: %0d pixel words outside bank %0d", what, bad, bank));
  endfunction

  // Return a depthwise layer
  function chw_layer_cfg dw_layer(bit s2, int in_h, int in_w, int channels, int fmt = 0);
    chw_layer_cfg l;
    l = plain_layer(3, 3, s2, in_h, in_w, channels, channels, 0, fmt, 1, 1, 1, 1);
    l.depthwise = 1;
    l.c_in = 1;
    l.choose_params();
    l.c_in = channels;
    return l;
  endfunction

  // Return a layer that reads the output of another
  function chw_layer_cfg chained(chw_layer_cfg p, int k, int c_out, int fmt = 0);
    chw_layer_cfg l;
    bit int4;
    int4 = p.out_fmt == 1 && env.model.has_int4;
    l = plain_layer(k, k, 0, p.final_h(), p.final_w(),
                    p.out_fmt == 1 && !int4 ? (p.c_out + 1) / 2 : p.c_out, c_out, int4, fmt,
                    k / 2, k / 2, k / 2, k / 2);
    l.in_base = p.out_base;
    l.in_pitch = p.out_pitch;
    l.in_row_pitch = p.out_row_pitch;
    return l;
  endfunction

  // Give a layer dense pitches and place its weights, parameters and residual densely
  function void place_dense_rest(chw_layer_cfg l);
    l.wgt_pitch = 20'((l.k_len() + 7) / 8 * 8);
    l.wgt_base  = alloc(l.c_out * int'(l.wgt_pitch));
    l.param_base = alloc(l.param_table_bytes());
  endfunction

  // Give a layer whole-word output pixels placed densely
  function void dense_out(chw_layer_cfg l);
    l.out_pitch = 16'((l.out_pixel_bytes() + 7) / 8 * 8);
    l.out_row_pitch = 20'(l.final_w() * int'(l.out_pitch));
    l.out_base = alloc(l.final_h() * int'(l.out_row_pitch));
  endfunction

  // Place every tensor of a layer densely
  function void place_dense(chw_layer_cfg l, int slack_words = 1);
    l.choose_pitches(slack_words);
    l.in_base = alloc(l.in_h * int'(l.in_row_pitch));
    place_dense_rest(l);
    if (l.res_en) l.res_base = alloc(l.out_h * int'(l.res_row_pitch));
    l.out_base = alloc(l.final_h() * int'(l.out_row_pitch));
  endfunction

  // Stage random bytes and load them as runs
  function chw_xfer_cfg load_runs(chw_job j, bit [19:0] spad, int run, int n1, int s1, int n2,
                                  int s2, bit wait_flag = 1);
    byte unsigned b[];
    bit [39:0] m;
    env.random_bytes(b, run * n1 * n2);
    m = env.alloc_mem(b.size());
    env.mem_write(m, b);
    load_runs = env.xfer(0, m, spad, run, n1, n2, run, run * n1, s1, s2);
    j.add_xfer(load_runs, wait_flag);
  endfunction

  // Load the weights, parameters and residual of a layer, and its input where asked
  function void load_operands(chw_job j, chw_layer_cfg l, bit with_input = 1);
    byte unsigned b[];
    bit [39:0] m;
    if (with_input)
      void'(load_runs(j, l.in_base, l.pos_bytes(), l.in_w, l.in_pitch, l.in_h, l.in_row_pitch));
    void'(load_runs(j, l.wgt_base, l.k_len(), l.c_out, l.wgt_pitch, 1, 0));
    l.param_bytes(b);
    m = env.alloc_mem(b.size());
    env.mem_write(m, b);
    j.add_xfer(env.xfer(0, m, l.param_base, b.size(), 1, 1, 0, 0, 0, 0), 1);
    if (l.res_en)
      void'(load_runs(j, l.res_base, l.c_out, l.out_w, l.res_pitch, l.out_h, l.res_row_pitch));
  endfunction

  // Return the bytes of the whole words that an output pixel touches
  function int out_words_bytes(chw_layer_cfg l);
    return (l.out_pixel_bytes() + 7) / 8 * 8;
  endfunction

  // Fill the output words with random bytes, so that a partial write shows what it keeps
  function void prefill(chw_job j, chw_layer_cfg l);
    void'(load_runs(j, l.out_base, out_words_bytes(l), l.final_w(), l.out_pitch, l.final_h(),
                    l.out_row_pitch));
  endfunction

  // Store the whole output words of a layer after everything before it
  function void store_words(chw_job j, chw_layer_cfg l);
    bit [39:0] m;
    int run;
    run = out_words_bytes(l);
    m = env.alloc_mem(run * l.final_w() * l.final_h());
    j.add_xfer(env.xfer(1, m, l.out_base, run, l.final_w(), l.final_h(), run, run * l.final_w(),
                        l.out_pitch, l.out_row_pitch), 1);
  endfunction

  // Add a LOAD of three bytes into each one-word pixel of a block, beside the layers
  function void busy_load(chw_job j, int base, int row_pitch, int side);
    void'(load_runs(j, 20'(base + $urandom_range(0, 5)), 3, side, PIXEL_STEP, side, row_pitch, 0));
  endfunction

  // Add a STORE of the input words of a layer, beside the layers
  function void busy_store(chw_job j, chw_layer_cfg l);
    bit [39:0] m;
    int run;
    run = (l.pos_bytes() + 7) / 8 * 8;
    m = env.alloc_mem(run * l.in_w * l.in_h);
    j.add_xfer(env.xfer(1, m, l.in_base, run, l.in_w, l.in_h, run, run * l.in_w, l.in_pitch,
                        l.in_row_pitch), 0);
  endfunction

  // Set a layer's mode and note it
  function void set_mode(chw_layer_cfg l, int mode, string what);
    l.min_mode = 2'(mode);
    chw_log::note($sformatf("%s: %s", what, l.describe()));
  endfunction

  // Run a job and compare memory
  task run_checked(chw_job j);
    env.run_job(j);
    env.check_memory(j.name);
  endtask

  // Check the read latency of every scratchpad lane since the last clear
  function void check_lanes();
    chw_log::note($sformatf(
                  "%s: %0d lane reads, latency %0d to %0d cycles, %0d isolated reads of which %0d not of %0d cycles",
                  name, chw_tb_lane_pkg::reads, chw_tb_lane_pkg::min_latency,
                  chw_tb_lane_pkg::max_latency, chw_tb_lane_pkg::isolated_reads,
                  chw_tb_lane_pkg::isolated_other, chw_pkg::SPAD_RD_LATENCY));
    chw_log::check(chw_tb_lane_pkg::short_reads == 0, $sformatf(
                   "%s: %0d lane reads answered in fewer than %0d cycles", name,
                   chw_tb_lane_pkg::short_reads, chw_pkg::SPAD_RD_LATENCY));
    chw_log::check(chw_tb_lane_pkg::unmatched == 0, $sformatf(
                   "%s: %0d lane responses without a read", name, chw_tb_lane_pkg::unmatched));

    // The range event of an access beyond the end comes by the first cycle its group's pending
    // flag is low, SPAD_CHECK_LATENCY cycles after its grant
    chw_log::note($sformatf("%s: %0d lane accesses beyond the last row, %0d reported late", name,
                            chw_tb_lane_pkg::beyond, chw_tb_lane_pkg::beyond_late));
    chw_log::check(chw_tb_lane_pkg::beyond_late == 0, $sformatf(
                   "%s: %0d accesses beyond the end had no range event when their pending flag fell",
                   name, chw_tb_lane_pkg::beyond_late));
  endfunction

  // Count the read bursts that fetch from a memory range until watch_stop
  task count_reads(bit [39:0] lo, bit [39:0] hi);
    while (!watch_stop) begin
      @(posedge env.sys.clk);
      if (env.axi.vif.arvalid === 1'b1 && env.axi.vif.arready === 1'b1 &&
          env.axi.vif.araddr + 40'(32 * (int'(env.axi.vif.arlen) + 1)) > lo &&
          env.axi.vif.araddr < hi)
        reads_seen++;
    end
  endtask
endclass

// Every client on one bank: input, weights, outputs, residual, a partial LOAD and a STORE
class test_spad_one_bank extends chw_spad_post_test;
  function new(chw_env env);
    super.new(env, "spad_one_bank");
  endfunction

  // Run three layers and two transfers on the 8x8 blocks of one bank
  task one_bank(int mode, int bank, int high);
    chw_job j;
    chw_layer_cfg a;
    chw_layer_cfg b;
    chw_layer_cfg c;
    int regions[$];
    string tag;
    tag = $sformatf("spad_one_bank mode %0d bank %0d", mode, bank);
    dense_area();

    // Collect the blocks of the bank in both halves
    for (int h = 0; h < 2; h++)
    for (int k = 0; k < 8; k++)
    if (8 * ((k & 1) ^ ((k >> 1) & 1) ^ ((k >> 2) & 1)) == bank)
      regions.push_back(block8(h ^ high, k & 1, (k >> 1) & 1, (k >> 2) & 1));

    // Layer a: 1x1 from five input bytes, five output bytes written into prefilled words
    a = plain_layer(1, 1, 0, 8, 8, 5, 5);
    a.in_pitch = 16'(PIXEL_STEP);
    a.in_row_pitch = 20'(ROW_STEP8);
    a.in_base = 20'(regions[0]);
    a.wgt_pitch = 20'(PIXEL_STEP);
    a.wgt_base = 20'(regions[4]);
    a.param_base = alloc(a.param_table_bytes());
    a.out_pitch = 16'(PIXEL_STEP);
    a.out_row_pitch = 20'(ROW_STEP8);
    a.out_base = 20'(regions[1]);
    set_mode(a, mode, {tag, " layer a"});
    check_bank(a.in_base, PIXEL_STEP, ROW_STEP8, 8, 8, bank, {tag, " input"});
    check_bank(a.wgt_base, PIXEL_STEP, 0, 5, 1, bank, {tag, " weights"});
    check_bank(a.out_base, PIXEL_STEP, ROW_STEP8, 8, 8, bank, {tag, " output a"});

    // Layer b: 3x3 over all eight bytes of a's output words, seven bytes out
    b = chained(a, 3, 7);
    b.c_in = 8;
    b.choose_params();
    place_dense_rest(b);
    b.out_pitch = 16'(PIXEL_STEP);
    b.out_row_pitch = 20'(ROW_STEP8);
    b.out_base = 20'(regions[2]);
    set_mode(b, mode, {tag, " layer b"});

    // Layer c: 1x1 over a's input with a residual in the bank, INT4 out
    c = plain_layer(1, 1, 0, 8, 8, 5, 6, 0, 1);
    c.in_base = a.in_base;
    c.in_pitch = a.in_pitch;
    c.in_row_pitch = a.in_row_pitch;
    c.res_en = 1;
    c.choose_params();
    place_dense_rest(c);
    c.res_pitch = 16'(PIXEL_STEP);
    c.res_row_pitch = 20'(ROW_STEP8);
    c.res_base = 20'(regions[3]);
    c.out_pitch = 16'(PIXEL_STEP);
    c.out_row_pitch = 20'(ROW_STEP8);
    c.out_base = 20'(regions[5]);
    set_mode(c, mode, {tag, " layer c"});
    check_bank(c.res_base, PIXEL_STEP, ROW_STEP8, 8, 8, bank, {tag, " residual"});

    // Load, prefill, then the layers with the transfers beside them
    j = new();
    j.name = tag;
    load_operands(j, a);
    load_operands(j, b, 0);
    load_operands(j, c, 0);
    prefill(j, a);
    prefill(j, b);
    prefill(j, c);
    j.add_layer(a, 1);
    busy_load(j, regions[6], ROW_STEP8, 8);
    busy_store(j, a);
    j.add_layer(b, 0);
    j.add_layer(c, 0);
    busy_load(j, regions[7], ROW_STEP8, 8);
    store_words(j, a);
    store_words(j, b);
    store_words(j, c);
    run_checked(j);
  endtask

  // Run a depthwise layer on the blocks of one bank
  task one_bank_dw(int mode, int bank);
    chw_job j;
    chw_layer_cfg l;
    string tag;
    tag = $sformatf("spad_one_bank depthwise mode %0d bank %0d", mode, bank);
    dense_area();
    l = dw_layer(0, 8, 8, 8);
    l.in_pitch = 16'(PIXEL_STEP);
    l.in_row_pitch = 20'(ROW_STEP8);
    l.in_base = 20'(block8(0, bank / 8, 0, 0));
    place_dense_rest(l);
    l.out_pitch = 16'(PIXEL_STEP);
    l.out_row_pitch = 20'(ROW_STEP8);
    l.out_base = 20'(block8(1, bank / 8, 0, 0));
    set_mode(l, mode, tag);
    j = new();
    j.name = tag;
    load_operands(j, l);
    j.add_layer(l, 1);
    busy_load(j, block8(0, bank / 8, 1, 1), ROW_STEP8, 8);
    busy_store(j, l);
    store_words(j, l);
    run_checked(j);
  endtask

  task run();
    bit alive;
    up(alive);
    if (!alive) return;
    chw_tb_lane_pkg::clear();
    for (int mode = 0; mode < 3; mode++) begin
      if (env.axil.dead) return;
      one_bank(mode, mode == 1 ? 8 : 0, mode % 2);
    end
    if (env.model.has_dw)
      for (int mode = 0; mode < 3; mode++) begin
        if (env.axil.dead) return;
        one_bank_dw(mode, mode == 2 ? 8 : 0);
      end
    check_lanes();
  endtask
endclass

// One layer per bank, with every tensor and a partial LOAD in that bank
class test_spad_every_bank extends chw_spad_post_test;
  function new(chw_env env);
    super.new(env, "spad_every_bank");
  endfunction

  task run_bank(int bank);
    chw_job j;
    chw_layer_cfg l;
    int high;
    int mode;
    int kind;
    string tag;
    high = bank % 2;
    mode = bank % 3;
    kind = bank % 5;
    tag = $sformatf("spad_every_bank bank %0d", bank);
    dense_area();

    // Pick the layer of this bank
    if (kind == 4 && env.model.has_dw) l = dw_layer(0, 4, 4, 8, bank % 2);
    else if (kind == 3) l = plain_layer(3, 3, 0, 4, 4, 3 + bank % 6, 1, 0, 2, 1, 1, 1, 1);
    else if (kind == 2) l = plain_layer(1, 1, 0, 4, 4, 8, 4 + bank % 4, 0, 1);
    else if (kind == 1) l = plain_layer(3, 3, 0, 4, 4, 2 + bank % 7, 3 + bank % 6, 0, 0, 1, 1, 1, 1);
    else l = plain_layer(1, 1, 0, 4, 4, 2 + bank % 7, 3 + bank % 6);
    if (kind == 1) l.res_en = 1;
    if (kind != 3 && !l.depthwise && bank % 3 == 0) begin
      l.pool = 2'(1 + bank % 2);
      l.pool_stride2 = 1;
    end
    if (!l.depthwise) l.choose_params();

    // Put every one-word tensor into the bank
    l.in_pitch = 16'(PIXEL_STEP);
    l.in_row_pitch = 20'(ROW_STEP4);
    l.in_base = 20'(block4(bank, high, 0));
    place_dense_rest(l);
    if (l.kh == 1 && !l.depthwise) begin
      l.wgt_pitch = 20'(PIXEL_STEP);
      l.wgt_base = 20'(block4(bank, high, 4));
      check_bank(l.wgt_base, PIXEL_STEP, 0, l.c_out, 1, bank, {tag, " weights"});
    end
    l.res_pitch = 16'(PIXEL_STEP);
    l.res_row_pitch = 20'(ROW_STEP4);
    l.res_base = 20'(block4(bank, high, 2));
    l.out_pitch = 16'(PIXEL_STEP);
    l.out_row_pitch = 20'(ROW_STEP4);
    l.out_base = 20'(block4(bank, high, 1));
    check_bank(l.in_base, PIXEL_STEP, ROW_STEP4, 4, 4, bank, {tag, " input"});
    check_bank(l.out_base, PIXEL_STEP, ROW_STEP4, l.final_w(), l.final_h(), bank, {tag, " output"});
    set_mode(l, mode, tag);

    // Prefill, run beside a partial LOAD and a STORE of the bank, store the words
    j = new();
    j.name = tag;
    load_operands(j, l);
    prefill(j, l);
    j.add_layer(l, 1);
    busy_load(j, block4(bank, high, 3), ROW_STEP4, 4);
    busy_store(j, l);
    busy_load(j, block4(bank, high ^ 1, 5), ROW_STEP4, 4);
    store_words(j, l);
    run_checked(j);
  endtask

  task run();
    bit alive;
    up(alive);
    if (!alive) return;
    chw_tb_lane_pkg::clear();
    for (int bank = 0; bank < 16; bank++) begin
      if (env.axil.dead) return;
      run_bank(bank);
    end
    check_lanes();
  endtask
endclass

// Partial writes of one word by consecutive tiles, read back by the next layer without WAIT
class test_spad_rmw_halves extends chw_spad_post_test;
  function new(chw_env env);
    super.new(env, "spad_rmw_halves");
  endfunction

  // Run a producer whose bands write parts of one word and a consumer of every byte of it
  task pair(chw_layer_cfg p, int mode, int consumer_mode, string tag);
    chw_job j;
    chw_layer_cfg c;
    flat_area();
    p.choose_pitches(0);
    p.in_base = alloc(p.in_h * int'(p.in_row_pitch));
    place_dense_rest(p);
    if (p.res_en) p.res_base = alloc(p.out_h * int'(p.res_row_pitch));
    dense_out(p);
    set_mode(p, mode, {tag, " producer"});

    // Read the whole words, so that the bytes the producer left are read too
    if (p.depthwise) begin
      c = dw_layer(0, p.final_h(), p.final_w(), out_words_bytes(p));
      c.in_base = p.out_base;
      c.in_pitch = p.out_pitch;
      c.in_row_pitch = p.out_row_pitch;
    end else begin
      c = chained(p, 3, 12, 2);
      if (c.int4) c.c_in = 2 * out_words_bytes(p);
      else c.c_in = out_words_bytes(p);
      c.choose_params();
    end
    place_dense_rest(c);
    dense_out(c);
    set_mode(c, consumer_mode, {tag, " consumer"});

    j = new();
    j.name = tag;
    load_operands(j, p);
    load_operands(j, c, 0);
    prefill(j, p);
    j.add_layer(p, 1);
    j.add_layer(c, 0);
    store_words(j, p);
    store_words(j, c);
    run_checked(j);
  endtask

  task run();
    bit alive;
    chw_layer_cfg p;
    up(alive);
    if (!alive) return;
    chw_tb_lane_pkg::clear();

    // TRIPLE INT4 bands of 8 channels write half words, one tile each
    p = plain_layer(1, 1, 0, 4, 4, 16, 24, 0, 1);
    pair(p, 2, 1, "spad_rmw_halves INT4 bands");

    // DUAL INT4 with a last band of 4 channels
    p = plain_layer(3, 3, 0, 4, 8, 8, 20, 0, 1, 1, 1, 1, 1);
    pair(p, 1, 0, "spad_rmw_halves INT4 narrow band");

    // INT8 outputs of 5 and 13 channels into prefilled words
    p = plain_layer(1, 1, 0, 6, 6, 8, 5);
    pair(p, 0, 2, "spad_rmw_halves INT8 5 channels");
    p = plain_layer(3, 3, 0, 6, 6, 8, 13, 0, 0, 1, 1, 1, 1);
    pair(p, 2, 0, "spad_rmw_halves INT8 13 channels");

    // A residual producer whose pooled rows write half words
    p = plain_layer(1, 1, 0, 6, 6, 8, 12, 0, 1);
    p.res_en = 1;
    p.pool = 1;
    p.choose_params();
    pair(p, 2, 1, "spad_rmw_halves pooled residual INT4");

    // Depthwise TRIPLE bands of 8 channels, INT4 half words
    if (env.model.has_dw) begin
      p = dw_layer(0, 4, 4, 24, 1);
      pair(p, 2, 0, "spad_rmw_halves depthwise INT4 bands");
    end
    check_lanes();
  endtask
endclass

// Scrub steps under contention, timed at the RAM of every bank
class test_spad_scrub_contention extends chw_spad_post_test;
  localparam int WATCH_ROWS = 2048;
  chw_ram_probe banks[$];

  function new(chw_env env);
    super.new(env, "spad_scrub_contention");
  endfunction

  // Run one-bank layers in the upper half of the scratchpad, beside partial LOADs
  task traffic(int mode, int bank);
    chw_job j;
    chw_layer_cfg a;
    chw_layer_cfg b;
    int regions[$];
    string tag;
    tag = $sformatf("spad_scrub_contention traffic mode %0d bank %0d", mode, bank);
    dense_area();
    for (int k = 0; k < 8; k++)
    if (8 * ((k & 1) ^ ((k >> 1) & 1) ^ ((k >> 2) & 1)) == bank)
      regions.push_back(block8(1, k & 1, (k >> 1) & 1, (k >> 2) & 1));
    a = plain_layer(3, 3, 0, 8, 8, 8, 5, 0, 0, 1, 1, 1, 1);
    a.in_pitch = 16'(PIXEL_STEP);
    a.in_row_pitch = 20'(ROW_STEP8);
    a.in_base = 20'(regions[0]);
    place_dense_rest(a);
    a.out_pitch = 16'(PIXEL_STEP);
    a.out_row_pitch = 20'(ROW_STEP8);
    a.out_base = 20'(regions[1]);
    set_mode(a, mode, {tag, " layer a"});
    b = chained(a, 3, 7);
    b.c_in = 8;
    b.choose_params();
    place_dense_rest(b);
    b.out_pitch = 16'(PIXEL_STEP);
    b.out_row_pitch = 20'(ROW_STEP8);
    b.out_base = 20'(regions[2]);
    set_mode(b, mode, {tag, " layer b"});
    j = new();
    j.name = tag;
    load_operands(j, a);
    load_operands(j, b, 0);
    prefill(j, a);
    prefill(j, b);
    j.add_layer(a, 1);
    busy_load(j, regions[3], ROW_STEP8, 8);
    busy_store(j, a);
    j.add_layer(b, 0);
    busy_load(j, regions[3], ROW_STEP8, 8);
    busy_store(j, b);
    store_words(j, a);
    store_words(j, b);
    run_checked(j);
  endtask

  task run();
    bit alive;
    realtime t0;
    realtime period;
    int steps;
    int urgent;
    int worst_spread;
    int worst_step;
    int spread_at;
    int step_at;
    up(alive);
    if (!alive) return;
    chw_tb_lane_pkg::clear();
    find(72, 6144, banks);
    chw_log::check(banks.size() == 16, $sformatf("%s: %0d scratchpad banks found, expected 16",
                                                 name, banks.size()));
    if (banks.size() != 16) return;

    // Measure the clock period of the read log
    @(posedge env.sys.clk);
    t0 = $realtime;
    @(posedge env.sys.clk);
    period = $realtime - t0;

    // Log the scrub reads of the lower rows, which no client touches, at an interval of 1
    foreach (banks[i]) begin
      banks[i].read_rows.delete();
      banks[i].read_times.delete();
      banks[i].watch_below = WATCH_ROWS;
    end
    env.axil.wr(REG_SCRUB_INTERVAL, 32'd1);
    env.axil.wr(REG_SCRUB_INTERVAL_ALERT, 32'd1);
    for (int round = 0; round < 2; round++)
    for (int mode = 0; mode < 3; mode++) begin
      if (env.axil.dead) return;
      traffic(mode, (mode + round) % 2 == 0 ? 0 : 8);
    end
    env.axil.wr(REG_SCRUB_INTERVAL, 32'd0);
    env.axil.wr(REG_SCRUB_INTERVAL_ALERT, 32'd0);
    env.cycles(100);
    foreach (banks[i]) banks[i].watch_below = -1;

    // Judge every step that all 16 banks logged: the reads of one step lie within 20 cycles
    // (19 of the longest scrub wait, and one by which the request of the bank granted last in
    // the step before follows the step start), and the last reads of two steps lie at most 43
    // cycles apart. A read of bank 0 names a step, and each other bank's read of the row within
    // 200 cycles of it joins it. The logs are in time order, so one pointer per bank walks them.
    steps = 0;
    urgent = 0;
    worst_spread = 0;
    worst_step = 0;
    begin
      int next[16];
      int last_row;
      realtime last_hi;
      last_row = -2;
      foreach (next[i]) next[i] = 0;
      for (int e = 0; e < banks[0].read_rows.size(); e++) begin
        realtime lo;
        realtime hi;
        realtime t;
        int row;
        bit whole;
        int spread;
        row = banks[0].read_rows[e];
        t = banks[0].read_times[e];
        lo = t;
        hi = t;
        whole = 1;
        for (int i = 1; i < 16; i++) begin
          bit found;
          while (next[i] < banks[i].read_times.size() &&
                 banks[i].read_times[next[i]] < t - 200 * period)
            next[i]++;
          found = 0;
          for (int n = next[i]; n < banks[i].read_times.size() && !found &&
               banks[i].read_times[n] <= t + 200 * period; n++)
          if (banks[i].read_rows[n] == row) begin
            found = 1;
            if (banks[i].read_times[n] < lo) lo = banks[i].read_times[n];
            if (banks[i].read_times[n] > hi) hi = banks[i].read_times[n];
          end
          if (!found) whole = 0;
        end
        if (!whole) continue;
        spread = int'((hi - lo) / period);
        steps++;
        if (spread >= 16) urgent++;
        if (spread > worst_spread) begin
          worst_spread = spread;
          spread_at = row;
        end

        // Compare with the step of the row before in the same sweep
        if (row == last_row + 1 && hi > last_hi && hi - last_hi < 10000 * period &&
            int'((hi - last_hi) / period) > worst_step) begin
          worst_step = int'((hi - last_hi) / period);
          step_at = row;
        end
        last_row = row;
        last_hi = hi;
      end
    end
    chw_log::note($sformatf(
                  "%s: %0d steps timed, %0d with a bank read 16 or more cycles after the first, widest step %0d cycles (row %0d, bound 20), longest step %0d cycles (row %0d, bound 43)",
                  name, steps, urgent, worst_spread, spread_at, worst_step, step_at));
    chw_log::check(steps >= 512, $sformatf("%s: only %0d scrub steps timed", name, steps));
    chw_log::check(worst_spread <= 20, $sformatf(
                   "%s: the reads of one scrub step spread over %0d cycles, bound 20", name,
                   worst_spread));
    chw_log::check(worst_step <= 43, $sformatf(
                   "%s: two scrub steps ended %0d cycles apart, bound 43", name, worst_step));
    chw_log::check(urgent > 0, $sformatf(
                   "%s: no scrub access waited 16 cycles, so the traffic never reached the bound",
                   name));
    check_lanes();
  endtask
endclass

// Range errors whose bank is busy with other clients, in every mode
class test_spad_range_contention extends chw_spad_post_test;
  function new(chw_env env);
    super.new(env, "spad_range_contention");
  endfunction

  // A layer whose last output word is 0xC0000, in bank 8, beside partial LOADs of bank 8
  task run_case(int mode, bit depthwise);
    chw_job j;
    chw_job tail;
    chw_layer_cfg l;
    chw_xfer_cfg last;
    int layer_index;
    string tag;
    tag = $sformatf("spad_range_contention mode %0d%s", mode, depthwise ? " depthwise" : "");
    dense_area();
    if (depthwise) l = dw_layer(0, 4, 8, 8);
    else l = plain_layer(1, 1, 0, 4, 8, 64, 8);
    l.in_pitch = 16'(PIXEL_STEP);
    l.in_row_pitch = 20'(ROW_STEP8);
    l.in_base = 20'(block8(1, 1, 0, 0));
    place_dense_rest(l);
    l.out_pitch = 16'd8;
    l.out_row_pitch = 20'd64;
    l.out_base = 20'('hC0000 - 3 * 64 - 7 * 8);
    chw_log::check(bank_of('hC0000 / 8) == 8 && bank_of(int'(l.in_base) / 8) == 8,
                   {tag, ": the word beyond the end and the input are in bank 8"});
    set_mode(l, mode, tag);

    // Load, then the layer with partial LOADs of bank 8 beside it and a LOAD that waits
    j = new();
    j.name = tag;
    load_operands(j, l);
    layer_index = j.descs.size();
    j.add_layer(l, 1);
    busy_load(j, block8(0, 1, 0, 0), ROW_STEP8, 8);
    busy_load(j, block8(0, 0, 1, 0), ROW_STEP8, 8);
    busy_load(j, block8(0, 0, 0, 1), ROW_STEP8, 8);
    last = load_runs(j, alloc(64), 64, 1, 0, 1, 0, 1);
    env.place(j);
    env.predict(j);
    j.addr_in_range = 0;
    j.exp_addr = 40'hC0000;
    chw_log::check(j.exp_status == ST_RANGE_ERROR && j.exp_index == layer_index, $sformatf(
                   "%s: the model gives status %0d at index %0d, expected a range error at %0d",
                   tag, j.exp_status, j.exp_index, layer_index));

    // Count the reads of the waiting LOAD's source
    reads_seen = 0;
    watch_stop = 0;
    fork
      count_reads(last.mem_addr, last.mem_addr + 64);
    join_none
    begin
      bit [1:0] resp;
      env.push(j, resp);
      j.pushed = resp == 2'b00;
    end
    env.collect(j);
    watch_stop = 1;
    env.cycles(2);
    chw_log::check(reads_seen == 0, $sformatf(
                   "%s: the LOAD after the layer read memory %0d times", tag, reads_seen));

    // A clean layer on the same bank follows
    tail = new();
    tail.name = {tag, " after"};
    l.out_base = 20'('hC0000 - 3 * 64 - 7 * 8 - 'h800);
    load_operands(tail, l);
    tail.add_layer(l, 1);
    busy_load(tail, block8(0, 1, 0, 0), ROW_STEP8, 8);
    store_words(tail, l);
    run_checked(tail);
  endtask

  task run();
    bit alive;
    up(alive);
    if (!alive) return;
    chw_tb_lane_pkg::clear();
    for (int mode = 0; mode < 3; mode++) begin
      if (env.axil.dead) return;
      run_case(mode, 0);
    end
    if (env.model.has_dw) run_case(2, 1);
    check_lanes();
  endtask
endclass

// Residual add with the residual in each bank, narrow and wide
class test_post_residual_banks extends chw_spad_post_test;
  function new(chw_env env);
    super.new(env, "post_residual_banks");
  endfunction

  task run_bank(int bank);
    chw_job j;
    chw_layer_cfg n;
    chw_layer_cfg w;
    int word;
    string tag;
    tag = $sformatf("post_residual_banks bank %0d", bank);
    dense_area();

    // Narrow: every residual pixel in the bank, input and output in two others
    n = plain_layer(bank % 2 ? 3 : 1, bank % 2 ? 3 : 1, 0, 4, 4, 8, 1 + bank % 8, 0, bank % 4 == 3,
                    bank % 2, bank % 2, bank % 2, bank % 2);
    n.res_en = 1;
    if (bank % 5 == 2) begin
      n.clamp_lo = 0;
      n.clamp_hi = 6;
    end
    n.choose_params();
    n.in_pitch = 16'(PIXEL_STEP);
    n.in_row_pitch = 20'(ROW_STEP4);
    n.in_base = 20'(block4((bank + 9) % 16, 0, 0));
    place_dense_rest(n);
    n.res_pitch = 16'(PIXEL_STEP);
    n.res_row_pitch = 20'(ROW_STEP4);
    n.res_base = 20'(block4(bank, 1, bank % 8));
    n.out_pitch = 16'(PIXEL_STEP);
    n.out_row_pitch = 20'(ROW_STEP4);
    n.out_base = 20'(block4((bank + 5) % 16, 0, 1));
    check_bank(n.res_base, PIXEL_STEP, ROW_STEP4, 4, 4, bank, {tag, " residual"});
    set_mode(n, bank % 3, {tag, " narrow"});

    // Wide: 40 channels, the residual's first word in the bank
    w = plain_layer(3, 3, 0, 5, 7, 16, 40, 0, 0, 1, 1, 1, 1);
    w.res_en = 1;
    if (bank % 4 == 1) begin
      w.pool = 2'(1 + bank % 2);
      w.pool3 = bank % 3 == 0;
    end
    w.choose_params();
    w.choose_pitches(bank % 3);
    w.in_base = alloc(w.in_h * int'(w.in_row_pitch));
    place_dense_rest(w);
    word = int'(alloc(w.out_h * int'(w.res_row_pitch) + 128)) / 8;
    while (bank_of(word) != bank) word++;
    w.res_base = 20'(8 * word);
    w.out_base = alloc(w.final_h() * int'(w.out_row_pitch));
    set_mode(w, (bank + 1) % 3, {tag, " wide"});

    j = new();
    j.name = tag;
    load_operands(j, n);
    load_operands(j, w);
    prefill(j, n);
    prefill(j, w);
    j.add_layer(n, 1);
    j.add_layer(w, 0);
    store_words(j, n);
    store_words(j, w);
    run_checked(j);
  endtask

  task run();
    bit alive;
    up(alive);
    if (!alive) return;
    chw_tb_lane_pkg::clear();
    for (int bank = 0; bank < 16; bank++) begin
      if (env.axil.dead) return;
      run_bank(bank);
    end
    check_lanes();
  endtask
endclass

// Pooling over the line buffer's full 256 columns
class test_post_pool_wide extends chw_spad_post_test;
  bit modes;

  function new(chw_env env, bit modes);
    super.new(env, test_name(modes));
    this.modes = modes;
  endfunction

  // Name the test by its form. A conditional between two string literals of different lengths,
  // passed as an argument, compiles in Verilator to C++ that lacks its temporary, so the name
  // comes from a function.
  static function string test_name(bit modes);
    if (modes) return "post_pool_wide_modes";
    return "post_pool_wide";
  endfunction

  // Run one pooled layer in its own job, with its output words prefilled
  task run_pooled(chw_layer_cfg l, int mode, string tag);
    chw_job j;
    flat_area();
    place_dense(l, 0);
    set_mode(l, mode, tag);
    j = new();
    j.name = tag;
    load_operands(j, l);
    prefill(j, l);
    j.add_layer(l, 1);
    store_words(j, l);
    run_checked(j);
  endtask

  // Return a pooled 1x1 layer of the given output width
  function chw_layer_cfg pooled(int width, int rows, int c_in, int c_out, int kind, bit size3,
                                bit stride2, int fmt);
    chw_layer_cfg l;
    l = plain_layer(1, 1, 0, rows, width, c_in, c_out, 0, fmt);
    l.pool = 2'(kind);
    l.pool3 = size3;
    l.pool_stride2 = stride2;
    l.choose_params();
    return l;
  endfunction

  task run();
    bit alive;
    chw_layer_cfg l;
    up(alive);
    if (!alive) return;
    chw_tb_lane_pkg::clear();
    if (!modes) begin
      // Every pooling at 256 columns
      for (int kind = 1; kind <= 2; kind++)
      for (int size3 = 0; size3 < 2; size3++)
      for (int s2 = 0; s2 < 2; s2++) begin
        if (env.axil.dead) return;
        l = pooled(256, 4 + size3, 8, 8 + 4 * s2, kind, size3, s2, (kind + s2) % 2);
        run_pooled(l, 0, $sformatf("post_pool_wide 256 pool %0d/%0d/s%0d", kind, size3 ? 3 : 2,
                                   s2 + 1));
      end

      // Widths whose row ends meet a waiting write in one RAM
      l = pooled(253, 4, 8, 8, 1, 0, 0, 0);
      run_pooled(l, 0, "post_pool_wide 253 max 2x2");
      l = pooled(249, 5, 8, 16, 2, 1, 0, 0);
      run_pooled(l, 0, "post_pool_wide 249 average 3x3");
      l = pooled(255, 5, 8, 8, 2, 1, 1, 1);
      run_pooled(l, 0, "post_pool_wide 255 average 3x3 stride 2");
      l = pooled(254, 4, 16, 8, 1, 1, 0, 0);
      run_pooled(l, 0, "post_pool_wide 254 max 3x3");
    end else begin
      // Sub-bands on quarter boundaries, whose other lanes are written back as read
      l = pooled(256, 4, 8, 20, 1, 0, 0, 0);
      run_pooled(l, 1, "post_pool_wide_modes 256 DUAL 20 channels max 2x2");
      l = pooled(256, 5, 8, 40, 2, 1, 1, 0);
      run_pooled(l, 2, "post_pool_wide_modes 256 TRIPLE 40 channels average 3x3 stride 2");
      l = pooled(253, 5, 8, 12, 1, 1, 0, 1);
      run_pooled(l, 2, "post_pool_wide_modes 253 TRIPLE 12 channels max 3x3 INT4");
      l = pooled(256, 4, 8, 36, 2, 0, 1, 0);
      run_pooled(l, 0, "post_pool_wide_modes 256 PERF 36 channels average 2x2 stride 2");
      if (env.model.has_dw) begin
        l = dw_layer(0, 4, 256, 20);
        l.pool = 1;
        l.choose_params();
        run_pooled(l, 1, "post_pool_wide_modes depthwise 256 DUAL max 2x2");
        l = dw_layer(0, 5, 256, 36, 1);
        l.pool = 2;
        l.pool3 = 1;
        l.choose_params();
        run_pooled(l, 2, "post_pool_wide_modes depthwise 256 TRIPLE average 3x3");
      end
    end
    check_lanes();
  endtask
endclass

// INT32 outputs of every channel count class, in every mode, into prefilled words
class test_post_int32 extends chw_spad_post_test;
  function new(chw_env env);
    super.new(env, "post_int32");
  endfunction

  task run_case(chw_layer_cfg l, int mode, bit one_bank, string tag);
    chw_job j;
    dense_area();
    if (one_bank) begin
      l.in_pitch = 16'(PIXEL_STEP);
      l.in_row_pitch = 20'(ROW_STEP4);
      l.in_base = 20'(block4(6, 0, 0));
      place_dense_rest(l);
      l.out_pitch = 16'(PIXEL_STEP);
      l.out_row_pitch = 20'(ROW_STEP4);
      l.out_base = 20'(block4(6, 0, 1));
    end else begin
      l.choose_pitches(0);
      l.in_base = alloc(l.in_h * int'(l.in_row_pitch));
      place_dense_rest(l);
      dense_out(l);
    end
    set_mode(l, mode, tag);
    j = new();
    j.name = tag;
    load_operands(j, l);
    prefill(j, l);
    j.add_layer(l, 1);
    busy_load(j, block4(6, 1, 2), ROW_STEP4, 4);
    store_words(j, l);
    run_checked(j);
  endtask

  task run();
    bit alive;
    int counts[6] = '{1, 3, 5, 17, 33, 40};
    up(alive);
    if (!alive) return;
    chw_tb_lane_pkg::clear();
    run_case(plain_layer(3, 3, 0, 4, 4, 8, 1, 0, 2, 1, 1, 1, 1), 0, 1, "post_int32 one channel");
    run_case(plain_layer(1, 1, 0, 4, 4, 8, 2, 0, 2), 2, 1, "post_int32 two channels");
    foreach (counts[i])
    for (int mode = 0; mode < 3; mode++) begin
      if (env.axil.dead) return;
      if ((i + mode) % 2 == 1) continue;
      run_case(plain_layer(i % 2 ? 3 : 1, i % 2 ? 3 : 1, i == 4, 7, 9, 12, counts[i], 0, 2,
                           i % 2, i % 2, i % 2, i % 2), mode, 0,
               $sformatf("post_int32 %0d channels mode %0d", counts[i], mode));
    end
    if (env.model.has_dw) begin
      run_case(dw_layer(0, 6, 10, 20, 2), 2, 0, "post_int32 depthwise 20 channels TRIPLE");
      run_case(dw_layer(1, 7, 9, 9, 2), 1, 0, "post_int32 depthwise 9 channels DUAL stride 2");
    end
    check_lanes();
  endtask
endclass

// Pooled layers back to back without WAIT, sharing the line buffer
class test_post_back_to_back extends chw_spad_post_test;
  function new(chw_env env);
    super.new(env, "post_back_to_back");
  endfunction

  task run_mode(int mode);
    chw_job j;
    chw_layer_cfg a;
    chw_layer_cfg b;
    chw_layer_cfg c;
    chw_layer_cfg d;
    string tag;
    tag = $sformatf("post_back_to_back mode %0d", mode);
    flat_area();

    // a wide, b narrow and independent, c reads a, d reads b
    a = plain_layer(1, 1, 0, 5, 256, 8, 8);
    a.pool = 1;
    a.pool3 = 1;
    a.choose_params();
    place_dense(a, 0);
    b = plain_layer(3, 3, 0, 6, 100, 8, 16, 0, 0, 1, 1, 1, 1);
    b.pool = 2;
    b.pool_stride2 = 1;
    b.choose_params();
    place_dense(b, 1);
    c = chained(a, 1, 8);
    c.pool = 1;
    c.choose_params();
    place_dense_rest(c);
    dense_out(c);
    d = chained(b, 3, 8);
    d.pool = 2;
    d.pool3 = 1;
    d.choose_params();
    place_dense_rest(d);
    dense_out(d);
    set_mode(a, mode, {tag, " a"});
    set_mode(b, (mode + 1) % 3, {tag, " b"});
    set_mode(c, mode, {tag, " c"});
    set_mode(d, mode, {tag, " d"});

    j = new();
    j.name = tag;
    load_operands(j, a);
    load_operands(j, b);
    load_operands(j, c, 0);
    load_operands(j, d, 0);
    j.add_layer(a, 1);
    j.add_layer(b, 0);
    j.add_layer(c, 0);
    j.add_layer(d, 0);
    void'(env.add_store(j, a));
    void'(env.add_store(j, b));
    void'(env.add_store(j, c));
    void'(env.add_store(j, d));
    run_checked(j);
  endtask

  task run();
    bit alive;
    up(alive);
    if (!alive) return;
    chw_tb_lane_pkg::clear();
    for (int mode = 0; mode < 3; mode++) begin
      if (env.axil.dead) return;
      run_mode(mode);
    end
    check_lanes();
  endtask
endclass

// Aborts in the middle of pooled rows, each followed by a fresh pooled layer
class test_post_pool_abort extends chw_spad_post_test;
  chw_ram_probe banks[$];

  function new(chw_env env);
    super.new(env, "post_pool_abort");
  endfunction

  // Return a wide pooled layer
  function chw_layer_cfg wide(bit depthwise, int kind);
    chw_layer_cfg l;
    if (depthwise) l = dw_layer(0, 8, 256, 8);
    else l = plain_layer(1, 1, 0, 8, 256, 8, 8);
    l.pool = 2'(kind);
    l.pool3 = kind == 2;
    l.choose_params();
    return l;
  endfunction

  // Run a fresh layer of the same shape at new places
  task fresh(chw_layer_cfg shape, int mode, string tag);
    chw_job j;
    chw_layer_cfg l;
    l = wide(shape.depthwise, int'(shape.pool));
    place_dense(l, 0);
    set_mode(l, mode, {tag, " fresh"});
    j = new();
    j.name = {tag, " fresh"};
    load_operands(j, l);
    j.add_layer(l, 1);
    store_words(j, l);
    run_checked(j);
  endtask

  // Poison a RAM row in input row 5 of the last layer, which aborts it after pooled rows
  task poisoned(int mode, bit depthwise, bit two_layers);
    chw_job ld;
    chw_job j;
    chw_layer_cfg first;
    chw_layer_cfg l;
    int row;
    int flips;
    string tag;
    tag = $sformatf("post_pool_abort poison mode %0d%s%s", mode, depthwise ? " depthwise" : "",
                    two_layers ? " behind a pooled layer" : "");
    l = wide(depthwise, 1 + mode % 2);
    place_dense(l, 0);
    set_mode(l, mode, tag);
    row = (int'(l.in_base) + 5 * int'(l.in_row_pitch)) / 128 + 2;
    foreach (banks[i]) banks[i].arm(row, 128'h5);
    ld = new();
    ld.name = {tag, " load"};
    load_operands(ld, l);
    if (two_layers) begin
      first = wide(0, 2);
      place_dense(first, 0);
      set_mode(first, mode, {tag, " first"});
      load_operands(ld, first);
    end
    env.run_job(ld);
    flips = 0;
    foreach (banks[i]) begin
      flips += banks[i].flips;
      banks[i].flips = 0;
      banks[i].disarm();
    end
    chw_log::check(flips == 16, $sformatf("%s: %0d of 16 words poisoned", tag, flips));

    // The layer must abort with POISON in that row
    j = new();
    j.name = tag;
    if (two_layers) j.add_layer(first, 1);
    j.add_layer(l, !two_layers);
    env.place(j);
    env.predict(j);
    j.exp_status = ST_POISON;
    j.exp_index = j.descs.size() - 1;
    j.addr_in_range = 1;
    j.addr_lo = 40'(row * 128);
    j.addr_hi = 40'(row * 128 + 128);
    begin
      bit [1:0] resp;
      env.push(j, resp);
      j.pushed = resp == 2'b00;
    end
    env.collect(j);
    fresh(l, mode, tag);
  endtask

  // Read input rows past 0xBFFFF, which aborts after the upper pooled rows
  task beyond(int mode);
    chw_job j;
    chw_layer_cfg l;
    string tag;
    tag = $sformatf("post_pool_abort range mode %0d", mode);
    l = wide(0, 2);
    place_dense(l, 0);
    l.in_base = 20'('hC0000 - 5 * int'(l.in_row_pitch));
    set_mode(l, mode, tag);
    j = new();
    j.name = tag;
    load_operands(j, l, 0);
    void'(load_runs(j, l.in_base, l.pos_bytes(), l.in_w, l.in_pitch, 5, l.in_row_pitch));
    j.add_layer(l, 1);
    env.run_job(j);
    chw_log::check(j.status == ST_RANGE_ERROR, $sformatf("%s: status %0d", tag, j.status));
    fresh(l, mode, tag);
  endtask

  task run();
    bit alive;
    up(alive);
    if (!alive) return;
    chw_tb_lane_pkg::clear();
    find(72, 6144, banks);
    chw_log::check(banks.size() == 16, $sformatf("%s: %0d scratchpad banks found, expected 16",
                                                 name, banks.size()));
    if (banks.size() != 16) return;
    flat_area();
    for (int mode = 0; mode < 3; mode++) begin
      if (env.axil.dead) return;
      poisoned(mode, 0, 0);
      beyond(mode);
    end
    poisoned(1, 0, 1);
    if (env.model.has_dw) poisoned(2, 1, 0);
    check_lanes();
  endtask
endclass

// Idle scrub sweeps take exactly 6,144 intervals where the banks keep up
class test_perf_scrub_interval extends chw_spad_post_test;
  function new(chw_env env);
    super.new(env, "perf_scrub_interval");
  endfunction

  // Time two sweep pulses after a first one
  task time_sweep(int interval, bit alert);
    int start;
    int n;
    longint unsigned first;
    longint unsigned length;
    string tag;
    tag = $sformatf("perf_scrub_interval %0s %0d", alert ? "alert interval" : "interval",
                    interval);
    env.sys.rad_alert <= alert;
    env.axil.wr(alert ? REG_SCRUB_INTERVAL_ALERT : REG_SCRUB_INTERVAL, 32'(interval));
    start = chw_tb_scrub_pkg::sweeps;
    n = 0;
    while (chw_tb_scrub_pkg::sweeps < start + 2 && n < 6144 * 2 * 43) begin
      env.cycles(256);
      n += 256;
    end
    chw_log::check(chw_tb_scrub_pkg::sweeps >= start + 2, $sformatf("%s: no two sweeps", tag));
    if (chw_tb_scrub_pkg::sweeps < start + 2) return;
    first = chw_tb_scrub_pkg::sweep_cycles[start+1];
    length = first - chw_tb_scrub_pkg::sweep_cycles[start];
    chw_log::note($sformatf("%s: sweep of %0d cycles, expected %0d", tag, length,
                            6144 * interval));
    chw_log::check(length == 64'(6144 * interval), $sformatf(
                   "%s: sweep of %0d cycles, expected 6,144 x %0d = %0d", tag, length, interval,
                   6144 * interval));
    env.axil.wr(alert ? REG_SCRUB_INTERVAL_ALERT : REG_SCRUB_INTERVAL, 32'd0);
    env.sys.rad_alert <= 1'b0;
    env.cycles(200);
  endtask

  task run();
    bit alive;
    bit [31:0] v;
    up(alive);
    if (!alive) return;
    chw_tb_lane_pkg::clear();
    env.axil.wr(REG_ALERT_HOLDOFF, 32'd0);
    env.axil.wr(REG_SCRUB_INTERVAL_ALERT, 32'd0);
    time_sweep(4, 0);
    time_sweep(7, 0);
    time_sweep(5, 1);
    env.axil.rd(REG_SCRUB_SWEEPS, v);
    chw_log::check(int'(v) == chw_tb_scrub_pkg::sweeps, $sformatf(
                   "perf_scrub_interval: SCRUB_SWEEPS reads %0d, %0d sweep pulses seen", v,
                   chw_tb_scrub_pkg::sweeps));
    check_lanes();
  endtask
endclass

// One DMA beat per cycle on an aligned 64 KiB LOAD and STORE without memory latency
class test_perf_dma_beats extends chw_spad_post_test;
  function new(chw_env env);
    super.new(env, "perf_dma_beats");
  endfunction

  int beats;
  longint unsigned first;
  longint unsigned last;

  // Count the data beats of the transfer, and the cycles from the first to the last. Read beats
  // are matched to their bursts, so that the descriptor read is left out.
  task watch(bit write, bit [39:0] lo, bit [39:0] hi);
    bit transfer_burst[$];
    int burst_beats[$];
    while (!watch_stop) begin
      bit beat;
      @(posedge env.sys.clk);
      if (env.axi.vif.arvalid === 1'b1 && env.axi.vif.arready === 1'b1) begin
        transfer_burst.push_back(env.axi.vif.araddr >= lo && env.axi.vif.araddr < hi);
        burst_beats.push_back(int'(env.axi.vif.arlen) + 1);
      end
      beat = 0;
      if (write) beat = env.axi.vif.wvalid === 1'b1 && env.axi.vif.wready === 1'b1;
      else if (env.axi.vif.rvalid === 1'b1 && env.axi.vif.rready === 1'b1 &&
               burst_beats.size() > 0) begin
        beat = transfer_burst[0];
        burst_beats[0]--;
        if (burst_beats[0] == 0) begin
          void'(burst_beats.pop_front());
          void'(transfer_burst.pop_front());
        end
      end
      if (beat) begin
        if (beats == 0) first = env.sys.cycle;
        last = env.sys.cycle;
        beats++;
      end
    end
  endtask

  task run_one(bit write, bit [19:0] spad, bit [39:0] m);
    chw_job j;
    string tag;
    tag = write ? "perf_dma_beats STORE" : "perf_dma_beats LOAD";
    j = new();
    j.name = tag;
    j.add_xfer(env.xfer(write, m, spad, 65536, 1, 1, 0, 0, 0, 0), 1);
    beats = 0;
    watch_stop = 0;
    fork
      watch(write, m, m + 65536);
    join_none
    env.run_job(j);
    watch_stop = 1;
    env.cycles(2);
    chw_log::note($sformatf("%s: %0d beats from cycle %0d to %0d, %0d cycles", tag, beats, first,
                            last, last - first + 1));
    chw_log::check(beats == 2048 && last - first + 1 == 2048, $sformatf(
                   "%s: %0d beats in %0d cycles, expected 2,048 in 2,048", tag, beats,
                   last - first + 1));
  endtask

  task run();
    bit alive;
    byte unsigned b[];
    bit [39:0] m;
    up(alive);
    if (!alive) return;
    chw_tb_lane_pkg::clear();
    env.axil.wr(REG_SCRUB_INTERVAL, 32'd0);
    env.axil.wr(REG_SCRUB_INTERVAL_ALERT, 32'd0);
    env.axi.profile("fast");
    env.random_bytes(b, 65536);
    m = env.alloc_mem(b.size(), 1);
    env.mem_write(m, b);
    run_one(0, 20'h10000, m);
    m = env.alloc_mem(b.size(), 1);
    run_one(1, 20'h10000, m);
    env.check_memory(name);

    // A read that meets no other access finds its lane buffer empty and its bank free
    chw_log::check(chw_tb_lane_pkg::isolated_reads > 0 && chw_tb_lane_pkg::isolated_other == 0,
                   $sformatf("%s: %0d of %0d isolated reads not answered in exactly %0d cycles",
                             name, chw_tb_lane_pkg::isolated_other,
                             chw_tb_lane_pkg::isolated_reads, chw_pkg::SPAD_RD_LATENCY));
    check_lanes();
  endtask
endclass

// The init sweep after reset takes 6,144 cycles, and a job queued during it starts after it
class test_perf_init_sweep extends chw_spad_post_test;
  function new(chw_env env);
    super.new(env, "perf_init_sweep");
  endfunction

  longint unsigned after_zero;
  longint unsigned by_one;

  // Watch the reads of STATUS: INIT_DONE rose after the request of the last read that returned
  // it clear, and by the response of the first read that returned it set
  task watch_status();
    longint unsigned ar_cycles[$];
    bit status_read[$];
    while (!watch_stop) begin
      @(posedge env.sys.clk);
      if (env.axil.vif.arvalid === 1'b1 && env.axil.vif.arready === 1'b1) begin
        ar_cycles.push_back(env.sys.cycle);
        status_read.push_back(env.axil.vif.araddr == REG_STATUS);
      end
      if (env.axil.vif.rvalid === 1'b1 && env.axil.vif.rready === 1'b1 && ar_cycles.size() > 0)
      begin
        longint unsigned ar;
        bit is_status;
        ar = ar_cycles.pop_front();
        is_status = status_read.pop_front();
        if (is_status && env.axil.vif.rdata[2] === 1'b0) after_zero = ar;
        else if (is_status && by_one == 0) by_one = env.sys.cycle;
      end
    end
  endtask

  task run();
    bit [31:0] v;
    longint unsigned release_cycle;
    chw_job j;
    chw_layer_cfg l;
    for (int round = 0; round < 2; round++) begin
      string tag;
      tag = $sformatf("perf_init_sweep round %0d", round);
      env.axil.r_ready_pct = 100;
      env.reset(round == 0 ? 8 : 3);
      chw_tb_lane_pkg::clear();
      release_cycle = env.sys.cycle;
      after_zero = 0;
      by_one = 0;
      watch_stop = 0;
      fork
        watch_status();
      join_none

      // Queue a job during the sweep
      l = plain_layer(1, 1, 0, 4, 4, 8, 8);
      j = env.layer_job(l, tag);
      env.axi.ar_seen = 0;
      env.enable();
      env.submit(j);
      do begin
        env.axil.rd(REG_STATUS, v);
      end while (v[2] !== 1'b1 && env.sys.cycle < release_cycle + 20000 && !env.axil.dead);
      watch_stop = 1;
      env.cycles(2);
      chw_log::note($sformatf(
                    "%s: INIT_DONE rose between %0d and %0d cycles after the first cycle out of reset",
                    tag, after_zero - release_cycle + 1, by_one - release_cycle));

      // Allow two cycles either side of 6,144 for the register read
      chw_log::check(after_zero + 1 <= release_cycle + 6144 + 2 &&
                     by_one >= release_cycle + 6144 - 2, $sformatf(
                     "%s: INIT_DONE rose between %0d and %0d cycles after reset, expected 6,144",
                     tag, after_zero - release_cycle + 1, by_one - release_cycle));
      env.collect(j);
      chw_log::note($sformatf("%s: the job queued during the sweep read its first descriptor at %0d",
                              tag, env.axi.first_ar_cycle - release_cycle));
      chw_log::check(env.axi.ar_seen && env.axi.first_ar_cycle > after_zero, $sformatf(
                     "%s: the job queued during the sweep read its descriptor before the sweep ended",
                     tag));
      env.check_memory(tag);
    end
    check_lanes();
  endtask
endclass

// Return a scratchpad or post-processing test for its name, or null
function automatic chw_test create_spad_post(string name, chw_env env);
  test_spad_one_bank t_one_bank;
  test_spad_every_bank t_every_bank;
  test_spad_rmw_halves t_rmw_halves;
  test_spad_scrub_contention t_scrub_contention;
  test_spad_range_contention t_range_contention;
  test_post_residual_banks t_residual_banks;
  test_post_pool_wide t_pool_wide;
  test_post_int32 t_int32;
  test_post_back_to_back t_back_to_back;
  test_post_pool_abort t_pool_abort;
  test_perf_scrub_interval t_scrub_interval;
  test_perf_dma_beats t_dma_beats;
  test_perf_init_sweep t_init_sweep;
  case (name)
    "spad_one_bank": begin
      t_one_bank = new(env);
      return t_one_bank;
    end
    "spad_every_bank": begin
      t_every_bank = new(env);
      return t_every_bank;
    end
    "spad_rmw_halves": begin
      t_rmw_halves = new(env);
      return t_rmw_halves;
    end
    "spad_scrub_contention": begin
      t_scrub_contention = new(env);
      return t_scrub_contention;
    end
    "spad_range_contention": begin
      t_range_contention = new(env);
      return t_range_contention;
    end
    "post_residual_banks": begin
      t_residual_banks = new(env);
      return t_residual_banks;
    end
    "post_pool_wide": begin
      t_pool_wide = new(env, 0);
      return t_pool_wide;
    end
    "post_pool_wide_modes": begin
      t_pool_wide = new(env, 1);
      return t_pool_wide;
    end
    "post_int32": begin
      t_int32 = new(env);
      return t_int32;
    end
    "post_back_to_back": begin
      t_back_to_back = new(env);
      return t_back_to_back;
    end
    "post_pool_abort": begin
      t_pool_abort = new(env);
      return t_pool_abort;
    end
    "perf_scrub_interval": begin
      t_scrub_interval = new(env);
      return t_scrub_interval;
    end
    "perf_dma_beats": begin
      t_dma_beats = new(env);
      return t_dma_beats;
    end
    "perf_init_sweep": begin
      t_init_sweep = new(env);
      return t_init_sweep;
    end
    default: return null;
  endcase
endfunction
