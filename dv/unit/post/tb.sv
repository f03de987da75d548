// Post-processing unit testbench

module tb;
  import chw_pkg::*;

  localparam int N = ARRAY_DIM;
  localparam int WR_LANES = SPAD_POST_WR_LANES;
  localparam int RD_LANES = SPAD_POST_RD_LANES;
  localparam int TOTAL_WATCHDOG = 4_000_000;
  localparam int LAYER_WATCHDOG = 200_000;
  localparam int MAX_PIXELS = 1024;
  localparam int MAX_CHANNELS = 128;

  // Clock and reset
  logic clk;
  logic rst_n;
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Device under test
  layer_cfg_t                           cfg;
  logic                                 start;
  logic                                 start_ctx;
  logic                                 layer_done_ctx;
  logic                                 tile_written;
  logic                                 tile_written_ctx;
  logic       [         1:0]            pool_pending_valid;
  logic       [         1:0][SPAD_BYTE_ADDR_W-1:0] pool_pending_lo;
  logic                                 abort;
  logic                                 layer_done;
  logic                                 idle;
  logic                                 poison;
  logic [1:0]                           poison_ctx;
  logic                                 pix_valid;
  pix_hdr_t                             pix;
  logic       [       N-1:0][ACC_W-1:0] pix_acc;
  logic                                 pix_ready;
  logic       [WR_LANES-1:0]            wr_valid;
  spad_req_t  [WR_LANES-1:0]            wr_req;
  logic       [WR_LANES-1:0]            wr_ready;
  logic       [RD_LANES-1:0]            rd_valid;
  spad_req_t  [RD_LANES-1:0]            rd_req;
  logic       [RD_LANES-1:0]            rd_ready;
  logic       [RD_LANES-1:0]            rsp_valid;
  spad_rsp_t  [RD_LANES-1:0]            rsp;
  logic                                 wr_lanes_empty;
  logic       [WR_LANES-1:0]            wr_grant;

  chw_post #(
      .N(N)
  ) dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cfg         (cfg),
      .i_start       (start),
      .i_start_ctx   (start_ctx),
      .i_abort       (abort),
      .o_layer_done  (layer_done),
      .o_layer_done_ctx(layer_done_ctx),
      .o_tile_written(tile_written),
      .o_tile_written_ctx(tile_written_ctx),
      .o_pool_pending_valid(pool_pending_valid),
      .o_pool_pending_lo(pool_pending_lo),
      .o_idle        (idle),
      .o_poison      (poison),
      .o_poison_ctx  (poison_ctx),
      .i_pix_valid   (pix_valid),
      .i_pix         (pix),
      .i_pix_acc     (pix_acc),
      .o_pix_ready   (pix_ready),
      .o_wr_req_valid(wr_valid),
      .o_wr_req      (wr_req),
      .i_wr_req_ready(wr_ready),
      .o_rd_req_valid(rd_valid),
      .o_rd_req      (rd_req),
      .i_rd_req_ready(rd_ready),
      .i_rd_rsp_valid(rsp_valid),
      .i_rd_rsp      (rsp),
      .i_wr_lanes_empty(wr_lanes_empty),
      .i_wr_grant    (wr_grant)
  );

  // Checks
  int passed;
  int failed;
  longint cycle;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("check failed at cycle %0d: %s", cycle, what);
    end
  endfunction

  // Scratchpad model
  byte unsigned mem           [SPAD_BYTES];
  bit           poisoned      [int];
  int           write_count   [int];
  byte unsigned write_value   [int];
  int           rd_ready_pct;
  int           wr_ready_pct;
  int           pix_valid_pct;
  longint       rsp_due       [  RD_LANES] [$];
  spad_rsp_t    rsp_data      [  RD_LANES] [$];
  int           wr_block;
  int           grant_pct;
  spad_req_t    wr_queue      [  WR_LANES] [$];

  function automatic logic [63:0] read_word(input int word);
    logic [63:0] w;
    for (int b = 0; b < 8; b++) begin
      w[8*b+:8] = mem[word*8+b];
    end
    return w;
  endfunction

  function automatic void record_write(input int a, input byte unsigned value);
    if (write_count.exists(a)) begin
      write_count[a]++;
    end else begin
      write_count[a] = 1;
    end
    write_value[a] = value;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      for (int l = 0; l < RD_LANES; l++) begin
        rsp_due[l].delete();
        rsp_data[l].delete();
      end
      for (int l = 0; l < WR_LANES; l++) begin
        wr_queue[l].delete();
      end
      rsp_valid <= '0;
      rd_ready  <= '0;
      wr_ready  <= '0;
      wr_grant  <= '0;
      wr_lanes_empty <= 1'b1;
    end else begin
      // Accept reads and return them SPAD_RD_LATENCY cycles later
      for (int l = 0; l < RD_LANES; l++) begin
        if (rd_valid[l] && rd_ready[l]) begin
          spad_rsp_t r;
          int w;
          w = int'(rd_req[l].addr);
          check(!rd_req[l].write, "read lane carries a write");
          r.rdata  = (w < SPAD_WORDS) ? read_word(w) : '0;
          r.poison = poisoned.exists(w) || (w >= SPAD_WORDS);
          for (int b = 0; b < 8; b++) begin
            r.parity[b] = ^r.rdata[8*b+:8];
          end
          rsp_due[l].push_back(cycle + longint'(SPAD_RD_LATENCY) - 1);
          rsp_data[l].push_back(r);
        end
        if (rsp_due[l].size() > 0 && rsp_due[l][0] == cycle) begin
          void'(rsp_due[l].pop_front());
          rsp[l]       <= rsp_data[l].pop_front();
          rsp_valid[l] <= 1'b1;
        end else begin
          rsp_valid[l] <= 1'b0;
          rsp[l]       <= 'x;
        end
        rd_ready[l] <= ($urandom_range(99) < rd_ready_pct);
      end

      // Block every write lane now and then for a burst of cycles
      if (wr_block > 0) begin
        wr_block <= wr_block - 1;
      end else if (wr_ready_pct < 100 && $urandom_range(59) == 0) begin
        wr_block <= 10 + $urandom_range(50);
      end

      // Hold writes in a two-entry lane buffer, and record them byte by byte when granted
      begin
        bit empty;
        empty = 1'b1;
        for (int l = 0; l < WR_LANES; l++) begin
          bit grant;
          grant = (wr_queue[l].size() > 0) && ($urandom_range(99) < grant_pct);
          if (grant) begin
            spad_req_t q;
            int w;
            q = wr_queue[l].pop_front();
            w = int'(q.addr);
            for (int b = 0; b < 8; b++) begin
              if (q.mask[b]) begin
                record_write(w * 8 + b, q.wdata[8*b+:8]);
              end
            end
          end
          wr_grant[l] <= grant;
          if (wr_valid[l] && wr_ready[l]) begin
            int w;
            w = int'(wr_req[l].addr);
            check(wr_req[l].write, "write lane carries a read");
            check(wr_req[l].mask != 0, "write with an empty mask");
            check(w < SPAD_WORDS, $sformatf("write beyond the scratchpad, word 0x%0h", w));
            wr_queue[l].push_back(wr_req[l]);
          end
          empty &= (wr_queue[l].size() == 0);
          wr_ready[l] <= ($urandom_range(99) < wr_ready_pct) && (wr_block == 0)
                      && (wr_queue[l].size() < 2);
        end
        wr_lanes_empty <= empty;
      end
    end
  end

  // Tiles expected to be reported written, in order, and the bytes each one writes
  typedef struct {
    bit ctx;
    bit layer_last;
    int bytes[$];
  } tile_exp_t;

  tile_exp_t tile_exp       [$];
  bit        written_check;
  int        written_seen;
  int        done_seen      [2];

  always @(posedge clk) begin
    if (rst_n && written_check) begin
      if (tile_written) begin
        if (tile_exp.size() == 0) begin
          check(1'b0, "tile written with none expected");
        end else begin
          tile_exp_t t;
          int unwritten;
          t = tile_exp.pop_front();
          unwritten = 0;
          foreach (t.bytes[n]) begin
            unwritten += !write_count.exists(t.bytes[n]);
          end
          check(tile_written_ctx == t.ctx, $sformatf(
                "tile %0d written in context %0d, expected %0d", written_seen, tile_written_ctx, t.ctx));
          check(unwritten == 0, $sformatf(
                "tile %0d reported written with %0d of its %0d bytes not yet granted",
                written_seen, unwritten, t.bytes.size()));
          check(layer_done == t.layer_last && (!layer_done || layer_done_ctx == t.ctx), $sformatf(
                "layer done %0d in context %0d with tile %0d, expected %0d in context %0d",
                layer_done, layer_done_ctx, written_seen, t.layer_last, t.ctx));
          written_seen++;
        end
      end else begin
        check(!layer_done, "layer done without its last tile written");
      end
      if (layer_done) begin
        done_seen[layer_done_ctx]++;
      end
    end
  end

  // Pooled bytes of each context, in address order, and the first one not yet granted
  int     pend_addr   [2][$];
  int     pend_next   [2];
  bit     pend_check  [2];
  bit     pend_want   [2];
  longint pend_lo_max [2];
  int     pend_base   [2];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < 2; c++) begin
        if (pend_check[c]) begin
          while (pend_next[c] < pend_addr[c].size()
                 && write_count.exists(pend_addr[c][pend_next[c]])) begin
            pend_next[c]++;
          end
          if (pend_next[c] < pend_addr[c].size()) begin
            check(pool_pending_valid[c], $sformatf(
                  "context %0d: pooled bytes left and no pending address", c));
            check(int'(pool_pending_lo[c]) <= pend_addr[c][pend_next[c]], $sformatf(
                  "context %0d: pending address 0x%0h above unwritten pooled byte 0x%0h",
                  c, pool_pending_lo[c], pend_addr[c][pend_next[c]]));
            if (pool_pending_valid[c] && pool_pending_lo[c] > pend_lo_max[c]) begin
              pend_lo_max[c] = pool_pending_lo[c];
            end
          end
        end
      end
    end
  end

  // Count accepted pixels and their span
  int     accepted;
  longint first_accept;
  longint last_accept;
  always @(posedge clk) begin
    if (rst_n && pix_valid && pix_ready) begin
      if (accepted == 0) first_accept <= cycle;
      last_accept <= cycle;
      accepted <= accepted + 1;
    end else if (start) begin
      accepted <= 0;
    end
  end

  // Coverage of the sub-band restart with residual
  int jumps_seen;
  always @(posedge clk) begin
    if (rst_n && dut.valid_r[0] && dut.jump_s0 && dut.mul_start) begin
      jumps_seen <= jumps_seen + 1;
    end
  end

  // Check that idle is never reported with a read outstanding
  always @(negedge clk) begin
    if (rst_n && idle) begin
      int due;
      due = 0;
      for (int l = 0; l < RD_LANES; l++) begin
        due += rsp_due[l].size();
      end
      if (rd_valid != '0 || rsp_valid != '0 || due != 0) begin
        check(1'b0, $sformatf("idle with reads outstanding: request %b, response %b, %0d due",
                              rd_valid, rsp_valid, due));
      end
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > longint'(TOTAL_WATCHDOG)) begin
      $error("watchdog: simulation ran past %0d cycles", TOTAL_WATCHDOG);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  // Layer description of the testbench
  typedef struct {
    int oh;
    int ow;
    int c_out;
    out_fmt_e fmt;
    pool_e pool;
    bit pool3;
    bit pool_s2;
    bit res_en;
    int out_base;
    int out_pitch;
    int out_row_pitch;
    int param_base;
    int zp;
    int lo;
    int hi;
    int res_base;
    int res_pitch;
    int res_row_pitch;
    int res_mult;
    int res_shift;
    int res_zp;
    int first_width;
    int split_tile;
    string name;
    int min_rate;
    bit res_dirty;
  } layer_t;

  typedef struct {
    int band_base;
    int width;
    int channels;
    int pixel_base;
    int pixels;
  } tile_t;

  int           acc_of     [2][MAX_PIXELS] [MAX_CHANNELS];
  int           cur;
  int           bias_of    [MAX_CHANNELS];
  int           mult_of    [MAX_CHANNELS];
  int           shift_of   [MAX_CHANNELS];
  int           final_of   [  MAX_PIXELS] [MAX_CHANNELS];
  byte unsigned expect_byte[int];
  int           byte_owner [int];
  bit           rewritten  [int];
  int           owner_of   [  MAX_PIXELS] [MAX_CHANNELS];
  string        expect_what[int];
  tile_t        tiles      [           $];

  // Reference arithmetic
  function automatic longint sat32(input longint x);
    if (x > 64'sd2147483647) begin
      return 64'sd2147483647;
    end
    if (x < -64'sd2147483648) begin
      return -64'sd2147483648;
    end
    return x;
  endfunction

  function automatic longint round_shift(input longint x, input int n);
    longint unsigned mag;
    longint unsigned rounded;
    if (n == 0) begin
      return x;
    end
    mag = (x < 0) ? -x : x;
    rounded = (mag + (64'd1 << (n - 1))) >> n;
    return (x < 0) ? -longint'(rounded) : longint'(rounded);
  endfunction

  function automatic int round_div(input int sum, input int d);
    int mag;
    mag = (sum < 0) ? -sum : sum;
    mag = (2 * mag + d) / (2 * d);
    return (sum < 0) ? -mag : mag;
  endfunction

  function automatic longint requantize(input layer_t l, input int acc, input int c,
                                        input int resid);
    longint s;
    longint v;
    if (c < 0 || c >= MAX_CHANNELS) begin
      return 0;
    end
    s = sat32(longint'(acc) + longint'(bias_of[c]));
    if (l.fmt == FMT_INT32) begin
      return s;
    end
    v = sat32(round_shift(s * longint'(mult_of[c]), shift_of[c]));
    v = sat32(v + longint'(l.zp));
    if (l.res_en) begin
      v = sat32(
          v + sat32(
              round_shift(
                  (longint'(resid) - longint'(l.res_zp)) * longint'(l.res_mult), l.res_shift))
      );
    end
    if (v < longint'(l.lo)) v = longint'(l.lo);
    if (v > longint'(l.hi)) v = longint'(l.hi);
    if (l.fmt == FMT_INT8) begin
      if (v < -128) v = -128;
      if (v > 127) v = 127;
    end else begin
      if (v < -8) v = -8;
      if (v > 7) v = 7;
    end
    return v;
  endfunction

  // Place one output value of channel c at a pixel address
  function automatic void expect_value(input layer_t l, input int addr, input int c,
                                       input longint v, input int p);
    int owner;
    owner = owner_of[p][c];
    case (l.fmt)
      FMT_INT32:
      expect_what[addr+4*c] = $sformatf("pixel at 0x%0h channel %0d value %0d", addr, c, v);
      FMT_INT8: expect_what[addr+c] = $sformatf("pixel at 0x%0h channel %0d value %0d", addr, c, v);
      default:
      expect_what[addr+c/2] = $sformatf("pixel at 0x%0h channel %0d value %0d", addr, c, v);
    endcase
    if (l.fmt == FMT_INT32) begin
      for (int b = 0; b < 4; b++) begin
        expect_byte[addr+4*c+b] = byte'(v >> (8 * b));
        byte_owner[addr+4*c+b]  = owner;
      end
    end else if (l.fmt == FMT_INT8) begin
      expect_byte[addr+c] = byte'(v);
      byte_owner[addr+c]  = owner;
    end else begin
      byte unsigned old;
      byte_owner[addr+c/2] = owner;
      old = expect_byte.exists(addr + c / 2) ? expect_byte[addr+c/2] : 8'h00;
      if (c % 2 == 0) begin
        expect_byte[addr+c/2] = {old[7:4], 4'(v)};
      end else begin
        expect_byte[addr+c/2] = {4'(v), old[3:0]};
      end
    end
  endfunction

  function automatic void build_expected(input layer_t l);
    int ph;
    int pw;
    int k;
    int st;
    expect_byte.delete();
    byte_owner.delete();
    foreach (tiles[i]) begin
      for (int p = tiles[i].pixel_base; p < tiles[i].pixel_base + tiles[i].pixels; p++) begin
        for (int c = tiles[i].band_base; c < tiles[i].band_base + tiles[i].channels; c++) begin
          owner_of[p][c] = i;
        end
      end
    end
    for (int p = 0; p < l.oh * l.ow; p++) begin
      int oy;
      int ox;
      oy = p / l.ow;
      ox = p % l.ow;
      for (int c = 0; c < l.c_out; c++) begin
        int resid;
        resid = int'($signed(mem[l.res_base+oy*l.res_row_pitch+ox*l.res_pitch+c]));
        final_of[p][c] = int'(requantize(l, acc_of[cur][p][c], c, resid));
      end
    end
    if (l.pool == POOL_NONE) begin
      for (int p = 0; p < l.oh * l.ow; p++) begin
        for (int c = 0; c < l.c_out; c++) begin
          expect_value(l, l.out_base + (p / l.ow) * l.out_row_pitch + (p % l.ow) * l.out_pitch, c,
                       longint'(final_of[p][c]), p);
        end
      end
      return;
    end
    k  = l.pool3 ? 3 : 2;
    st = l.pool_s2 ? 2 : 1;
    ph = (l.oh - k) / st + 1;
    pw = (l.ow - k) / st + 1;
    for (int py = 0; py < ph; py++) begin
      for (int px = 0; px < pw; px++) begin
        for (int c = 0; c < l.c_out; c++) begin
          int best;
          int sum;
          best = -1000;
          sum  = 0;
          for (int dy = 0; dy < k; dy++) begin
            for (int dx = 0; dx < k; dx++) begin
              int v;
              v = final_of[(py*st+dy)*l.ow+px*st+dx][c];
              sum += v;
              if (v > best) best = v;
            end
          end
          expect_value(l, l.out_base + py * l.out_row_pitch + px * l.out_pitch, c,
                       (l.pool == POOL_MAX) ? longint'(best) : longint'(round_div(sum, k * k)),
                       (py * st + k - 1) * l.ow + px * st + k - 1);
        end
      end
    end
  endfunction

  // Random values with a share of extremes
  function automatic int pick_acc(input int kind);
    case ($urandom_range(
        9
    ))
      0: return 32'sh7fffffff - $urandom_range(3);
      1: return -32'sh7fffffff - 1 + $urandom_range(3);
      2: return $urandom();
      3, 4: return $signed($urandom_range(2000)) - 1000;
      default:
      return (kind == 0) ? $signed(
          $urandom_range(2_000_000)
      ) - 1_000_000 : $signed(
          $urandom_range(20)
      ) - 10;
    endcase
  endfunction

  function automatic int pick_mult(input int kind);
    if (kind == 1) begin
      return ($urandom_range(1) == 1) ? 1 : -1;
    end
    case ($urandom_range(
        11
    ))
      0: return 32'sh7fffffff;
      1: return -32'sh7fffffff - 1;
      2: return 0;
      3: return $urandom();
      4: return -$signed($urandom_range(32'h3fffffff));
      default: return 32'h20000000 + $urandom_range(32'h1fffffff);
    endcase
  endfunction

  function automatic int pick_shift(input int kind);
    if (kind == 1) begin
      return $urandom_range(4);
    end
    case ($urandom_range(
        9
    ))
      0: return 0;
      1: return 63;
      2: return $urandom_range(63);
      default: return 34 + $urandom_range(14);
    endcase
  endfunction

  // Expect the written tiles of a layer in order, and its pooled bytes for the pending address
  function automatic void expect_tiles(input layer_t l, input bit ctx);
    int first;
    first = tile_exp.size();
    foreach (tiles[i]) begin
      tile_exp_t t;
      t.ctx        = ctx;
      t.layer_last = (i == tiles.size() - 1);
      tile_exp.push_back(t);
    end
    foreach (byte_owner[a]) begin
      tile_exp[first+byte_owner[a]].bytes.push_back(a);
    end
    pend_addr[ctx].delete();
    pend_next[ctx]   = 0;
    pend_lo_max[ctx] = 0;
    pend_base[ctx]   = l.out_base;
    pend_check[ctx]  = 1'b0;
    pend_want[ctx]   = (l.pool != POOL_NONE);
    if (l.pool != POOL_NONE) begin
      foreach (expect_byte[a]) begin
        pend_addr[ctx].push_back(a);
      end
    end
  endfunction

  // Fill the parameter table, residual tensor and accumulators of a layer
  task automatic prepare(input layer_t l, input int kind);
    int base;
    for (int c = 0; c < l.c_out; c++) begin
      bias_of[c]  = (kind == 1) ? 0 : pick_acc(kind);
      mult_of[c]  = pick_mult(kind);
      shift_of[c] = pick_shift(kind);
      if (kind == 2) begin
        bias_of[c]  = 0;
        mult_of[c]  = 32'sh7fffffff;
        shift_of[c] = 0;
      end
      base = l.param_base + PARAM_HEADER_BYTES + PARAM_ENTRY_BYTES * c;
      for (int b = 0; b < 4; b++) begin
        mem[base+b]   = byte'(bias_of[c] >> (8 * b));
        mem[base+4+b] = byte'(mult_of[c] >> (8 * b));
      end
      mem[base+8] = byte'({2'($urandom()), 6'(shift_of[c])});
      for (int b = 9; b < 16; b++) begin
        mem[base+b] = byte'($urandom());
      end
    end
    for (int b = 0; b < 32; b++) begin
      mem[l.param_base+b] = byte'($urandom());
    end
    for (int b = 0; b < 4; b++) begin
      mem[l.param_base+b]    = byte'(l.res_mult >> (8 * b));
      mem[l.param_base+8+b]  = byte'(l.res_base >> (8 * b));
      mem[l.param_base+16+b] = byte'(l.res_row_pitch >> (8 * b));
    end
    mem[l.param_base+4]  = byte'({2'($urandom()), 6'(l.res_shift)});
    mem[l.param_base+5]  = byte'(l.res_zp);
    mem[l.param_base+10] = {4'($urandom()), mem[l.param_base+10][3:0]};
    mem[l.param_base+11] = byte'($urandom());
    mem[l.param_base+12] = byte'(l.res_pitch);
    mem[l.param_base+13] = byte'(l.res_pitch >> 8);
    mem[l.param_base+18] = {4'($urandom()), mem[l.param_base+18][3:0]};
    mem[l.param_base+19] = byte'($urandom());

    // Set the low bits of the residual base and pitches, which the unit ignores
    if (l.res_dirty) begin
      mem[l.param_base+8][2:0]  = 3'($urandom());
      mem[l.param_base+12][2:0] = 3'($urandom_range(1, 7));
      mem[l.param_base+16][2:0] = 3'($urandom_range(1, 7));
    end
    if (l.res_en) begin
      for (int p = 0; p < l.oh * l.ow; p++) begin
        for (int c = 0; c < l.c_out; c++) begin
          mem[l.res_base+(p/l.ow)*l.res_row_pitch+(p%l.ow)*l.res_pitch+c] =
              (kind == 2) ? byte'(l.res_zp + 3) : byte'($urandom());
        end
      end
    end
    for (int p = 0; p < l.oh * l.ow; p++) begin
      for (int c = 0; c < l.c_out; c++) begin
        acc_of[cur][p][c] = pick_acc(kind);
        if (kind == 1) begin
          acc_of[cur][p][c] = $signed($urandom_range(64)) - 32;
        end else if (kind == 2) begin
          acc_of[cur][p][c] = -32'sh7fffffff - 1 + $urandom_range(1000);
        end
      end
    end
  endtask

  // Cut the layer into bands and tiles, optionally splitting one band
  task automatic make_tiles(input layer_t l);
    int pixels;
    int c0;
    int width;
    int rows;
    pixels = l.oh * l.ow;
    tiles.delete();
    c0 = 0;
    width = l.first_width;
    while (c0 < l.c_out) begin
      int split_p;
      rows = (width < 32 && $urandom_range(1) == 1) ? 16 : 32;
      split_p = pixels;
      if (width == 32 && l.split_tile > 0 && l.split_tile * rows < pixels && c0 == 0) begin
        split_p = l.split_tile * rows;
      end
      for (int p = 0; p < split_p; p += rows) begin
        tiles.push_back('{c0, width, (l.c_out - c0 < width) ? l.c_out - c0 : width, p,
                        (pixels - p < rows) ? pixels - p : rows});
      end
      if (split_p < pixels) begin
        int sub;
        sub = ($urandom_range(2) == 0) ? 8 : 16;
        for (int sb = 0; sb < 32 / sub; sb++) begin
          int base;
          int r2;
          base = c0 + sub * sb;
          r2   = ($urandom_range(1) == 1) ? 16 : 32;
          if (base < l.c_out) begin
            for (int p = split_p; p < pixels; p += r2) begin
              tiles.push_back('{base, sub, (l.c_out - base < sub) ? l.c_out - base : sub, p,
                              (pixels - p < r2) ? pixels - p : r2});
            end
          end
        end
        c0 += 32 - sub;
        width = sub;
      end
      c0 += width;
      if (width > 8 && $urandom_range(3) == 0) begin
        width = width / 2;
      end
    end
  endtask

  function automatic layer_cfg_t to_cfg(input layer_t l);
    layer_cfg_t c;
    c               = '0;
    c.out_h         = DIM_W'(l.oh);
    c.out_w         = DIM_W'(l.ow);
    c.c_out         = CH_W'(l.c_out);
    c.out_base      = SPAD_BYTE_ADDR_W'(l.out_base);
    c.out_pitch     = 16'(l.out_pitch);
    c.out_row_pitch = SPAD_BYTE_ADDR_W'(l.out_row_pitch);
    c.param_base    = SPAD_BYTE_ADDR_W'(l.param_base);
    c.out_zp        = 8'(l.zp);
    c.clamp_lo      = 8'(l.lo);
    c.clamp_hi      = 8'(l.hi);
    c.out_fmt       = l.fmt;
    c.pool          = l.pool;
    c.pool3         = l.pool3;
    c.pool_stride2  = l.pool_s2;
    c.res_en        = l.res_en;
    c.in_base       = SPAD_BYTE_ADDR_W'($urandom());
    c.c_in          = CH_W'($urandom());
    return c;
  endfunction

  // Fill a configuration with random bits, so that a read outside the start cycle shows
  function automatic layer_cfg_t scramble();
    layer_cfg_t c;
    for (int b = 0; b < $bits(layer_cfg_t); b++) begin
      c[b] = 1'($urandom());
    end
    return c;
  endfunction

  // Send one tile pixel by pixel
  task automatic send_tile(input layer_t l, input tile_t t, input bit last, input int stop_after,
                           output bit stopped);
    tile_tag_t tag;
    int oy;
    int ox;
    stopped          = 1'b0;
    oy               = t.pixel_base / l.ow;
    ox               = t.pixel_base % l.ow;
    tag              = '0;
    tag.pos.oy       = DIM_W'(oy);
    tag.pos.ox       = DIM_W'(ox);
    tag.pos.out_addr = SPAD_BYTE_ADDR_W'(l.out_base + oy * l.out_row_pitch + ox * l.out_pitch);
    tag.epoch        = EPOCH_W'($urandom());
    tag.seq          = SEQ_W'($urandom());
    tag.mode         = (t.width == 32) ? MODE_PERF : (t.width == 16) ? MODE_DUAL : MODE_TRIPLE;
    tag.band_base    = CH_W'(t.band_base);
    tag.band_width   = 6'(t.width);
    tag.pixel_base   = PIX_W'(t.pixel_base);
    tag.pixels       = 6'(t.pixels);
    tag.channels     = 6'(t.channels);
    tag.layer_last   = last;
    tag.ctx          = 1'(cur);
    for (int r = 0; r < t.pixels; r++) begin
      int p;
      p = t.pixel_base + r;
      if (p >= MAX_PIXELS) begin
        $fatal(1, "pixel %0d beyond the testbench arrays", p);
      end
      while ($urandom_range(
          99
      ) >= pix_valid_pct) begin
        pix_valid <= 1'b0;
        pix       <= 'x;
        @(posedge clk);
      end
      pix_valid     <= 1'b1;
      pix.tag       <= tag;
      pix.index     <= 5'(r);
      pix.tile_last <= (r == t.pixels - 1);
      for (int ch = 0; ch < N; ch++) begin
        pix_acc[ch] <= (ch < t.channels) ? acc_of[cur][p][t.band_base+ch] : $urandom();
      end
      do begin
        @(posedge clk);
      end while (!pix_ready);
      if (stop_after >= 0 && --stop_after == 0) begin
        pix_valid <= 1'b0;
        stopped = 1'b1;
        return;
      end
    end
  endtask

  // Compare every written byte with the expected set
  task automatic check_writes(input layer_t l);
    int missing;
    int wrong;
    int twice;
    int extra;
    missing = 0;
    wrong   = 0;
    twice   = 0;
    extra   = 0;
    foreach (expect_byte[a]) begin
      if (!write_count.exists(a)) begin
        if (missing < 4) $display("  missing byte 0x%0h", a);
        missing++;
      end else begin
        if (write_count[a] != (rewritten.exists(a) ? 2 : 1)) begin
          if (twice < 4)
            $display("  byte 0x%0h written %0d times (%s)", a, write_count[a], expect_what[a]);
          twice++;
        end
        if (write_value[a] != expect_byte[a]) begin
          if (wrong < 4)
            $display(
                "  byte 0x%0h is 0x%02h, expected 0x%02h (%s)",
                a,
                write_value[a],
                expect_byte[a],
                expect_what[a]
            );
          wrong++;
        end
      end
    end
    foreach (write_count[a]) begin
      if (!expect_byte.exists(a)) begin
        if (extra < 4) $display("  unexpected write of byte 0x%0h", a);
        extra++;
      end
    end
    check(missing == 0, $sformatf("%s: %0d bytes not written", l.name, missing));
    check(wrong == 0, $sformatf("%s: %0d bytes wrong", l.name, wrong));
    check(twice == 0, $sformatf("%s: %0d bytes written more than once", l.name, twice));
    check(extra == 0, $sformatf("%s: %0d bytes written outside the output", l.name, extra));
    check(expect_byte.size() > 0, $sformatf("%s: layer has outputs", l.name));
  endtask

  // Aborts that met a poisoned response in their own cycle
  int abort_met;

  // Send the layer and abort it in the cycle in which one of its poisoned responses arrives
  task automatic abort_poisoned(input layer_t l);
    int n;
    int seen;
    int skip;
    int late;
    bit met;
    bit stopped;

    fork
      begin
        for (int i = 0; i < tiles.size(); i++) begin
          send_tile(l, tiles[i], i == tiles.size() - 1, -1, stopped);
        end
        pix_valid <= 1'b0;
      end
    join_none

    // Wait for a random one of the first poisoned responses
    skip = $urandom_range(4);
    seen = 0;
    met  = 1'b0;
    n    = 0;
    @(negedge clk);
    while (n < 5000) begin
      for (int k = 0; k < RD_LANES; k++) begin
        met |= rsp_valid[k] && rsp[k].poison;
      end
      if (met && seen == skip) break;
      seen += int'(met);
      met = 1'b0;
      @(negedge clk);
      n++;
    end
    disable fork;
    abort_met += int'(met);
    abort     = 1'b1;
    pix_valid = 1'b0;
    @(negedge clk);
    abort = 1'b0;

    // Expect no poison from the cycle after the abort until well after idle
    late = 0;
    n    = 0;
    for (int t = 0; t < 3000 && (!idle || n < 30); t++) begin
      late += int'(poison);
      n = idle ? n + 1 : 0;
      @(negedge clk);
    end
    check(idle, $sformatf("%s: idle after abort", l.name));
    check(late == 0, $sformatf("%s: poison seen in %0d cycles after the abort", l.name, late));
    poisoned.delete();
    @(posedge clk);
    $display("layer %s: aborted %s a poisoned response, %0d passed, %0d failed", l.name,
             met ? "with" : "without", passed, failed);
  endtask

  // Run a layer: 0 full, 1 abort after some pixels, 2 reset after some pixels, 3 full with a
  // poisoned read, 4 abort at a poisoned response with every residual or parameter word poisoned
  task automatic run_layer(input layer_t l, input int kind, input int cut);
    bit stopped;
    int stop_after;
    longint t0;
    int done_pulses;
    cur = 0;
    prepare(l, kind);
    make_tiles(l);
    build_expected(l);
    tile_exp.delete();
    written_seen = 0;
    done_seen    = '{0, 0};
    expect_tiles(l, 1'b0);
    written_check = (cut == 0 || cut == 3);
    write_count.delete();
    write_value.delete();
    poisoned.delete();
    if (cut == 3) begin
      int c;
      c = $urandom_range(l.c_out - 1);
      if (l.res_en && $urandom_range(1) == 1) begin
        poisoned[(l.res_base+c)/8] = 1'b1;
      end else begin
        poisoned[(l.param_base+PARAM_HEADER_BYTES+PARAM_ENTRY_BYTES*c)/8+$urandom_range(1)] = 1'b1;
      end
    end
    if (cut == 4) begin
      bit residual;
      residual = l.res_en && ($urandom_range(3) != 0);
      for (int c = 0; c < l.c_out; c++) begin
        if (residual) begin
          for (int p = 0; p < l.oh * l.ow; p++) begin
            poisoned[(l.res_base+(p/l.ow)*l.res_row_pitch+(p%l.ow)*l.res_pitch+c)/8] = 1'b1;
          end
        end else begin
          poisoned[(l.param_base+PARAM_HEADER_BYTES+PARAM_ENTRY_BYTES*c)/8]   = 1'b1;
          poisoned[(l.param_base+PARAM_HEADER_BYTES+PARAM_ENTRY_BYTES*c)/8+1] = 1'b1;
        end
      end
    end
    cfg <= to_cfg(l);
    @(posedge clk);
    check(idle, $sformatf("%s: idle before start", l.name));
    start <= 1'b1;
    start_ctx <= 1'b0;
    @(posedge clk);
    start <= 1'b0;
    cfg   <= scramble();
    pend_check[0] <= pend_want[0] && (cut == 0);
    t0 = cycle;
    stop_after = (cut == 0 || cut == 3) ? -1 :
        1 + $urandom_range(l.oh * l.ow * ((l.c_out + 31) / 32) - 1);
    done_pulses = 0;
    if (cut == 4) begin
      abort_poisoned(l);
      return;
    end
    fork
      begin
        for (int i = 0; i < tiles.size(); i++) begin
          send_tile(l, tiles[i], i == tiles.size() - 1, stop_after, stopped);
          if (stopped) break;
          if (stop_after > 0) stop_after -= tiles[i].pixels;
        end
        if (!stopped) pix_valid <= 1'b0;
      end
      begin
        while (cut == 0 || cut == 3 || !stopped) begin
          @(posedge clk);
          if (layer_done) done_pulses++;
          if ((cut == 0 || cut == 3) && done_pulses > 0 && !pix_valid) break;
          if (cycle - t0 > longint'(LAYER_WATCHDOG)) begin
            check(1'b0, $sformatf("%s: layer watchdog", l.name));
            break;
          end
        end
      end
    join
    if (cut == 0) begin
      repeat (20) begin
        @(posedge clk);
        if (layer_done) done_pulses++;
      end
      check(done_pulses == 1, $sformatf("%s: one done pulse, saw %0d", l.name, done_pulses));
      check(idle, $sformatf("%s: idle after done", l.name));
      check(!poison, $sformatf("%s: no poison", l.name));
      check_writes(l);
      check_written(l.name);
      if (pend_check[0] && l.c_out <= l.first_width && l.split_tile == 0
          && l.oh >= (l.pool3 ? 3 : 2) + 2 * (l.pool_s2 ? 2 : 1)) begin
        check(pend_lo_max[0] > longint'(l.out_base), $sformatf(
              "%s: pending pooled address advanced within the layer", l.name));
      end
      if (l.min_rate > 0) begin
        int rate;
        rate = int'((longint'(accepted) * 100) / (last_accept - first_accept + 1));
        $display("layer %s: %0d pixels accepted in %0d cycles, %0d per 100 cycles", l.name,
                 accepted, last_accept - first_accept + 1, rate);
        check(rate >= l.min_rate, $sformatf(
              "%s: pixel rate %0d below %0d per 100 cycles", l.name, rate, l.min_rate));
      end
      $display(
          "layer %s: %0dx%0d, %0d channels, fmt %0d, pool %0d%s%s, res %0d, %0d tiles, %0d cycles, %0d passed, %0d failed",
          l.name, l.oh, l.ow, l.c_out, l.fmt, l.pool, l.pool3 ? " 3x3" : " 2x2",
          l.pool_s2 ? " s2" : "", l.res_en, tiles.size(), cycle - t0, passed, failed);
    end else if (cut == 3) begin
      repeat (20) @(posedge clk);
      check(done_pulses == 1, $sformatf("%s: one done pulse, saw %0d", l.name, done_pulses));
      check(poison, $sformatf("%s: poison reported", l.name));
      check(poison_ctx == 2'b01, $sformatf("%s: poison names context 0, saw %b", l.name,
                                           poison_ctx));
      start <= 1'b1;
      cfg.c_out <= '0;
      @(posedge clk);
      start <= 1'b0;
      @(posedge clk);
      check(poison, $sformatf("%s: poison held past the next start", l.name));
      abort <= 1'b1;
      @(posedge clk);
      abort <= 1'b0;
      wait_idle(l.name);
      check(!poison, $sformatf("%s: poison cleared by the abort", l.name));
      poisoned.delete();
      $display("layer %s: poisoned read, %0d passed, %0d failed", l.name, passed, failed);
    end else if (cut == 1) begin
      repeat ($urandom_range(3)) @(posedge clk);
      abort <= 1'b1;
      @(posedge clk);
      abort <= 1'b0;
      pix_valid <= 1'b0;
      wait_idle(l.name);
      $display("layer %s: aborted, %0d passed, %0d failed", l.name, passed, failed);
    end else begin
      repeat ($urandom_range(3)) @(posedge clk);
      rst_n <= 1'b0;
      pix_valid <= 1'b0;
      repeat (1 + $urandom_range(3)) @(posedge clk);
      rst_n <= 1'b1;
      @(posedge clk);
      check(idle && !poison && wr_valid == '0 && rd_valid == '0, $sformatf(
            "%s: quiet after reset", l.name));
      $display("layer %s: reset in mid-layer, %0d passed, %0d failed", l.name, passed, failed);
    end
  endtask

  // Check that every tile was reported written once, in order, and each layer done once
  task automatic check_written(input string name);
    check(tile_exp.size() == 0, $sformatf("%s: %0d tiles never reported written", name,
                                          tile_exp.size()));
    check(!pool_pending_valid[0] && !pool_pending_valid[1], $sformatf(
          "%s: no pooled rows pending after the last layer", name));
    tile_exp.delete();
    pend_check = '{0, 0};
  endtask

  // Run two layers back to back in contexts 0 and 1, starting the second while the first streams
  // With restart set, the second layer restarts from its first tile after a few tiles, as a layer
  // replay does, so those tiles' outputs are written twice with the same values.
  task automatic run_pair(input layer_t a, input layer_t b, input string name, input bit restart);
    tile_t        tiles_a   [$];
    tile_t        tiles_b   [$];
    byte unsigned saved     [int];
    string        saved_what[int];
    int           start_b_after;
    bit           stopped;
    longint       t0;
    int           guard;
    int           restart_tiles;
    b.out_base   += 32'h20000;
    b.param_base += 32'h02000;
    b.res_base   += 32'h08000;
    tile_exp.delete();
    written_seen = 0;
    done_seen    = '{0, 0};
    cur = 0;
    prepare(a, 0);
    make_tiles(a);
    build_expected(a);
    expect_tiles(a, 1'b0);
    tiles_a    = tiles;
    saved      = expect_byte;
    saved_what = expect_what;
    cur = 1;
    prepare(b, 0);
    make_tiles(b);
    build_expected(b);
    expect_tiles(b, 1'b1);
    tiles_b = tiles;
    rewritten.delete();
    restart_tiles = restart ? $urandom_range(1, (tiles_b.size() > 3) ? 3 : tiles_b.size()) : 0;
    foreach (byte_owner[x]) begin
      if (byte_owner[x] < restart_tiles) begin
        rewritten[x] = 1'b1;
      end
    end
    begin
      tile_exp_t copies[$];
      int        base;
      base = tile_exp.size() - tiles_b.size();
      for (int i = 0; i < restart_tiles; i++) begin
        copies.push_back(tile_exp[base+i]);
        copies[i].layer_last = 1'b0;
      end
      for (int i = restart_tiles - 1; i >= 0; i--) begin
        tile_exp.insert(base, copies[i]);
      end
    end
    foreach (saved[x]) begin
      expect_byte[x] = saved[x];
      expect_what[x] = saved_what[x];
    end
    write_count.delete();
    write_value.delete();
    poisoned.delete();
    written_check = 1'b1;
    start_b_after = $urandom_range(0, tiles_a.size() - 1);

    // Start the first layer with its settings valid in the start cycle only
    cfg       <= to_cfg(a);
    start_ctx <= 1'b0;
    @(posedge clk);
    check(idle, $sformatf("%s: idle before start", name));
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    cfg   <= scramble();
    pend_check[0] <= pend_want[0];
    t0 = cycle;

    // Send both layers in order and start the second after a random tile of the first
    cur = 0;
    foreach (tiles_a[i]) begin
      send_tile(a, tiles_a[i], i == tiles_a.size() - 1, -1, stopped);
      if (i == start_b_after) begin
        pix_valid <= 1'b0;
        cfg       <= to_cfg(b);
        start_ctx <= 1'b1;
        start     <= 1'b1;
        @(posedge clk);
        start     <= 1'b0;
        cfg       <= scramble();
        pend_check[1] <= pend_want[1];
      end
    end
    cur = 1;
    for (int i = 0; i < restart_tiles; i++) begin
      send_tile(b, tiles_b[i], 1'b0, -1, stopped);
    end
    foreach (tiles_b[i]) begin
      send_tile(b, tiles_b[i], i == tiles_b.size() - 1, -1, stopped);
    end
    pix_valid <= 1'b0;

    // Wait for both layers to be written
    guard = 0;
    while (done_seen[1] == 0 && guard < LAYER_WATCHDOG) begin
      @(posedge clk);
      guard++;
    end
    repeat (20) @(posedge clk);
    check(done_seen[0] == 1 && done_seen[1] == 1, $sformatf(
          "%s: layers done %0d and %0d times", name, done_seen[0], done_seen[1]));
    check(idle && !poison, $sformatf("%s: idle after both layers", name));
    a.name = name;
    check_writes(a);
    check_written(name);
    rewritten.delete();
    $display("%s: %0d and %0d tiles, fmt %0d and %0d, pool %0d and %0d, res %0d and %0d, second started after tile %0d, %0d tiles repeated, %0d cycles, %0d passed, %0d failed",
             name, tiles_a.size(), tiles_b.size(), a.fmt, b.fmt, a.pool, b.pool, a.res_en, b.res_en,
             start_b_after, restart_tiles, cycle - t0, passed, failed);
  endtask

  task automatic wait_idle(input string name);
    int n;
    n = 0;
    @(posedge clk);
    while (!idle && n < 1000) begin
      @(posedge clk);
      n++;
    end
    check(idle, $sformatf("%s: idle after abort", name));
    check(!layer_done, $sformatf("%s: no done after abort", name));
  endtask

  // Random and directed layers
  function automatic layer_t base_layer(input string name);
    layer_t l;
    l.name        = name;
    l.oh          = 2 + $urandom_range(8);
    l.ow          = 2 + $urandom_range(10);
    l.c_out       = 1 + $urandom_range(80);
    l.fmt         = FMT_INT8;
    l.pool        = POOL_NONE;
    l.pool3       = 1'b0;
    l.pool_s2     = 1'b0;
    l.res_en      = 1'b0;
    l.param_base  = 32'h08000 + 8 * $urandom_range(64);
    l.zp          = $signed($urandom_range(255)) - 128;
    l.lo          = -128;
    l.hi          = 127;
    l.res_mult    = $urandom();
    l.res_shift   = $urandom_range(63);
    l.res_zp      = $signed($urandom_range(255)) - 128;
    l.res_base    = 32'h10000 + 8 * $urandom_range(64);
    l.first_width = ($urandom_range(1) == 1) ? 32 : 16;
    l.split_tile  = 0;
    l.out_base    = 32'h40000 + 8 * $urandom_range(64);
    l.min_rate    = 0;
    l.res_dirty   = 1'b0;
    return l;
  endfunction

  function automatic layer_t finish_layer(input layer_t l);
    int bytes;
    if (l.pool != POOL_NONE) begin
      int k;
      k = l.pool3 ? 3 : 2;
      if (l.oh < k) l.oh = k;
      if (l.ow < k) l.ow = k;
    end
    bytes = (l.fmt == FMT_INT32) ? 4 * l.c_out : (l.fmt == FMT_INT4) ? (l.c_out + 1) / 2 : l.c_out;
    l.out_pitch = 8 * ((bytes + 7) / 8 + $urandom_range(2));
    l.out_row_pitch = l.ow * l.out_pitch + 8 * $urandom_range(3);
    l.res_pitch = 8 * ((l.c_out + 7) / 8 + $urandom_range(2));
    l.res_row_pitch = l.ow * l.res_pitch + 8 * $urandom_range(3);
    if (l.fmt == FMT_INT32) begin
      l.pool   = POOL_NONE;
      l.res_en = 1'b0;
    end
    return l;
  endfunction

  function automatic layer_t random_layer(input string name);
    layer_t l;
    l = base_layer(name);
    case ($urandom_range(
        3
    ))
      0: l.fmt = FMT_INT4;
      1: l.fmt = FMT_INT32;
      default: l.fmt = FMT_INT8;
    endcase
    l.pool    = pool_e'($urandom_range(2));
    l.pool3   = 1'($urandom_range(1));
    l.pool_s2 = 1'($urandom_range(1));
    l.res_en  = ($urandom_range(2) == 0);
    case ($urandom_range(
        3
    ))
      0: begin
        l.lo = l.zp;
        l.hi = 127;
      end
      1: begin
        l.lo = l.zp;
        l.hi = (l.zp + 40 > 127) ? 127 : l.zp + 40;
      end
      2: begin
        l.lo = $signed($urandom_range(255)) - 128;
        l.hi = $signed($urandom_range(255)) - 128;
      end
      default: ;
    endcase
    if ($urandom_range(2) == 0 && l.first_width == 32) begin
      l.split_tile = 1 + $urandom_range(2);
    end
    l.res_dirty = ($urandom_range(3) == 0);
    return finish_layer(l);
  endfunction

  initial begin
    layer_t l;
    passed = 0;
    failed = 0;
    cycle = 0;
    rst_n = 1'b0;
    start = 1'b0;
    start_ctx = 1'b0;
    abort = 1'b0;
    cur = 0;
    grant_pct = 100;
    written_check = 1'b0;
    written_seen = 0;
    done_seen = '{0, 0};
    pend_check = '{0, 0};
    pix_valid = 1'b0;
    pix = '0;
    pix_acc = '0;
    cfg = '0;
    rd_ready_pct = 100;
    wr_ready_pct = 100;
    pix_valid_pct = 100;
    foreach (mem[a]) mem[a] = byte'($urandom());
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    abort_met = 0;

    // Directed layers
    l = base_layer("int8 full band");
    l.oh = 8;
    l.ow = 8;
    l.c_out = 32;
    l.first_width = 32;
    run_layer(finish_layer(l), 0, 0);

    l = base_layer("int8 rounding ties");
    l.oh = 4;
    l.ow = 9;
    l.c_out = 40;
    run_layer(finish_layer(l), 1, 0);

    l = base_layer("int4 odd channels");
    l.fmt = FMT_INT4;
    l.c_out = 37;
    l.oh = 5;
    l.ow = 7;
    run_layer(finish_layer(l), 0, 0);

    l = base_layer("int32 raw");
    l.fmt = FMT_INT32;
    l.c_out = 45;
    l.oh = 3;
    l.ow = 11;
    run_layer(finish_layer(l), 0, 0);

    l = base_layer("residual pitch low bits");
    l.res_en = 1'b1;
    l.res_dirty = 1'b1;
    l.oh = 7;
    l.ow = 9;
    l.c_out = 20;
    l.res_mult = 32'h40000000;
    l.res_shift = 30;
    run_layer(finish_layer(l), 0, 0);

    l = base_layer("relu6 residual");
    l.res_en = 1'b1;
    l.lo = l.zp;
    l.hi = (l.zp + 24 > 127) ? 127 : l.zp + 24;
    l.res_shift = 2;
    l.res_mult = 3;
    run_layer(finish_layer(l), 0, 0);

    for (int pool = 1; pool <= 2; pool++) begin
      for (int k3 = 0; k3 < 2; k3++) begin
        for (int s2 = 0; s2 < 2; s2++) begin
          l = base_layer($sformatf("pool %0d k%0d s%0d", pool, 2 + k3, 1 + s2));
          l.pool = pool_e'(pool);
          l.pool3 = 1'(k3);
          l.pool_s2 = 1'(s2);
          l.oh = 5 + $urandom_range(4);
          l.ow = 5 + $urandom_range(6);
          l.fmt = ($urandom_range(2) == 0) ? FMT_INT4 : FMT_INT8;
          l.first_width = 32;
          l.split_tile = 1;
          run_layer(finish_layer(l), ($urandom_range(1) == 0) ? 1 : 0, 0);
        end
      end
    end

    l = base_layer("split band residual pool");
    l.oh = 9;
    l.ow = 10;
    l.c_out = 64;
    l.first_width = 32;
    l.split_tile = 1;
    l.res_en = 1'b1;
    l.pool = POOL_AVG;
    l.pool3 = 1'b1;
    run_layer(finish_layer(l), 0, 0);

    // Sub-band restarts with residual, each needing a fresh residual position
    for (int i = 0; i < 6; i++) begin
      l = random_layer($sformatf("split residual %0d", i));
      l.fmt = (i % 2 == 1) ? FMT_INT4 : FMT_INT8;
      l.res_en = 1'b1;
      l.first_width = 32;
      l.split_tile = 1 + $urandom_range(1);
      l.c_out = 17 + $urandom_range(60);
      l.oh = 3 + $urandom_range(6);
      l.ow = 7 + $urandom_range(9);
      run_layer(finish_layer(l), 0, 0);
    end

    // Residual term rounding up into saturation on a saturated value
    l = base_layer("residual saturation edge");
    l.res_en = 1'b1;
    l.res_mult = 32'h55555555;
    l.res_shift = 1;
    l.res_zp = $signed($urandom_range(250)) - 128;
    l.zp = 0;
    run_layer(finish_layer(l), 2, 0);

    // Widest pooled row and a single channel
    l = base_layer("pool 256 columns");
    l.oh = 3;
    l.ow = 256;
    l.c_out = 5;
    l.pool = POOL_AVG;
    l.pool3 = 1'b1;
    l.res_en = 1'b1;
    run_layer(finish_layer(l), 0, 0);

    l = base_layer("one channel");
    l.c_out = 1;
    l.fmt = FMT_INT4;
    run_layer(finish_layer(l), 0, 0);

    // Throughput without backpressure
    l = base_layer("throughput int8");
    l.oh = 28;
    l.ow = 28;
    l.c_out = 64;
    l.first_width = 32;
    l.min_rate = 95;
    run_layer(finish_layer(l), 0, 0);

    l = base_layer("throughput int4");
    l.fmt = FMT_INT4;
    l.oh = 14;
    l.ow = 28;
    l.c_out = 96;
    l.first_width = 32;
    l.min_rate = 95;
    run_layer(finish_layer(l), 0, 0);

    l = base_layer("throughput int8 residual");
    l.res_en = 1'b1;
    l.oh = 14;
    l.ow = 28;
    l.c_out = 64;
    l.first_width = 32;
    l.min_rate = 90;
    run_layer(finish_layer(l), 0, 0);

    l = base_layer("throughput int32");
    l.fmt = FMT_INT32;
    l.oh = 7;
    l.ow = 28;
    l.c_out = 64;
    l.first_width = 32;
    l.min_rate = 24;
    run_layer(finish_layer(l), 0, 0);

    // Two layers at a boundary with different settings: pooling on one, residual or INT32 on the other
    for (int i = 0; i < 12; i++) begin
      layer_t a;
      layer_t b;
      rd_ready_pct  = (i < 4) ? 100 : 40 + $urandom_range(60);
      wr_ready_pct  = (i < 4) ? 100 : 40 + $urandom_range(60);
      pix_valid_pct = (i < 4) ? 100 : 50 + $urandom_range(50);
      grant_pct     = (i < 4) ? 100 : 30 + $urandom_range(70);
      a = random_layer($sformatf("pair %0d first", i));
      b = random_layer($sformatf("pair %0d second", i));
      a.pool = pool_e'(1 + $urandom_range(1));
      a.fmt = ($urandom_range(1) == 0) ? FMT_INT8 : FMT_INT4;
      if (i % 2 == 0) begin
        b.fmt = FMT_INT32;
      end else begin
        b.fmt = FMT_INT8;
        b.res_en = 1'b1;
        b.pool = POOL_NONE;
      end
      if (i >= 8) begin
        layer_t t;
        t = a;
        a = b;
        b = t;
      end
      run_pair(finish_layer(a), finish_layer(b), $sformatf("pair %0d", i), 1'b0);
    end
    grant_pct = 100;

    // The second layer pooled and restarted from its first tile while the first is written
    for (int i = 0; i < 4; i++) begin
      layer_t a;
      layer_t b;
      a = random_layer($sformatf("restart %0d first", i));
      b = random_layer($sformatf("restart %0d second", i));
      a.pool = pool_e'(1 + $urandom_range(1));
      b.pool = pool_e'(1 + $urandom_range(1));
      b.fmt = FMT_INT8;
      b.first_width = 32;
      b.c_out = 1 + $urandom_range(31);
      b.split_tile = 0;
      b.oh = 6 + $urandom_range(4);
      run_pair(finish_layer(a), finish_layer(b), $sformatf("restart %0d", i), 1'b1);
    end

    // Abort and reset in mid-layer, each followed by a full layer
    rd_ready_pct  = 70;
    wr_ready_pct  = 70;
    pix_valid_pct = 80;
    for (int i = 0; i < 4; i++) begin
      l = random_layer($sformatf("abort %0d", i));
      run_layer(l, 0, 1);
      l = random_layer($sformatf("after abort %0d", i));
      run_layer(l, 0, 0);
      l = random_layer($sformatf("reset %0d", i));
      run_layer(l, 0, 2);
      l = random_layer($sformatf("after reset %0d", i));
      run_layer(l, 0, 0);
    end

    // Aborts that meet poisoned residual or parameter responses, each followed by a full layer
    for (int i = 0; i < 12; i++) begin
      rd_ready_pct  = (i < 4) ? 100 : 30 + $urandom_range(70);
      wr_ready_pct  = 50 + $urandom_range(50);
      pix_valid_pct = 60 + $urandom_range(40);
      l = random_layer($sformatf("poison abort %0d", i));
      l.fmt = (i % 3 == 2) ? FMT_INT4 : FMT_INT8;
      l.res_en = (i % 4 != 3);
      run_layer(finish_layer(l), 0, 4);
      l = random_layer($sformatf("after poison abort %0d", i));
      run_layer(l, 0, 0);
    end
    $display("coverage: %0d of 12 aborts met a poisoned response", abort_met);
    check(abort_met >= 10, "aborts met poisoned responses");

    // Frequent block changes under heavy write backpressure
    for (int i = 0; i < 8; i++) begin
      rd_ready_pct = 30 + $urandom_range(70);
      wr_ready_pct = 5 + $urandom_range(25);
      pix_valid_pct = 100;
      l = random_layer($sformatf("block change %0d", i));
      l.fmt = (i % 2 == 1) ? FMT_INT4 : FMT_INT8;
      l.c_out = 65 + $urandom_range(MAX_CHANNELS - 65);
      l.oh = 2 + $urandom_range(2);
      l.ow = 2 + $urandom_range(3);
      l.pool = POOL_NONE;
      run_layer(finish_layer(l), 0, 0);
    end

    // Poisoned parameter and residual reads
    for (int i = 0; i < 4; i++) begin
      l = random_layer($sformatf("poison %0d", i));
      run_layer(l, 0, 3);
    end

    // Random layers under random backpressure
    for (int i = 0; i < 40; i++) begin
      rd_ready_pct = 20 + $urandom_range(80);
      wr_ready_pct = 20 + $urandom_range(80);
      pix_valid_pct = 30 + $urandom_range(70);
      grant_pct = 30 + $urandom_range(70);
      l = random_layer($sformatf("random %0d", i));
      run_layer(l, ($urandom_range(3) == 0) ? 1 : 0, 0);
    end

    // Require the residual position recomputation to have been exercised
    $display("coverage: %0d residual positions recomputed after a sub-band restart", jumps_seen);
    check(jumps_seen > 0, "sub-band restart with residual exercised");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
