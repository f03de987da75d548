// Scratchpad error tests

// A double-bit error in one weight word, then a LOAD of 1 to 7 bytes into that word. The partial
// write must keep the word uncorrectable, so the layer that reads it aborts with POISON and the
// word's address, and the layer runs clean once the word has been written whole.
class test_ecc_partial_double extends chw_guard_test;
  chw_ram_probe banks[$];

  function new(chw_env env);
    super.new(env, "ecc_partial_double");
  endfunction

  // Return a LOAD of fresh bytes into the scratchpad, with the bytes staged in memory
  function chw_xfer_cfg fresh_load(bit [19:0] spad, int bytes);
    byte unsigned b[];
    bit [39:0] m;
    env.random_bytes(b, bytes);
    m = env.alloc_mem(bytes);
    env.mem_write(m, b);
    return env.xfer(0, m, spad, bytes, 1, 1, 0, 0, 0, 0);
  endfunction

  // Write one whole word with two of its bits flipped on the way into its bank
  task poison_word(bit [19:0] word, string tag, output bit ok);
    chw_job j;
    int prior_flips[16];
    int hit;
    foreach (banks[i]) begin
      prior_flips[i] = banks[i].flips;
      banks[i].arm(int'(word) / 128, 128'h3);
    end
    j = new();
    j.name = {tag, " poison"};
    j.add_xfer(fresh_load(word, 8), 1);
    env.run_job(j);
    hit = 0;
    foreach (banks[i]) begin
      hit += banks[i].flips - prior_flips[i];
      banks[i].disarm();
    end
    ok = hit == 1;
    chw_log::check(
        ok, $sformatf(
        "%s: the write of word 0x%05h corrupted %0d bank words, expected 1", tag, word, hit));
  endtask

  // Poison one weight word, write part of it, and run the layer that reads it
  task partial_case(chw_layer_cfg l, int offset, int bytes, string tag);
    chw_job j;
    chw_job load;
    bit ok;
    bit [19:0] word;
    bit [31:0] v;
    int uncorr_before;
    int uncorr_after;

    // Load the operands, run the layer once and pick the first weight word of channel 1
    l.choose_pitches(2);
    env.place_layer(l, 20'h04000);
    load = new();
    load.name = {tag, " operands"};
    env.add_loads(load, l);
    env.run_job(load);
    word = l.wgt_base + l.wgt_pitch;
    chw_log::note($sformatf(
                  "%s: %s, weight word 0x%05h, %0d bytes written at byte %0d",
                  tag,
                  l.describe(),
                  word,
                  bytes,
                  offset
                  ));
    poison_word(word, tag, ok);
    if (!ok) return;

    // A partial LOAD into the word, then the layer after it with WAIT
    counter(REG_CNT_ECC_UNCORR, uncorr_before);
    count_pulses();
    j = new();
    j.name = {tag, " partial write and layer"};
    j.add_xfer(fresh_load(word + 20'(offset), bytes), 1);
    j.add_layer(l, 1);
    void'(env.add_store(j, l));
    env.place(j);
    env.predict(j);
    j.exp_status = ST_POISON;
    j.exp_index = 1;
    j.addr_in_range = 1;
    j.addr_lo = 40'(word);
    j.addr_hi = 40'(word) + 40'd8;
    begin
      bit [1:0] resp;
      env.push(j, resp);
      j.pushed = resp == 2'b00;
    end
    env.collect(j);
    counting = 0;
    counter(REG_CNT_ECC_UNCORR, uncorr_after);
    env.axil.rd(REG_ECC_ADDR, v);
    chw_log::note($sformatf(
                  "%s: CNT_ECC_UNCORR %0d to %0d, %0d uncorrectable pulses, ECC_ADDR 0x%08h",
                  tag,
                  uncorr_before,
                  uncorr_after,
                  uncorrectable_pulses,
                  v
                  ));
    chw_log::check(uncorr_after > uncorr_before && uncorrectable_pulses > 0, $sformatf(
                   "%s: CNT_ECC_UNCORR %0d to %0d and %0d o_err_uncorrectable pulses, expected growth and a pulse",
                   tag,
                   uncorr_before,
                   uncorr_after,
                   uncorrectable_pulses
                   ));
    chw_log::check(v[31] == 1'b1 && v[16:0] == 17'(word / 8), $sformatf(
                   "%s: ECC_ADDR 0x%08h, expected bit 31 and word 0x%05h", tag, v, word / 8));

    // Write the word whole and run the layer again. The rerun writes every output byte ahead of
    // the store, so the bytes that the abort left undefined are known again.
    j = new();
    j.name = {tag, " rerun"};
    j.add_xfer(fresh_load(word, 8), 1);
    j.add_layer(l, 1);
    void'(env.add_store(j, l));
    for (int a = 0; a < (l.final_h() - 1) * l.out_row_pitch + l.final_w() * l.out_pitch; a++)
      if (env.spad_unknown.exists(int'(l.out_base) + a))
        env.spad_unknown.delete(int'(l.out_base) + a);
    env.run_job(j);
    env.check_memory(tag);
  endtask

  task run();
    bit alive;
    up(alive);
    if (!alive) return;
    find(72, 6144, banks);
    chw_log::check(banks.size() == 16, $sformatf(
                   "ecc_partial_double: %0d scratchpad banks found, expected 16", banks.size()));
    if (banks.size() != 16) return;
    env.axil.wr(REG_SCRUB_INTERVAL_ALERT, 32'd0);
    partial_case(plain_layer(3, 3, 0, 8, 8, 16, 24, 0, 0, 1, 1, 1, 1), 0, 1,
                 "ecc_partial_double 1 byte");
    partial_case(plain_layer(1, 1, 0, 10, 9, 40, 40), $urandom_range(1, 4), 3,
                 "ecc_partial_double 3 bytes");
    partial_case(plain_layer(3, 3, 0, 6, 7, 24, 40, 0, 0, 1, 1, 1, 1), 1, 7,
                 "ecc_partial_double 7 bytes");
  endtask
endclass

// The failing address of an abort where another error is found close by: a POISON abort by a
// layer while a LOAD beside it writes parts of other poisoned words, and a layer whose first reads
// find both an out-of-range input and a poisoned weight row
class test_ecc_abort_address extends test_ecc_partial_double;
  function new(chw_env env);
    super.new(env);
    name = "ecc_abort_address";
  endfunction

  // Poison every word of a scratchpad row by writing it whole with two bits flipped in each bank
  task poison_row(int row, string tag, output bit ok);
    chw_job j;
    int prior_flips[16];
    int hit;
    foreach (banks[i]) begin
      prior_flips[i] = banks[i].flips;
      banks[i].arm(row, 128'h3);
    end
    j = new();
    j.name = {tag, " poison"};
    j.add_xfer(fresh_load(20'(row * 128), 128), 1);
    env.run_job(j);
    hit = 0;
    foreach (banks[i]) begin
      hit += banks[i].flips - prior_flips[i];
      banks[i].disarm();
    end
    ok = hit == 16;
    chw_log::check(ok, $sformatf(
                   "%s: row %0d has %0d corrupted bank words, expected 16", tag, row, hit));
  endtask

  // A layer reading one poisoned weight row while a LOAD started just before it writes 3 bytes
  // into each word of four further poisoned rows, with the memory latency fixed at a value
  task beside_case(int latency, bit layer_poisoned = 1);
    chw_layer_cfg l;
    chw_job load;
    chw_job j;
    bit ok;
    bit [31:0] v;
    int weight_row;
    int first_row;
    string tag;
    tag = $sformatf(
        "ecc_abort_address LOAD beside%s, latency %0d",
        layer_poisoned ? "" : " a clean layer",
        latency
    );
    l = plain_layer(3, 3, 0, 8, 8, 32, 32, 0, 0, 1, 1, 1, 1);
    l.choose_pitches(0);
    env.place_layer(l, 20'h04000);
    load = new();
    load.name = {tag, " operands"};
    env.add_loads(load, l);
    env.run_job(load);

    // Poison the row of channel 0's first weights, and four rows well away from the layer
    weight_row = int'(l.wgt_base) / 128;
    first_row = 20'h40000 / 128;
    ok = 1;
    if (layer_poisoned) poison_row(weight_row, tag, ok);
    for (int r = 0; r < 4 && ok; r++) poison_row(first_row + r, tag, ok);
    if (!ok) return;

    // The LOAD first, then the layer without WAIT, so that both run at once
    env.axi.lat_min = latency;
    env.axi.lat_max = latency;
    j = new();
    j.name = tag;
    begin
      chw_xfer_cfg x;
      byte unsigned b[];
      bit [39:0] m;
      env.random_bytes(b, 3 * 64);
      m = env.alloc_mem(3 * 64);
      env.mem_write(m, b);
      x = env.xfer(0, m, 20'(first_row * 128 + 2), 3, 64, 1, 3, 0, 8, 0);
      j.add_xfer(x, 1);
    end
    j.add_layer(l, 0);
    env.place(j);
    env.predict(j);

    // Only the layer's read may abort the job, since a partial write is not a read by a compute
    // layer or a store
    if (layer_poisoned) begin
      j.exp_status = ST_POISON;
      j.exp_index = 1;
      j.addr_in_range = 1;
      j.addr_lo = 40'(weight_row * 128);
      j.addr_hi = 40'(weight_row * 128 + 128);
    end
    begin
      bit [1:0] resp;
      env.push(j, resp);
      j.pushed = resp == 2'b00;
    end
    env.collect(j);
    env.axi.lat_min = 2;
    env.axi.lat_max = 40;
    env.axil.rd(REG_ECC_ADDR, v);
    chw_log::note($sformatf(
                  "%s: ECC_ADDR 0x%08h after the job, %s",
                  tag,
                  v,
                  v[16:0] >= 17'(first_row * 16) && v[16:0] < 17'(first_row * 16 + 64) ?
                  "a partial write over a poisoned word was reported after the layer's read" :
                  "no partial write was reported after the layer's read"
                  ));

    // Rewrite every poisoned row whole, so that no later case reads one
    load = new();
    load.name = {tag, " clean-up"};
    load.add_xfer(fresh_load(20'(weight_row * 128), 128), 1);
    load.add_xfer(fresh_load(20'(first_row * 128), 4 * 128), 1);
    env.run_job(load);
  endtask

  // A layer whose input starts at the end of the scratchpad and whose first weight row is
  // poisoned. Either error may end the job, and the address must be that of the error reported.
  task range_case();
    chw_layer_cfg l;
    chw_job load;
    chw_job j;
    bit ok;
    bit [31:0] st;
    bit [31:0] idx;
    bit [39:0] fa;
    bit [1:0] resp;
    int row;
    string tag;
    tag = "ecc_abort_address range and poison";
    l   = plain_layer(1, 1, 0, 4, 8, 16, 16);
    l.choose_pitches(0);
    env.place_layer(l, 20'h04000);
    l.wgt_base = 20'h06000;
    l.in_base = 20'hC0000;
    load = new();
    load.name = {tag, " operands"};
    env.add_loads(load, l);
    load.descs.delete(0);
    env.run_job(load);
    row = int'(l.wgt_base) / 128;
    poison_row(row, tag, ok);
    if (!ok) return;
    j = new();
    j.name = tag;
    j.add_layer(l, 1);
    env.place(j);
    env.predict(j);
    chw_log::check(j.exp_status == ST_RANGE_ERROR, $sformatf(
                   "%s: the model gives status %0d, expected RANGE_ERROR", tag, j.exp_status));
    env.push(j, resp);
    env.wait_record(ok, st, idx, fa);
    chw_log::check(ok, $sformatf("%s: no completion record", tag));
    if (!ok) return;
    chw_log::note($sformatf(
                  "%s: status %0d, index %0d, failing address 0x%010h", tag, st[3:0], idx[15:0], fa
                  ));
    chw_log::check(
        st[23:16] == j.id && idx[15:0] == 0, $sformatf(
        "%s: completion id %0d index %0d, expected %0d and 0", tag, st[23:16], idx[15:0], j.id));
    if (st[3:0] == 4'(ST_RANGE_ERROR))
      chw_log::check(
          fa >= 40'hC0000 && fa < 40'hC0000 + 40'(l.in_h * l.in_row_pitch) && fa[2:0] == 0,
          $sformatf(
          "%s: RANGE_ERROR with failing address 0x%010h, expected a word of the input from 0xC0000",
          tag,
          fa
          ));
    else
      chw_log::check(st[3:0] == 4'(ST_POISON) && fa >= 40'(row * 128) && fa < 40'(row * 128 + 128),
                     $sformatf(
                     "%s: status %0d with failing address 0x%010h, expected RANGE_ERROR, or POISON in row 0x%05h",
                     tag,
                     st[3:0],
                     fa,
                     row * 128
                     ));
    env.forget_job(j);
    env.axil.wr(REG_CTRL, CTRL_ENABLE | CTRL_RESUME);
    load = new();
    load.name = {tag, " clean-up"};
    load.add_xfer(fresh_load(20'(row * 128), 128), 1);
    env.run_job(load);
  endtask

  task run();
    bit alive;
    up(alive);
    if (!alive) return;
    find(72, 6144, banks);
    chw_log::check(banks.size() == 16, $sformatf(
                   "ecc_abort_address: %0d scratchpad banks found, expected 16", banks.size()));
    if (banks.size() != 16) return;
    env.axil.wr(REG_SCRUB_INTERVAL_ALERT, 32'd0);
    range_case();
    for (int latency = 2; latency <= 42; latency += 8) beside_case(latency);
    beside_case(2, 0);
    beside_case(18, 0);
    env.run_layer(plain_layer(3, 3, 0, 8, 8, 16, 24, 0, 0, 1, 1, 1, 1), "ecc_abort_address clean");
  endtask
endclass

// Return a scratchpad error test for its name, or null
function automatic chw_test create_ecc(string name, chw_env env);
  test_ecc_partial_double t_partial_double;
  test_ecc_abort_address  t_abort_address;
  case (name)
    "ecc_partial_double": begin
      t_partial_double = new(env);
      return t_partial_double;
    end
    "ecc_abort_address": begin
      t_abort_address = new(env);
      return t_abort_address;
    end
    default: return null;
  endcase
endfunction
