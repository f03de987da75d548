// Top-level testbench classes

package chw_tb_pkg;
  import chw_model_pkg::*;

  // Register offsets
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_CAPS = 12'h004;
  localparam bit [11:0] REG_CTRL = 12'h008;
  localparam bit [11:0] REG_STATUS = 12'h00C;
  localparam bit [11:0] REG_IRQ_STATUS = 12'h010;
  localparam bit [11:0] REG_IRQ_ENABLE = 12'h014;
  localparam bit [11:0] REG_JOB_ADDR_LO = 12'h020;
  localparam bit [11:0] REG_JOB_ADDR_HI = 12'h024;
  localparam bit [11:0] REG_JOB_PUSH = 12'h028;
  localparam bit [11:0] REG_CPL_STATUS = 12'h030;
  localparam bit [11:0] REG_CPL_INDEX = 12'h034;
  localparam bit [11:0] REG_CPL_ADDR_LO = 12'h038;
  localparam bit [11:0] REG_CPL_ADDR_HI = 12'h03C;
  localparam bit [11:0] REG_CPL_POP = 12'h040;
  localparam bit [11:0] REG_MODE_FLOOR = 12'h050;
  localparam bit [11:0] REG_ALERT_MODE = 12'h054;
  localparam bit [11:0] REG_ALERT_HOLDOFF = 12'h058;
  localparam bit [11:0] REG_FAULT_INFO = 12'h060;
  localparam bit [11:0] REG_FAULT_TILE = 12'h064;
  localparam bit [11:0] REG_FAULT_POP = 12'h068;
  localparam bit [11:0] REG_CNT_ECC_UNCORR = 12'h084;
  localparam bit [11:0] REG_CNT_MISMATCH = 12'h088;
  localparam bit [11:0] REG_CNT_VOTE_CORR = 12'h08C;
  localparam bit [11:0] REG_CNT_REPLAY = 12'h090;
  localparam bit [11:0] REG_CNT_ESCALATE = 12'h094;
  localparam bit [11:0] REG_CNT_UNCORR_TILE = 12'h098;
  localparam bit [11:0] REG_CNT_QUEUE_REFUSED = 12'h0A0;
  localparam bit [11:0] REG_ECC_ADDR = 12'h0B0;
  localparam bit [11:0] REG_PERF_JOB_CYCLES = 12'h0D0;
  localparam bit [11:0] REG_PERF_LAYER_CYCLES = 12'h0D4;
  localparam bit [11:0] REG_FAULT_WINDOW = 12'h100;
  localparam bit [11:0] REG_FAULT_THRESHOLD = 12'h104;

  localparam bit [31:0] ID_VALUE = 32'h4348_5731;

  // CTRL and IRQ bits
  localparam bit [31:0] CTRL_ENABLE = 32'h001;
  localparam bit [31:0] CTRL_STOP = 32'h002;
  localparam bit [31:0] CTRL_LAYER_REPLAY = 32'h004;
  localparam bit [31:0] CTRL_RESUME = 32'h100;
  localparam bit [31:0] CTRL_FLUSH = 32'h200;
  localparam bit [31:0] IRQ_JOB_DONE = 32'h01;
  localparam bit [31:0] IRQ_JOB_ABORT = 32'h02;
  localparam bit [31:0] IRQ_QUEUE_REFUSED = 32'h20;

  // Check counters and reporting
  class chw_log;
    static int unsigned passed;
    static int unsigned failed;
    static int unsigned quiet_limit = 40;

    static function void check(bit ok, string msg);
      if (ok) begin
        passed++;
        return;
      end
      failed++;
      if (failed <= quiet_limit) $error("FAIL: %s", msg);
      else if (failed == quiet_limit + 1)
        $error("FAIL: further failures are counted but not printed");
    endfunction

    // Count and print a failure past the quiet limit, for the watchdog, which a known failure
    // must never hide
    static function void fail_always(string msg);
      failed++;
      $error("FAIL: %s", msg);
    endfunction

    // Count only a failure, for checks made on every bus transfer
    static function void expect_true(bit ok, string msg);
      if (!ok) check(0, msg);
    endfunction

    static function void note(string msg);
      $display("[%0t] %s", $time, msg);
    endfunction

    static function void summary();
      $display("%0d passed, %0d failed", passed, failed);
    endfunction
  endclass

  // Error response for bursts that touch a range
  class chw_err_rule;
    bit write;
    bit [39:0] lo;
    bit [39:0] hi;
    bit [1:0] resp;

    function new(bit write, bit [39:0] lo, bit [39:0] hi, bit [1:0] resp);
      this.write = write;
      this.lo = lo;
      this.hi = hi;
      this.resp = resp;
    endfunction

    function bit overlaps(bit [39:0] a, bit [39:0] b);
      return a < hi && b > lo;
    endfunction
  endclass

  `include "chw_axi_mem.svh"
  `include "chw_axil_drv.svh"

  // One descriptor of a job
  class chw_desc;
    chw_xfer_cfg xfer;
    chw_layer_cfg layer;
    bit wait_flag;
    bit use_raw;
    bit [31:0] raw[16];

    function bit [31:0] word(int i);
      bit [31:0] v;
      if (use_raw) return raw[i];
      v = (layer != null) ? layer.word(i) : xfer.word(i);
      if (i == 0) v[4] = wait_flag;
      return v;
    endfunction

    function void words(output bit [31:0] w[16]);
      for (int i = 0; i < 16; i++) w[i] = word(i);
    endfunction

    // Freeze the encoding so that a test can corrupt a field
    function void freeze();
      for (int i = 0; i < 16; i++) raw[i] = word(i);
      use_raw = 1;
    endfunction
  endclass

  // A job with its expected and observed completion record
  class chw_job;
    bit [7:0] id;
    bit [39:0] addr;
    chw_desc descs[$];
    int exp_status;
    int exp_index;
    bit [39:0] exp_addr;
    bit addr_from_bus;
    bit addr_in_range;
    bit [39:0] addr_lo;
    bit [39:0] addr_hi;
    int status;
    int index;
    bit [39:0] fail_addr;
    bit done;
    bit pushed;
    longint unsigned perf_cycles;
    string name;

    function void add_xfer(chw_xfer_cfg x, bit wait_flag = 1);
      chw_desc d;
      d = new();
      d.xfer = x;
      d.wait_flag = wait_flag;
      descs.push_back(d);
    endfunction

    function void add_layer(chw_layer_cfg l, bit wait_flag = 1);
      chw_desc d;
      d = new();
      d.layer = l;
      d.wait_flag = wait_flag;
      descs.push_back(d);
    endfunction
  endclass

  // Functional coverage of the stimulus
  class chw_cov;
    int kh;
    int kw;
    bit stride2;
    bit padded;
    bit int4;
    bit odd_c_in;
    int c_in;
    int out_fmt;
    int pool;
    bit pool3;
    bit res_en;
    int clamp_kind;
    int mode;
    int align;
    int run_bytes;
    bit store;
    int status;
    int lat;
    int reset_phase;
    int flip_kind;
    int flip_mode;
    int flip_outcome;
    int alert_phase;
    int rise_kind;
    int boundary;
    bit chained;
    int window_event;

    covergroup cg_layer;
      cp_kernel_h: coverpoint kh {bins k[] = {[1 : 7]};}
      cp_kernel_w: coverpoint kw {bins k[] = {[1 : 7]};}
      cp_stride: coverpoint stride2;
      cp_padded: coverpoint padded;
      cp_int4: coverpoint int4;
      cp_odd_c_in: coverpoint odd_c_in;
      cp_c_in: coverpoint c_in {
        bins one = {1}; bins few = {[2 : 3]}; bins mid = {[4 : 31]}; bins wide = {[32 : 4095]};
      }
      cp_out_fmt: coverpoint out_fmt {bins fmt[] = {[0 : 2]};}
      cp_pool: coverpoint pool {bins kind[] = {[0 : 2]};}
      cp_pool3: coverpoint pool3;
      cp_res: coverpoint res_en;
      cp_clamp: coverpoint clamp_kind {
        bins none = {0}; bins relu = {1}; bins relu6 = {2}; bins other = {3};
      }
      cp_mode: coverpoint mode {bins m[] = {[0 : 2]};}
      x_kernel_stride: cross cp_kernel_h, cp_stride;
      x_int4_fmt: cross cp_int4, cp_out_fmt;
      x_pool_kind: cross cp_pool, cp_pool3;
    endgroup

    covergroup cg_xfer;
      cp_dir: coverpoint store;
      cp_align: coverpoint align {bins a[] = {[0 : 31]};}
      cp_run: coverpoint run_bytes {
        bins one = {1};
        bins short_run = {[2 : 31]};
        bins beat = {32};
        bins long_run = {[33 : 1048575]};
      }
      x_dir_align: cross cp_dir, cp_align;
    endgroup

    covergroup cg_status;
      cp_status: coverpoint status {bins s[] = {[0 : 6]};}
    endgroup

    covergroup cg_reset;
      cp_phase: coverpoint reset_phase {
        bins idle = {0}; bins load = {1}; bins compute = {2}; bins store = {3};
      }
    endgroup

    covergroup cg_fault;
      cp_kind: coverpoint flip_kind {
        bins activation = {0}; bins weight = {1}; bins product = {2}; bins accumulator = {3};
      }
      cp_mode: coverpoint flip_mode {bins m[] = {[0 : 2]};}
      cp_outcome: coverpoint flip_outcome {
        bins idle = {0}; bins no_effect = {1}; bins effect = {2};
      }
      x_kind_mode_outcome: cross cp_kind, cp_mode, cp_outcome;
    endgroup

    covergroup cg_alert;
      cp_phase: coverpoint alert_phase {
        bins mid_layer = {0}; bins last_drain = {1}; bins before_start = {2}; bins holdoff = {3};
      }
    endgroup

    covergroup cg_rise;
      cp_rise: coverpoint rise_kind {
        bins alert = {0};
        bins floor = {1};
        bins escalation = {2};
        bins alert_restart = {3};
        bins floor_restart = {4};
      }
    endgroup

    covergroup cg_overlap;
      cp_boundary: coverpoint boundary {
        bins conv_conv = {0}; bins conv_dw = {1}; bins dw_conv = {2}; bins dw_dw = {3};
      }
      cp_chained: coverpoint chained;
      x_boundary_chained: cross cp_boundary, cp_chained;
    endgroup

    covergroup cg_window;
      cp_event: coverpoint window_event {
        bins mismatch = {0};
        bins escalation = {1};
        bins uncorrectable = {2};
        bins restart = {3};
        bins poison = {4};
        bins bus_error = {5};
        bins desc_error = {6};
        bins reset = {7};
        bins alert = {8};
      }
    endgroup

    function new();
      cg_overlap = new();
      cg_window = new();
      cg_layer  = new();
      cg_xfer   = new();
      cg_status = new();
      cg_reset  = new();
      cg_fault  = new();
      cg_alert  = new();
      cg_rise   = new();
    endfunction

    function void sample_fault(int kind, int mode, int outcome);
      flip_kind = kind;
      flip_mode = mode;
      flip_outcome = outcome;
      cg_fault.sample();
    endfunction

    function void sample_alert(int phase);
      alert_phase = phase;
      cg_alert.sample();
    endfunction

    // Sample a boundary between two compute layers without WAIT
    function void sample_boundary(bit from_dw, bit to_dw, bit reads_previous);
      boundary = 2 * from_dw + to_dw;
      chained = reads_previous;
      cg_overlap.sample();
    endfunction

    // Sample an event met while two layers were in flight
    function void sample_window(int kind);
      window_event = kind;
      cg_window.sample();
    endfunction

    function void sample_rise(int kind);
      rise_kind = kind;
      cg_rise.sample();
    endfunction

    function void sample_layer(chw_layer_cfg l, int eff_mode);
      kh = l.kh;
      kw = l.kw;
      stride2 = l.stride2;
      padded = (l.pad_top | l.pad_bottom | l.pad_left | l.pad_right) != 0;
      int4 = l.int4;
      odd_c_in = l.c_in % 2;
      c_in = l.c_in;
      out_fmt = l.out_fmt;
      pool = l.pool;
      pool3 = l.pool3;
      res_en = l.res_en;
      clamp_kind = ($signed(l.clamp_lo) == -128 && $signed(l.clamp_hi) == 127) ?
          0 : ($signed(l.clamp_lo) == 0 && $signed(l.clamp_hi) == 127) ?
          1 : ($signed(l.clamp_lo) == 0 && $signed(l.clamp_hi) == 6) ? 2 : 3;
      mode = eff_mode;
      cg_layer.sample();
    endfunction

    function void sample_xfer(chw_xfer_cfg x);
      store = x.store;
      align = x.mem_addr[4:0];
      run_bytes = x.run_bytes;
      cg_xfer.sample();
    endfunction

    function void sample_status(int s);
      status = s;
      cg_status.sample();
    endfunction

    function void sample_reset(int phase);
      reset_phase = phase;
      cg_reset.sample();
    endfunction
  endclass

  `include "chw_env.svh"

endpackage
