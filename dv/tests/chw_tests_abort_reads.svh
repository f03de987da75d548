// Reads cut short by an abort, and ignored fields

// Helpers for operands that stop at the end of the scratchpad
class chw_edge_test extends chw_test;
  localparam int SPAD_END = 20'hC0000;

  function new(chw_env env, string name);
    super.new(env, name);
  endfunction

  // Return a LOAD of fresh random bytes in runs of a strided image
  function chw_xfer_cfg fresh(bit [19:0] spad, int run, int n1 = 1, int n2 = 1, int s1 = 0,
                              int s2 = 0);
    byte unsigned b[];
    bit [39:0] m;
    env.random_bytes(b, run * n1 * n2);
    m = env.alloc_mem(b.size());
    env.mem_write(m, b);
    return env.xfer(0, m, spad, run, n1, n2, run, run * n1, s1, s2);
  endfunction

  // Return how many of n strided runs end at or below the scratchpad end
  function int runs_inside(int base, int pitch, int n, int run);
    int k;
    k = 0;
    while (k < n && base + k * pitch + run <= SPAD_END) k++;
    return k;
  endfunction

  // Add LOADs of the operands of a layer, each stopped at the last run inside the scratchpad
  function void add_operands(chw_job j, chw_layer_cfg l);
    byte unsigned b[];
    bit [39:0] m;
    int n;

    // Input rows
    n = runs_inside(l.in_base, l.in_row_pitch, l.in_h, (l.in_w - 1) * l.in_pitch + l.pos_bytes());
    if (n > 0)
      j.add_xfer(fresh(l.in_base, l.pos_bytes(), l.in_w, n, l.in_pitch, l.in_row_pitch), 1);

    // Weight vectors
    n = runs_inside(l.wgt_base, l.wgt_pitch, l.c_out, l.k_len());
    if (n > 0) j.add_xfer(fresh(l.wgt_base, l.k_len(), n, 1, l.wgt_pitch, 0), 1);

    // Parameter table
    l.param_bytes(b);
    n = SPAD_END - int'(l.param_base);
    if (n < b.size()) b = new[n] (b);
    if (n > 0) begin
      m = env.alloc_mem(b.size());
      env.mem_write(m, b);
      j.add_xfer(env.xfer(0, m, l.param_base, b.size(), 1, 1, 0, 0, 0, 0), 1);
    end

    // Residual rows
    if (!l.res_en) return;
    n = runs_inside(l.res_base, l.res_row_pitch, l.out_h, (l.out_w - 1) * l.res_pitch + l.c_out);
    if (n > 0) j.add_xfer(fresh(l.res_base, l.c_out, l.out_w, n, l.res_pitch, l.res_row_pitch), 1);
  endfunction

  // Return a depthwise layer with plain post-processing
  function chw_layer_cfg dw_layer(bit s2, int in_h, int in_w, int channels);
    chw_layer_cfg l;
    l = plain_layer(3, 3, s2, in_h, in_w, channels, channels, 0, 0, 1, 1, 1, 1);
    l.depthwise = 1;
    l.c_in = 1;
    l.choose_params();
    l.c_in = channels;
    return l;
  endfunction

  // Return a small residual layer
  function chw_layer_cfg residual_layer(int k, int h, int w, int c_in, int c_out);
    chw_layer_cfg l;
    l = plain_layer(k, k, 0, h, w, c_in, c_out, 0, 0, k / 2, k / 2, k / 2, k / 2);
    l.res_en = 1;
    l.choose_params();
    return l;
  endfunction

  // Push a placed and predicted job, with optional low bits in its address and register offsets
  task push_placed(chw_job j, bit [5:0] addr_low = 0, bit [1:0] reg_low = 0);
    bit [1:0] resp;
    env.axil.wr(REG_JOB_ADDR_LO | 12'(reg_low), j.addr[31:0] | 32'(addr_low));
    env.axil.wr(REG_JOB_ADDR_HI | 12'(reg_low), {24'd0, j.addr[39:32]});
    env.axil.write(REG_JOB_PUSH | 12'(reg_low), {8'd0, j.id, 16'(j.descs.size())}, resp);
    chw_log::check(resp == 2'b00, $sformatf("%s: JOB_PUSH returned response %0d", j.name, resp));
    j.pushed = resp == 2'b00;
  endtask
endclass

// A compute layer whose reads run past 0xBFFFF while every other operand is in range. The job
// must end with RANGE_ERROR, the layer's index and a word of the tensor beyond the end. After
// CTRL.RESUME a LOAD of 32 bytes must complete OK, and a residual layer, and for the depthwise
// case a depthwise layer, must give the model's results. Each case runs in five variants of layer
// shape and memory timing, with the layer alone or with a LOAD without WAIT beside it, so that the
// abort meets reads in flight at different points. +variant=N runs variant N alone.
class test_range_reads extends chw_edge_test;
  string kind;

  function new(chw_env env, string kind);
    super.new(env, {"range_", kind, "_poison"});
    this.kind = kind;
  endfunction

  // Return a layer of the shape of a variant
  function chw_layer_cfg shaped(int v, bit res_en);
    chw_layer_cfg l;
    case (v)
      0: l = plain_layer(1, 1, 0, 8, 8, 16, 16);
      1: l = plain_layer(3, 3, 0, 10, 10, 24, 40, 0, 0, 1, 1, 1, 1);
      2: l = plain_layer(1, 1, 0, 12, 11, 40, 33);
      3: l = plain_layer(7, 7, 1, 15, 13, 8, 20, 0, 0, 3, 3, 3, 3);
      default: l = plain_layer(1, 1, 0, 6, 20, 64, 64);
    endcase
    l.res_en = res_en;
    l.choose_params();
    return l;
  endfunction

  // Return the last byte address plus one of the tensor that runs past the end
  function int tensor_end(chw_layer_cfg l, string what);
    case (what)
      "residual", "residual_overlap":
      return int'(l.res_base) + (l.out_h - 1) * l.res_row_pitch + (l.out_w - 1) * l.res_pitch +
          l.c_out;
      "weight": return int'(l.wgt_base) + (l.c_out - 1) * l.wgt_pitch + l.k_len();
      "param": return int'(l.param_base) + l.param_table_bytes();
      default:
      return int'(l.in_base) + (l.in_h - 1) * l.in_row_pitch + (l.in_w - 1) * l.in_pitch +
          l.pos_bytes();
    endcase
  endfunction

  // Move one tensor of a placed layer so that its last runs lie at 0xC0000 and above
  function void push_past_end(chw_layer_cfg l, string what, int v);
    int rows_past[5] = '{1, 2, 1, 3, 1};
    int channels_past[5] = '{4, 6, 1, 1, 24};
    int entries_past[5] = '{6, 4, 1, 1, 4};
    case (what)
      "residual", "residual_overlap":
      l.res_base = 20'(SPAD_END - (l.out_h - rows_past[v]) * l.res_row_pitch);
      "weight": l.wgt_base = 20'(SPAD_END - (l.c_out - channels_past[v]) * l.wgt_pitch);
      "param": l.param_base = 20'(SPAD_END - 32 - 16 * (l.c_out - entries_past[v]));
      default: l.in_base = 20'(SPAD_END - (l.in_h - rows_past[v]) * l.in_row_pitch);
    endcase
  endfunction

  // Run one case: operands, the aborted job, RESUME and the clean jobs; returns 0 where the LOAD
  // after RESUME failed, since every later job would only repeat that failure
  task range_case(string what, int v, output bit clean);
    chw_layer_cfg l;
    chw_layer_cfg older;
    chw_job setup;
    chw_job j;
    chw_xfer_cfg beside;
    string tag;
    string profiles[5] = '{"fast", "default", "slow", "fast", "slow"};
    int beside_bytes[5] = '{0, 4096, 8192, 2048, 12288};
    int hi;
    tag = $sformatf("range_%s_poison %s variant %0d", kind, what, v);
    env.axi.profile(profiles[v]);

    // Shape the layer, place it low and move one tensor past the end
    if (what == "dw_input")
      case (v)
        0: l = dw_layer(0, 8, 10, 32);
        1: l = dw_layer(1, 11, 12, 48);
        2: l = dw_layer(0, 12, 9, 40);
        3: l = dw_layer(1, 15, 30, 64);
        default: l = dw_layer(0, 6, 40, 32);
      endcase
    else l = shaped(v, what == "residual" || what == "residual_overlap");
    l.choose_pitches(1);
    env.place_layer(l, 20'h20000);
    push_past_end(l, what, v);
    hi = (tensor_end(l, what) + 7) / 8 * 8;
    chw_log::note($sformatf(
                  "%s: %s, in 0x%05h wgt 0x%05h param 0x%05h res 0x%05h, read ends at 0x%05h",
                  tag,
                  l.describe(),
                  l.in_base,
                  l.wgt_base,
                  l.param_base,
                  l.res_base,
                  hi
                  ));

    // Load the operands inside the scratchpad, with an older layer in flight for the overlap case
    setup = new();
    setup.name = {tag, " operands"};
    if (what == "residual_overlap") begin
      older = plain_layer(3, 3, 0, 14, 14, 32, 32, 0, 0, 1, 1, 1, 1);
      older.res_en = v % 2 == 1;
      older.choose_params();
      older.choose_pitches(1);
      env.place_layer(older, 20'h00100);
      env.add_loads(setup, older);
      chw_log::note($sformatf("%s: older layer %s", tag, older.describe()));
    end
    add_operands(setup, l);
    env.run_job(setup);

    // Abort the layer, with a LOAD without WAIT beside it in the slower timings
    j = new();
    j.name = tag;
    if (beside_bytes[v] > 0) begin
      beside = fresh(20'h60000 + 20'($urandom_range(0, 63)), beside_bytes[v]);
      j.add_xfer(beside, 1);
    end
    if (older != null) j.add_layer(older, beside == null);
    j.add_layer(l, beside == null && older == null);
    env.place(j);
    env.predict(j);
    chw_log::check(j.exp_status == ST_RANGE_ERROR && j.exp_index == j.descs.size() - 1, $sformatf(
                   "%s: the model gives status %0d at index %0d, expected RANGE_ERROR at %0d",
                   tag,
                   j.exp_status,
                   j.exp_index,
                   j.descs.size() - 1
                   ));
    j.addr_hi = 40'(hi);
    push_placed(j);
    env.collect(j);
    chw_log::note($sformatf(
                  "%s: status %0d, index %0d, failing address 0x%010h, %0d layers in flight at the abort, %0d overlapped starts",
                  tag,
                  j.status,
                  j.index,
                  j.fail_addr,
                  chw_tb_mon_pkg::abort_in_flight,
                  chw_tb_mon_pkg::overlap_starts
                  ));
    chw_log::check(j.fail_addr[2:0] == 0, $sformatf(
                   "%s: failing address 0x%010h is not a multiple of 8", tag, j.fail_addr));

    // A LOAD of 32 bytes after RESUME
    j = new();
    j.name = {tag, " LOAD after RESUME"};
    j.add_xfer(fresh(20'h70000 + 20'($urandom_range(0, 255)), 32), 1);
    env.run_job(j);
    chw_log::note(
        $sformatf(
        "%s: status %0d, index %0d, failing address 0x%010h", j.name, j.status, j.index, j.fail_addr
        ));
    clean = j.done && j.status == ST_OK;
    if (!clean) return;

    // Clean layers of the readers that the abort cut short
    env.axi.profile("default");
    env.run_layer(residual_layer(3, 8, 8, 16, 24), {tag, " residual layer after RESUME"});
    if (what == "dw_input")
      env.run_layer(dw_layer(0, 8, 9, 40), {tag, " depthwise layer after RESUME"});
  endtask

  task run();
    bit alive;
    int first;
    int last;
    bit clean;
    string cases[$];
    up(alive);
    if (!alive) return;

    // Run every variant, or the one that +variant=N names
    first = 0;
    last  = 4;
    if ($value$plusargs("variant=%d", first)) last = first;
    if (kind == "readers") begin
      cases = '{"input", "weight", "param", "residual", "residual_overlap"};
      if (env.model.has_dw) cases.push_back("dw_input");
    end else cases.push_back(kind);
    foreach (cases[c])
      for (int v = first; v <= last && !env.axil.dead; v++) begin
        range_case(cases[c], v, clean);
        if (!clean) begin
          chw_log::note($sformatf("%s: the LOAD after RESUME failed, so the test stops here", name
                        ));
          return;
        end
      end
  endtask
endclass

// A 1x1 residual layer whose parameter header holds RES_BASE, RES_PITCH or RES_ROW_PITCH with
// bits 2:0 set. The low bits are ignored, so the results must equal those of the clean header,
// and the model must agree with itself on the two headers.
class test_residual_pitch_low extends chw_edge_test;
  function new(chw_env env);
    super.new(env, "residual_pitch_low");
  endfunction

  // Check that the model gives the same output bytes for the clean header
  function void model_agrees(chw_layer_cfg clean, string tag);
    chw_ref_model other;
    byte unsigned b[];
    int bad;
    int param_at;
    int out_at;
    int out_bytes;
    other = new();
    other.spad = env.model.spad;
    clean.param_bytes(b);
    param_at = int'(clean.param_base);
    for (int i = 0; i < b.size(); i++) other.spad[param_at+i] = b[i];
    void'(other.conv(clean));
    bad = 0;
    out_at = int'(clean.out_base);
    out_bytes = (clean.out_h - 1) * clean.out_row_pitch + clean.out_w * clean.out_pitch;
    for (int a = 0; a < out_bytes; a++) begin
      if (other.spad[out_at+a] != env.model.spad[out_at+a]) bad++;
    end
    chw_log::check(
        bad == 0, $sformatf(
        "%s: the model gives %0d output bytes that differ from the clean header", tag, bad));
  endfunction

  // Run one layer with the chosen residual fields given low bits
  task pitch_case(bit dirty_base, bit dirty_pitch, bit dirty_row, int h, int w);
    chw_layer_cfg l;
    chw_layer_cfg clean;
    chw_job j;
    byte unsigned b[];
    string tag;
    tag = $sformatf(
        "residual_pitch_low %0dx%0d base %0d pitch %0d row %0d",
        h,
        w,
        dirty_base,
        dirty_pitch,
        dirty_row
    );

    // Scale the residual by exactly one, with no clamp
    l = plain_layer(1, 1, 0, h, w, 8 * $urandom_range(2, 5), $urandom_range(16, 40));
    l.res_en = 1;
    l.choose_params();
    l.res_mult = 32'h4000_0000;
    l.res_shift = 6'd30;
    j = env.layer_job(l, tag);
    clean = new l;

    // Rewrite the staged parameter table with the low bits set
    if (dirty_base) l.res_base |= 20'($urandom_range(1, 7));
    if (dirty_pitch) l.res_pitch |= 16'($urandom_range(1, 7));
    if (dirty_row) l.res_row_pitch |= 20'($urandom_range(1, 7));
    l.param_bytes(b);
    env.mem_write(j.descs[2].xfer.mem_addr, b);
    chw_log::note($sformatf(
                  "%s: RES_BASE 0x%05h RES_PITCH 0x%04h RES_ROW_PITCH 0x%05h",
                  tag,
                  l.res_base,
                  l.res_pitch,
                  l.res_row_pitch
                  ));
    env.run_job(j);
    env.check_memory(tag);
    model_agrees(clean, tag);
  endtask

  task run();
    bit alive;
    up(alive);
    if (!alive) return;
    pitch_case(0, 1, 0, 6, 9);
    pitch_case(0, 0, 1, 9, 7);
    pitch_case(1, 0, 0, 8, 8);
    pitch_case(1, 1, 1, 7, 6);
    pitch_case(0, 1, 1, 9, 9);
  endtask
endclass

// Fields that the specification says are ignored: AXI4-Lite address bits 1:0, JOB_ADDR_LO bits
// 5:0, reserved descriptor bits, and the parameter table bits outside its fields
class test_ignored_fields extends chw_edge_test;
  function new(chw_env env);
    super.new(env, "ignored_fields");
  endfunction

  // Return the reserved bits of a descriptor word
  function bit [31:0] reserved_mask(chw_desc d, int i);
    if (d.xfer != null)
      case (i)
        0: return 32'h0000_ff00;
        2: return 32'hffff_ff00;
        3, 4, 8, 9: return 32'hfff0_0000;
        1, 5, 6, 7: return 32'h0;
        default: return 32'hffff_ffff;
      endcase
    case (i)
      0: return 32'h0000_ff00;
      2, 6: return 32'hfc00_fc00;
      4: return 32'hf000_0000;
      5: return 32'hff00_0080;
      7: return 32'hffff_f000;
      11: return 32'hffff_0000;
      14: return 32'h8000_0000;
      15: return 32'hffff_ffff;
      default: return 32'hfff0_0000;
    endcase
  endfunction

  // Set every reserved bit of a job's descriptors to random values
  function void dirty_descriptors(chw_job j);
    foreach (j.descs[k]) begin
      j.descs[k].freeze();
      for (int i = 0; i < 16; i++) j.descs[k].raw[i] |= $urandom & reserved_mask(j.descs[k], i);
    end
  endfunction

  // Fill the parameter table bytes and bits outside its fields, and stage the table again
  function void dirty_params(chw_job j, chw_layer_cfg l);
    byte unsigned b[];
    l.param_bytes(b);
    b[4][7:6]  = 2'($urandom);
    b[10][7:4] = 4'($urandom);
    b[18][7:4] = 4'($urandom);
    foreach (b[i])
    if (i inside {6, 7, 11, 14, 15, 19} || (i >= 20 && i < 32) || (i >= 32 && (i - 32) % 16 >= 9))
      b[i] = 8'($urandom);
    for (int c = 0; c < l.c_out; c++) b[32+16*c+8][7:6] = 2'($urandom);
    env.mem_write(j.descs[2].xfer.mem_addr, b);
  endfunction

  // AXI4-Lite accesses with address bits 1:0 set
  task register_offsets();
    bit [31:0] v;
    bit [31:0] w;
    bit [1:0] resp;
    chw_layer_cfg l;
    chw_job j;
    for (int k = 1; k < 4; k++) begin
      env.axil.read(REG_ID | 12'(k), v, resp);
      chw_log::check(v == ID_VALUE && resp == 2'b00, $sformatf(
                     "read of ID at 0x%03h gave 0x%08h and response %0d, expected 0x%08h and OKAY",
                     REG_ID | 12'(k),
                     v,
                     resp,
                     ID_VALUE
                     ));
    end
    w = $urandom;
    env.axil.write(REG_ALERT_HOLDOFF | 12'd3, w, resp);
    chw_log::check(resp == 2'b00, $sformatf(
                   "write to 0x%03h gave response %0d", REG_ALERT_HOLDOFF | 12'd3, resp));
    for (int k = 0; k < 4; k++) begin
      env.axil.read(REG_ALERT_HOLDOFF | 12'(k), v, resp);
      chw_log::check(v == w && resp == 2'b00, $sformatf(
                     "ALERT_HOLDOFF written at 0x%03h as 0x%08h reads 0x%08h at 0x%03h",
                     REG_ALERT_HOLDOFF | 12'd3,
                     w,
                     v,
                     REG_ALERT_HOLDOFF | 12'(k)
                     ));
    end
    env.axil.wr(REG_ALERT_HOLDOFF | 12'd1, 32'h0001_0000);

    // A job pushed through offsets with low bits, and its record read through them
    l = plain_layer(3, 3, 0, 7, 8, 12, 20, 0, 0, 1, 1, 1, 1);
    j = env.layer_job(l, "ignored_fields register offsets");
    env.place(j);
    env.predict(j);
    push_placed(j, 0, 2'd1 + 2'($urandom_range(0, 2)));
    for (int n = 0; n < 20000 && !env.axil.dead; n += 100) begin
      env.axil.rd(REG_STATUS | 12'd2, v);
      if (v[15:12] != 0) break;
      env.cycles(100);
    end
    env.axil.rd(REG_CPL_STATUS | 12'd3, v);
    env.axil.rd(REG_CPL_INDEX | 12'd1, w);
    chw_log::check(v[31] && v[3:0] == 0 && v[23:16] == j.id && w[15:0] == 16'(j.exp_index),
                   $sformatf(
                   "record read at offsets with low bits: CPL_STATUS 0x%08h, CPL_INDEX %0d, expected job %0d, OK, %0d",
                   v,
                   w[15:0],
                   j.id,
                   j.exp_index
                   ));
    env.collect(j);
    env.check_memory("ignored_fields register offsets");
  endtask

  // Jobs pushed with JOB_ADDR_LO bits 5:0 set
  task job_address_low();
    chw_job j;
    bit [5:0] low[3] = '{6'h01, 6'h2a, 6'h3f};
    foreach (low[i]) begin
      string tag;
      tag = $sformatf("ignored_fields JOB_ADDR_LO low bits 0x%02h", low[i]);
      j   = env.layer_job(plain_layer(1, 1, 0, 6, 9, 24, 16 + 8 * i), tag);
      env.place(j);
      env.predict(j);
      push_placed(j, low[i]);
      env.collect(j);
      env.check_memory(tag);
    end

    // The failing address of a descriptor error is that of the aligned descriptor
    j = new();
    j.name = "ignored_fields JOB_ADDR_LO low bits with a descriptor error";
    j.add_xfer(fresh(20'h08000, 64), 1);
    j.add_xfer(fresh(20'h08100, 64), 1);
    j.descs[1].freeze();
    j.descs[1].raw[4] = 32'd0;
    env.place(j);
    env.predict(j);
    push_placed(j, 6'h27);
    env.collect(j);
  endtask

  // Reserved descriptor bits, then parameter table bits outside its fields
  task reserved_bits();
    for (int part = 0; part < 2; part++) begin
      chw_layer_cfg ls[$];
      ls.push_back(residual_layer(3, 8, 9, 20, 36));
      if (env.model.has_dw) ls.push_back(dw_layer(0, 7, 10, 24));
      foreach (ls[n]) begin
        chw_job j;
        string  tag;
        tag = $sformatf(
            "ignored_fields %s, %s",
            part ? "parameter table bits" : "reserved descriptor bits",
            ls[n].depthwise ? "DWCONV" : "CONV"
        );
        if (ls[n].depthwise) ls[n].res_en = 1;
        j = env.layer_job(ls[n], tag);
        if (part == 0) dirty_descriptors(j);
        else dirty_params(j, ls[n]);
        env.run_job(j);
        env.check_memory(tag);
      end
    end
  endtask

  task run();
    bit alive;
    up(alive);
    if (!alive) return;
    register_offsets();
    job_address_low();
    reserved_bits();
  endtask
endclass

// Return a test of this file for its name, or null
function automatic chw_test create_abort_reads(string name, chw_env env);
  test_range_reads t_range_reads;
  test_residual_pitch_low t_pitch_low;
  test_ignored_fields t_ignored;
  case (name)
    "range_residual_poison", "range_input_poison", "range_weight_poison", "range_param_poison",
        "range_dw_input_poison", "range_residual_overlap_poison", "range_readers_poison": begin
      t_range_reads = new(env, name.substr(6, name.len() - 8));
      return t_range_reads;
    end
    "residual_pitch_low": begin
      t_pitch_low = new(env);
      return t_pitch_low;
    end
    "ignored_fields": begin
      t_ignored = new(env);
      return t_ignored;
    end
    default: return null;
  endcase
endfunction
