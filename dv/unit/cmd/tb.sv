// Command processor unit testbench

module tb;
  import chw_pkg::*;

  parameter bit ENABLE_TRIPLE = 1'b1;
  parameter bit ENABLE_INT4 = 1'b1;
  parameter bit ENABLE_DEPTHWISE = 1'b1;

  // The depthwise engine is not in this build, so every DWCONV is refused
  localparam bit DW_ACCEPTED = 1'b0;
  localparam int WATCHDOG_CYCLES = 3000000;
  localparam int JOB_TIMEOUT = 40000;

  // Injected fault kinds
  typedef enum int {
    INJ_NONE,
    INJ_DESC,
    INJ_FETCH,
    INJ_XFER_ERROR,
    INJ_XFER_POISON,
    INJ_COMPUTE_POISON,
    INJ_RANGE_LAYER,
    INJ_RANGE_XFER,
    INJ_UNCORRECTABLE,
    INJ_MAP_LAYER,
    INJ_MAP_XFER,
    INJ_MAP_DRAIN,
    INJ_MAP_HELD,
    INJ_MAP_MISMATCH,
    INJ_MAP_RANGE,
    INJ_RANGE_LATE
  } inject_e;

  // Descriptor fields as the specification lists them
  typedef struct {
    int unsigned opcode;
    bit          wait_flag;
    int unsigned min_mode;
    bit          int4;
    int unsigned layer_id;
    logic [39:0] mem_addr;
    int unsigned spad_addr;
    int unsigned run_bytes;
    int unsigned count1;
    int unsigned count2;
    int unsigned mem_stride1;
    int unsigned mem_stride2;
    int unsigned spad_stride1;
    int unsigned spad_stride2;
    int unsigned in_base;
    int unsigned in_h;
    int unsigned in_w;
    int unsigned in_row_pitch;
    int unsigned in_pitch;
    int unsigned c_in;
    int unsigned kh;
    int unsigned kw;
    bit          stride2;
    int unsigned pad_top;
    int unsigned pad_bottom;
    int unsigned pad_left;
    int unsigned pad_right;
    int unsigned pad_value;
    int unsigned out_h;
    int unsigned out_w;
    int unsigned c_out;
    int unsigned wgt_base;
    int unsigned wgt_pitch;
    int unsigned out_base;
    int unsigned out_pitch;
    int unsigned out_row_pitch;
    int unsigned param_base;
    int unsigned out_zp;
    int unsigned clamp_lo;
    int unsigned clamp_hi;
    int unsigned out_fmt;
    int unsigned pool;
    bit          pool3;
    bit          pool_stride2;
    bit          res_en;
    logic [31:0] spare;
  } desc_t;

  // One job as the test builds it
  typedef struct {
    job_t        job;
    inject_e     inject;
    int          inject_idx;
    logic [39:0] inject_addr;
  } job_plan_t;

  logic                          clk = 1'b0;
  logic                          rst_n = 1'b0;
  logic                          job_valid = 1'b0;
  job_t                          job_in = '0;
  logic                          job_ready;
  logic                          cpl_valid;
  completion_t                   cpl;
  logic                          enable = 1'b1;
  logic                          stop = 1'b0;
  logic                          resume = 1'b0;
  logic                          flush = 1'b0;
  logic                          idle;
  logic                          halted;
  logic                          init_done = 1'b1;
  mode_e                         floor_mode = MODE_PERF;
  mode_e                         alert_mode = MODE_TRIPLE;
  logic         [          31:0] alert_holdoff = 32'd20;
  logic                          layer_replay = 1'b0;
  logic                          rad_alert = 1'b0;
  mode_e                         eff_mode;
  logic                          job_start_evt;
  logic                          layer_start_evt;
  logic                          layer_end_evt;
  logic                          fetch_valid;
  fetch_req_t                    fetch;
  logic                          fetch_ready;
  logic                          fetch_ready_rand = 1'b0;
  logic                          beat_valid = 1'b0;
  logic         [AXI_DATA_W-1:0] beat = '0;
  logic                          beat_last = 1'b0;
  logic                          beat_error = 1'b0;
  logic                          xfer_valid;
  xfer_t                         xfer;
  logic                          xfer_ready = 1'b0;
  logic                          xfer_done = 1'b0;
  xfer_result_t                  xfer_result = '0;
  logic                          dma_stop;
  logic                          dma_idle;
  layer_cfg_t                    layer_cfg;
  logic                          layer_start;
  logic                          layer_abort;
  logic                          layer_ctx;
  logic                          layer_restart;
  logic                          restart_ctx;
  logic                          issue_done = 1'b0;
  logic                          layer_done_ctx = 1'b0;
  logic                          escalate_ctx = 1'b0;
  mode_e                         tile_mode;
  logic                          layer_done = 1'b0;
  logic                          compute_idle;
  logic                          compute_poison = 1'b0;
  logic [1:0]                    compute_poison_ctx = '0;
  logic                          range_error = 1'b0;
  spad_clients_t                 check_pending;
  bit                            pending_dma = 1'b0;
  bit                            pending_act = 1'b0;
  bit                            pending_post_wr = 1'b0;
  logic                          escalate = 1'b0;
  mode_e                         escalate_mode = MODE_PERF;
  logic                          uncorrectable = 1'b0;
  logic                          job_block = 1'b0;
  logic                          job_active;
  mode_e                         policy_mode = MODE_PERF;
  mode_state_e                   mode_state;
  logic                          issue_hold;
  logic                          mode_flush;
  logic                          chain_empty;
  logic                          map_error = 1'b0;
  logic                          st_request = 1'b0;
  logic                          st_grant;

  longint                        cycle = 0;
  int                            pass_count = 0;
  int                            fail_count = 0;

  always #5 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  chw_cmd #(
      .ENABLE_TRIPLE   (ENABLE_TRIPLE),
      .ENABLE_INT4     (ENABLE_INT4),
      .ENABLE_DEPTHWISE(ENABLE_DEPTHWISE)
  ) dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_job_valid(job_valid),
      .i_job(job_in),
      .o_job_ready(job_ready),
      .i_job_block(job_block),
      .o_job_active(job_active),
      .i_st_request(st_request),
      .o_st_grant(st_grant),
      .o_cpl_valid(cpl_valid),
      .o_cpl(cpl),
      .i_enable(enable),
      .i_stop(stop),
      .i_resume(resume),
      .i_flush(flush),
      .o_idle(idle),
      .o_halted(halted),
      .i_spad_init_done(init_done),
      .i_floor_mode(floor_mode),
      .i_alert_mode(alert_mode),
      .i_alert_holdoff(alert_holdoff),
      .i_layer_replay(layer_replay),
      .i_rad_alert_sync(rad_alert),
      .i_policy_mode(policy_mode),
      .o_eff_mode(eff_mode),
      .o_mode_state(mode_state),
      .o_job_start(job_start_evt),
      .o_layer_start_evt(layer_start_evt),
      .o_layer_end_evt(layer_end_evt),
      .o_fetch_valid(fetch_valid),
      .o_fetch(fetch),
      .i_fetch_ready(fetch_ready),
      .i_fetch_beat_valid(beat_valid),
      .i_fetch_beat(beat),
      .i_fetch_beat_last(beat_last),
      .i_fetch_beat_error(beat_error),
      .o_xfer_valid(xfer_valid),
      .o_xfer(xfer),
      .i_xfer_ready(xfer_ready),
      .i_xfer_done(xfer_done),
      .i_xfer_result(xfer_result),
      .o_dma_stop(dma_stop),
      .i_dma_idle(dma_idle),
      .o_layer_cfg(layer_cfg),
      .o_layer_start(layer_start),
      .o_layer_ctx(layer_ctx),
      .o_layer_abort(layer_abort),
      .o_layer_restart(layer_restart),
      .o_restart_ctx(restart_ctx),
      .o_tile_mode(tile_mode),
      .o_issue_hold(issue_hold),
      .o_flush(mode_flush),
      .i_chain_empty(chain_empty),
      .i_issue_done(issue_done),
      .i_layer_done(layer_done),
      .i_layer_done_ctx(layer_done_ctx),
      .i_compute_idle(compute_idle),
      .i_compute_poison(compute_poison),
      .i_poison_ctx(compute_poison_ctx),
      .i_ecc_event('{corrected: 1'b0, uncorrectable: 1'b0, lane_uncorrectable: 1'b0, range_error: range_error, addr: '0, range_addr: '0}),
      .i_check_pending(check_pending),
      .i_escalate(escalate),
      .i_escalate_ctx(escalate_ctx),
      .i_escalate_mode(escalate_mode),
      .i_uncorrectable(uncorrectable),
      .i_map_error(map_error)
  );

  // Checks
  task automatic check(input bit ok, input string what);
    if (ok) begin
      pass_count++;
    end else begin
      fail_count++;
      $error("FAIL %s", what);
    end
  endtask

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("FAIL watchdog expired");
    $display("%0d passed, %0d failed", pass_count, fail_count + 1);
    $finish;
  end

  // Descriptor memory, one 32-byte beat per entry
  logic      [255:0] memory            [logic [39:0]];
  desc_t             desc_at           [logic [39:0]];

  // Job in progress, as the test side sees it
  job_plan_t         plan_queue        [$];
  job_plan_t         cur;
  bit                cur_valid = 1'b0;
  desc_t             cur_descs         [$];
  int                next_start;
  logic      [ 39:0] fetch_error_burst;
  bit                fetch_error_seen;

  // Reference checks of a descriptor
  function automatic bit desc_valid(input desc_t d);
    int unsigned stride;
    int unsigned size;
    bit is_xfer = (d.opcode == 1 || d.opcode == 2);
    bit is_layer = (d.opcode == 3 || d.opcode == 4);
    if (!(is_xfer || is_layer)) return 1'b0;
    if (d.min_mode == 3) return 1'b0;
    if (d.int4 && !ENABLE_INT4) return 1'b0;
    if (d.opcode == 4 && !(ENABLE_DEPTHWISE && DW_ACCEPTED)) return 1'b0;
    if (is_xfer) return d.run_bytes != 0 && d.count1 != 0 && d.count2 != 0;
    stride = d.stride2 ? 2 : 1;
    if (d.kh < 1 || d.kh > 7 || d.kw < 1 || d.kw > 7) return 1'b0;
    if (d.in_h == 0 || d.in_w == 0 || d.c_in == 0 || d.c_out == 0 || d.out_h == 0 || d.out_w == 0)
      return 1'b0;
    if (d.in_h + d.pad_top + d.pad_bottom < d.kh) return 1'b0;
    if (d.in_w + d.pad_left + d.pad_right < d.kw) return 1'b0;
    if (d.out_h != (d.in_h + d.pad_top + d.pad_bottom - d.kh) / stride + 1) return 1'b0;
    if (d.out_w != (d.in_w + d.pad_left + d.pad_right - d.kw) / stride + 1) return 1'b0;
    if (d.in_base % 8 != 0 || d.in_pitch % 8 != 0 || d.in_row_pitch % 8 != 0 || d.wgt_base % 8 != 0
        || d.wgt_pitch % 8 != 0 || d.out_base % 8 != 0 || d.out_pitch % 8 != 0
        || d.out_row_pitch % 8 != 0 || d.param_base % 8 != 0)
      return 1'b0;
    if (d.out_fmt == 3 || d.pool == 3) return 1'b0;
    if (d.out_fmt == 2 && (d.pool != 0 || d.res_en)) return 1'b0;
    size = d.pool3 ? 3 : 2;
    if (d.pool != 0 && (d.out_h < size || d.out_w < size || d.out_w > 256)) return 1'b0;
    if (d.opcode == 4 && (d.kh != 3 || d.kw != 3 || d.int4 || d.c_out != d.c_in)) return 1'b0;
    return 1'b1;
  endfunction

  // Pack a descriptor into its 16 words
  function automatic logic [511:0] pack(input desc_t d);
    logic [31:0] w[16];
    logic [511:0] bits;
    foreach (w[i]) w[i] = '0;
    w[0] = {16'(d.layer_id), 8'(d.spare), d.int4, 2'(d.min_mode), d.wait_flag, 4'(d.opcode)};
    if (d.opcode == 1 || d.opcode == 2) begin
      w[1]  = d.mem_addr[31:0];
      w[2]  = {d.spare[23:0], d.mem_addr[39:32]};
      w[3]  = {d.spare[11:0], 20'(d.spad_addr)};
      w[4]  = {d.spare[11:0], 20'(d.run_bytes)};
      w[5]  = {16'(d.count2), 16'(d.count1)};
      w[6]  = d.mem_stride1;
      w[7]  = d.mem_stride2;
      w[8]  = {12'd0, 20'(d.spad_stride1)};
      w[9]  = {12'd0, 20'(d.spad_stride2)};
      w[15] = d.spare;
    end else begin
      w[1] = 32'(d.in_base);
      w[2] = {6'd0, 10'(d.in_w), 6'd0, 10'(d.in_h)};
      w[3] = 32'(d.in_row_pitch);
      w[4] = {4'd0, 12'(d.c_in), 16'(d.in_pitch)};
      w[5] = {
        8'd0,
        8'(d.pad_value),
        2'(d.pad_right),
        2'(d.pad_left),
        2'(d.pad_bottom),
        2'(d.pad_top),
        1'b0,
        d.stride2,
        3'(d.kw),
        3'(d.kh)
      };
      w[6] = {6'd0, 10'(d.out_w), 6'd0, 10'(d.out_h)};
      w[7] = 32'(d.c_out);
      w[8] = 32'(d.wgt_base);
      w[9] = 32'(d.wgt_pitch);
      w[10] = 32'(d.out_base);
      w[11] = 32'(d.out_pitch);
      w[12] = 32'(d.out_row_pitch);
      w[13] = 32'(d.param_base);
      w[14] = {
        1'b0,
        d.res_en,
        d.pool_stride2,
        d.pool3,
        2'(d.pool),
        2'(d.out_fmt),
        8'(d.clamp_hi),
        8'(d.clamp_lo),
        8'(d.out_zp)
      };
      w[15] = d.spare;
    end
    foreach (w[i]) bits[32*i+:32] = w[i];
    return bits;
  endfunction

  function automatic xfer_t expect_xfer(input desc_t d);
    xfer_t x;
    x.store        = (d.opcode == 2);
    x.mem_addr     = d.mem_addr;
    x.spad_addr    = 20'(d.spad_addr);
    x.run_bytes    = 20'(d.run_bytes);
    x.count1       = 16'(d.count1);
    x.count2       = 16'(d.count2);
    x.mem_stride1  = d.mem_stride1;
    x.mem_stride2  = d.mem_stride2;
    x.spad_stride1 = 20'(d.spad_stride1);
    x.spad_stride2 = 20'(d.spad_stride2);
    return x;
  endfunction

  function automatic mode_e build_mode(input int unsigned mode);
    if (mode >= 2) return ENABLE_TRIPLE ? MODE_TRIPLE : MODE_DUAL;
    return mode_e'(mode);
  endfunction

  function automatic layer_cfg_t expect_layer(input desc_t d);
    layer_cfg_t c;
    c.depthwise     = (d.opcode == 4);
    c.int4          = d.int4;
    c.min_mode      = build_mode(d.min_mode);
    c.layer_id      = 16'(d.layer_id);
    c.in_base       = 20'(d.in_base);
    c.in_h          = 10'(d.in_h);
    c.in_w          = 10'(d.in_w);
    c.in_row_pitch  = 20'(d.in_row_pitch);
    c.in_pitch      = 16'(d.in_pitch);
    c.c_in          = 12'(d.c_in);
    c.kh            = 3'(d.kh);
    c.kw            = 3'(d.kw);
    c.stride2       = d.stride2;
    c.pad_top       = 2'(d.pad_top);
    c.pad_bottom    = 2'(d.pad_bottom);
    c.pad_left      = 2'(d.pad_left);
    c.pad_right     = 2'(d.pad_right);
    c.pad_value     = 8'(d.pad_value);
    c.out_h         = 10'(d.out_h);
    c.out_w         = 10'(d.out_w);
    c.c_out         = 12'(d.c_out);
    c.wgt_base      = 20'(d.wgt_base);
    c.wgt_pitch     = 20'(d.wgt_pitch);
    c.out_base      = 20'(d.out_base);
    c.out_pitch     = 16'(d.out_pitch);
    c.out_row_pitch = 20'(d.out_row_pitch);
    c.param_base    = 20'(d.param_base);
    c.out_zp        = 8'(d.out_zp);
    c.clamp_lo      = 8'(d.clamp_lo);
    c.clamp_hi      = 8'(d.clamp_hi);
    c.out_fmt       = out_fmt_e'(d.out_fmt);
    c.pool          = pool_e'(d.pool);
    c.pool3         = d.pool3;
    c.pool_stride2  = d.pool_stride2;
    c.res_en        = d.res_en;
    return c;
  endfunction

  // Random valid descriptors
  function automatic desc_t rand_xfer(input bit store);
    desc_t d;
    d              = '{default: 0};
    d.opcode       = store ? 2 : 1;
    d.wait_flag    = ($urandom_range(0, 3) == 0);
    d.min_mode     = $urandom_range(0, 2);
    d.layer_id     = $urandom_range(0, 65535);
    d.mem_addr     = {8'($urandom), 32'($urandom)};
    d.spad_addr    = $urandom_range(0, 20'hFFFFF);
    d.run_bytes    = $urandom_range(1, 20'hFFFFF);
    d.count1       = $urandom_range(1, 65535);
    d.count2       = $urandom_range(1, 65535);
    d.mem_stride1  = $urandom;
    d.mem_stride2  = $urandom;
    d.spad_stride1 = $urandom_range(0, 20'hFFFFF);
    d.spad_stride2 = $urandom_range(0, 20'hFFFFF);
    d.spare        = $urandom;
    return d;
  endfunction

  function automatic desc_t rand_conv();
    desc_t d;
    int unsigned stride;
    d = '{default: 0};
    d.opcode = 3;
    d.wait_flag = ($urandom_range(0, 3) == 0);
    d.min_mode = $urandom_range(0, 2);
    d.int4 = ENABLE_INT4 && ($urandom_range(0, 3) == 0);
    d.layer_id = $urandom_range(0, 65535);
    d.kh = $urandom_range(1, 7);
    d.kw = $urandom_range(1, 7);
    d.stride2 = $urandom_range(0, 1);
    d.pad_top = $urandom_range(0, 3);
    d.pad_bottom = $urandom_range(0, 3);
    d.pad_left = $urandom_range(0, 3);
    d.pad_right = $urandom_range(0, 3);
    d.in_h = $urandom_range((d.kh > d.pad_top + d.pad_bottom) ? d.kh - d.pad_top - d.pad_bottom : 1,
                            1017);
    d.in_w = $urandom_range((d.kw > d.pad_left + d.pad_right) ? d.kw - d.pad_left - d.pad_right : 1,
                            1017);
    stride = d.stride2 ? 2 : 1;
    d.out_h = (d.in_h + d.pad_top + d.pad_bottom - d.kh) / stride + 1;
    d.out_w = (d.in_w + d.pad_left + d.pad_right - d.kw) / stride + 1;
    d.c_in = $urandom_range(1, 4095);
    d.c_out = $urandom_range(1, 4095);
    d.in_base = 8 * $urandom_range(0, 131071);
    d.in_row_pitch = 8 * $urandom_range(0, 131071);
    d.in_pitch = 8 * $urandom_range(0, 8191);
    d.wgt_base = 8 * $urandom_range(0, 131071);
    d.wgt_pitch = 8 * $urandom_range(0, 131071);
    d.out_base = 8 * $urandom_range(0, 131071);
    d.out_pitch = 8 * $urandom_range(0, 8191);
    d.out_row_pitch = 8 * $urandom_range(0, 131071);
    d.param_base = 8 * $urandom_range(0, 131071);
    d.pad_value = $urandom_range(0, 255);
    d.out_zp = $urandom_range(0, 255);
    d.clamp_lo = $urandom_range(0, 255);
    d.clamp_hi = $urandom_range(0, 255);
    d.out_fmt = $urandom_range(0, 2);
    d.pool = (d.out_fmt == 2) ? 0 : $urandom_range(0, 2);
    d.pool3 = $urandom_range(0, 1);
    d.pool_stride2 = $urandom_range(0, 1);
    d.res_en = (d.out_fmt != 2) && $urandom_range(0, 1);
    if (d.pool != 0 && (d.out_h < (d.pool3 ? 3 : 2) || d.out_w < (d.pool3 ? 3 : 2) || d.out_w > 256)) begin
      d.pool = 0;
    end
    d.spare = $urandom;
    return d;
  endfunction

  localparam int NUM_RULES = 40;

  // Break one validation rule of a valid descriptor
  function automatic desc_t break_rule(input int rule);
    desc_t d;
    d = (rule >= 5 && rule <= 7) ? rand_xfer($urandom_range(0, 1)) : rand_conv();
    case (rule)
      0:  d.opcode = 0;
      1:  d.opcode = $urandom_range(5, 15);
      2:  d.min_mode = 3;
      3: begin
        d.int4 = 1'b1;
        if (ENABLE_INT4) d.opcode = 4;
      end
      4:  d.opcode = 4;
      5:  d.run_bytes = 0;
      6:  d.count1 = 0;
      7:  d.count2 = 0;
      8:  d.kh = 0;
      9:  d.kw = 0;
      10: d.in_h = 0;
      11: d.in_w = 0;
      12: d.c_in = 0;
      13: d.c_out = 0;
      14: d.out_h = 0;
      15: d.out_w = 0;
      16: begin
        d.kh = 7;
        d.pad_top = 1;
        d.pad_bottom = 2;
        d.in_h = $urandom_range(1, 3);
        d.out_h = 1;
      end
      17: begin
        d.kw = 6;
        d.pad_left = 0;
        d.pad_right = 0;
        d.in_w = $urandom_range(1, 5);
        d.out_w = 1;
      end
      18: d.out_h = (d.out_h == 1023) ? d.out_h - 1 : d.out_h + 1;
      19: d.out_w = (d.out_w > 1) ? d.out_w - 1 : d.out_w + 1;
      20: d.in_base += $urandom_range(1, 7);
      21: d.in_pitch = (d.in_pitch & 16'hFFF8) + $urandom_range(1, 7);
      22: d.in_row_pitch += $urandom_range(1, 7);
      23: d.wgt_base += $urandom_range(1, 7);
      24: d.wgt_pitch += $urandom_range(1, 7);
      25: d.out_base += $urandom_range(1, 7);
      26: d.out_pitch = (d.out_pitch & 16'hFFF8) + $urandom_range(1, 7);
      27: d.out_row_pitch += $urandom_range(1, 7);
      28: d.param_base += $urandom_range(1, 7);
      29: d.out_fmt = 3;
      30: d.pool = 3;
      31: begin
        d.out_fmt = 2;
        d.res_en = 1'b0;
        d.pool = $urandom_range(1, 2);
      end
      32: begin
        d.out_fmt = 2;
        d.pool = 0;
        d.res_en = 1'b1;
      end
      33: begin
        d.out_fmt = 0;
        d.pool = 1;
        d.pool3 = 1'b1;
        d.kh = 3;
        d.stride2 = 0;
        d.pad_top = 0;
        d.pad_bottom = 0;
        d.in_h = $urandom_range(3, 4);
        d.out_h = d.in_h - 2;
      end
      34: begin
        d.out_fmt = 1;
        d.pool = 2;
        d.pool3 = 1'b0;
        d.kw = 2;
        d.stride2 = 0;
        d.pad_left = 0;
        d.pad_right = 0;
        d.in_w = 2;
        d.out_w = 1;
      end
      35: begin
        d.out_fmt = 0;
        d.pool = 1;
        d.kw = 1;
        d.stride2 = 0;
        d.pad_left = 0;
        d.pad_right = 0;
        d.in_w = $urandom_range(257, 1000);
        d.out_w = d.in_w;
      end
      36: begin
        d.opcode = 4;
        d.kh = 5;
      end
      37: begin
        d.opcode = 4;
        d.c_out  = d.c_in + 1;
      end
      38: begin
        d.opcode = 4;
        d.int4   = 1'b1;
      end
      default: begin
        d.min_mode = 3;
        d.opcode   = 2;
      end
    endcase
    return d;
  endfunction

  // Place a job in memory
  function automatic logic [39:0] place_job(input desc_t descs[$], input bit near_page_end);
    logic [39:0] base;
    base = {8'($urandom), 32'($urandom)} & 40'hFF_FFFF_F000;
    if (near_page_end) base += 40'h1000 - 64 * $urandom_range(1, 5);
    else base += 64 * $urandom_range(0, 63);
    foreach (descs[i]) begin
      logic [511:0] bits = pack(descs[i]);
      logic [ 39:0] addr = base + 64 * i;
      memory[addr] = bits[255:0];
      memory[addr+32] = bits[511:256];
      desc_at[addr] = descs[i];
    end
    return base;
  endfunction

  // Expected completion of the current job
  function automatic completion_t expect_cpl();
    completion_t c;
    c.id = cur.job.id;
    c.fail_addr = '0;
    c.desc_index = 16'(cur.inject_idx);
    case (cur.inject)
      INJ_NONE: begin
        c.status = STATUS_OK;
        c.desc_index = 16'(cur.job.count - 1);
      end
      INJ_DESC: begin
        c.status = STATUS_DESC_ERROR;
        c.fail_addr = cur.job.desc_addr + 64 * cur.inject_idx;
      end
      INJ_FETCH: begin
        c.status = STATUS_BUS_ERROR;
        c.fail_addr = fetch_error_burst;
      end
      INJ_XFER_ERROR: begin
        c.status = STATUS_BUS_ERROR;
        c.fail_addr = cur.inject_addr;
      end
      INJ_XFER_POISON: begin
        c.status = STATUS_POISON;
        c.fail_addr = cur.inject_addr;
      end
      INJ_COMPUTE_POISON: c.status = STATUS_POISON;
      INJ_UNCORRECTABLE, INJ_MAP_MISMATCH: c.status = STATUS_MISMATCH;
      INJ_MAP_LAYER, INJ_MAP_XFER, INJ_MAP_DRAIN, INJ_MAP_HELD: c.status = STATUS_MAP_ERROR;
      default: c.status = STATUS_RANGE_ERROR;
    endcase
    return c;
  endfunction

  // DMA behaviour: descriptor reads
  typedef struct {
    logic [39:0] addr;
    int          beats;
  } fetch_rec_t;

  fetch_rec_t fetch_queue                [$];
  int         first_reads = 0;
  bit         ahead_error = 1'b0;
  int         reset_gen = 0;
  bit         first_fetch_pending = 1'b0;
  int         fetch_outstanding_beats;
  int         fetch_min_latency = 2;
  int         fetch_max_latency = 20;
  int         fetch_ready_pct = 70;

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_queue.delete();
    end else if (fetch_valid && fetch_ready) begin
      fetch_rec_t r;
      r.addr  = fetch.addr;
      r.beats = int'(fetch.beats_m1) + 1;
      check(r.beats % 2 == 0 && r.beats <= 16 && r.addr[5:0] == 0, "fetch request shape");
      check((r.addr & 40'hFFF) + 32 * r.beats <= 4096, "fetch request inside one 4 KiB page");
      fetch_queue.push_back(r);
      check(job_start_evt == (first_fetch_pending || (job_valid && job_ready)),
            "job start event with the job's first descriptor read");
      if ((cur_valid && r.addr == cur.job.desc_addr)
          || (!cur_valid && job_valid && r.addr == job_in.desc_addr))
        first_reads++;
      first_fetch_pending = 1'b0;
    end
  end

  // Drive ready and beats on the falling edge. A read taken under stop is issued, and counts as
  // outstanding, only once stop clears.
  logic stop_q = 1'b0;
  bit   fetch_issued = 1'b0;
  always @(posedge clk) stop_q <= stop;

  initial begin
    forever begin
      @(negedge clk);
      fetch_ready_rand = ($urandom_range(1, 100) <= fetch_ready_pct);
      if (fetch_queue.size() == 0 || !rst_n) begin
        beat_valid   = 1'b0;
        fetch_issued = 1'b0;
        continue;
      end
      begin
        automatic fetch_rec_t r = fetch_queue[0];
        automatic int gen = reset_gen;
        while (stop && rst_n && gen == reset_gen) begin
          beat_valid = 1'b0;
          @(negedge clk);
          fetch_ready_rand = ($urandom_range(1, 100) <= fetch_ready_pct);
        end
        fetch_issued = rst_n && gen == reset_gen;
        repeat ($urandom_range(
            fetch_min_latency, fetch_max_latency
        )) begin
          beat_valid = 1'b0;
          @(negedge clk);
          fetch_ready_rand = ($urandom_range(1, 100) <= fetch_ready_pct);
        end
        for (int b = 0; b < r.beats; b++) begin
          automatic logic [39:0] addr = r.addr + 32 * b;
          automatic logic [39:0] desc_addr = {addr[39:6], 6'd0};
          if (!rst_n || gen != reset_gen) break;
          beat_valid = 1'b1;
          beat = memory.exists(addr) ? memory[addr] : {8{$urandom}};
          beat_last = (b == r.beats - 1);
          beat_error = (cur_valid && cur.inject == INJ_FETCH
                        && desc_addr == cur.job.desc_addr + 64 * cur.inject_idx)
                     || (ahead_error && !cur_valid && job_valid && desc_addr == job_in.desc_addr);
          if (beat_error && !fetch_error_seen) begin
            fetch_error_seen  = 1'b1;
            fetch_error_burst = r.addr;
          end
          @(negedge clk);
          fetch_ready_rand = ($urandom_range(1, 100) <= fetch_ready_pct);
          while ($urandom_range(
              0, 3
          ) == 0 && b < r.beats - 1 && rst_n) begin
            beat_valid = 1'b0;
            @(negedge clk);
          end
        end
        beat_valid   = 1'b0;
        beat_last    = 1'b0;
        beat_error   = 1'b0;
        fetch_issued = 1'b0;
        if (rst_n && gen == reset_gen) void'(fetch_queue.pop_front());
      end
    end
  end

  // DMA behaviour: transfers
  bit xfer_busy_m = 1'b0;
  int xfer_left;
  int xfer_idx_m;
  int xfer_min_len = 3;
  int xfer_max_len = 60;

  always @(negedge clk) begin
    if (!rst_n) begin
      xfer_busy_m = 1'b0;
      xfer_ready  = 1'b0;
      xfer_done   = 1'b0;
      pending_dma = 1'b0;
    end else begin
      xfer_done   = 1'b0;
      xfer_result = '0;
      if (xfer_busy_m && !stop) begin
        if (xfer_left == 0) begin
          xfer_done   = 1'b1;
          xfer_busy_m = 1'b0;
          if (cur.inject == INJ_XFER_ERROR && xfer_idx_m == cur.inject_idx) begin
            xfer_result.error = 1'b1;
            xfer_result.resp  = 2'b10;
            xfer_result.addr  = cur.inject_addr;
          end
          if (cur.inject == INJ_XFER_POISON && xfer_idx_m == cur.inject_idx) begin
            xfer_result.poison = 1'b1;
            xfer_result.addr   = cur.inject_addr;
          end
        end else begin
          xfer_left--;
        end
      end
      xfer_ready  = !xfer_busy_m && ($urandom_range(0, 2) != 0);
      pending_dma = xfer_busy_m && ($urandom_range(0, 1) != 0);
    end
  end

  assign check_pending = '{
          dma: pending_dma,
          act: pending_act,
          wgt: 1'b0,
          post_rd: 1'b0,
          depthwise: 1'b0,
          post_wr: pending_post_wr
      };

  // The DMA takes descriptor reads under stop too. Its idle follows the bus alone under stop.
  assign fetch_ready = fetch_ready_rand;

  assign dma_idle = (stop ? !fetch_issued : (fetch_queue.size() == 0)) && (!xfer_busy_m || stop)
                  && !beat_valid;

  // Map error level of the array
  bit map_drop = 1'b0;
  bit map_drain_arm = 1'b0;
  int map_drain_seen = 0;

  // Compute behaviour: up to two layers in flight, oldest first. A layer issues its tiles for
  // issue_left cycles and is written left cycles after its start, never before the layer ahead
  // of it. The issue-done level of the newest layer is driven only while overlap_on is set.
  typedef struct {
    bit ctx;
    int idx;
    int left;
    int issue_left;
    int inject_at;
    bit injected;
  } flight_t;

  flight_t flight[$];
  bit layer_run_m = 1'b0;

  // Range error of a layer's last write, range_late_lag cycles after its done
  int range_late_lag = 0;
  bit range_late_armed = 1'b0;
  int range_late_left = 0;

  // Range checks still to report: writes of a layer up to three cycles after its done, reads
  // while layers run, transfer accesses before their done, and a test's hold
  int post_pending_left = 0;
  bit hold_pending = 1'b0;

  // The command processor ends a written layer END_DELAY cycles after its done, once the range
  // check of the layer's last write has reported. written_m is high from the done to the end.
  localparam int END_DELAY = SPAD_CHECK_LATENCY - 2;
  logic [END_DELAY-1:0] done_line = '0;
  logic layer_end_m;
  logic written_m;
  assign layer_end_m = done_line[END_DELAY-1];
  assign written_m   = layer_done || (done_line != '0);

  // A test can ask for the oldest layer's write in the next cycle of REGROUP
  bit done_at_regroup = 1'b0;
  int regroup_dones = 0;
  int layer_left;
  int layer_tail = 0;
  int layer_idx_m;
  int layer_min_len = 4;
  int layer_max_len = 80;
  int escalate_pct = 0;
  bit force_escalate = 1'b0;
  mode_e force_escalate_mode = MODE_TRIPLE;
  longint escalate_cycle = -1;
  mode_e escalate_cycle_mode = MODE_TRIPLE;
  bit overlap_on = 1'b0;
  int issue_pct_min = 30;
  int issue_pct_max = 90;
  int escalate_older_pct = 50;
  int newer_poison_count = 0;

  // Add a started layer to the flight
  function automatic void flight_push(input bit ctx, input int idx);
    flight_t f;
    f.ctx = ctx;
    f.idx = idx;
    f.left = $urandom_range(layer_min_len, layer_max_len);
    f.issue_left = (f.left * $urandom_range(issue_pct_min, issue_pct_max)) / 100;
    f.inject_at = $urandom_range(1, f.left - 1);
    f.injected = 1'b0;
    flight.push_back(f);
    layer_run_m = 1'b1;
    if (flight.size() == 1) begin
      layer_left = f.left;
      layer_idx_m = idx;
    end
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      flight.delete();
      layer_run_m = 1'b0;
      layer_tail = 0;
      done_line = '0;
      range_late_armed = 1'b0;
      post_pending_left = 0;
      pending_act = 1'b0;
      pending_post_wr = 1'b0;
      layer_done = 1'b0;
      compute_poison = 1'b0;
      compute_poison_ctx = '0;
      range_error = 1'b0;
      issue_done = 1'b0;
      map_error = 1'b0;
      map_drop = 1'b0;
      map_drain_arm = 1'b0;
    end else begin
      done_line = {done_line[END_DELAY-2:0], layer_done};
      layer_done = 1'b0;
      compute_poison = 1'b0;
      compute_poison_ctx = '0;
      range_error = 1'b0;
      uncorrectable = 1'b0;
      escalate = 1'b0;
      if (layer_tail > 0) layer_tail--;

      // Raise the map error in the job's drain, and drop it after the completion record
      if (map_drain_arm && layer_tail > 0) begin
        map_error = 1'b1;
        map_drain_arm = 1'b0;
        map_drain_seen++;
      end
      if (map_drop) begin
        map_error = 1'b0;
        map_drop = 1'b0;
      end
      if (layer_run_m) begin
        escalate_ctx = flight[0].ctx;
        if (flight.size() == 2 && $urandom_range(0, 99) >= escalate_older_pct) begin
          escalate_ctx = flight[1].ctx;
        end
      end
      if (layer_run_m && escalate_pct > 0 && $urandom_range(0, 99) < escalate_pct) begin
        escalate = 1'b1;
        escalate_mode = mode_e'($urandom_range(1, 2));
      end
      if (layer_run_m && force_escalate) begin
        escalate = 1'b1;
        escalate_mode = force_escalate_mode;
        force_escalate = 1'b0;
      end
      if (layer_run_m && cycle == escalate_cycle) begin
        escalate = 1'b1;
        escalate_mode = escalate_cycle_mode;
      end

      // Write the oldest layer in a cycle of REGROUP where a test asks for it
      if (done_at_regroup && layer_run_m && mode_state == MST_REGROUP) begin
        flight[0].left = 0;
        done_at_regroup = 1'b0;
        regroup_dones++;
      end

      // Step every layer in flight, and write the oldest one once its time is up
      foreach (flight[k]) begin
        if (flight[k].issue_left > 0) flight[k].issue_left--;
        if (flight[k].left > 0) flight[k].left--;
      end
      // A fault injected into a layer comes before its write. An uncorrectable tile or a poisoned
      // read may also come from the newer layer, with its own context.
      if (layer_run_m) begin
        layer_left = flight[0].left;
        if (cur.inject != INJ_NONE && flight[0].idx == cur.inject_idx && !flight[0].injected
            && flight[0].left <= flight[0].inject_at) begin
          compute_poison = (cur.inject == INJ_COMPUTE_POISON);
          range_error = (cur.inject inside {INJ_RANGE_LAYER, INJ_MAP_RANGE});
          uncorrectable = (cur.inject inside {INJ_UNCORRECTABLE, INJ_MAP_MISMATCH});
          if (cur.inject inside {INJ_MAP_LAYER, INJ_MAP_MISMATCH, INJ_MAP_RANGE}) map_error = 1'b1;
          if (uncorrectable) escalate_ctx = flight[0].ctx;
          if (compute_poison) compute_poison_ctx[flight[0].ctx] = 1'b1;
          flight[0].injected = 1'b1;
        end else if (flight.size() == 2
                     && (cur.inject == INJ_UNCORRECTABLE || cur.inject == INJ_COMPUTE_POISON)
                     && flight[1].idx == cur.inject_idx && !flight[1].injected
                     && flight[1].left <= flight[1].inject_at) begin
          uncorrectable = (cur.inject == INJ_UNCORRECTABLE);
          compute_poison = (cur.inject == INJ_COMPUTE_POISON);
          if (uncorrectable) escalate_ctx = flight[1].ctx;
          if (compute_poison) begin
            compute_poison_ctx[flight[1].ctx] = 1'b1;
            newer_poison_count++;
          end
          flight[1].injected = 1'b1;
        end else if (flight[0].left == 0) begin
          layer_done = 1'b1;
          layer_done_ctx = flight[0].ctx;
          post_pending_left = $urandom_range(0, END_DELAY - 1);
          if (cur.inject == INJ_RANGE_LATE && flight[0].idx == cur.inject_idx) begin
            range_late_armed = 1'b1;
            range_late_left  = range_late_lag;
          end
          if (cur.inject == INJ_MAP_DRAIN && flight[0].idx == cur.inject_idx && flight.size() == 1)
          begin
            map_drain_arm = 1'b1;
          end
          void'(flight.pop_front());
          layer_tail = map_drain_arm ? 4 : $urandom_range(0, 4);
          if (flight.size() > 0) begin
            layer_left = flight[0].left;
            layer_idx_m = flight[0].idx;
          end
        end
        layer_run_m = (flight.size() > 0);
      end
      issue_done = overlap_on && layer_run_m && (flight[$].issue_left == 0) && !take_back;
      if (range_late_armed) begin
        if (range_late_left == 0) begin
          range_error = 1'b1;
          range_late_armed = 1'b0;
        end else begin
          range_late_left--;
        end
      end
      pending_post_wr = layer_done || (post_pending_left > 0) || (layer_run_m && $urandom_range(0, 1));
      if (!layer_done && post_pending_left > 0) post_pending_left--;
      pending_act = hold_pending || (layer_run_m && $urandom_range(0, 1));
      if (xfer_busy_m && cur.inject == INJ_RANGE_XFER && xfer_idx_m == cur.inject_idx && !layer_run_m
          && !written_m && layer_tail == 0 && xfer_left == 1) begin
        range_error = 1'b1;
      end
      if (xfer_busy_m && cur.inject == INJ_MAP_XFER && xfer_idx_m == cur.inject_idx && !layer_run_m
          && !written_m && layer_tail == 0 && xfer_left == 2) begin
        map_error = 1'b1;
      end
    end
  end

  assign compute_idle = !layer_run_m && (layer_tail == 0);

  // Chain lanes of the feeders: busy while tiles issue, empty a random time after the hold
  // rises, or kept busy while a test stalls the drain
  bit chain_busy = 1'b0;
  bit hold_q = 1'b0;
  bit drain_stall = 1'b0;
  int drain_left = 0;
  int drain_max = 30;

  // Last tiles of the layer in flight taken back in QUIESCE, as a depthwise cancel does
  bit take_back = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      chain_busy <= 1'b0;
      hold_q     <= 1'b0;
    end else begin
      hold_q <= issue_hold;
      if (issue_hold) begin
        if (!hold_q) drain_left = $urandom_range(0, drain_max);
        if (!drain_stall) begin
          if (drain_left == 0) chain_busy <= 1'b0;
          else drain_left--;
        end
      end else if (layer_run_m) begin
        if ($urandom_range(0, 3) != 0) chain_busy <= 1'b1;
      end else begin
        chain_busy <= 1'b0;
      end
    end
  end

  assign chain_empty = !chain_busy && !drain_stall;

  // Layer replay and overlap bookkeeping
  bit         replay_pending = 1'b0;
  bit         last_ctx_m = 1'b0;
  int         layers_in_job = 0;
  bit         issue_done_q = 1'b0;
  mode_e      tile_mode_q = MODE_PERF;
  int         overlap_starts = 0;
  int         overlap_change_starts = 0;
  mode_e      replay_mode = MODE_PERF;
  layer_cfg_t last_layer_cfg;
  int         replays_seen = 0;

  // Monitor of starts, order, WAIT and overlap
  int overlap_cycles;
  int wait_starts;
  int layer_starts;
  int xfer_starts;
  bit xfer_valid_q = 1'b0;
  bit in_job = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      xfer_valid_q <= 1'b0;
    end else begin
      xfer_valid_q <= xfer_valid && !(xfer_valid && xfer_ready);
      if (xfer_valid && !xfer_valid_q) begin
        if (next_start >= cur_descs.size()) begin
          check(1'b0, "transfer started beyond the job");
        end else begin
          automatic desc_t d = cur_descs[next_start];
          check(d.opcode == 1 || d.opcode == 2, $sformatf(
                "descriptor %0d started as a transfer", next_start));
          check(xfer == expect_xfer(d), $sformatf("transfer %0d fields", next_start));
          if (d.wait_flag) begin
            check(!layer_run_m && !xfer_busy_m, "WAIT transfer started after all earlier finished");
            wait_starts++;
          end
          check(!stop_q, "no transfer started while stopped");
          xfer_idx_m = next_start;
          next_start++;
          xfer_starts++;
        end
      end
      if (xfer_valid && xfer_ready) begin
        check(!xfer_busy_m, "one transfer at a time");
        xfer_busy_m = 1'b1;
        xfer_left   = $urandom_range(xfer_min_len, xfer_max_len);
      end
      if (layer_restart) begin
        check(layer_replay, "a restart only with LAYER_REPLAY");
        check(!layer_abort && !layer_start, "a restart aborts and starts nothing");
        check(layer_run_m && restart_ctx == flight[$].ctx, "a restart names the newest layer");
        check(tile_mode >= tile_mode_q && mode_state == MST_REGROUP && mode_flush, $sformatf(
              "replay in REGROUP with the flush, in mode %0d, at least %0d", tile_mode, tile_mode_q));
        replays_seen++;
        if (layer_run_m) begin
          flight[$].left = $urandom_range(layer_min_len, layer_max_len);
          flight[$].issue_left = (flight[$].left * $urandom_range(issue_pct_min, issue_pct_max)) / 100;
          flight[$].inject_at = $urandom_range(1, flight[$].left - 1);
          if (flight.size() == 1) layer_left = flight[0].left;
        end
      end
      if (layer_start) begin
        last_layer_cfg = layer_cfg;
        check(layer_start_evt, "layer start event with every start");
        if (next_start >= cur_descs.size()) begin
          check(1'b0, "layer started beyond the job");
        end else begin
          automatic desc_t d = cur_descs[next_start];
          mode_e expected_mode;
          check(d.opcode == 3, $sformatf("descriptor %0d started as a layer", next_start));
          check(layer_cfg == expect_layer(d), $sformatf("layer %0d configuration", next_start));
          check(layer_ctx == ((layers_in_job == 0) ? 1'b0 : !last_ctx_m), $sformatf(
                "layer %0d in context %0d, contexts alternate from 0", next_start, layer_ctx));
          // A layer written in this cycle, or not yet ended, is still in flight for the start,
          // which was decided in the cycle before
          if (layer_run_m || written_m) begin
            check(flight.size() <= 1, "at most two layers in flight");
            check(overlap_on && issue_done_q, "a layer starts beside another only after its last issue");
            check(!d.wait_flag, "a WAIT layer starts with nothing in flight");
            check(tile_mode >= tile_mode_q, "no tile mode fall while a layer is in flight");
            if (tile_mode != tile_mode_q) begin
              check(mode_state == MST_REGROUP && mode_flush,
                    "an overlapped start in a new mode comes after DRAIN with the flush");
              overlap_change_starts++;
            end else begin
              overlap_starts++;
            end
          end
          if (d.wait_flag) begin
            check(!xfer_busy_m && !xfer_valid_q, "WAIT layer started after all earlier finished");
            wait_starts++;
          end
          check(!stop_q, "no layer started while stopped");
          expected_mode = mode_max(mode_max(build_mode(floor_mode), alert_level_m),
                                   mode_max(build_mode(d.min_mode), build_mode(policy_mode)));
          if (alert_steady && !layer_run_m && !written_m)
            check(tile_mode == expected_mode, $sformatf(
                  "tile mode %0d expected %0d (replay %0d esc %0d rad %0d floor %0d min %0d)",
                  tile_mode,
                  expected_mode,
                  layer_replay,
                  escalate_pct,
                  rad_alert,
                  floor_mode,
                  d.min_mode
                  ));
          if (alert_steady && (layer_run_m || written_m))
            check(tile_mode >= expected_mode, $sformatf(
                  "overlapped tile mode %0d at least %0d", tile_mode, expected_mode));
          flight_push(layer_ctx, next_start);
          last_ctx_m = layer_ctx;
          layers_in_job++;
          next_start++;
          layer_starts++;
        end
      end
      if (layer_abort) begin
        check(layer_run_m || written_m, "abort only for a running layer");
        check(cur.inject != INJ_NONE, "a layer of a clean job is never aborted");
        flight.delete();
        layer_run_m = 1'b0;
        layer_tail  = $urandom_range(1, 8);
      end
      issue_done_q = issue_done;
      tile_mode_q  = tile_mode;
      if (layer_run_m && xfer_busy_m) overlap_cycles++;
      if (layer_end_evt && !layer_done) check(1'b0, "layer end event only with done");
      if (cur.inject == INJ_NONE && layer_end_evt != (layer_done && flight.size() == 0))
        check(1'b0, "layer end event with the done of the newest layer");
      if (dma_stop != stop) check(1'b0, "DMA stop follows stop");
    end
  end

  // Reference mode state machine, from the state table of the specification. It checks every
  // cycle of the layers of clean jobs. A layer start of a job with an injected fault turns it
  // off until the next clean layer starts.
  bit          model_on = 1'b0;
  bit          layer_run_ref = 1'b0;
  mode_state_e state_ref = MST_RUN;
  mode_e       tile_mode_m = MODE_PERF;
  mode_e       fault_level_m = MODE_PERF;
  mode_e       layer_min_m = MODE_PERF;
  bit          hold_ref = 1'b0;
  bit          flush_ref = 1'b0;
  bit          replay_ref = 1'b0;
  int          mode_checks = 0;
  int          flush_count = 0;
  mode_e       fault_q1 = MODE_PERF;
  mode_e       fault_q2 = MODE_PERF;
  int          visits       [5];
  int          moves        [5] [5];
  mode_state_e state_q = MST_RUN;

  function automatic mode_e mode_target(input bit with_escalate);
    mode_e t;
    t = mode_max(mode_max(build_mode(floor_mode), alert_level_m),
                 mode_max(mode_max(layer_min_m, build_mode(policy_mode)), fault_level_m));
    if (with_escalate && escalate) t = mode_max(t, build_mode(escalate_mode));
    return t;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      model_on      = 1'b0;
      layer_run_ref = 1'b0;
      state_ref     = MST_RUN;
      hold_ref      = 1'b0;
      flush_ref     = 1'b0;
      state_q       = MST_RUN;
    end else begin
      bit          active;
      bit          rise;
      mode_e       previous_tile_mode;
      mode_e       target;
      mode_state_e next;

      // Take the events that the model cannot foresee
      if (layer_start) begin
        model_on      = cur_valid && (cur.inject == INJ_NONE) && !overlap_on;
        state_ref     = MST_RUN;
        hold_ref      = 1'b0;
        flush_ref     = 1'b0;
        layer_run_ref = 1'b1;
        tile_mode_m   = tile_mode;
        if (layer_start_evt) begin
          fault_level_m = MODE_PERF;
          layer_min_m   = layer_cfg.min_mode;
          fault_q1      = MODE_PERF;
          fault_q2      = MODE_PERF;
        end
      end
      if (layer_abort) begin
        state_ref     = MST_RUN;
        hold_ref      = 1'b0;
        layer_run_ref = 1'b0;
      end
      active = layer_run_ref;

      // Compare the design with the model
      if (model_on) begin
        check(mode_state == state_ref, $sformatf(
              "mode state %0d, expected %0d", mode_state, state_ref));
        check(issue_hold == (hold_ref || (escalate && active)), $sformatf(
              "issue hold %0b in state %0d, expected %0b", issue_hold, mode_state,
              hold_ref || (escalate && active)));
        check(mode_flush == flush_ref, $sformatf(
              "flush %0b in state %0d, expected %0b", mode_flush, mode_state, flush_ref));
        check(layer_restart == (flush_ref && replay_ref && !written_m), $sformatf(
              "restart %0b in state %0d, expected %0b", layer_restart, mode_state,
              flush_ref && replay_ref && !written_m));
        check(tile_mode == tile_mode_m, $sformatf(
              "tile mode %0d in state %0d, expected %0d", tile_mode, mode_state, tile_mode_m));
        if (layer_run_ref)
          check(eff_mode >= fault_q2, $sformatf(
                "effective mode %0d below the fault level %0d", eff_mode, fault_q2));
        mode_checks++;
      end
      if (mode_flush) flush_count++;
      visits[int'(mode_state)]++;
      moves[int'(state_q)][int'(mode_state)]++;
      state_q = mode_state;
      check(mode_state == MST_RUN || !halted, "mode state RUN while halted");

      // Step the model
      target = mode_target(active);
      rise   = layer_run_ref && (target > tile_mode_m);
      next   = state_ref;
      flush_ref = 1'b0;
      previous_tile_mode = tile_mode_m;
      case (state_ref)
        MST_RUN: if (rise) next = MST_QUIESCE;
        MST_QUIESCE: next = MST_DRAIN;
        MST_DRAIN: begin
          if (chain_empty) begin
            next        = MST_REGROUP;
            flush_ref   = 1'b1;
            replay_ref  = layer_replay;
            tile_mode_m = mode_max(tile_mode_m, target);
          end
        end
        MST_REGROUP: next = MST_RESUME;
        MST_RESUME: next = rise ? MST_QUIESCE : MST_RUN;
        default: next = MST_RUN;
      endcase
      if (layer_run_ref && layer_end_m) begin
        next          = MST_RUN;
        flush_ref     = 1'b0;
        layer_run_ref = 1'b0;
        tile_mode_m   = previous_tile_mode;
      end
      hold_ref = (next inside {MST_QUIESCE, MST_DRAIN, MST_REGROUP})
               || (next == MST_RESUME && state_ref == MST_REGROUP && rise);
      state_ref = next;

      fault_q2 = fault_q1;
      fault_q1 = fault_level_m;
      if (escalate && active) begin
        fault_level_m = mode_max(fault_level_m, build_mode(escalate_mode));
        fault_q1      = fault_level_m;
      end
    end
  end

  // Reference alert level
  int    alert_left_m = 0;
  mode_e alert_level_m = MODE_PERF;
  bit    alert_steady = 1'b1;
  int    alert_quiet = 0;

  always @(posedge clk) begin
    if (rad_alert) alert_left_m <= int'(alert_holdoff);
    else if (alert_left_m > 0) alert_left_m <= alert_left_m - 1;
    if (rad_alert || alert_left_m > 0) alert_level_m <= build_mode(alert_mode);
    else alert_level_m <= MODE_PERF;
  end

  // Job feeding, acting as the control interface
  always @(negedge clk) begin
    if (!rst_n) begin
      job_valid = 1'b0;
    end else begin
      job_valid = (plan_queue.size() > 0);
      if (job_valid) job_in = plan_queue[0].job;
    end
  end

  // Completions
  spad_clients_t pending_q = '0;
  completion_t cpl_seen         [$];
  completion_t cpl_expected     [$];
  int          job_start_events;

  always @(posedge clk) begin
    // Job active from the take to the completion record, and no take while blocked
    if (rst_n) begin
      check(job_active == ((job_valid && job_ready) || cur_valid), $sformatf(
            "job active %0b, take %0b, job running %0b", job_active, job_valid && job_ready,
            cur_valid));
      if (job_block) check(!job_ready, "no job taken while blocked");
    end
    if (rst_n && job_start_evt) job_start_events++;
    if (rst_n && cpl_valid) check(pending_q == '0, "no completion while a range check is pending");
    pending_q = check_pending;
    if (rst_n && cpl_valid) begin
      completion_t expected;
      check(cur_valid, "completion only for a running job");
      expected = expect_cpl();
      check(cpl == expected, $sformatf(
            "job %0d completion status %0d index %0d addr 0x%010h, expected %0d %0d 0x%010h",
            cpl.id,
            cpl.status,
            cpl.desc_index,
            cpl.fail_addr,
            expected.status,
            expected.desc_index,
            expected.fail_addr
            ));
      if (cur.inject == INJ_NONE)
        check(next_start == cur.job.count, "every descriptor of an OK job started");
      cpl_seen.push_back(cpl);
      if (cur.inject inside {INJ_MAP_LAYER, INJ_MAP_XFER, INJ_MAP_DRAIN, INJ_MAP_HELD,
                             INJ_MAP_MISMATCH, INJ_MAP_RANGE})
        map_drop = 1'b1;
      cur_valid = 1'b0;
    end

    // Take a job after any completion in the same cycle
    if (rst_n && job_valid && job_ready) begin
      check(!cur_valid, "one job at a time");
      cur = plan_queue.pop_front();
      cur_valid = 1'b1;
      cur_descs.delete();
      for (int i = 0; i < cur.job.count; i++) cur_descs.push_back(desc_at[cur.job.desc_addr+64*i]);
      next_start = 0;
      layers_in_job = 0;
      fetch_error_seen = 1'b0;
      first_fetch_pending = !job_start_evt;
    end
  end

  // Build a job plan from descriptors and an injected fault
  task automatic add_job(input desc_t descs[$], input inject_e inject, input int inject_idx,
                         input bit near_page_end);
    job_plan_t p;
    p.job.desc_addr = place_job(descs, near_page_end);
    p.job.count = 16'(descs.size());
    p.job.id = 8'($urandom);
    p.inject = inject;
    p.inject_idx = inject_idx;
    p.inject_addr = {8'($urandom), 32'($urandom)};
    plan_queue.push_back(p);
  endtask

  // Wait for every planned job to complete, resuming after each abort
  task automatic run_jobs(input int resume_delay_max = 20);
    int start_count = cpl_seen.size();
    int planned = plan_queue.size() + (cur_valid ? 1 : 0);
    int waited = 0;
    while (cpl_seen.size() < start_count + planned) begin
      @(posedge clk);
      waited++;
      if (waited > JOB_TIMEOUT * planned) begin
        check(1'b0, "jobs finished in time");
        return;
      end
      if (cpl_valid && cpl.status != STATUS_OK) begin
        @(posedge clk);
        check(halted, "halted after an abort");
        repeat ($urandom_range(
            0, resume_delay_max
        )) begin
          @(posedge clk);
          check(halted && !job_ready, "no job taken while halted");
        end
        @(negedge clk);
        resume = 1'b1;
        @(negedge clk);
        resume = 1'b0;
        check(!halted, "resume leaves the halt");
      end
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    reset_gen++;
    repeat (3) @(negedge clk);
    plan_queue.delete();
    cur_valid = 1'b0;
    replay_pending = 1'b0;
    rst_n = 1'b1;
  endtask

  // Random chain of transfers and layers
  task automatic rand_chain(input int length, output desc_t descs[$]);
    descs.delete();
    for (int i = 0; i < length; i++) begin
      case ($urandom_range(
          0, 2
      ))
        0: descs.push_back(rand_xfer(1'b0));
        1: descs.push_back(rand_xfer(1'b1));
        default: descs.push_back(rand_conv());
      endcase
    end
  endtask

  // Tests
  task automatic test_opcodes();
    desc_t descs[$];
    $display("test: chains of every opcode");
    for (int j = 0; j < 12; j++) begin
      rand_chain($urandom_range(1, 12), descs);
      add_job(descs, INJ_NONE, 0, j % 3 == 0);
    end
    run_jobs();
    check(layer_starts > 0 && xfer_starts > 0, "both kinds ran");
    check(job_start_events == cpl_seen.size(), "one job start event per job");
  endtask

  task automatic test_overlap_and_wait();
    desc_t descs[$];
    int overlap_before = overlap_cycles;
    $display("test: transfer and layer overlap, WAIT flag");
    layer_min_len = 60;
    layer_max_len = 120;
    xfer_min_len  = 20;
    xfer_max_len  = 40;
    for (int j = 0; j < 4; j++) begin
      descs.delete();
      for (int i = 0; i < 8; i++) begin
        desc_t d = (i % 2 == 0) ? rand_conv() : rand_xfer(i % 4 == 1);
        d.wait_flag = 1'b0;
        descs.push_back(d);
      end
      add_job(descs, INJ_NONE, 0, 1'b0);
    end
    run_jobs();
    check(overlap_cycles > overlap_before, $sformatf(
          "a transfer ran beside a layer (%0d cycles)", overlap_cycles - overlap_before));

    overlap_before = overlap_cycles;
    for (int j = 0; j < 4; j++) begin
      descs.delete();
      for (int i = 0; i < 8; i++) begin
        desc_t d = (i % 2 == 0) ? rand_conv() : rand_xfer(1'b0);
        d.wait_flag = 1'b1;
        descs.push_back(d);
      end
      add_job(descs, INJ_NONE, 0, 1'b0);
    end
    run_jobs();
    check(overlap_cycles == overlap_before, "no overlap when every descriptor waits");
    layer_min_len = 4;
    layer_max_len = 80;
    xfer_min_len  = 3;
    xfer_max_len  = 60;
  endtask

  task automatic test_validation();
    desc_t descs[$];
    $display("test: every validation rule");
    for (int rule = 0; rule < NUM_RULES; rule++) begin
      for (int rep = 0; rep < 2; rep++) begin
        desc_t bad = break_rule(rule);
        int at;
        if (rule == 3 && ENABLE_INT4 && !(ENABLE_DEPTHWISE && DW_ACCEPTED)) bad.opcode = 4;
        if (desc_valid(bad)) begin
          $display("rule %0d left the descriptor valid in this build", rule);
          continue;
        end
        rand_chain($urandom_range(0, 4), descs);
        at = descs.size();
        descs.push_back(bad);
        descs.push_back(rand_conv());
        add_job(descs, INJ_DESC, at, 1'b0);
      end
    end
    run_jobs(3);

    // Valid descriptors near the limits are accepted
    for (int j = 0; j < 6; j++) begin
      desc_t d = rand_conv();
      d.kh = 7;
      d.kw = 7;
      d.pad_top = 0;
      d.pad_bottom = 0;
      d.pad_left = 3;
      d.pad_right = 3;
      d.in_h = 7;
      d.in_w = 1;
      d.stride2 = j % 2;
      d.out_h = 1;
      d.out_w = d.stride2 ? 1 : 1;
      d.pool = 0;
      if (j >= 2) begin
        d.kw = 1;
        d.pad_left = 0;
        d.pad_right = 0;
        d.stride2 = 0;
        d.in_w = 256;
        d.out_w = 256;
        d.out_fmt = 0;
        d.pool = 1 + j % 2;
        d.pool3 = j % 2;
        d.in_h = 7 + 2;
        d.out_h = 3;
      end
      check(desc_valid(d), "limit case is valid");
      descs.delete();
      descs.push_back(d);
      add_job(descs, INJ_NONE, 0, 1'b0);
    end
    run_jobs();
  endtask

  task automatic test_aborts();
    desc_t descs[$];
    $display("test: every abort cause");
    for (int rep = 0; rep < 6; rep++) begin
      int at;

      // Fetch beat error
      rand_chain($urandom_range(2, 10), descs);
      add_job(descs, INJ_FETCH, $urandom_range(0, descs.size() - 1), rep % 2);

      // Transfer bus error and poison
      begin
        desc_t tail[$];
        rand_chain($urandom_range(1, 6), descs);
        at = descs.size();
        descs.push_back(rand_xfer(rep % 2));
        rand_chain($urandom_range(0, 4), tail);
        descs = {descs, tail};
      end
      add_job(descs, (rep % 2) ? INJ_XFER_POISON : INJ_XFER_ERROR, at, 1'b0);

      // Compute poison and range error in a layer
      for (int k = 0; k < 2; k++) begin
        desc_t tail[$];
        rand_chain($urandom_range(0, 5), descs);
        at = descs.size();
        descs.push_back(rand_conv());
        rand_chain($urandom_range(0, 4), tail);
        descs = {descs, tail};
        add_job(descs, k ? INJ_RANGE_LAYER : INJ_COMPUTE_POISON, at, 1'b0);
      end

      // Range error during a transfer with no layer running
      descs.delete();
      descs.push_back(rand_xfer(1'b0));
      descs[0].wait_flag = 1'b1;
      descs.push_back(rand_conv());
      descs[1].wait_flag = 1'b1;
      add_job(descs, INJ_RANGE_XFER, 0, 1'b0);
    end
    run_jobs();
  endtask

  task automatic test_flush_and_halt();
    desc_t descs[$];
    $display("test: halt, resume and flush");

    // Flush pulses leave a running job alone
    rand_chain(6, descs);
    add_job(descs, INJ_NONE, 0, 1'b0);
    fork
      run_jobs();
      begin
        repeat (30) @(negedge clk);
        flush = 1'b1;
        @(negedge clk);
        flush = 1'b0;
      end
    join

    // An aborted job halts; queued jobs are removed by a flush, and resume takes the next one
    rand_chain(4, descs);
    descs[0] = rand_xfer(1'b1);
    add_job(descs, INJ_XFER_ERROR, 0, 1'b0);
    descs[0] = rand_xfer(1'b0);
    add_job(descs, INJ_NONE, 0, 1'b0);
    begin
      int waited = 0;
      while (!halted && waited < JOB_TIMEOUT) begin
        @(posedge clk);
        waited++;
      end
    end
    check(halted, "halted after the transfer error");
    @(negedge clk);
    flush = 1'b1;
    plan_queue.delete();
    @(negedge clk);
    flush = 1'b0;
    repeat (10) @(posedge clk);
    check(halted && !job_ready, "still halted after the flush");
    @(negedge clk);
    resume = 1'b1;
    @(negedge clk);
    resume = 1'b0;
    repeat (2) @(posedge clk);
    check(!halted && job_ready, "taking jobs after resume");

    // Resume while not halted does nothing
    @(negedge clk);
    resume = 1'b1;
    @(negedge clk);
    resume = 1'b0;
    check(!halted && job_ready, "resume without halt has no effect");
    rand_chain(3, descs);
    add_job(descs, INJ_NONE, 0, 1'b0);
    run_jobs();
  endtask

  task automatic test_stop();
    desc_t descs[$];
    $display("test: stop, idle, clear stop");
    for (int rep = 0; rep < 6; rep++) begin
      int waited = 0;
      int layers_before;
      rand_chain(10, descs);
      add_job(descs, INJ_NONE, 0, 1'b0);
      repeat ($urandom_range(5, 150)) @(negedge clk);
      stop = 1'b1;

      // A start decided in the cycle before the stop still shows
      repeat (3) @(posedge clk);
      while (!idle && waited < JOB_TIMEOUT) begin
        @(posedge clk);
        waited++;
      end
      check(idle, "idle under stop");
      check(dma_idle && compute_idle && !fetch_issued, "idle means nothing in flight");
      layers_before = layer_starts;
      repeat ($urandom_range(
          5, 40
      )) begin
        @(posedge clk);
        check(idle && !layer_start && !(xfer_valid && !xfer_valid_q), $sformatf(
              "nothing starts under stop (idle %0d dma %0d compute %0d fetchq %0d start %0d xfer %0d/%0d beat %0d)",
              idle,
              dma_idle,
              compute_idle,
              fetch_queue.size(),
              layer_start,
              xfer_valid,
              xfer_valid_q,
              beat_valid
              ));
      end
      @(negedge clk);
      stop = 1'b0;
      run_jobs();
    end

    // Stop while idle between jobs holds the next job
    @(negedge clk);
    stop = 1'b1;
    rand_chain(2, descs);
    add_job(descs, INJ_NONE, 0, 1'b0);
    repeat (20) @(posedge clk);
    check(!cur_valid && idle, "no job taken under stop");
    @(negedge clk);
    stop = 1'b0;
    run_jobs();

    // Disable holds jobs back, and a running job finishes
    rand_chain(4, descs);
    add_job(descs, INJ_NONE, 0, 1'b0);
    repeat (10) @(posedge clk);
    @(negedge clk);
    enable = 1'b0;
    rand_chain(2, descs);
    add_job(descs, INJ_NONE, 0, 1'b0);
    repeat (3000) begin
      @(posedge clk);
      if (!cur_valid) break;
    end
    repeat (20) @(posedge clk);
    check(!cur_valid && plan_queue.size() == 1, "no job taken while disabled");
    @(negedge clk);
    enable = 1'b1;
    run_jobs();
  endtask

  task automatic test_modes();
    desc_t descs[$];
    int high_cycles;
    int elevated;
    $display("test: effective and tile modes");

    // Floor and minimum mode
    for (int f = 0; f < 3; f++) begin
      floor_mode = mode_e'(f);
      repeat (4) @(posedge clk);
      check(eff_mode == build_mode(f), $sformatf("effective mode with floor %0d", f));
      descs.delete();
      for (int i = 0; i < 6; i++) descs.push_back(rand_conv());
      add_job(descs, INJ_NONE, 0, 1'b0);
      run_jobs();
    end
    floor_mode = MODE_PERF;

    // Alert level lasts the hold-off after the alert falls
    for (int rep = 0; rep < 4; rep++) begin
      alert_mode = mode_e'($urandom_range(1, 2));
      alert_holdoff = $urandom_range(0, 50);
      high_cycles = $urandom_range(1, 30);
      elevated = 0;
      fork
        begin
          @(negedge clk);
          rad_alert = 1'b1;
          repeat (high_cycles) @(negedge clk);
          rad_alert = 1'b0;
        end
        begin
          repeat (high_cycles + alert_holdoff + 20) begin
            @(posedge clk);
            elevated += int'(eff_mode != MODE_PERF);
          end
        end
      join
      check(elevated == high_cycles + int'(alert_holdoff), $sformatf(
            "alert level for %0d cycles, expected %0d", elevated, high_cycles + alert_holdoff));
    end

    // Layers started under a steady alert use the alert mode
    alert_mode = MODE_TRIPLE;
    alert_holdoff = 32'd5;
    @(negedge clk);
    rad_alert = 1'b1;
    repeat (6) @(posedge clk);
    descs.delete();
    for (int i = 0; i < 4; i++) descs.push_back(rand_conv());
    add_job(descs, INJ_NONE, 0, 1'b0);
    run_jobs();
    @(negedge clk);
    rad_alert = 1'b0;

    // Alert toggling while layers run; the tile mode is checked only under a steady alert
    alert_steady = 1'b0;
    fork
      begin
        for (int j = 0; j < 3; j++) begin
          descs.delete();
          for (int i = 0; i < 6; i++) descs.push_back(rand_conv());
          add_job(descs, INJ_NONE, 0, 1'b0);
        end
        run_jobs();
      end
      begin
        repeat (12) begin
          repeat ($urandom_range(10, 200)) @(negedge clk);
          rad_alert = !rad_alert;
        end
        rad_alert = 1'b0;
      end
    join
    repeat (50) @(posedge clk);
    alert_steady = 1'b1;
  endtask

  // Plain convolution layers of the lowest minimum mode
  task automatic plain_layers(input int count, output desc_t descs[$]);
    descs.delete();
    for (int i = 0; i < count; i++) begin
      desc_t d;
      d = rand_conv();
      d.min_mode = 0;
      descs.push_back(d);
    end
  endtask

  // Wait for the start of the n-th new layer from now
  task automatic wait_layers(input int n);
    int seen = 0;
    while (seen < n) begin
      @(posedge clk);
      if (layer_start && layer_start_evt) seen++;
    end
  endtask

  task automatic test_live_modes();
    desc_t descs[$];
    int    latency;
    int    replays_before;
    $display("test: live mode rises, alert hold-off, fall at layer start, layer replay");
    layer_min_len = 300;
    layer_max_len = 400;
    floor_mode    = MODE_PERF;
    alert_mode    = MODE_TRIPLE;
    alert_holdoff = 32'd10;

    // Alert inside a layer raises the tile mode in REGROUP after the drain, and the mode holds to
    // the end
    plain_layers(2, descs);
    add_job(descs, INJ_NONE, 0, 1'b0);
    fork
      run_jobs();
      begin
        wait_layers(1);
        repeat (40) @(posedge clk);
        check(tile_mode == MODE_PERF, "layer starts in PERF");
        @(negedge clk);
        rad_alert = 1'b1;
        latency   = 0;
        while (tile_mode != build_mode(
            2
        ) && latency < 100) begin
          @(negedge clk);
          latency++;
        end
        check(mode_state == MST_REGROUP, "tile mode rises in REGROUP");
        check(latency >= 4 && latency <= drain_max + 6, $sformatf(
              "alert to tile mode in %0d cycles, expected 4 to %0d", latency, drain_max + 6));
        repeat (5) @(negedge clk);
        rad_alert = 1'b0;
        repeat (int'(alert_holdoff) + 20) @(negedge clk);
        check(layer_run_m && tile_mode == build_mode(2),
              "tile mode holds after the alert level falls");
        check(eff_mode == MODE_PERF, "effective mode falls after the hold-off");
        wait_layers(1);
        check(tile_mode == MODE_PERF, "fall applied at the next layer start");
      end
    join

    // Floor rise inside a layer, then a fall that waits for the next layer
    plain_layers(2, descs);
    add_job(descs, INJ_NONE, 0, 1'b0);
    fork
      run_jobs();
      begin
        wait_layers(1);
        repeat (30) @(negedge clk);
        floor_mode = MODE_DUAL;
        latency = 0;
        while (tile_mode != build_mode(1) && latency < 100) begin
          @(negedge clk);
          latency++;
        end
        check(tile_mode == build_mode(1) && mode_state == MST_REGROUP,
              "floor rise taken in REGROUP");
        repeat (30) @(negedge clk);
        floor_mode = MODE_PERF;
        repeat (30) @(negedge clk);
        check(tile_mode == build_mode(1), "floor fall not taken inside the layer");
        wait_layers(1);
        check(tile_mode == MODE_PERF, "floor fall taken at the next layer start");
      end
    join

    // Layer replay on a floor rise, then on a second-attempt escalation
    layer_replay   = 1'b1;
    replays_before = replays_seen;
    plain_layers(3, descs);
    add_job(descs, INJ_NONE, 0, 1'b0);
    fork
      run_jobs();
      begin
        wait_layers(2);
        repeat (50) @(negedge clk);
        floor_mode = MODE_DUAL;
        latency = 0;
        while (!replay_pending && replays_seen == replays_before && latency < 100) begin
          @(posedge clk);
          latency++;
        end
        check(replay_pending || replays_seen > replays_before, "layer aborted for a replay");
        while (replays_seen == replays_before) @(negedge clk);
        check(tile_mode == build_mode(1), "replay runs in the new mode");
        floor_mode = MODE_PERF;
        wait_layers(1);
        check(tile_mode == MODE_PERF, "next layer after a replay starts in the lower mode");
        repeat (50) @(negedge clk);
        force_escalate_mode = MODE_TRIPLE;
        force_escalate = 1'b1;
      end
    join
    check(replays_seen == replays_before + 2, $sformatf(
          "%0d layer replays, expected 2", replays_seen - replays_before));

    // Random escalations with and without layer replay
    for (int rep = 0; rep < 2; rep++) begin
      layer_replay  = (rep == 1);
      layer_min_len = 20;
      layer_max_len = 200;
      escalate_pct  = 1;
      for (int j = 0; j < 3; j++) begin
        plain_layers(4, descs);
        add_job(descs, INJ_NONE, 0, 1'b0);
      end
      run_jobs();
      escalate_pct = 0;
    end
    layer_replay = 1'b0;

    // Third failure of a tile aborts the job with MISMATCH
    $display("test: uncorrectable tile aborts the job");
    for (int j = 0; j < 4; j++) begin
      int at;
      rand_chain($urandom_range(2, 6), descs);
      at = $urandom_range(0, descs.size() - 1);
      descs[at] = rand_conv();
      add_job(descs, INJ_UNCORRECTABLE, at, 1'b0);
    end
    run_jobs();
    layer_min_len = 4;
    layer_max_len = 80;
    $display("test: tile mode checked in %0d layer cycles", mode_checks);
  endtask

  // Wait for a mode state, sampled in mid-cycle, and return its cycle
  task automatic wait_state(input mode_state_e st, input int limit, output longint at);
    int waited = 0;
    @(negedge clk);
    while (mode_state != st && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    check(mode_state == st, $sformatf("mode state %0d reached", st));
    at = cycle;
  endtask

  // Start one long clean layer and wait until it runs
  task automatic long_layer();
    desc_t descs[$];
    layer_min_len = 3000;
    layer_max_len = 3000;
    plain_layers(1, descs);
    add_job(descs, INJ_NONE, 0, 1'b0);
    wait_layers(1);
    repeat (20) @(negedge clk);
  endtask

  // Let the layer finish and restore the defaults
  task automatic end_case();
    drain_stall = 1'b0;
    run_jobs();
    floor_mode    = MODE_PERF;
    policy_mode   = MODE_PERF;
    layer_replay  = 1'b0;
    layer_min_len = 4;
    layer_max_len = 80;
  endtask

  // Events that meet the mode state machine
  task automatic test_mode_machine();
    longint at;
    longint t0;
    int flushes;
    bit hold_gap;
    mode_e high;
    $display("test: mode state machine and the events that meet it");
    high = build_mode(2);
    alert_holdoff = 32'd0;

    // Further rise during DRAIN gives one regroup to the higher mode
    fork
      long_layer();
      run_jobs();
    join_any
    drain_stall = 1'b1;
    @(negedge clk);
    floor_mode = MODE_DUAL;
    wait_state(MST_DRAIN, 10, at);
    repeat (5) @(negedge clk);
    floor_mode = high;
    repeat (5) @(negedge clk);
    check(mode_state == MST_DRAIN && issue_hold, "DRAIN holds issue while the chain is busy");
    flushes = flush_count;
    drain_stall = 1'b0;
    wait_state(MST_REGROUP, 100, at);
    check(tile_mode == high && mode_flush, "one regroup straight to the highest mode");
    repeat (20) @(negedge clk);
    check(flush_count == flushes + 1 && mode_state == MST_RUN, "a single regroup and back in RUN");
    wait fork;
    end_case();

    // Further rise seen in REGROUP keeps the hold through RESUME and regroups again
    if (ENABLE_TRIPLE) begin
      fork
        long_layer();
        run_jobs();
      join_any
      drain_stall = 1'b1;
      @(negedge clk);
      floor_mode = MODE_DUAL;
      wait_state(MST_DRAIN, 10, at);
      drain_stall = 1'b0;
      wait_state(MST_REGROUP, 100, at);
      floor_mode = MODE_TRIPLE;
      check(tile_mode == MODE_DUAL, "first regroup takes DUAL");
      @(negedge clk);
      check(mode_state == MST_RESUME && issue_hold, "RESUME keeps the hold after a rise in REGROUP");
      @(negedge clk);
      check(mode_state == MST_QUIESCE, "second QUIESCE follows at once");
      wait_state(MST_REGROUP, 100, at);
      check(tile_mode == MODE_TRIPLE, "second regroup takes TRIPLE");
      wait fork;
      end_case();

      // Further rise seen in RESUME is taken like a rise in RUN
      fork
        long_layer();
        run_jobs();
      join_any
      @(negedge clk);
      floor_mode = MODE_DUAL;
      wait_state(MST_RESUME, 100, at);
      floor_mode = MODE_TRIPLE;
      check(!issue_hold, "RESUME releases the hold");
      @(negedge clk);
      check(mode_state == MST_QUIESCE && issue_hold, "rise in RESUME starts QUIESCE");
      wait_state(MST_REGROUP, 100, at);
      check(tile_mode == MODE_TRIPLE, "regroup to TRIPLE after the rise in RESUME");
      wait fork;
      end_case();
    end

    // Escalation in RUN, QUIESCE, DRAIN, REGROUP and RESUME
    for (int where = 0; where < 5; where++) begin
      fork
        long_layer();
        run_jobs();
      join_any
      escalate_cycle_mode = high;
      if (where == 0) begin
        @(negedge clk);
        escalate_cycle = cycle + 1;
        @(negedge clk);
        #1;
        check(mode_state == MST_RUN && escalate && issue_hold, "escalation holds issue in its cycle");
        @(negedge clk);
        check(mode_state == MST_QUIESCE && issue_hold, "escalation starts QUIESCE");
      end else begin
        drain_stall = 1'b1;
        @(negedge clk);
        floor_mode = MODE_DUAL;
        wait_state(MST_QUIESCE, 10, at);
        if (where == 1) begin
          escalate_cycle = cycle;
          drain_stall = 1'b0;
        end else if (where == 2) begin
          @(negedge clk);
          escalate_cycle = cycle + 1;
          repeat (3) @(negedge clk);
          drain_stall = 1'b0;
        end else begin
          @(negedge clk);
          drain_stall = 1'b0;
          escalate_cycle = cycle + ((where == 3) ? 2 : 3);
        end
      end
      t0 = cycle;
      hold_gap = 1'b0;
      while (tile_mode != high && cycle < t0 + 200) begin
        @(negedge clk);
        if (!issue_hold && mode_state != MST_RUN) hold_gap = 1'b1;
      end
      check(tile_mode == high && mode_state == MST_REGROUP, $sformatf(
            "escalation at point %0d reaches the escalated mode in REGROUP", where));
      if (where == 3 && ENABLE_TRIPLE) begin
        check(hold_gap == 1'b0, "no issue between the escalation in REGROUP and the second regroup");
      end
      escalate_cycle = -1;
      wait fork;
      end_case();
    end

    // Layer ends during DRAIN
    layer_min_len = 60;
    layer_max_len = 60;
    begin
      desc_t descs[$];
      plain_layers(1, descs);
      add_job(descs, INJ_NONE, 0, 1'b0);
    end
    fork
      run_jobs();
      begin
        wait_layers(1);
        repeat (10) @(negedge clk);
        drain_stall = 1'b1;
        flushes = flush_count;
        floor_mode = MODE_DUAL;
        wait_state(MST_DRAIN, 10, at);
        while (!layer_end_m) @(negedge clk);
        @(negedge clk);
        check(mode_state == MST_RUN && !issue_hold, "layer end in DRAIN returns to RUN");
        check(flush_count == flushes, "no flush after the layer ended in DRAIN");
      end
    join
    end_case();

    // Layer ends in QUIESCE and in REGROUP. The done comes END_DELAY cycles ahead of the end,
    // QUIESCE one cycle after the floor rise and REGROUP two cycles after the chains empty.
    for (int where = 0; where < 2; where++) begin
      fork
        long_layer();
        run_jobs();
      join_any
      flushes = flush_count;
      drain_stall = (where == 1);
      if (where == 1) begin
        @(negedge clk);
        floor_mode = MODE_DUAL;
        wait_state(MST_DRAIN, 10, at);
      end
      @(posedge clk);
      flight[0].left = 0;
      @(negedge clk);
      #1;
      check(layer_done, "layer written");
      repeat (END_DELAY - 2) @(negedge clk);
      if (where == 0) begin
        @(negedge clk);
        floor_mode = MODE_DUAL;
      end else begin
        drain_stall = 1'b0;
        drain_left = 0;
        @(negedge clk);
      end
      @(negedge clk);
      #1;
      check(layer_end_m && mode_state == ((where == 0) ? MST_QUIESCE : MST_REGROUP), $sformatf(
            "layer ends in %s, state %0d", (where == 0) ? "QUIESCE" : "REGROUP", mode_state));
      @(negedge clk);
      check(mode_state == MST_RUN && !issue_hold, "RUN in the cycle after the layer ends");
      check(flush_count == flushes + where, "no flush after the layer ended");
      wait fork;
      end_case();
    end

    // Job abort during DRAIN
    begin
      desc_t descs[$];
      plain_layers(1, descs);
      add_job(descs, INJ_COMPUTE_POISON, 0, 1'b0);
      layer_min_len = 400;
      layer_max_len = 400;
    end
    fork
      run_jobs();
      begin
        wait_layers(1);
        drain_stall = 1'b1;
        @(negedge clk);
        flushes = flush_count;
        floor_mode = MODE_DUAL;
        wait_state(MST_DRAIN, 10, at);
        while (!layer_abort) begin
          @(negedge clk);
          check(mode_state == MST_DRAIN || layer_abort, "DRAIN lasts until the abort");
        end
        check(mode_state == MST_RUN && !issue_hold, "RUN from the cycle the abort is sent");
        check(tile_mode == MODE_PERF, "tile mode unchanged by an aborted mode change");
        repeat (30) @(negedge clk);
        check(flush_count == flushes, "no REGROUP after an abort in DRAIN");
      end
    join
    end_case();

    // Layer replay: REGROUP restarts the layer in the new mode and leaves in the next cycle
    layer_replay = 1'b1;
    fork
      long_layer();
      run_jobs();
    join_any
    @(negedge clk);
    policy_mode = MODE_DUAL;
    wait_state(MST_REGROUP, 100, at);
    check(mode_flush && tile_mode == MODE_DUAL, "replay REGROUP flushes and takes the mode");
    check(layer_restart && !layer_abort && !layer_start, "REGROUP restarts the layer alone");
    @(negedge clk);
    check(mode_state == MST_RESUME && tile_mode == MODE_DUAL, "RESUME after one cycle of REGROUP");
    check(eff_mode >= MODE_DUAL, "policy mode shows in the effective mode");
    wait fork;
    end_case();

    // Rise with no layer running
    repeat (10) @(negedge clk);
    floor_mode = MODE_DUAL;
    repeat (20) @(negedge clk);
    check(mode_state == MST_RUN && !issue_hold && !mode_flush, "no mode change without a layer");
    floor_mode = MODE_PERF;

    // Reset in each state
    for (int st = 0; st < 5; st++) begin
      fork
        long_layer();
        run_jobs();
      join_none
      while (!layer_run_m) @(negedge clk);
      repeat (10) @(negedge clk);
      if (st > 0) begin
        drain_stall = (st == 2);
        @(negedge clk);
        floor_mode = MODE_DUAL;
        wait_state(mode_state_e'(st), 200, at);
      end
      disable fork;
      rst_n = 1'b0;
      reset_gen++;
      @(negedge clk);
      check(mode_state == MST_RUN && !issue_hold && !mode_flush && tile_mode == MODE_PERF
            && !job_active, $sformatf("outputs reset in state %0d", st));
      repeat (2) @(negedge clk);
      plan_queue.delete();
      cur_valid = 1'b0;
      replay_pending = 1'b0;
      drain_stall = 1'b0;
      floor_mode = MODE_PERF;
      rst_n = 1'b1;
      @(negedge clk);
      check(mode_state == MST_RUN && !issue_hold && !job_active, "RUN in the first cycle after reset");
    end
    end_case();

    // Job block stops the next job and leaves the running one alone
    begin
      desc_t descs[$];
      plain_layers(2, descs);
      add_job(descs, INJ_NONE, 0, 1'b0);
      plain_layers(1, descs);
      add_job(descs, INJ_NONE, 0, 1'b0);
    end
    fork
      run_jobs();
      begin
        wait (cur_valid);
        @(negedge clk);
        job_block = 1'b1;
        wait (!cur_valid);
        repeat (100) @(negedge clk);
        check(!cur_valid && plan_queue.size() == 1, "blocked job waits in the queue");
        job_block = 1'b0;
      end
    join
    end_case();

    $display("test: %0d flushes; state cycles RUN %0d QUIESCE %0d DRAIN %0d REGROUP %0d RESUME %0d",
             flush_count, visits[0], visits[1], visits[2], visits[3], visits[4]);

    // Every transition of the state table, the layer end and abort exits included
    begin
      int from_state[9] = '{0, 1, 1, 2, 2, 3, 3, 4, 4};
      int to_state[9] = '{1, 2, 0, 3, 0, 4, 0, 0, 1};
      for (int k = 0; k < 9; k++) begin
        string names[5] = '{"RUN", "QUIESCE", "DRAIN", "REGROUP", "RESUME"};
        $display("test: transition %s to %s seen %0d times", names[from_state[k]],
                 names[to_state[k]], moves[from_state[k]][to_state[k]]);
        // A second rise after RESUME needs three modes
        if (ENABLE_TRIPLE || k != 8)
          check(moves[from_state[k]][to_state[k]] > 0, $sformatf(
                "transition %s to %s reached", names[from_state[k]], names[to_state[k]]));
      end
    end
  endtask

  // Wait until two layers are in flight
  task automatic wait_two_layers(input int limit, output bit seen);
    int waited = 0;
    seen = 1'b0;
    while (waited < limit && !seen) begin
      @(negedge clk);
      seen = (flight.size() == 2);
      waited++;
    end
  endtask

  // Layers that start beside the layer before them
  task automatic test_layer_overlap();
    desc_t descs[$];
    int    starts_before;
    int    change_before;
    int    replays_before;
    bit    seen;
    $display("test: overlapped layers, start rule, contexts, restarts, escalations and aborts");
    overlap_on = 1'b1;
    layer_min_len = 40;
    layer_max_len = 160;

    // Chains without WAIT overlap, and mode rises at an overlapped start pass through DRAIN
    starts_before = overlap_starts;
    change_before = overlap_change_starts;
    for (int j = 0; j < 6; j++) begin
      descs.delete();
      for (int i = 0; i < 8; i++) begin
        desc_t d = (i % 4 == 3) ? rand_xfer($urandom_range(0, 1)) : rand_conv();
        d.wait_flag = 1'b0;
        d.min_mode = (j < 2) ? 0 : $urandom_range(0, 2);
        descs.push_back(d);
      end
      add_job(descs, INJ_NONE, 0, 1'b0);
    end
    run_jobs();
    check(overlap_starts > starts_before, $sformatf(
          "%0d overlapped starts in the same mode", overlap_starts - starts_before));
    check(overlap_change_starts > change_before || !ENABLE_TRIPLE, $sformatf(
          "%0d overlapped starts behind a mode rise", overlap_change_starts - change_before));

    // Every layer with WAIT starts alone
    starts_before = overlap_starts + overlap_change_starts;
    plain_layers(6, descs);
    foreach (descs[i]) descs[i].wait_flag = 1'b1;
    add_job(descs, INJ_NONE, 0, 1'b0);
    run_jobs();
    check(overlap_starts + overlap_change_starts == starts_before, "no overlap with WAIT");

    // A restart under LAYER_REPLAY names the newest layer and aborts nothing
    layer_replay = 1'b1;
    replays_before = replays_seen;
    issue_pct_min = 20;
    issue_pct_max = 30;
    layer_min_len = 400;
    layer_max_len = 500;
    plain_layers(4, descs);
    add_job(descs, INJ_NONE, 0, 1'b0);
    fork
      run_jobs();
      begin
        wait_two_layers(5000, seen);
        check(seen, "two layers in flight");
        floor_mode = MODE_DUAL;
        while (replays_seen == replays_before && layer_run_m) @(negedge clk);
        check(replays_seen == replays_before + 1, "one restart for the rise");
        check(flight.size() == 2, "the older layer runs on beside the restarted one");
        floor_mode = MODE_PERF;
      end
    join
    layer_replay = 1'b0;

    // An escalation of the older layer lasts until that layer is written
    plain_layers(3, descs);
    add_job(descs, INJ_NONE, 0, 1'b0);
    fork
      run_jobs();
      begin
        bit older_ctx;
        wait_two_layers(5000, seen);
        check(seen, "two layers in flight");
        older_ctx = flight[0].ctx;
        escalate_older_pct = 100;
        force_escalate_mode = MODE_DUAL;
        force_escalate = 1'b1;
        @(negedge clk);
        escalate_older_pct = 50;
        repeat (3) @(negedge clk);
        check(eff_mode >= MODE_DUAL, "the older layer's fault level shows in the effective mode");
        while (flight.size() == 2) @(negedge clk);
        repeat (END_DELAY + 3) @(negedge clk);
        check(flight.size() >= 1 && flight[0].ctx != older_ctx, "the newer layer runs on");
        check(eff_mode == MODE_PERF, "the fault level ends with the older layer");
        check(tile_mode == MODE_DUAL, "the newer layer keeps its tile mode");
      end
    join

    // The layer in flight ends while the next one waits in DRAIN for its higher mode: the state
    // returns to RUN and the waiting layer starts alone in its own mode, without a flush
    issue_pct_min = 10;
    issue_pct_max = 20;
    layer_min_len = 600;
    layer_max_len = 600;
    plain_layers(2, descs);
    descs[1].min_mode = 1;
    descs[1].wait_flag = 1'b0;
    add_job(descs, INJ_NONE, 0, 1'b0);
    fork
      run_jobs();
      begin
        longint at;
        int flushes;
        wait_layers(1);
        drain_stall = 1'b1;
        flushes = flush_count;
        wait_state(MST_DRAIN, 400, at);
        check(flight.size() == 1 && issue_done, "the next layer waits in DRAIN for its mode");
        flight[0].left = 0;
        while (!layer_end_m) @(negedge clk);
        @(negedge clk);
        check(mode_state == MST_RUN && !issue_hold, "RUN once the layer in flight has ended");
        drain_stall = 1'b0;
        while (!layer_start) @(negedge clk);
        check(tile_mode == MODE_DUAL && !mode_flush && flush_count == flushes,
              "the waiting layer starts alone in its mode without a regroup");
      end
    join

    // A start that waits for a higher mode behind a layer whose last tiles are taken back in
    // QUIESCE restarts nothing under LAYER_REPLAY, and starts in RUN once they are issued again.
    // With MODE_FLOOR raised during the sequence as well, the layer in flight restarts.
    for (int rep = 0; rep < 2; rep++) begin
      layer_replay = 1'b1;
      plain_layers(2, descs);
      descs[1].min_mode = 1;
      descs[1].wait_flag = 1'b0;
      add_job(descs, INJ_NONE, 0, 1'b0);
      fork
        run_jobs();
        begin
          longint at;
          int replays;
          int flushes;
          wait_layers(1);
          replays = replays_seen;
          drain_stall = 1'b1;
          wait_state(MST_QUIESCE, 400, at);
          take_back = 1'b1;
          if (rep == 1) floor_mode = MODE_DUAL;
          wait_state(MST_DRAIN, 4, at);
          repeat (5) @(negedge clk);
          drain_stall = 1'b0;
          wait_state(MST_RESUME, 100, at);
          $display("overlap: start waiting behind taken-back tiles, floor %0d: %0d restarts",
                   floor_mode, replays_seen - replays);
          check(replays_seen == replays + rep, $sformatf(
                "%0d restarts where the sequence was entered for a waiting start (floor %0d)",
                replays_seen - replays, floor_mode));
          check(tile_mode == MODE_DUAL, "REGROUP takes the waiting start's mode");
          check(flight.size() == 1, "the waiting layer has not started");
          @(negedge clk);
          flushes = flush_count;
          take_back = 1'b0;
          while (!layer_start && layer_run_m) @(negedge clk);
          check(layer_start && mode_state == MST_RUN && flush_count == flushes,
                "the waiting layer starts in RUN once the last tiles are issued again");
          floor_mode = MODE_PERF;
        end
      join
    end
    layer_replay = 1'b0;

    // A job abort cancels both layers, also after escalations, whose fault levels it ends
    escalate_pct = 2;
    for (int j = 0; j < 6; j++) begin
      int at = $urandom_range(1, 4);
      plain_layers(6, descs);
      add_job(descs, (j % 2 == 0) ? INJ_COMPUTE_POISON : INJ_UNCORRECTABLE, at, 1'b0);
    end
    run_jobs();
    // Add poisoned jobs until one poison lands in the newer of two layers, which the random
    // points above need not reach with every seed
    for (int j = 0; j < 12 && newer_poison_count == 0; j++) begin
      plain_layers(6, descs);
      add_job(descs, INJ_COMPUTE_POISON, $urandom_range(1, 4), 1'b0);
      run_jobs();
    end
    $display("overlap: %0d poisoned reads of the newer layer in flight", newer_poison_count);
    check(newer_poison_count > 0, "a poisoned read of the newer layer in flight");
    escalate_pct = 0;
    repeat (5) @(negedge clk);
    check(eff_mode == MODE_PERF, "no fault level left after the aborts");

    // Random chains with escalations from either layer
    escalate_pct = 1;
    layer_min_len = 20;
    layer_max_len = 200;
    issue_pct_min = 10;
    issue_pct_max = 100;
    for (int rep = 0; rep < 2; rep++) begin
      layer_replay = (rep == 1);
      for (int j = 0; j < 4; j++) begin
        rand_chain($urandom_range(4, 10), descs);
        foreach (descs[i]) descs[i].wait_flag = ($urandom_range(0, 5) == 0);
        add_job(descs, INJ_NONE, 0, 1'b0);
      end
      run_jobs();
    end
    escalate_pct = 0;
    layer_replay = 1'b0;
    issue_pct_min = 30;
    issue_pct_max = 90;
    overlap_on = 1'b0;
    layer_min_len = 4;
    layer_max_len = 80;
    $display("test: %0d overlapped starts, %0d behind a mode rise", overlap_starts,
             overlap_change_starts);
  endtask

  // A restart that meets the write of the layer it names is dropped, and one that meets the write
  // of the older layer is not
  task automatic test_restart_at_write();
    desc_t descs[$];
    int    replays_before;
    int    dones_before;
    bit    seen;
    $display("test: restarts that meet the write of a layer");

    // Write the only layer in flight in the cycle of REGROUP
    layer_replay = 1'b1;
    fork
      long_layer();
      run_jobs();
    join_any
    replays_before = replays_seen;
    dones_before = regroup_dones;
    done_at_regroup = 1'b1;
    floor_mode = MODE_DUAL;
    wait fork;
    done_at_regroup = 1'b0;
    check(regroup_dones == dones_before + 1, "the only layer written in REGROUP");
    check(replays_seen == replays_before, "no restart of a layer written in REGROUP");
    end_case();

    // Write the older of two layers in the cycle of REGROUP, which restarts the newer one
    overlap_on = 1'b1;
    layer_replay = 1'b1;
    issue_pct_min = 20;
    issue_pct_max = 30;
    layer_min_len = 400;
    layer_max_len = 500;
    plain_layers(2, descs);
    descs[1].wait_flag = 1'b0;
    add_job(descs, INJ_NONE, 0, 1'b0);
    fork
      run_jobs();
      begin
        wait_two_layers(5000, seen);
        check(seen, "two layers in flight");
        replays_before = replays_seen;
        dones_before = regroup_dones;
        done_at_regroup = 1'b1;
        floor_mode = MODE_DUAL;
        while (regroup_dones == dones_before && layer_run_m) @(negedge clk);
        repeat (2) @(negedge clk);
        done_at_regroup = 1'b0;
        check(regroup_dones == dones_before + 1, "the older layer written in REGROUP");
        check(replays_seen == replays_before + 1,
              "the newer layer restarts in the cycle of the older layer's write");
        floor_mode = MODE_PERF;
      end
    join
    overlap_on = 1'b0;
    issue_pct_min = 30;
    issue_pct_max = 90;
    end_case();
  endtask

  // Descriptors of a queued job are read while a self-test pass blocks its take
  task automatic test_read_ahead();
    desc_t descs[$];
    int reads_before;
    int events_before;
    $display("test: descriptor read-ahead during a self-test pass");
    for (int rep = 0; rep < 6; rep++) begin
      rand_chain($urandom_range(1, 8), descs);
      job_block = 1'b1;
      reads_before = first_reads;
      add_job(descs, INJ_NONE, 0, rep % 2 == 1);
      events_before = job_start_events;
      repeat ($urandom_range(40, 120)) @(negedge clk);
      check(!cur_valid, "no job taken while blocked");
      check(first_reads == reads_before + 1, "first descriptors read during the pass");
      check(job_start_events == events_before, "no job start event before the take");
      if (rep == 3) begin
        // Replace the queued job, as a queue flush and a new push would
        void'(plan_queue.pop_front());
        rand_chain($urandom_range(1, 8), descs);
        add_job(descs, INJ_NONE, 0, 1'b0);
        reads_before = first_reads;
        repeat ($urandom_range(0, 60)) @(negedge clk);
        check(first_reads <= reads_before + 1, "the replaced job read at most once");
      end
      job_block = 1'b0;
      run_jobs();
      check(first_reads == reads_before + 1, $sformatf(
            "first descriptors read once (%0d reads)", first_reads - reads_before));
      check(job_start_events == events_before + 1, "one job start event for the job");
    end
  endtask

  // A read error while reading ahead is not retried during the pass, and the job reads its
  // descriptors again after the take, where the error aborts it
  task automatic test_read_ahead_error();
    desc_t descs[$];
    int reads_before;
    $display("test: read error while reading ahead");
    for (int rep = 0; rep < 2; rep++) begin
      rand_chain($urandom_range(1, 6), descs);
      job_block = 1'b1;
      ahead_error = 1'b1;
      reads_before = first_reads;
      add_job(descs, INJ_FETCH, 0, 1'b0);
      repeat (300) @(negedge clk);
      check(first_reads == reads_before + 1, $sformatf(
            "one read ahead despite its error (%0d reads)", first_reads - reads_before));
      ahead_error = 1'b0;
      job_block = 1'b0;
      run_jobs();
      check(first_reads == reads_before + 2, "the job reads its first descriptors again");
    end
  endtask

  task automatic test_reset_mid_job();
    desc_t descs[$];
    $display("test: reset in mid-job");
    for (int rep = 0; rep < 6; rep++) begin
      rand_chain(12, descs);
      add_job(descs, INJ_NONE, 0, 1'b0);
      repeat ($urandom_range(3, 400)) @(posedge clk);
      apply_reset();
      check(!cpl_valid && !halted && !fetch_valid && !xfer_valid && !layer_start,
            "quiet after reset");
      rand_chain(3, descs);
      add_job(descs, INJ_NONE, 0, 1'b0);
      run_jobs();
    end
  endtask

  // Grant of an idle array: never with a job active or the compute units busy, and no job taken
  // while it is set
  bit st_grant_q = 1'b0;
  bit grant_idle_q = 1'b0;
  int grant_rises = 0;
  bit grant_upset = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      st_grant_q   <= 1'b0;
      grant_idle_q <= 1'b0;
    end else begin
      if (st_grant && !st_grant_q && !grant_upset) begin
        check(grant_idle_q, "grant set only after a cycle with no job and idle compute units");
        grant_rises++;
      end
      if (st_grant) check(!(job_valid && job_ready) && !cur_valid, "no job while granted");
      st_grant_q   <= st_grant;
      grant_idle_q <= st_request && !job_active && compute_idle;
    end
  end

  task automatic test_grant();
    desc_t descs[$];
    int rises;
    $display("test: grant of an idle array");
    rises = grant_rises;

    // A request during a job is granted only after its completion and the compute units' drain
    plain_layers(3, descs);
    add_job(descs, INJ_NONE, 0, 1'b0);
    wait (cur_valid);
    @(negedge clk);
    st_request = 1'b1;
    while (cur_valid) begin
      @(posedge clk);
      #1;
      check(!st_grant, "no grant while the job runs");
    end
    repeat (3) @(posedge clk);
    #1;
    check(st_grant, "grant once the job has ended");

    // A job queued while granted waits for the request to fall
    plain_layers(1, descs);
    add_job(descs, INJ_NONE, 0, 1'b0);
    repeat (30) begin
      @(posedge clk);
      #1;
      check(!cur_valid && st_grant, "job held back while granted");
    end
    @(negedge clk);
    st_request = 1'b0;
    @(posedge clk);
    #1;
    check(!st_grant, "grant falls with the request");
    run_jobs();

    // Busy compute units without a job hold the grant back
    @(negedge clk);
    layer_tail = 12;
    st_request = 1'b1;
    #1;
    check(!compute_idle, "compute units made busy");
    while (!compute_idle) begin
      @(posedge clk);
      #1;
      check(!st_grant || compute_idle, "no grant while the compute units are busy");
    end
    repeat (2) @(posedge clk);
    #1;
    check(st_grant, "grant once the compute units are idle");
    @(negedge clk);
    st_request = 1'b0;
    repeat (2) @(posedge clk);
    check(grant_rises == rises + 2, $sformatf("two grants, %0d seen", grant_rises - rises));

`ifndef VERILATOR
    // A grant lost to an upset returns in the next cycle while the pass keeps the units busy
    @(negedge clk);
    st_request = 1'b1;
    repeat (3) @(posedge clk);
    #1;
    check(st_grant, "granted before the upset");
    @(negedge clk);
    layer_tail = 20;
    grant_upset = 1'b1;
    force dut.u_st_grant.q_r = 1'b0;
    @(negedge clk);
    release dut.u_st_grant.q_r;
    check(!st_grant && !compute_idle, "grant lost with the compute units busy");
    @(posedge clk);
    #1;
    check(st_grant, "grant back one cycle after the upset");
    @(negedge clk);
    st_request = 1'b0;
    @(posedge clk);
    #1;
    check(!st_grant, "grant falls with the request after an upset");
    wait (compute_idle);
    @(negedge clk);
    grant_upset = 1'b0;
`else
    $display("the grant upset case needs force, which this simulator build skips");
`endif
  endtask

  task automatic test_map_error();
    desc_t descs[$];
    int drains;
    $display("test: map error aborts in every phase of a job");

    // Idle: a map error with no job running aborts nothing
    @(negedge clk);
    map_error = 1'b1;
    repeat (40) begin
      @(posedge clk);
      #1;
      check(!halted && !cpl_valid, "a map error while idle aborts nothing");
    end
    @(negedge clk);
    map_error = 1'b0;
    plain_layers(2, descs);
    add_job(descs, INJ_NONE, 0, 1'b0);
    run_jobs();

    // A job taken while the map error is held aborts before any descriptor starts
    @(negedge clk);
    map_error = 1'b1;
    rand_chain(4, descs);
    add_job(descs, INJ_MAP_HELD, 0, 1'b0);
    run_jobs();
    check(!map_error, "the held map error dropped after the record");

    for (int rep = 0; rep < 4; rep++) begin
      int at;
      desc_t tail[$];

      // Transfer: a map error during a transfer with no layer in flight
      descs.delete();
      descs.push_back(rand_xfer(1'b0));
      descs.push_back(rand_xfer(rep % 2));
      descs[1].wait_flag = 1'b1;
      descs.push_back(rand_conv());
      descs[2].wait_flag = 1'b1;
      add_job(descs, INJ_MAP_XFER, 1, 1'b0);

      // Compute: a map error while a layer is the oldest in flight
      rand_chain($urandom_range(0, 5), descs);
      at = descs.size();
      descs.push_back(rand_conv());
      rand_chain($urandom_range(0, 4), tail);
      descs = {descs, tail};
      add_job(descs, INJ_MAP_LAYER, at, 1'b0);

      // Draining: every descriptor has started and ended, the compute units are still busy
      rand_chain($urandom_range(0, 4), descs);
      descs.push_back(rand_conv());
      descs[descs.size()-1].wait_flag = 1'b1;
      add_job(descs, INJ_MAP_DRAIN, descs.size() - 1, 1'b0);

      // Priority: an uncorrectable tile or a range error in the same cycle wins
      rand_chain($urandom_range(0, 3), descs);
      at = descs.size();
      descs.push_back(rand_conv());
      add_job(descs, (rep % 2) ? INJ_MAP_RANGE : INJ_MAP_MISMATCH, at, 1'b0);
    end
    drains = map_drain_seen;
    run_jobs();
    check(map_drain_seen >= drains + 4, $sformatf("map error raised in %0d job drains",
                                                  map_drain_seen - drains));

    // Jobs run clean once the map error is gone
    plain_layers(3, descs);
    add_job(descs, INJ_NONE, 0, 1'b0);
    run_jobs();
  endtask

  // A descriptor read that the DMA took just before the stop is not on the bus, so idle must not
  // wait for its beats. The read is issued once the stop clears.
  task automatic test_stop_taken_fetch();
    desc_t descs[$];
    $display("test: stop with a descriptor read taken and not issued");
    for (int rep = 0; rep < 8; rep++) begin
      int waited = 0;
      int takes = 0;
      descs.delete();
      for (int i = 0; i < ((rep < 4) ? 1 : 6); i++) begin
        descs.push_back(rand_xfer(i % 2));
        descs[i].wait_flag = 1'b0;
      end
      add_job(descs, INJ_NONE, 0, rep >= 4);

      // Stop after the first read, or after the second one where the job crosses a page
      while (takes < ((rep < 4) ? 1 : 2)) begin
        @(posedge clk);
        if (fetch_valid && fetch_ready) takes++;
      end
      #1;
      stop = 1'b1;
      while (!idle && waited < 80) begin
        @(posedge clk);
        waited++;
      end
      check(idle, $sformatf("idle under stop with a read taken and not issued, job %0d", rep));
      check(!fetch_issued && !beat_valid, "no read on the bus while idle");
      repeat (10) @(posedge clk);
      check(idle, "idle holds under stop");
      @(negedge clk);
      stop = 1'b0;
      run_jobs();
    end
  endtask

  // A range error can reach the command processor up to END_DELAY cycles after the done of the
  // layer whose last write caused it. It must name that layer, and nothing after it may start.
  task automatic test_range_late();
    desc_t descs[$];
    $display("test: range error after the done of the layer that caused it");
    for (int lag = 0; lag <= END_DELAY; lag++) begin
      for (int kind = 0; kind < 3; kind++) begin
        int starts_before;
        plain_layers(1, descs);
        case (kind)
          0: descs.push_back(rand_xfer(1'b1));
          1: descs.push_back(rand_conv());
          default: descs.push_back(rand_xfer(1'b0));
        endcase
        descs[1].wait_flag = 1'b1;
        add_job(descs, INJ_RANGE_LATE, 0, 1'b0);
        range_late_lag = lag;
        run_jobs();
        check(next_start == 1, $sformatf(
              "nothing starts after the layer that made the range error, lag %0d, kind %0d", lag,
              kind));
      end
    end
    range_late_lag = 0;
  endtask

  // A job completes, whether or not it was aborted, only once no scratchpad access has a range
  // check to report
  task automatic test_pending_hold();
    desc_t descs[$];
    $display("test: completion waits for pending range checks");
    for (int rep = 0; rep < 4; rep++) begin
      int records;
      plain_layers(2, descs);
      descs[1].wait_flag = 1'b1;
      add_job(descs, (rep % 2) ? INJ_COMPUTE_POISON : INJ_NONE, 1, 1'b0);
      records = cpl_seen.size();
      fork
        run_jobs();
        begin
          while (!(layer_run_m && flight[0].idx == 1)) @(negedge clk);
          hold_pending = 1'b1;
          while (layer_run_m || layer_tail != 0 || written_m) @(negedge clk);
          repeat ($urandom_range(10, 40)) begin
            @(negedge clk);
            check(cpl_seen.size() == records, "no completion while a range check is pending");
          end
          hold_pending = 1'b0;
        end
      join
    end
  endtask

  task automatic test_random_traffic();
    desc_t descs[$];
    $display("test: random jobs with random faults and latencies");
    for (int j = 0; j < 40; j++) begin
      inject_e inject = inject_e'($urandom_range(0, 4) == 0 ? $urandom_range(1, 6) : 0);
      int at;
      rand_chain($urandom_range(1, 10), descs);
      at = $urandom_range(0, descs.size() - 1);
      case (inject)
        INJ_DESC: descs[at] = break_rule($urandom_range(0, NUM_RULES - 1));
        INJ_XFER_ERROR, INJ_XFER_POISON: descs[at] = rand_xfer($urandom_range(0, 1));
        INJ_COMPUTE_POISON, INJ_RANGE_LAYER: descs[at] = rand_conv();
        default: ;
      endcase
      if (inject == INJ_DESC && desc_valid(descs[at])) inject = INJ_NONE;
      fetch_ready_pct   = $urandom_range(10, 100);
      fetch_max_latency = $urandom_range(2, 60);
      add_job(descs, inject, at, $urandom_range(0, 1));
    end
    run_jobs();
    fetch_ready_pct   = 70;
    fetch_max_latency = 20;
  endtask

  initial begin
    $display("chw_cmd unit test, TRIPLE %0d, INT4 %0d, DEPTHWISE %0d", ENABLE_TRIPLE, ENABLE_INT4,
             ENABLE_DEPTHWISE);
    repeat (3) @(posedge clk);
    apply_reset();
    test_opcodes();
    test_overlap_and_wait();
    test_validation();
    test_aborts();
    test_flush_and_halt();
    test_stop();
    test_modes();
    test_live_modes();
    test_mode_machine();
    test_layer_overlap();
    test_restart_at_write();
    test_read_ahead();
    test_read_ahead_error();
    test_reset_mid_job();
    test_stop_taken_fetch();
    test_range_late();
    test_pending_hold();
    test_random_traffic();
    test_grant();
    test_map_error();
    $display("%0d passed, %0d failed", pass_count, fail_count);
    if (fail_count != 0) $error("chw_cmd unit test failed");
    $finish;
  end

endmodule
