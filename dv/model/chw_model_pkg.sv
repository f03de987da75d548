// Layer and transfer reference model

package chw_model_pkg;

  localparam int SPAD_SIZE = 786432;
  localparam int SPAD_SPACE = 1 << 20;
  localparam longint MEM_SPACE = 64'd1 << 40;

  localparam int ST_OK = 0;
  localparam int ST_BUS_ERROR = 1;
  localparam int ST_POISON = 2;
  localparam int ST_DESC_ERROR = 3;
  localparam int ST_MISMATCH = 4;
  localparam int ST_SELFTEST = 5;
  localparam int ST_RANGE_ERROR = 6;

  // Saturate to the signed 32-bit range
  function automatic longint sat32(longint x);
    if (x > 64'sd2147483647) return 64'sd2147483647;
    if (x < -64'sd2147483648) return -64'sd2147483648;
    return x;
  endfunction

  // Shift right, rounding half away from zero
  function automatic longint rshift(longint x, int n);
    longint unsigned mag;
    if (n == 0) return x;
    mag = (x < 0) ? longint'(-x) : longint'(x);
    mag = (mag + (64'd1 << (n - 1))) >> n;
    return (x < 0) ? -longint'(mag) : longint'(mag);
  endfunction

  // Clip to a range
  function automatic int clip(longint x, int lo, int hi);
    if (x < lo) return lo;
    if (x > hi) return hi;
    return int'(x);
  endfunction

  // Divide, rounding half away from zero
  function automatic int div_round(int x, int d);
    int mag;
    mag = (x < 0) ? -x : x;
    mag = (2 * mag + d) / (2 * d);
    return (x < 0) ? -mag : mag;
  endfunction

  // Sign-extend a nibble
  function automatic int nibble(bit [3:0] n);
    return int'($signed(n));
  endfunction

  // Check a descriptor against the validation rules; returns 1 when it is accepted
  function automatic bit desc_valid(bit [31:0] w[16], bit has_triple = 1, bit has_int4 = 1,
                                    bit has_dw = 1);
    int op;
    int kh;
    int kw;
    int s;
    int in_h;
    int in_w;
    int c_in;
    int c_out;
    int out_h;
    int out_w;
    int pt;
    int pb;
    int pl;
    int pr;
    int fmt;
    int pool;
    int psize;
    op = w[0][3:0];
    if (op < 1 || op > 4 || w[0][6:5] == 2'd3) return 0;
    if ((w[0][7] && op >= 3 && !has_int4) || (op == 4 && !has_dw)) return 0;

    // Transfers
    if (op <= 2) return w[4][19:0] != 0 && w[5][15:0] != 0 && w[5][31:16] != 0;

    // Compute layers
    kh = w[5][2:0];
    kw = w[5][5:3];
    s = w[5][6] ? 2 : 1;
    pt = w[5][9:8];
    pb = w[5][11:10];
    pl = w[5][13:12];
    pr = w[5][15:14];
    in_h = w[2][9:0];
    in_w = w[2][25:16];
    c_in = w[4][27:16];
    c_out = w[7][11:0];
    out_h = w[6][9:0];
    out_w = w[6][25:16];
    fmt = w[14][25:24];
    pool = w[14][27:26];
    psize = w[14][28] ? 3 : 2;
    if (kh < 1 || kh > 7 || kw < 1 || kw > 7) return 0;
    if (in_h == 0 || in_w == 0 || c_in == 0 || c_out == 0 || out_h == 0 || out_w == 0) return 0;
    if (in_h + pt + pb < kh || in_w + pl + pr < kw) return 0;
    if (out_h != (in_h + pt + pb - kh) / s + 1 || out_w != (in_w + pl + pr - kw) / s + 1) return 0;
    if (w[1][2:0] != 0 || w[4][2:0] != 0 || w[3][2:0] != 0 || w[8][2:0] != 0 || w[9][2:0] != 0)
      return 0;
    if (w[10][2:0] != 0 || w[11][2:0] != 0 || w[12][2:0] != 0 || w[13][2:0] != 0) return 0;
    if (fmt == 3 || pool == 3 || (fmt == 2 && (pool != 0 || w[14][30]))) return 0;
    if (pool != 0 && (out_h < psize || out_w < psize || out_w > 256)) return 0;
    if (op == 4 && (kh != 3 || kw != 3 || w[0][7] || c_out != c_in || in_w > 256)) return 0;
    return 1;
  endfunction

  // Byte-addressed system memory, stored as 32-byte lines
  class chw_mem_image;
    bit [255:0] lines[bit [34:0]];

    // Return the content of a line never written
    static function bit [255:0] background(bit [34:0] line);
      bit [255:0] v;
      bit [ 31:0] h;
      h = {line[31:0]} ^ 32'h9e3779b9;
      for (int i = 0; i < 8; i++) begin
        h = h * 32'h01000193 + 32'h7f4a7c15 + {29'd0, line[34:32]};
        v[i*32+:32] = h;
      end
      return v;
    endfunction

    function bit [255:0] get_line(bit [34:0] line);
      if (lines.exists(line)) return lines[line];
      return background(line);
    endfunction

    function void put_line(bit [34:0] line, bit [255:0] data, bit [31:0] strb);
      bit [255:0] v;
      v = get_line(line);
      for (int i = 0; i < 32; i++) if (strb[i]) v[i*8+:8] = data[i*8+:8];
      lines[line] = v;
    endfunction

    function byte unsigned get_byte(bit [39:0] addr);
      bit [255:0] v;
      v = get_line(addr[39:5]);
      return v[addr[4:0]*8+:8];
    endfunction

    function void set_byte(bit [39:0] addr, byte unsigned b);
      bit [255:0] d;
      d[addr[4:0]*8+:8] = b;
      put_line(addr[39:5], d, 32'd1 << addr[4:0]);
    endfunction

    function chw_mem_image copy();
      copy = new();
      copy.lines = lines;
    endfunction

    // Forget every line, as at power-up
    function void clear();
      lines.delete();
    endfunction
  endclass

  // Address range that a check leaves out
  class chw_range;
    bit [39:0] lo;
    bit [39:0] hi;

    function new(bit [39:0] lo, bit [39:0] hi);
      this.lo = lo;
      this.hi = hi;
    endfunction

    function bit has(bit [39:0] a);
      return a >= lo && a < hi;
    endfunction
  endclass

  // Transfer descriptor
  class chw_xfer_cfg;
    rand bit store;
    rand bit [39:0] mem_addr;
    rand bit [19:0] spad_addr;
    rand bit [19:0] run_bytes;
    rand bit [15:0] count1;
    rand bit [15:0] count2;
    rand bit [31:0] mem_stride1;
    rand bit [31:0] mem_stride2;
    rand bit [19:0] spad_stride1;
    rand bit [19:0] spad_stride2;

    // Limits for random transfers
    int max_bytes = 8192;
    bit [39:0] mem_lo = 40'h00_1000_0000;
    bit [19:0] spad_lo = 20'h00000;
    bit [19:0] spad_hi = 20'h40000;

    constraint shape_c {
      run_bytes inside {[1 : 300]};
      count1 inside {[1 : 12]};
      count2 inside {[1 : 4]};
      spad_stride1 >= run_bytes;
      spad_stride1 <= run_bytes + 64;
      spad_stride2 >= spad_stride1 * count1;
      spad_stride2 <= spad_stride1 * count1 + 64;
      mem_stride1 >= run_bytes;
      mem_stride1 <= run_bytes + 4200;
      mem_stride2 >= mem_stride1 * count1;
      mem_stride2 <= mem_stride1 * count1 + 4200;
      run_bytes * count1 * count2 <= max_bytes;
    }

    constraint place_c {
      mem_addr >= mem_lo;
      mem_addr < mem_lo + 40'h10_0000;
      spad_addr >= spad_lo;
      spad_addr + spad_stride2 * count2 <= spad_hi;
    }

    function bit [31:0] word(int i);
      case (i)
        0: return store ? 32'd2 : 32'd1;
        1: return mem_addr[31:0];
        2: return {24'd0, mem_addr[39:32]};
        3: return {12'd0, spad_addr};
        4: return {12'd0, run_bytes};
        5: return {count2, count1};
        6: return mem_stride1;
        7: return mem_stride2;
        8: return {12'd0, spad_stride1};
        9: return {12'd0, spad_stride2};
        default: return 32'd0;
      endcase
    endfunction

    // Return the memory address of byte b of run (i1, i2)
    function bit [39:0] mem_at(int i1, int i2, int b);
      return mem_addr + 40'(i1) * 40'(mem_stride1) + 40'(i2) * 40'(mem_stride2) + 40'(b);
    endfunction

    function bit [19:0] spad_at(int i1, int i2, int b);
      return spad_addr + 20'(i1) * spad_stride1 + 20'(i2) * spad_stride2 + 20'(b);
    endfunction

    function string describe();
      return $sformatf(
          "%s mem 0x%010h spad 0x%05h run %0d x %0d x %0d strides mem %0d/%0d spad %0d/%0d",
          store ? "STORE" : "LOAD",
          mem_addr,
          spad_addr,
          run_bytes,
          count1,
          count2,
          mem_stride1,
          mem_stride2,
          spad_stride1,
          spad_stride2
      );
    endfunction
  endclass

  // Compute layer descriptor and its parameter table
  class chw_layer_cfg;
    rand bit int4;
    rand bit [1:0] min_mode;
    rand bit [2:0] kh;
    rand bit [2:0] kw;
    rand bit stride2;
    rand bit [1:0] pad_top;
    rand bit [1:0] pad_bottom;
    rand bit [1:0] pad_left;
    rand bit [1:0] pad_right;
    rand bit [7:0] pad_value;
    rand int in_h;
    rand int in_w;
    rand int c_in;
    rand int c_out;
    rand int out_h;
    rand int out_w;

    // Post-processing fields, drawn by post_randomize
    bit [1:0] out_fmt;
    bit [1:0] pool;
    bit pool3;
    bit pool_stride2;
    bit res_en;
    byte out_zp;
    byte clamp_lo;
    byte clamp_hi;

    // Limits for random layers
    int max_hw = 12;
    int max_c_in = 40;
    int max_c_out = 48;

    // Output formats that random layers may take, and whether the last draw found a valid set
    bit fmt_allowed[3] = '{1, 1, 1};
    bit post_drawn;

    // Depthwise layers are set up by the test, never randomized
    bit depthwise;

    bit [15:0] layer_id;
    bit [19:0] in_base;
    bit [19:0] in_row_pitch;
    bit [15:0] in_pitch;
    bit [19:0] wgt_base;
    bit [19:0] wgt_pitch;
    bit [19:0] out_base;
    bit [15:0] out_pitch;
    bit [19:0] out_row_pitch;
    bit [19:0] param_base;

    // Parameter table
    int bias[];
    int mult[];
    bit [5:0] shift[];
    int res_mult;
    bit [5:0] res_shift;
    byte res_zp;
    bit [19:0] res_base;
    bit [15:0] res_pitch;
    bit [19:0] res_row_pitch;

    constraint kernel_c {
      kh inside {[1 : 7]};
      kw inside {[1 : 7]};
      in_h inside {[1 : max_hw]};
      in_w inside {[1 : max_hw]};
      in_h + pad_top + pad_bottom >= kh;
      in_w + pad_left + pad_right >= kw;
      out_h == (stride2 ? (in_h + pad_top + pad_bottom - kh) / 2 : (in_h + pad_top + pad_bottom - kh)) + 1;
      out_w == (stride2 ? (in_w + pad_left + pad_right - kw) / 2 : (in_w + pad_left + pad_right - kw)) + 1;
      c_in inside {[1 : max_c_in]};
      c_out inside {[1 : max_c_out]};
      min_mode == 0;
    }

    // Draw the post-processing fields after the shape, by weights outside the constraints. The
    // solver of Verilator fixes a dist value ahead of the other constraints and then refuses the
    // layer where they exclude it, so rejection here keeps the weights of the allowed combinations.
    function void post_randomize();
      post_drawn = draw_post();
    endfunction

    // Return 0, 1 or 2, drawn with the given weights
    static function int pick(int weight0, int weight1, int weight2 = 0);
      int r;
      r = $urandom_range(0, weight0 + weight1 + weight2 - 1);
      if (r < weight0) return 0;
      return r < weight0 + weight1 ? 1 : 2;
    endfunction

    // Draw the format, pooling and residual choice, then the zero point and the clamp range
    function bit draw_post();
      bit found;
      found = 0;
      for (int attempt = 0; attempt < 1000 && !found; attempt++) begin
        out_fmt = 2'(pick(5, 2, 2));
        pool = 2'(pick(4, 1, 1));
        pool3 = 1'($urandom_range(0, 1));
        pool_stride2 = 1'($urandom_range(0, 1));
        res_en = 1'(pick(3, 1));
        found = fmt_allowed[out_fmt] && (out_fmt != 2 || (pool == 0 && !res_en)) &&
            (pool == 0 || (out_h >= pool_size() && out_w >= pool_size()));
      end
      if (!found) return 0;
      out_zp = pick(8, 2) == 0 ? byte'($urandom_range(0, 20) - 10) : byte'($urandom_range(0, 255));
      for (int attempt = 0; attempt < 1000; attempt++) begin
        case (pick(6, 3, 1))
          0: clamp_lo = -128;
          1: clamp_lo = 0;
          default: clamp_lo = byte'($urandom_range(0, 254) - 127);
        endcase
        case (pick(6, 2, 2))
          0: clamp_hi = 127;
          1: clamp_hi = 6;
          default: clamp_hi = byte'($urandom_range(0, 254) - 128);
        endcase
        if (clamp_lo <= clamp_hi) return 1;
      end
      return 0;
    endfunction

    // Return the bytes of one kernel position of a weight vector
    function int pos_bytes();
      return int4 ? (c_in + 1) / 2 : c_in;
    endfunction

    function int k_len();
      return depthwise ? 9 : kh * kw * pos_bytes();
    endfunction

    function int out_pixel_bytes();
      case (out_fmt)
        1: return (c_out + 1) / 2;
        2: return 4 * c_out;
        default: return c_out;
      endcase
    endfunction

    function int pool_size();
      return pool3 ? 3 : 2;
    endfunction

    function int final_h();
      if (pool == 0) return out_h;
      return (out_h - pool_size()) / (pool_stride2 ? 2 : 1) + 1;
    endfunction

    function int final_w();
      if (pool == 0) return out_w;
      return (out_w - pool_size()) / (pool_stride2 ? 2 : 1) + 1;
    endfunction

    // Choose pitches with random slack
    function void choose_pitches(int slack_words = 2);
      in_pitch = 16'(((pos_bytes() + 7) / 8 + $urandom_range(0, slack_words)) * 8);
      in_row_pitch = 20'(in_w * in_pitch + 8 * $urandom_range(0, slack_words));
      wgt_pitch = 20'(((k_len() + 7) / 8 + $urandom_range(0, slack_words)) * 8);
      out_pitch = 16'(((out_pixel_bytes() + 7) / 8 + $urandom_range(0, slack_words)) * 8);
      out_row_pitch = 20'(final_w() * out_pitch + 8 * $urandom_range(0, slack_words));
      res_pitch = 16'(((c_out + 7) / 8 + $urandom_range(0, slack_words)) * 8);
      res_row_pitch = 20'(out_w * res_pitch + 8 * $urandom_range(0, slack_words));
    endfunction

    // Pick a parameter table that keeps most outputs inside the output range
    function void choose_params(bit extremes = 1'b1);
      int  bits;
      real spread;
      bias   = new[c_out];
      mult   = new[c_out];
      shift  = new[c_out];
      spread = $sqrt(real'(kh * kw * c_in)) * (int4 ? 5.0 : 75.0) * (int4 ? 5.0 : 75.0);
      bits   = $clog2(int'(spread) + 1);
      for (int j = 0; j < c_out; j++) begin
        bias[j]  = $urandom_range(0, 4000) - 2000;
        mult[j]  = $urandom_range(32'h2000_0000, 32'h7fff_ffff);
        shift[j] = 6'(clip(30 + bits - (out_fmt == 1 ? 3 : 6) + $urandom_range(0, 3) - 1, 0, 63));

        // Use a power-of-two multiplier on some channels, so that exact halves reach the rounding
        if ($urandom_range(0, 3) == 0) begin
          bias[j]  = $urandom_range(0, 8) - 4;
          mult[j]  = 32'h4000_0000;
          shift[j] = 6'(clip(30 + bits - (out_fmt == 1 ? 3 : 6), 31, 63));
        end
        if (extremes && $urandom_range(0, 15) == 0) begin
          case ($urandom_range(
              0, 5
          ))
            0: bias[j] = 32'h7fff_ffff;
            1: bias[j] = 32'h8000_0000;
            2: mult[j] = 32'h8000_0000;
            3: shift[j] = 0;
            4: shift[j] = 63;
            default: mult[j] = -mult[j];
          endcase
        end
      end
      res_mult  = $urandom_range(32'h2000_0000, 32'h7fff_ffff);
      res_shift = 6'($urandom_range(28, 32));
      if ($urandom_range(0, 1)) begin
        res_mult  = 32'h4000_0000;
        res_shift = 6'd31;
      end
      res_zp = byte'($urandom_range(0, 40) - 20);
    endfunction

    function bit [31:0] word(int i);
      case (i)
        0: return {layer_id, 8'd0, int4, min_mode, 1'b0, depthwise ? 4'd4 : 4'd3};
        1: return {12'd0, in_base};
        2: return {6'd0, 10'(in_w), 6'd0, 10'(in_h)};
        3: return {12'd0, in_row_pitch};
        4: return {4'd0, 12'(c_in), in_pitch};
        5:
        return {8'd0, pad_value, pad_right, pad_left, pad_bottom, pad_top, 1'b0, stride2, kw, kh};
        6: return {6'd0, 10'(out_w), 6'd0, 10'(out_h)};
        7: return {20'd0, 12'(c_out)};
        8: return {12'd0, wgt_base};
        9: return {12'd0, wgt_pitch};
        10: return {12'd0, out_base};
        11: return {16'd0, out_pitch};
        12: return {12'd0, out_row_pitch};
        13: return {12'd0, param_base};
        14: return {1'b0, res_en, pool_stride2, pool3, pool, out_fmt, clamp_hi, clamp_lo, out_zp};
        default: return 32'd0;
      endcase
    endfunction

    // Return the bytes of the parameter table
    function void param_bytes(ref byte unsigned b[]);
      b = new[32 + 16 * c_out];
      foreach (b[i]) b[i] = 0;
      for (int i = 0; i < 4; i++) begin
        b[i] = res_mult[i*8+:8];
        b[8+i] = (i < 3) ? 8'({12'd0, res_base} >> (8 * i)) : 8'd0;
        b[16+i] = (i < 3) ? 8'({12'd0, res_row_pitch} >> (8 * i)) : 8'd0;
      end
      b[4]  = {2'd0, res_shift};
      b[5]  = res_zp;
      b[12] = res_pitch[7:0];
      b[13] = res_pitch[15:8];
      for (int j = 0; j < c_out; j++) begin
        for (int i = 0; i < 4; i++) begin
          b[32+16*j+i]   = bias[j][i*8+:8];
          b[32+16*j+4+i] = mult[j][i*8+:8];
        end
        b[32+16*j+8] = {2'd0, shift[j]};
      end
    endfunction

    function int param_table_bytes();
      return 32 + 16 * c_out;
    endfunction

    function string describe();
      return $sformatf(
          {
            "%s%0dx%0dx%0d -> %0dx%0dx%0d k%0dx%0d s%0d pad %0d/%0d/%0d/%0d pv %0d %s",
            " fmt %0d pool %0d%s%s res %0d zp %0d clamp %0d..%0d mode %0d"
          },
          depthwise ? "DW " : "",
          in_h,
          in_w,
          c_in,
          out_h,
          out_w,
          c_out,
          kh,
          kw,
          stride2 ? 2 : 1,
          pad_top,
          pad_bottom,
          pad_left,
          pad_right,
          $signed(
              pad_value
          ),
          int4 ? "INT4" : "INT8",
          out_fmt,
          pool,
          pool3 ? "/3x3" : "/2x2",
          pool_stride2 ? "/s2" : "/s1",
          res_en,
          out_zp,
          clamp_lo,
          clamp_hi,
          min_mode
      );
    endfunction
  endclass

  // Scratchpad and memory images with the layer and transfer arithmetic
  class chw_ref_model;
    byte unsigned spad[];
    chw_mem_image mem;

    // Build options of the block under test
    bit has_triple = 1;
    bit has_int4 = 1;
    bit has_dw = 1;

    // Raw accumulators of the last layer, [pixel][channel]
    int acc[];

    function new();
      spad = new[SPAD_SIZE];
      mem  = new();
      reset_spad();
    endfunction

    function void set_build(bit has_triple, bit has_int4, bit has_dw);
      this.has_triple = has_triple;
      this.has_int4 = has_int4;
      this.has_dw = has_dw;
    endfunction

    // Check a descriptor against the rules of this build
    function bit desc_ok(bit [31:0] w[16]);
      return desc_valid(w, has_triple, has_int4, has_dw);
    endfunction

    // Return the value that MODE_FLOOR or ALERT_MODE keeps for a write
    function bit [1:0] mode_stored(bit [1:0] v);
      if (v >= 2) return has_triple ? 2'd2 : 2'd1;
      return v;
    endfunction

    function bit [1:0] alert_mode_reset();
      return has_triple ? 2'd2 : 2'd1;
    endfunction

    // Return the mode that a layer's MIN_MODE asks for in this build
    function int min_mode_taken(int m);
      return (m >= 2 && !has_triple) ? 1 : m;
    endfunction

    // Return the build fields of CAPS: array dimension, TRIPLE, INT4 and depthwise
    function bit [31:0] caps_build();
      return {21'd0, has_dw, has_int4, has_triple, 8'd32};
    endfunction

    // Return the replays, escalations and uncorrectable tiles that a number of failed attempts
    // at one tile position of a given mode cost
    function void failure_outcome(int mode, int failures, output int replays,
                                  output int escalations, output int uncorrectable);
      uncorrectable = failures >= 3 ? 1 : 0;
      replays = failures >= 3 ? 2 : failures;
      escalations = failures >= 2 && mode < 2 && (has_triple || mode == 0) ? 1 : 0;
    endfunction

    // Return the mode of each failed attempt at one tile position
    function void attempt_modes(int mode, int failures, ref int modes[$]);
      modes.delete();
      for (int f = 0; f < failures; f++)
      modes.push_back(f >= 2 && mode < 2 && (has_triple || mode == 0) ? mode + 1 : mode);
    endfunction

    // Return the layer ids of a job's fault records in the order they are queued. Tiles retire
    // in issue order and every tile of the retiring layer comes before any tile of the issuing
    // one, so the failures are taken in the order of their layers' descriptors, and in tile
    // order within a layer.
    function void fault_order(bit [15:0] layer_ids[$], int failing_layer[$],
                              ref bit [15:0] ids[$]);
      ids.delete();
      foreach (layer_ids[k]) foreach (failing_layer[f]) if (failing_layer[f] == k)
        ids.push_back(layer_ids[k]);
    endfunction

    // Clear the scratchpad, as the init sweep does
    function void reset_spad();
      foreach (spad[i]) spad[i] = 0;
    endfunction

    // Move a transfer and return its status
    function int transfer(chw_xfer_cfg x);
      for (int i2 = 0; i2 < x.count2; i2++)
      for (int i1 = 0; i1 < x.count1; i1++)
      for (int b = 0; b < x.run_bytes; b++)
      if (x.spad_at(i1, i2, b) >= SPAD_SIZE) return ST_RANGE_ERROR;
      for (int i2 = 0; i2 < x.count2; i2++)
      for (int i1 = 0; i1 < x.count1; i1++)
      for (int b = 0; b < x.run_bytes; b++) begin
        if (x.store) mem.set_byte(x.mem_at(i1, i2, b), spad[x.spad_at(i1, i2, b)]);
        else spad[x.spad_at(i1, i2, b)] = mem.get_byte(x.mem_at(i1, i2, b));
      end
      return ST_OK;
    endfunction

    // Read one input element, with padding
    function int act(chw_layer_cfg l, int y, int x, int c);
      byte unsigned b;
      if (y < 0 || y >= l.in_h || x < 0 || x >= l.in_w)
        return l.int4 ? nibble(l.pad_value[3:0]) : int'($signed(l.pad_value));
      b = spad[(l.in_base+y*l.in_row_pitch+x*l.in_pitch+(l.int4?c/2 : c))%SPAD_SPACE];
      if (!l.int4) return int'($signed(b));
      return (c % 2) ? nibble(b[7:4]) : nibble(b[3:0]);
    endfunction

    function int wgt(chw_layer_cfg l, int j, int y, int x, int c);
      byte unsigned b;
      int pos;
      if (l.depthwise) return int'($signed(spad[(l.wgt_base+j*l.wgt_pitch+y*3+x)%SPAD_SPACE]));
      pos = (y * l.kw + x) * l.pos_bytes();
      b   = spad[(l.wgt_base+j*l.wgt_pitch+pos+(l.int4?c/2 : c))%SPAD_SPACE];
      if (!l.int4) return int'($signed(b));
      return (c % 2) ? nibble(b[7:4]) : nibble(b[3:0]);
    endfunction

    function int get_i32(int addr);
      return {
        spad[(addr+3)%SPAD_SPACE],
        spad[(addr+2)%SPAD_SPACE],
        spad[(addr+1)%SPAD_SPACE],
        spad[addr%SPAD_SPACE]
      };
    endfunction

    // Check that a byte range lies inside the scratchpad
    function bit inside_spad(longint lo, longint bytes);
      return bytes <= 0 || lo + bytes <= SPAD_SIZE;
    endfunction

    function bit layer_in_range(chw_layer_cfg l);
      if (!inside_spad(
              l.in_base, (l.in_h - 1) * l.in_row_pitch + (l.in_w - 1) * l.in_pitch + l.pos_bytes()
          ))
        return 0;
      if (!inside_spad(l.wgt_base, (l.c_out - 1) * l.wgt_pitch + l.k_len())) return 0;
      if (!inside_spad(l.param_base, l.param_table_bytes())) return 0;
      if (!inside_spad(
              l.out_base,
              (l.final_h() - 1) * l.out_row_pitch + (l.final_w() - 1) * l.out_pitch
                       + l.out_pixel_bytes()
          ))
        return 0;
      if (l.res_en && !inside_spad(
              l.res_base & ~20'h7,
              (l.out_h - 1) * (l.res_row_pitch & ~20'h7) + (l.out_w - 1) * (l.res_pitch & ~16'h7)
                  + l.c_out
          ))
        return 0;
      return 1;
    endfunction

    // Compute the raw accumulators of a depthwise layer into acc
    function void accumulate_dw(chw_layer_cfg l);
      int s;
      s   = l.stride2 ? 2 : 1;
      acc = new[l.out_h * l.out_w * l.c_out];
      for (int oy = 0; oy < l.out_h; oy++)
      for (int ox = 0; ox < l.out_w; ox++)
      for (int j = 0; j < l.c_out; j++) begin
        int sum;
        sum = 0;
        for (int y = 0; y < 3; y++)
        for (int x = 0; x < 3; x++)
        sum += act(l, oy * s + y - l.pad_top, ox * s + x - l.pad_left, j) * wgt(l, j, y, x, 0);
        acc[(oy*l.out_w+ox)*l.c_out+j] = sum;
      end
    endfunction

    // Compute the raw accumulators of a layer into acc
    function void accumulate(chw_layer_cfg l);
      int a[];
      int w[];
      int s;
      int kpos;
      if (l.depthwise) begin
        accumulate_dw(l);
        return;
      end
      kpos = l.kh * l.kw * l.c_in;
      a = new[(l.in_h + 14) * (l.in_w + 14) * l.c_in];
      w = new[l.c_out * kpos];
      acc = new[l.out_h * l.out_w * l.c_out];

      // Gather the padded input
      for (int y = -7; y < l.in_h + 7; y++)
      for (int x = -7; x < l.in_w + 7; x++)
      for (int c = 0; c < l.c_in; c++) a[((y+7)*(l.in_w+14)+x+7)*l.c_in+c] = act(l, y, x, c);

      // Gather the weights
      for (int j = 0; j < l.c_out; j++)
      for (int y = 0; y < l.kh; y++)
      for (int x = 0; x < l.kw; x++)
      for (int c = 0; c < l.c_in; c++) w[j*kpos+(y*l.kw+x)*l.c_in+c] = wgt(l, j, y, x, c);

      // Sum products, wrapping at 32 bits
      s = l.stride2 ? 2 : 1;
      for (int oy = 0; oy < l.out_h; oy++)
      for (int ox = 0; ox < l.out_w; ox++)
      for (int j = 0; j < l.c_out; j++) begin
        int sum;
        int wi;
        sum = 0;
        wi  = j * kpos;
        for (int y = 0; y < l.kh; y++)
        for (int x = 0; x < l.kw; x++) begin
          int ai;
          ai = ((oy * s + y - l.pad_top + 7) * (l.in_w + 14) + ox * s + x - l.pad_left + 7) * l.c_in;
          for (int c = 0; c < l.c_in; c++) begin
            sum += a[ai+c] * w[wi];
            wi++;
          end
        end
        acc[(oy*l.out_w+ox)*l.c_out+j] = sum;
      end
    endfunction

    // Post-process one output value
    function int post(chw_layer_cfg l, int a, int oy, int ox, int j, output int raw);
      longint s;
      longint q;
      longint v;
      longint r;
      int bias;
      int mult;
      int shift;
      bias = get_i32(l.param_base + 32 + 16 * j);
      mult = get_i32(l.param_base + 36 + 16 * j);
      shift = spad[(l.param_base+40+16*j)%SPAD_SPACE] % 64;
      s = sat32(longint'(a) + longint'(bias));
      raw = int'(s);
      q = sat32(rshift(s * longint'(mult), shift));
      v = sat32(q + longint'(l.out_zp));
      if (l.res_en) begin
        int res_mult;
        int res_shift;
        int res_zp;
        int rbase;
        int rpitch;
        int rrow;
        res_mult = get_i32(l.param_base);
        res_shift = spad[(l.param_base+4)%SPAD_SPACE] % 64;
        res_zp = int'($signed(spad[(l.param_base+5)%SPAD_SPACE]));

        // Drop the low three bits of the residual address and pitches, which are ignored
        rbase = get_i32(l.param_base + 8) & 32'hffff8;
        rpitch = get_i32(l.param_base + 12) & 32'hfff8;
        rrow = get_i32(l.param_base + 16) & 32'hffff8;
        r = longint'($signed(spad[(rbase+oy*rrow+ox*rpitch+j)%SPAD_SPACE]));
        v = sat32(v + sat32(rshift((r - longint'(res_zp)) * longint'(res_mult), res_shift)));
      end
      if (v < longint'(l.clamp_lo)) v = l.clamp_lo;
      if (v > longint'(l.clamp_hi)) v = l.clamp_hi;
      return (l.out_fmt == 1) ? clip(v, -8, 7) : clip(v, -128, 127);
    endfunction

    // Write one output value into the scratchpad image
    function void put_out(chw_layer_cfg l, int py, int px, int j, int val);
      int base;
      base = l.out_base + py * l.out_row_pitch + px * l.out_pitch;
      case (l.out_fmt)
        1: begin
          int a;
          byte unsigned b;
          a = (base + j / 2) % SPAD_SPACE;
          b = spad[a];
          if (j % 2) b[7:4] = 4'(val);
          else begin
            b[3:0] = 4'(val);
            if (j == l.c_out - 1) b[7:4] = 4'd0;
          end
          spad[a] = b;
        end
        2: for (int i = 0; i < 4; i++) spad[(base+4*j+i)%SPAD_SPACE] = 8'(val >> (8 * i));
        default: spad[(base+j)%SPAD_SPACE] = 8'(val);
      endcase
    endfunction

    // Run a compute layer on the scratchpad image and return its status
    function int conv(chw_layer_cfg l, bit reuse_acc = 0);
      int fin[];
      if (!layer_in_range(l)) return ST_RANGE_ERROR;
      if (!reuse_acc) accumulate(l);
      fin = new[l.out_h * l.out_w * l.c_out];

      // Post-process every output
      for (int oy = 0; oy < l.out_h; oy++)
      for (int ox = 0; ox < l.out_w; ox++)
      for (int j = 0; j < l.c_out; j++) begin
        int i;
        int raw;
        i = (oy * l.out_w + ox) * l.c_out + j;
        fin[i] = post(l, acc[i], oy, ox, j, raw);
        if (l.out_fmt == 2) fin[i] = raw;
      end

      // Write plain outputs
      if (l.pool == 0) begin
        for (int oy = 0; oy < l.out_h; oy++)
        for (int ox = 0; ox < l.out_w; ox++)
        for (int j = 0; j < l.c_out; j++) put_out(l, oy, ox, j, fin[(oy*l.out_w+ox)*l.c_out+j]);
        return ST_OK;
      end

      // Pool full windows
      for (int py = 0; py < l.final_h(); py++)
      for (int px = 0; px < l.final_w(); px++)
      for (int j = 0; j < l.c_out; j++) begin
        int m;
        int sum;
        int ps;
        ps  = l.pool_stride2 ? 2 : 1;
        m   = -1000;
        sum = 0;
        for (int y = 0; y < l.pool_size(); y++)
        for (int x = 0; x < l.pool_size(); x++) begin
          int v;
          v = fin[((py*ps+y)*l.out_w+px*ps+x)*l.c_out+j];
          sum += v;
          if (v > m) m = v;
        end
        put_out(l, py, px, j, (l.pool == 1) ? m : div_round(sum, l.pool_size() * l.pool_size()));
      end
      return ST_OK;
    endfunction
  endclass

endpackage
