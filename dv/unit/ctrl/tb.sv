// Control interface unit testbench

module tb;
  import chw_pkg::*;
  import chw_safety_pkg::*;

  parameter int N = 32;
  parameter bit ENABLE_TRIPLE = 1'b1;
  parameter bit ENABLE_INT4 = 1'b1;
  parameter bit ENABLE_DEPTHWISE = 1'b1;

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam int WATCHDOG_CYCLES = 400000;

  // Register offsets
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_CAPS = 12'h004;
  localparam logic [11:0] A_CTRL = 12'h008;
  localparam logic [11:0] A_STATUS = 12'h00C;
  localparam logic [11:0] A_IRQ_STATUS = 12'h010;
  localparam logic [11:0] A_IRQ_ENABLE = 12'h014;
  localparam logic [11:0] A_JOB_ADDR_LO = 12'h020;
  localparam logic [11:0] A_JOB_ADDR_HI = 12'h024;
  localparam logic [11:0] A_JOB_PUSH = 12'h028;
  localparam logic [11:0] A_CPL_STATUS = 12'h030;
  localparam logic [11:0] A_CPL_INDEX = 12'h034;
  localparam logic [11:0] A_CPL_ADDR_LO = 12'h038;
  localparam logic [11:0] A_CPL_ADDR_HI = 12'h03C;
  localparam logic [11:0] A_CPL_POP = 12'h040;
  localparam logic [11:0] A_MODE_FLOOR = 12'h050;
  localparam logic [11:0] A_ALERT_MODE = 12'h054;
  localparam logic [11:0] A_ALERT_HOLDOFF = 12'h058;
  localparam logic [11:0] A_FAULT_INFO = 12'h060;
  localparam logic [11:0] A_FAULT_TILE = 12'h064;
  localparam logic [11:0] A_FAULT_POP = 12'h068;
  localparam logic [11:0] A_CNT_ECC_CORR = 12'h080;
  localparam logic [11:0] A_CNT_ECC_UNCORR = 12'h084;
  localparam logic [11:0] A_CNT_MISMATCH = 12'h088;
  localparam logic [11:0] A_CNT_VOTE_CORR = 12'h08C;
  localparam logic [11:0] A_CNT_REPLAY = 12'h090;
  localparam logic [11:0] A_CNT_ESCALATE = 12'h094;
  localparam logic [11:0] A_CNT_UNCORR_TILE = 12'h098;
  localparam logic [11:0] A_CNT_QUEUE_REFUSED = 12'h0A0;
  localparam logic [11:0] A_CNT_FAULT_DROPPED = 12'h0A4;
  localparam logic [11:0] A_ECC_ADDR = 12'h0B0;
  localparam logic [11:0] A_AXI_ATTR = 12'h0C0;
  localparam logic [11:0] A_PERF_JOB = 12'h0D0;
  localparam logic [11:0] A_PERF_LAYER = 12'h0D4;
  localparam logic [11:0] A_SELFTEST_CTRL = 12'h0E0;
  localparam logic [11:0] A_SELFTEST_INTERVAL = 12'h0E4;
  localparam logic [11:0] A_SELFTEST_STATUS = 12'h0E8;
  localparam logic [11:0] A_SELFTEST_SIG = 12'h0EC;
  localparam logic [11:0] A_SCRUB_INTERVAL = 12'h0F0;
  localparam logic [11:0] A_SCRUB_INTERVAL_ALERT = 12'h0F4;
  localparam logic [11:0] A_SCRUB_SWEEPS = 12'h0F8;
  localparam logic [11:0] A_FAULT_WINDOW = 12'h100;
  localparam logic [11:0] A_FAULT_THRESHOLD = 12'h104;
  localparam logic [11:0] A_CNT_SELFTEST_FAIL = 12'h09C;
  localparam logic [11:0] A_FAULT_PASS = 12'h06C;
  localparam logic [11:0] A_CNT_REPAIR = 12'h0A8;
  localparam logic [11:0] A_CNT_MAP_CORR = 12'h0AC;
  localparam logic [11:0] A_REPAIR_CTRL = 12'h110;
  localparam logic [11:0] A_REPAIR_STATUS = 12'h114;
  localparam logic [11:0] A_REPAIR_FAIL_MAP = 12'h118;
  localparam int NUM_COUNTERS = 12;
  localparam int PAIRS = N / 2;

  // Access kinds of the register table
  typedef enum int {
    K_RO,
    K_RW,
    K_WO,
    K_W1C,
    K_RC
  } kind_e;

  // Register table as the specification gives it
  typedef struct {
    logic [11:0] addr;
    kind_e       kind;
    logic [31:0] reset_value;
    logic [31:0] rw_mask;
  } reg_spec_t;

  reg_spec_t                           reg_table               [$];

  logic                                clk = 1'b0;
  logic                                rst_n = 1'b0;
  logic                                awvalid = 1'b0;
  logic                                awready;
  logic             [            11:0] awaddr = '0;
  logic                                wvalid = 1'b0;
  logic                                wready;
  logic             [            31:0] wdata = '0;
  logic             [             3:0] wstrb = '0;
  logic                                bvalid;
  logic                                bready = 1'b0;
  logic             [             1:0] bresp;
  logic                                arvalid = 1'b0;
  logic                                arready;
  logic             [            11:0] araddr = '0;
  logic                                rvalid;
  logic                                rready = 1'b0;
  logic             [            31:0] rdata;
  logic             [             1:0] rresp;
  logic                                irq;
  logic                                err_corr;
  logic                                err_uncorr;
  logic                                rad_alert_in = 1'b0;
  logic                                rad_alert;
  logic                                job_valid;
  logic                                job_queued;
  job_t                                job;
  logic                                job_ready = 1'b0;
  logic                                cpl_valid = 1'b0;
  completion_t                         cpl = '0;
  logic                                enable;
  logic                                stop;
  logic                                resume;
  logic                                flush;
  logic                                idle_in = 1'b0;
  logic                                halted_in = 1'b0;
  mode_e                               floor_mode;
  mode_e                               alert_mode;
  logic             [            31:0] alert_holdoff;
  logic                                layer_replay;
  mode_e                               eff_mode_in = MODE_PERF;
  logic             [             3:0] arcache;
  logic             [             3:0] awcache;
  logic             [             2:0] arprot;
  logic             [             2:0] awprot;
  ecc_event_t                          ecc = '0;
  ecc_count_t                          ecc_count = '0;
  bit                                  ecc_count_driven = 1'b0;
  ecc_count_t                          ecc_count_in;
  logic                                init_done_in = 1'b0;
  logic                                fault_valid = 1'b0;
  fault_event_t                        fault = '0;
  logic                                job_start = 1'b0;
  logic                                layer_start = 1'b0;
  logic                                layer_end = 1'b0;
  logic             [VOTE_COUNT_W-1:0] vote_corrected = '0;
  logic                                replay = 1'b0;
  logic                                escalate = 1'b0;
  logic                                uncorr_tile = 1'b0;
  safety_cfg_t                         safety_cfg;
  logic                                selftest_start;
  logic                                rate_restart;
  selftest_status_t                    st_status_in = '0;
  logic             [            31:0] st_sig_in = '0;
  logic                                st_busy_in = 1'b0;
  logic             [            31:0] sweeps_in = '0;
  logic                                st_fail = 1'b0;
  fault_event_t                        st_fault = '0;
  mode_state_e                         mode_state_in = MST_RUN;
  pass_report_t                        st_report = '{
      last_job_valid: 1'b1,
      last_job: 8'h5A,
      pair_valid: 1'b1,
      pair: 5'd9
  };
  repair_cfg_t                         repair_cfg;
  repair_status_t                      repair_status_in = '0;
  repair_event_t                       repair_event_in = '0;
  logic                                map_corr_in = 1'b0;
  logic                                map_err_in = 1'b0;

  longint                              cycle = 0;
  int                                  pass_count = 0;
  int                                  fail_count = 0;

  always #5 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  chw_ctrl #(
      .N               (N),
      .ENABLE_TRIPLE   (ENABLE_TRIPLE),
      .ENABLE_INT4     (ENABLE_INT4),
      .ENABLE_DEPTHWISE(ENABLE_DEPTHWISE)
  ) dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_s_awvalid         (awvalid),
      .o_s_awready         (awready),
      .i_s_awaddr          (awaddr),
      .i_s_awprot          (3'd0),
      .i_s_wvalid          (wvalid),
      .o_s_wready          (wready),
      .i_s_wdata           (wdata),
      .i_s_wstrb           (wstrb),
      .o_s_bvalid          (bvalid),
      .i_s_bready          (bready),
      .o_s_bresp           (bresp),
      .i_s_arvalid         (arvalid),
      .o_s_arready         (arready),
      .i_s_araddr          (araddr),
      .i_s_arprot          (3'd0),
      .o_s_rvalid          (rvalid),
      .i_s_rready          (rready),
      .o_s_rdata           (rdata),
      .o_s_rresp           (rresp),
      .o_irq               (irq),
      .o_err_correctable   (err_corr),
      .o_err_uncorrectable (err_uncorr),
      .i_rad_alert         (rad_alert_in),
      .o_rad_alert         (rad_alert),
      .o_job_valid         (job_valid),
      .o_job_queued        (job_queued),
      .o_job               (job),
      .i_job_ready         (job_ready),
      .i_cpl_valid         (cpl_valid),
      .i_cpl               (cpl),
      .o_enable            (enable),
      .o_stop              (stop),
      .o_resume            (resume),
      .o_flush             (flush),
      .i_idle              (idle_in),
      .i_halted            (halted_in),
      .o_floor_mode        (floor_mode),
      .o_alert_mode        (alert_mode),
      .o_alert_holdoff     (alert_holdoff),
      .o_layer_replay      (layer_replay),
      .i_eff_mode          (eff_mode_in),
      .i_mode_state        (mode_state_in),
      .o_arcache           (arcache),
      .o_awcache           (awcache),
      .o_arprot            (arprot),
      .o_awprot            (awprot),
      .i_ecc_event         (ecc),
      .i_ecc_count         (ecc_count_in),
      .i_spad_init_done    (init_done_in),
      .i_fault_valid       (fault_valid),
      .i_fault             (fault),
      .i_job_start         (job_start),
      .i_layer_start       (layer_start),
      .i_layer_end         (layer_end),
      .i_vote_corrected    (vote_corrected),
      .i_replay            (replay),
      .i_escalate          (escalate),
      .i_uncorrectable_tile(uncorr_tile),
      .o_safety_cfg        (safety_cfg),
      .o_selftest_start    (selftest_start),
      .o_rate_restart      (rate_restart),
      .i_selftest_status   (st_status_in),
      .i_selftest_sig      (st_sig_in),
      .i_selftest_busy     (st_busy_in),
      .i_scrub_sweeps      (sweeps_in),
      .i_selftest_fail     (st_fail),
      .i_selftest_fault    (st_fault),
      .i_selftest_report   (st_report),
      .o_repair_cfg        (repair_cfg),
      .i_repair_status     (repair_status_in),
      .i_repair_event      (repair_event_in),
      .i_map_corrected     (map_corr_in),
      .i_map_error         (map_err_in)
  );

  // Reference model of the register state
  logic         [31:0] m_ctrl;
  logic         [ 7:0] m_irq_status;
  logic         [ 7:0] m_irq_enable;
  logic         [31:0] m_job_lo;
  logic         [ 7:0] m_job_hi;
  logic         [ 1:0] m_floor;
  logic         [ 1:0] m_alert;
  logic         [31:0] m_holdoff;
  logic         [14:0] m_attr;
  logic         [31:0] m_cnt         [NUM_COUNTERS];
  logic         [31:0] m_ecc_addr;
  logic         [31:0] m_perf_job;
  logic         [31:0] m_perf_layer;
  logic                m_busy;
  logic                m_periodic;
  logic         [31:0] m_st_interval;
  logic         [31:0] m_scrub;
  logic         [31:0] m_scrub_alert;
  logic         [31:0] m_window;
  logic         [15:0] m_threshold;
  job_t                m_jobs        [ $];
  completion_t         m_cpls        [ $];
  fault_event_t        m_faults      [ $];
  pass_report_t        m_reports     [ $];
  logic         [31:0] m_repair;
  int                  m_map_writes = 0;
  int                  m_clears = 0;
  repair_map_t         m_last_map = '0;
  int                  seen_map_writes = 0;
  bit                  race_write_seen = 1'b0;
  int                  seen_clears = 0;
  repair_map_t         seen_map = '0;

  function automatic logic [1:0] model_sat_mode(input logic [1:0] value);
    if (value >= 2) return ENABLE_TRIPLE ? 2'd2 : 2'd1;
    return value;
  endfunction

  function automatic logic [31:0] sat_add(input logic [31:0] value, input int inc);
    longint sum = longint'(value) + inc;
    return (sum > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : sum[31:0];
  endfunction

  function automatic void model_reset();
    m_ctrl       = '0;
    m_irq_status = '0;
    m_irq_enable = '0;
    m_job_lo     = '0;
    m_job_hi     = '0;
    m_floor      = 2'd0;
    m_alert      = ENABLE_TRIPLE ? 2'd2 : 2'd1;
    m_holdoff    = 32'h0001_0000;
    m_attr       = '0;
    foreach (m_cnt[i]) m_cnt[i] = '0;
    m_ecc_addr    = '0;
    m_perf_job    = '0;
    m_perf_layer  = '0;
    m_busy        = 1'b0;
    m_periodic    = 1'b0;
    m_st_interval = 32'h0010_0000;
    m_scrub       = 32'h0000_0400;
    m_scrub_alert = 32'h0000_0040;
    m_window      = 32'h0001_0000;
    m_threshold   = 16'h0804;
    m_jobs.delete();
    m_cpls.delete();
    m_faults.delete();
    m_reports.delete();
    m_repair = '0;
  endfunction

  // Fault queue of the model, with the self-test fields of each record
  function automatic void model_fault_push(input fault_event_t f, input pass_report_t r);
    m_faults.push_back(f);
    m_reports.push_back(r);
  endfunction

  function automatic void model_fault_pop();
    if (m_faults.size() > 0) begin
      void'(m_faults.pop_front());
      void'(m_reports.pop_front());
    end
  endfunction

  function automatic logic [31:0] byte_mask(input logic [3:0] strb);
    logic [31:0] mask;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strb[b]}};
    return mask;
  endfunction

  function automatic bit is_mapped(input logic [11:0] addr);
    foreach (reg_table[i]) if (reg_table[i].addr == {addr[11:2], 2'b00}) return 1'b1;
    return 1'b0;
  endfunction

  // Apply a write to the model and return the expected response
  function automatic logic [1:0] model_write(input logic [11:0] addr, input logic [31:0] data,
                                             input logic [3:0] strb, input bit pop_same_cycle);
    logic [31:0] mask = byte_mask(strb);
    logic [11:0] a = {addr[11:2], 2'b00};
    if (!is_mapped(addr)) return SLVERR;
    case (a)
      A_CTRL: begin
        if (strb[0]) m_ctrl[2:0] = data[2:0];
      end
      A_IRQ_STATUS: if (strb[0]) m_irq_status &= ~data[7:0];
      A_IRQ_ENABLE: if (strb[0]) m_irq_enable = data[7:0];
      A_REPAIR_CTRL: begin
        logic [31:0] merged = (m_repair & ~mask) | (data & mask);
        if (merged[16] && (repair_status_in.confirming || (merged[1] && merged[12:8] > PAIRS)))
          return SLVERR;
        m_repair = merged & 32'h0000_1F03;
        if (merged[16]) begin
          m_map_writes++;
          m_last_map = '{skip: merged[1], pair: merged[12:8]};
        end
        if (merged[17]) m_clears++;
      end
      A_JOB_ADDR_LO: m_job_lo = (m_job_lo & ~mask) | (data & mask);
      A_JOB_ADDR_HI: if (strb[0]) m_job_hi = data[7:0];
      A_JOB_PUSH: begin
        if (strb != 0) begin
          job_t j;
          if (data[15:0] == 0 || (m_jobs.size() >= QUEUE_DEPTH && !pop_same_cycle)) begin
            m_irq_status[5] = 1'b1;
            m_cnt[8] = sat_add(m_cnt[8], 1);
            return SLVERR;
          end
          j.id = data[23:16];
          j.count = data[15:0];
          j.desc_addr = {m_job_hi, m_job_lo};
          m_jobs.push_back(j);
        end
      end
      A_CPL_POP: if (strb != 0 && m_cpls.size() > 0) void'(m_cpls.pop_front());
      A_FAULT_POP: if (strb != 0) model_fault_pop();
      A_MODE_FLOOR: if (strb[0]) m_floor = model_sat_mode(data[1:0]);
      A_ALERT_MODE: if (strb[0]) m_alert = model_sat_mode(data[1:0]);
      A_ALERT_HOLDOFF: m_holdoff = (m_holdoff & ~mask) | (data & mask);
      A_AXI_ATTR: m_attr = 15'(((32'(m_attr) & ~mask) | (data & mask)) & 32'h77FF);
      A_SELFTEST_CTRL: if (strb[0]) m_periodic = data[1];
      A_SELFTEST_INTERVAL: m_st_interval = (m_st_interval & ~mask) | (data & mask);
      A_SCRUB_INTERVAL: m_scrub = (m_scrub & ~mask) | (data & mask);
      A_SCRUB_INTERVAL_ALERT: m_scrub_alert = (m_scrub_alert & ~mask) | (data & mask);
      A_FAULT_WINDOW: m_window = (m_window & ~mask) | (data & mask);
      A_FAULT_THRESHOLD: m_threshold = 16'(({16'd0, m_threshold} & ~mask) | (data & mask));
      default: begin
        if (a >= 12'h080 && a <= 12'h0AC) m_cnt[(a-12'h080)>>2] = '0;
      end
    endcase
    return OKAY;
  endfunction

  // Expected read value from the model
  function automatic logic [31:0] model_read(input logic [11:0] addr);
    logic [11:0] a = {addr[11:2], 2'b00};
    logic [31:0] v = '0;
    case (a)
      A_ID: v = 32'h4348_5731;
      A_CAPS:
      v = {
        8'd0,
        4'(QUEUE_DEPTH),
        4'(HOLD_SLOTS),
        4'd0,
        1'b1,
        ENABLE_DEPTHWISE,
        ENABLE_INT4,
        ENABLE_TRIPLE,
        8'(N)
      };
      A_CTRL: v = {29'd0, m_ctrl[2:0]};
      A_STATUS:
      v = {
        8'd0,
        st_busy_in,
        3'(mode_state_in),
        4'(m_faults.size()),
        4'(m_cpls.size()),
        4'(m_jobs.size()),
        1'b0,
        m_busy,
        eff_mode_in,
        rad_alert,
        init_done_in,
        halted_in,
        idle_in
      };
      A_IRQ_STATUS: v = {24'd0, m_irq_status};
      A_IRQ_ENABLE: v = {24'd0, m_irq_enable};
      A_FAULT_PASS:
      if (m_faults.size() > 0)
        v = {
          10'd0,
          m_reports[0].pair_valid,
          m_reports[0].pair,
          7'd0,
          m_reports[0].last_job_valid,
          m_reports[0].last_job
        };
      A_REPAIR_CTRL: v = m_repair;
      A_REPAIR_STATUS:
      v = {
        1'b0,
        repair_status_in.map_error,
        repair_status_in.trial_ran,
        repair_status_in.trial_pair,
        3'd0,
        repair_status_in.pending_pair,
        2'(repair_status_in.pending_source),
        repair_status_in.pending_skip,
        repair_status_in.pair,
        repair_status_in.dropped,
        repair_status_in.failed,
        repair_status_in.spare_bad,
        repair_status_in.confirming,
        repair_status_in.pending,
        2'(repair_status_in.source),
        repair_status_in.in_use
      };
      A_REPAIR_FAIL_MAP: begin
        for (int q = 0; q <= PAIRS; q++) v[q] = repair_status_in.fail_map[q];
        v[31] = repair_status_in.trial_fail;
      end
      A_JOB_ADDR_LO: v = m_job_lo;
      A_JOB_ADDR_HI: v = {24'd0, m_job_hi};
      A_CPL_STATUS: if (m_cpls.size() > 0) v = {1'b1, 7'd0, m_cpls[0].id, 12'd0, m_cpls[0].status};
      A_CPL_INDEX: if (m_cpls.size() > 0) v = {16'd0, m_cpls[0].desc_index};
      A_CPL_ADDR_LO: if (m_cpls.size() > 0) v = m_cpls[0].fail_addr[31:0];
      A_CPL_ADDR_HI: if (m_cpls.size() > 0) v = {24'd0, m_cpls[0].fail_addr[39:32]};
      A_MODE_FLOOR: v = {30'd0, m_floor};
      A_ALERT_MODE: v = {30'd0, m_alert};
      A_ALERT_HOLDOFF: v = m_holdoff;
      A_FAULT_INFO:
      if (m_faults.size() > 0)
        v = {1'b1, 13'd0, m_faults[0].mode, m_faults[0].extra, m_faults[0].col, m_faults[0].row};
      A_FAULT_TILE: if (m_faults.size() > 0) v = {m_faults[0].layer_id, m_faults[0].seq};
      A_ECC_ADDR: v = m_ecc_addr;
      A_AXI_ATTR: v = {17'd0, m_attr};
      A_PERF_JOB: v = m_perf_job;
      A_PERF_LAYER: v = m_perf_layer;
      A_SELFTEST_CTRL: v = {30'd0, m_periodic, 1'b0};
      A_SELFTEST_INTERVAL: v = m_st_interval;
      A_SELFTEST_STATUS: v = {16'd0, st_status_in};
      A_SELFTEST_SIG: v = st_sig_in;
      A_SCRUB_INTERVAL: v = m_scrub;
      A_SCRUB_INTERVAL_ALERT: v = m_scrub_alert;
      A_SCRUB_SWEEPS: v = sweeps_in;
      A_FAULT_WINDOW: v = m_window;
      A_FAULT_THRESHOLD: v = {16'd0, m_threshold};
      default: if (a >= 12'h080 && a <= 12'h0AC) v = m_cnt[(a-12'h080)>>2];
    endcase
    return v;
  endfunction

  function automatic void build_table();
    reg_table = '{
        '{A_ID, K_RO, 32'h4348_5731, 0},
        '{A_CAPS, K_RO, 32'hx, 0},
        '{A_CTRL, K_RW, 0, 32'h7},
        '{A_STATUS, K_RO, 0, 0},
        '{A_IRQ_STATUS, K_W1C, 0, 0},
        '{A_IRQ_ENABLE, K_RW, 0, 32'hFF},
        '{A_JOB_ADDR_LO, K_RW, 0, 32'hFFFF_FFFF},
        '{A_JOB_ADDR_HI, K_RW, 0, 32'hFF},
        '{A_JOB_PUSH, K_WO, 0, 0},
        '{A_CPL_STATUS, K_RO, 0, 0},
        '{A_CPL_INDEX, K_RO, 0, 0},
        '{A_CPL_ADDR_LO, K_RO, 0, 0},
        '{A_CPL_ADDR_HI, K_RO, 0, 0},
        '{A_CPL_POP, K_WO, 0, 0},
        '{A_MODE_FLOOR, K_RW, 0, 32'h3},
        '{A_ALERT_MODE, K_RW, ENABLE_TRIPLE ? 2 : 1, 32'h3},
        '{A_ALERT_HOLDOFF, K_RW, 32'h0001_0000, 32'hFFFF_FFFF},
        '{A_FAULT_INFO, K_RO, 0, 0},
        '{A_FAULT_TILE, K_RO, 0, 0},
        '{A_FAULT_POP, K_WO, 0, 0},
        '{A_FAULT_PASS, K_RO, 0, 0},
        '{12'h080, K_RC, 0, 0},
        '{12'h084, K_RC, 0, 0},
        '{12'h088, K_RC, 0, 0},
        '{12'h08C, K_RC, 0, 0},
        '{12'h090, K_RC, 0, 0},
        '{12'h094, K_RC, 0, 0},
        '{12'h098, K_RC, 0, 0},
        '{12'h09C, K_RC, 0, 0},
        '{12'h0A0, K_RC, 0, 0},
        '{12'h0A4, K_RC, 0, 0},
        '{12'h0A8, K_RC, 0, 0},
        '{12'h0AC, K_RC, 0, 0},
        '{A_ECC_ADDR, K_RO, 0, 0},
        '{A_AXI_ATTR, K_RW, 0, 32'h77FF},
        '{A_PERF_JOB, K_RO, 0, 0},
        '{A_PERF_LAYER, K_RO, 0, 0},
        '{A_SELFTEST_CTRL, K_RW, 0, 32'h2},
        '{A_SELFTEST_INTERVAL, K_RW, 32'h0010_0000, 32'hFFFF_FFFF},
        '{A_SELFTEST_STATUS, K_RO, 0, 0},
        '{A_SELFTEST_SIG, K_RO, 0, 0},
        '{A_SCRUB_INTERVAL, K_RW, 32'h0000_0400, 32'hFFFF_FFFF},
        '{A_SCRUB_INTERVAL_ALERT, K_RW, 32'h0000_0040, 32'hFFFF_FFFF},
        '{A_SCRUB_SWEEPS, K_RO, 0, 0},
        '{A_FAULT_WINDOW, K_RW, 32'h0001_0000, 32'hFFFF_FFFF},
        '{A_FAULT_THRESHOLD, K_RW, 32'h0000_0804, 32'hFFFF},
        '{A_REPAIR_CTRL, K_RW, 0, 32'h1F03},
        '{A_REPAIR_STATUS, K_RO, 0, 0},
        '{A_REPAIR_FAIL_MAP, K_RO, 0, 0}
    };
  endfunction

  // Checks
  task automatic check(input bit ok, input string what);
    if (ok) begin
      pass_count++;
    end else begin
      fail_count++;
      $error("FAIL %s", what);
    end
  endtask

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("FAIL watchdog expired");
    $display("%0d passed, %0d failed", pass_count, fail_count + 1);
    $finish;
  end

  // AXI4-Lite write with a chosen channel order: 0 AW first, 1 W first, 2 together, 3 random
  task automatic axil_write_ex(input logic [11:0] addr, input logic [31:0] data,
                               input logic [3:0] strb, input int order, input int b_delay,
                               output logic [1:0] resp);
    int aw_delay;
    int w_delay;
    case (order)
      0: begin
        aw_delay = 0;
        w_delay  = 1 + $urandom_range(0, 3);
      end
      1: begin
        aw_delay = 1 + $urandom_range(0, 3);
        w_delay  = 0;
      end
      2: begin
        aw_delay = 0;
        w_delay  = 0;
      end
      default: begin
        aw_delay = $urandom_range(0, 3);
        w_delay  = $urandom_range(0, 3);
      end
    endcase

    // Start in the low half of the clock. A valid raised in the time step of a rising edge races
    // the design's registers, and Verilator lets them sample it in that same edge.
    if (clk) @(negedge clk);
    fork
      begin
        repeat (aw_delay) @(negedge clk);
        awvalid = 1'b1;
        awaddr  = addr;
        do @(posedge clk); while (!awready);
        @(negedge clk);
        awvalid = 1'b0;
        awaddr  = $urandom;
      end
      begin
        repeat (w_delay) @(negedge clk);
        wvalid = 1'b1;
        wdata  = data;
        wstrb  = strb;
        do @(posedge clk); while (!wready);
        @(negedge clk);
        wvalid = 1'b0;
        wdata  = $urandom;
      end
    join
    do @(posedge clk); while (!bvalid);
    repeat (b_delay) begin
      @(negedge clk);
      @(posedge clk);
      check(bvalid, "bvalid held under backpressure");
    end
    @(negedge clk);
    bready = 1'b1;
    @(posedge clk);
    resp = bresp;
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic axil_read_ex(input logic [11:0] addr, input int r_delay, output logic [31:0] data,
                              output logic [1:0] resp);
    @(negedge clk);
    arvalid = 1'b1;
    araddr  = addr;
    do @(posedge clk); while (!arready);
    @(negedge clk);
    arvalid = 1'b0;
    araddr  = $urandom;
    do @(posedge clk); while (!rvalid);
    repeat (r_delay) begin
      @(negedge clk);
      @(posedge clk);
      check(rvalid, "rvalid held under backpressure");
    end
    @(negedge clk);
    rready = 1'b1;
    @(posedge clk);
    data = rdata;
    resp = rresp;
    @(negedge clk);
    rready = 1'b0;
  endtask

  // Write with the model and check the response
  task automatic wr(input logic [11:0] addr, input logic [31:0] data,
                    input logic [3:0] strb = 4'hF);
    logic [1:0] resp;
    logic [1:0] expected;
    axil_write_ex(addr, data, strb, $urandom_range(0, 3), $urandom_range(0, 2), resp);
    expected = model_write(addr, data, strb, 1'b0);
    check(resp == expected, $sformatf("write 0x%03h resp %0d expected %0d", addr, resp, expected));
  endtask

  // Read and compare with the model
  task automatic rd_check(input logic [11:0] addr);
    logic [31:0] data;
    logic [ 1:0] resp;
    axil_read_ex(addr, $urandom_range(0, 2), data, resp);
    check(data == model_read(addr) && resp == (is_mapped(addr) ? OKAY : SLVERR), $sformatf(
          "read 0x%03h = 0x%08h/%0d expected 0x%08h/%0d",
          addr,
          data,
          resp,
          model_read(
              addr
          ),
          is_mapped(
              addr
          ) ? OKAY : SLVERR
          ));
  endtask

  task automatic rd_value(input logic [11:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    axil_read_ex(addr, 0, data, resp);
  endtask

  task automatic apply_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) begin
      @(posedge clk);
      check(
          !awready && !wready && !arready && !bvalid && !rvalid && !irq && !err_corr && !err_uncorr,
          "ports quiet in reset");
    end
    @(negedge clk);
    rst_n = 1'b1;
    model_reset();
  endtask

  // Behaviour of the command processor side
  task automatic take_job();
    job_t expected;
    @(negedge clk);
    job_ready = 1'b1;
    do @(posedge clk); while (!job_valid);
    check(job_queued, "job queued while one is offered");
    expected = m_jobs.pop_front();
    check(job == expected, $sformatf(
          "job taken id %0d count %0d addr 0x%010h", job.id, job.count, job.desc_addr));
    m_busy = 1'b1;
    @(negedge clk);
    job_ready = 1'b0;
  endtask

  task automatic push_cpl(input completion_t rec);
    @(negedge clk);
    cpl_valid = 1'b1;
    cpl = rec;
    @(negedge clk);
    cpl_valid = 1'b0;
    cpl = $urandom;
    m_cpls.push_back(rec);
    m_busy = 1'b0;
    if (rec.status == STATUS_OK) m_irq_status[0] = 1'b1;
    else m_irq_status[1] = 1'b1;
  endtask

  function automatic void model_fault(input fault_event_t f, input bit pop_same_cycle);
    m_irq_status[2] = 1'b1;
    m_cnt[2] = sat_add(m_cnt[2], 1 + int'(f.extra));
    if (m_faults.size() < QUEUE_DEPTH || pop_same_cycle) model_fault_push(f, '0);
    else m_cnt[9] = sat_add(m_cnt[9], 1);
  endfunction

  task automatic push_fault(input fault_event_t f);
    @(negedge clk);
    fault_valid = 1'b1;
    fault = f;
    @(negedge clk);
    fault_valid = 1'b0;
    fault = $urandom;
    model_fault(f, 1'b0);
  endtask

  // Counts of one follow the flags unless a test drives its own
  assign ecc_count_in = ecc_count_driven ? ecc_count : '{
          corrected: SPAD_EVENT_COUNT_W'(ecc.corrected),
          uncorrectable: SPAD_EVENT_COUNT_W'(ecc.uncorrectable)
      };

  // The address names an out-of-range access where one meets only corrected words
  function automatic void model_ecc_count(input ecc_event_t e, input int corrected,
                                          input int uncorrectable);
    if (e.corrected) begin
      m_cnt[0] = sat_add(m_cnt[0], corrected);
      m_irq_status[3] = 1'b1;
    end
    if (e.uncorrectable) begin
      m_cnt[1] = sat_add(m_cnt[1], uncorrectable);
      m_irq_status[4] = 1'b1;
    end
    if (e.uncorrectable || (e.corrected && !e.range_error)) begin
      m_ecc_addr = {e.uncorrectable, 14'd0, e.addr};
    end
  endfunction

  function automatic void model_ecc(input ecc_event_t e);
    model_ecc_count(e, 1, 1);
  endfunction

  // Drive one cycle of ECC events with counts, flags set where a count is non-zero
  function automatic ecc_event_t counted_event(input int corrected, input int uncorrectable,
                                               input bit range_error,
                                               input logic [SPAD_WORD_ADDR_W-1:0] addr);
    ecc_event_t e;
    e.corrected     = corrected != 0;
    e.uncorrectable = uncorrectable != 0;
    e.range_error   = range_error;
    e.addr          = addr;
    return e;
  endfunction

  // Issue a write and line an action up with the cycle in which the write takes effect
  task automatic write_racing(input logic [11:0] addr, input logic [31:0] data, input int action,
                              output logic [1:0] resp);
    fork
      begin
        @(negedge clk);
        awvalid = 1'b1;
        awaddr  = addr;
        wvalid  = 1'b1;
        wdata   = data;
        wstrb   = 4'hF;
        @(posedge clk);
        check(awready && wready, "race write accepted at once");
        @(negedge clk);
        awvalid = 1'b0;
        wvalid  = 1'b0;
        case (action)
          0:       ecc = '{corrected: 1'b1, uncorrectable: 1'b0, lane_uncorrectable: 1'b0, range_error: 1'b0, addr: 17'h1234, range_addr: '0};
          1:       job_ready = 1'b1;
          2: begin
            fault_valid = 1'b1;
            fault = '{
                mode: MODE_DUAL,
                layer_id: 16'hAB,
                seq: 16'h77,
                row: 5'd3,
                col: 5'd4,
                extra: 6'd2
            };
          end
          3:       cpl_valid = 1'b1;
          5: begin
            ecc = counted_event(7, 16, 1'b0, 17'h0ABC);
            ecc_count = '{corrected: 5'd7, uncorrectable: 5'd16};
            ecc_count_driven = 1'b1;
          end
          4: begin
            vote_corrected = VOTE_COUNT_W'(5);
            replay         = 1'b1;
            escalate       = 1'b1;
            uncorr_tile    = 1'b1;
          end
          7: begin
            repair_event_in.commit = 1'b1;
            map_corr_in = 1'b1;
          end
          8:       repair_event_in.fail = 1'b1;
          10:      repair_status_in.confirming = 1'b1;
          11: begin
            #1;
            race_write_seen = repair_cfg.write;
          end
          9: begin
            repair_event_in.commit = 1'b1;
            repair_event_in.commit_auto = 1'b1;
          end
          6: begin
            st_fail = 1'b1;
            st_fault = '{
                mode: MODE_DUAL,
                layer_id: 16'hFFFF,
                seq: 16'd32,
                row: 5'd0,
                col: 5'd0,
                extra: 6'd0
            };
          end
          default: ;
        endcase
        @(posedge clk);
        @(negedge clk);
        check(bvalid, "write took effect in the raced cycle");
        ecc = '0;
        ecc_count = '0;
        ecc_count_driven = 1'b0;
        job_ready = 1'b0;
        fault_valid = 1'b0;
        cpl_valid = 1'b0;
        vote_corrected = '0;
        replay = 1'b0;
        escalate = 1'b0;
        uncorr_tile = 1'b0;
        st_fail = 1'b0;
        repair_event_in = '0;
        map_corr_in = 1'b0;
        if (action == 10) repair_status_in.confirming = 1'b0;
        bready = 1'b1;
        @(posedge clk);
        resp = bresp;
        @(negedge clk);
        bready = 1'b0;
      end
    join
  endtask

  // Repair pulses to the safety unit, sampled between edges
  always @(negedge clk) begin
    if (rst_n) begin
      if (repair_cfg.write) begin
        seen_map_writes++;
        seen_map = repair_cfg.map;
      end
      if (repair_cfg.clear) seen_clears++;
    end
  end

  // Compare the repair pulses seen with the model's accepted writes
  task automatic check_repair_pulses(input string what);
    repeat (2) @(negedge clk);
    check(seen_map_writes == m_map_writes && seen_clears == m_clears, $sformatf(
          "%s: %0d map writes and %0d clears seen, expected %0d and %0d", what, seen_map_writes,
          seen_clears, m_map_writes, m_clears));
    check(seen_map == m_last_map, $sformatf(
          "%s: map of the last write %0d/%0d, expected %0d/%0d", what, seen_map.skip,
          seen_map.pair, m_last_map.skip, m_last_map.pair));
  endtask

  // Drive one cycle of repair and scratchpad events and count the error pulses that follow
  // The map error input is left at its new level; the first count is the cycle after the event.
  task automatic repair_events(input repair_event_t ev, input bit corr, input bit map_error,
                               input ecc_event_t e, input bit selftest_fail, output int corr_first,
                               output int uncorr_first, output int corr_total,
                               output int uncorr_total, input int votes = 0,
                               input bit tile_uncorr = 1'b0);
    @(negedge clk);
    vote_corrected = VOTE_COUNT_W'(votes);
    uncorr_tile = tile_uncorr;
    repair_event_in = ev;
    map_corr_in = corr;
    map_err_in = map_error;
    ecc = e;
    st_fail = selftest_fail;
    @(posedge clk);
    #1;
    corr_first = int'(err_corr);
    uncorr_first = int'(err_uncorr);
    corr_total = corr_first;
    uncorr_total = uncorr_first;
    @(negedge clk);
    vote_corrected = '0;
    uncorr_tile = 1'b0;
    repair_event_in = '0;
    map_corr_in = 1'b0;
    ecc = '0;
    st_fail = 1'b0;
    repeat (4) begin
      @(posedge clk);
      #1;
      corr_total += int'(err_corr);
      uncorr_total += int'(err_uncorr);
    end
  endtask

  // Apply the repair events of one cycle to the model
  function automatic void model_repair(input repair_event_t ev, input bit corr,
                                       input bit map_error_rise);
    if (ev.commit) begin
      m_cnt[10] = sat_add(m_cnt[10], 1);
      m_irq_status[6] = 1'b1;
    end
    if (corr) m_cnt[11] = sat_add(m_cnt[11], 1);
    if (ev.fail || map_error_rise) m_irq_status[7] = 1'b1;
  endfunction

  task automatic test_repair_ctrl();
    logic [1:0] resp;
    $display("test: REPAIR_CTRL fields, map writes and refusals");
    rd_check(A_REPAIR_CTRL);
    check_repair_pulses("after reset");

    // Stored fields reach the safety unit without a pulse
    wr(A_REPAIR_CTRL, 32'h0000_0503);
    rd_check(A_REPAIR_CTRL);
    check(repair_cfg.auto_en && repair_cfg.map.skip && repair_cfg.map.pair == 5'd5,
          "AUTO, MAP_SKIP and MAP_PAIR to the unit");
    check_repair_pulses("fields without MAP_WRITE");
    wr(A_REPAIR_CTRL, 32'h0000_0000);
    check(!repair_cfg.auto_en && !repair_cfg.map.skip, "fields cleared");

    // MAP_WRITE makes one pulse with the map of the same write, every pair up to the spare
    for (int q = 0; q <= PAIRS; q++) begin
      wr(A_REPAIR_CTRL, 32'h0001_0002 | (q << 8));
      check_repair_pulses($sformatf("map write skipping pair %0d", q));
    end
    wr(A_REPAIR_CTRL, 32'h0001_0000);
    check_repair_pulses("map write of no map");
    rd_check(A_REPAIR_CTRL);

    // A pair beyond the spare with MAP_SKIP set is refused and changes nothing
    wr(A_REPAIR_CTRL, 32'h0000_0401);
    for (int q = PAIRS + 1; q < 32; q += (q < PAIRS + 3) ? 1 : 7) begin
      wr(A_REPAIR_CTRL, 32'h0003_0002 | (q << 8));
      rd_check(A_REPAIR_CTRL);
    end
    check(repair_cfg.auto_en && repair_cfg.map.pair == 5'd4, "refused writes keep the fields");
    check_repair_pulses("refused out-of-range writes");

    // Without MAP_SKIP a pair beyond the spare is stored and asks for no map
    wr(A_REPAIR_CTRL, 32'h0001_1F00);
    rd_check(A_REPAIR_CTRL);
    check_repair_pulses("map write of no map with a high pair");

    // A confirm pass refuses MAP_WRITE, also with CLEAR, but not the other fields or CLEAR alone
    repair_status_in.confirming = 1'b1;
    wr(A_REPAIR_CTRL, 32'h0001_0302);
    wr(A_REPAIR_CTRL, 32'h0003_0000);
    wr(A_REPAIR_CTRL, 32'h0001_0000);
    rd_check(A_REPAIR_CTRL);
    check_repair_pulses("map writes during a confirm pass");
    wr(A_REPAIR_CTRL, 32'h0002_0001);
    wr(A_REPAIR_CTRL, 32'h0000_0703);
    rd_check(A_REPAIR_CTRL);
    check_repair_pulses("CLEAR and field writes during a confirm pass");
    repair_status_in.confirming = 1'b0;
    wr(A_REPAIR_CTRL, 32'h0001_0302);
    check_repair_pulses("map write after the confirm pass");

    // Strobes: MAP_WRITE acts only with byte 2 written, and takes the stored map where bytes 0
    // and 1 are not written
    wr(A_REPAIR_CTRL, 32'h0003_0000, 4'b0011);
    rd_check(A_REPAIR_CTRL);
    check_repair_pulses("MAP_WRITE without its strobe");
    wr(A_REPAIR_CTRL, 32'h0000_0A00, 4'b0010);
    wr(A_REPAIR_CTRL, 32'h0001_0000, 4'b0100);
    check_repair_pulses("MAP_WRITE with the stored map");
    wr(A_REPAIR_CTRL, 32'h0000_1F00, 4'b0010);
    wr(A_REPAIR_CTRL, 32'h0001_0000, 4'b0100);
    rd_check(A_REPAIR_CTRL);
    check_repair_pulses("MAP_WRITE refused by the stored pair");
    wr(A_REPAIR_CTRL, 32'h0002_0000, 4'b0100);
    check_repair_pulses("CLEAR alone");

    // The pulse comes in the cycle the write takes effect, decided by CONFIRMING in that cycle
    write_racing(A_REPAIR_CTRL, 32'h0001_0602, 11, resp);
    check(resp == OKAY && race_write_seen, "map write pulses in the cycle it takes effect");
    void'(model_write(A_REPAIR_CTRL, 32'h0001_0602, 4'hF, 1'b0));
    check_repair_pulses("map write in its own cycle");
    write_racing(A_REPAIR_CTRL, 32'h0003_0702, 10, resp);
    check(resp == SLVERR, "a confirm pass from the write's cycle refuses it");
    rd_check(A_REPAIR_CTRL);
    check_repair_pulses("map write meeting the start of a confirm pass");

    // A refused write meets a counter event: only the write is refused
    write_racing(A_REPAIR_CTRL, 32'h0001_1F02, 7, resp);
    check(resp == SLVERR, "raced refused write response");
    model_repair('{commit: 1'b1, commit_auto: 1'b0, fail: 1'b0, correctable: 1'b0,
                   uncorrectable: 1'b0}, 1'b1, 1'b0);
    rd_check(A_CNT_REPAIR);
    rd_check(A_CNT_MAP_CORR);
    check_repair_pulses("raced refused write");
    wr(A_REPAIR_CTRL, 32'h0);
    wr(A_IRQ_STATUS, 32'hFF);
  endtask

  task automatic test_repair_status();
    $display("test: REPAIR_STATUS and REPAIR_FAIL_MAP");
    rd_check(A_REPAIR_STATUS);
    rd_check(A_REPAIR_FAIL_MAP);
    for (int i = 0; i < 40; i++) begin
      repair_status_in = {$urandom, $urandom, $urandom};
      rd_check(A_REPAIR_STATUS);
      rd_check(A_REPAIR_FAIL_MAP);
    end
    for (int q = 0; q < PHYS_PAIRS_MAX; q++) begin
      repair_status_in = '0;
      repair_status_in.fail_map[q] = 1'b1;
      rd_check(A_REPAIR_FAIL_MAP);
    end
    repair_status_in = '0;
    repair_status_in.trial_fail = 1'b1;
    rd_check(A_REPAIR_FAIL_MAP);
    repair_status_in = '0;
    rd_check(A_REPAIR_STATUS);
  endtask

  task automatic test_repair_events();
    int cf;
    int uf;
    int ct;
    int ut;
    logic [1:0] resp;
    repair_event_t none;
    repair_event_t ev;
    ecc_event_t e_corr;
    ecc_event_t e_uncorr;
    none = '0;
    e_corr = '{corrected: 1'b1, uncorrectable: 1'b0, lane_uncorrectable: 1'b0, range_error: 1'b0,
               addr: 17'h0111, range_addr: '0};
    e_uncorr = '{corrected: 1'b0, uncorrectable: 1'b1, lane_uncorrectable: 1'b0,
                 range_error: 1'b0, addr: 17'h0222, range_addr: '0};
    $display("test: repair counters, interrupts and error pulses");
    wr(A_IRQ_STATUS, 32'hFF);
    wr(A_IRQ_ENABLE, 32'h00);

    // Commit: counter, REPAIR_DONE and one correctable pulse in the counter's cycle
    ev = none;
    ev.commit = 1'b1;
    repair_events(ev, 1'b0, 1'b0, '0, 1'b0, cf, uf, ct, ut);
    model_repair(ev, 1'b0, 1'b0);
    check(cf == 1 && ct == 1 && ut == 0, $sformatf("commit pulses %0d/%0d/%0d", cf, ct, ut));
    rd_check(A_CNT_REPAIR);
    rd_check(A_IRQ_STATUS);

    // Map copy corrected: counter and one correctable pulse, no interrupt bit of its own
    repair_events(none, 1'b1, 1'b0, '0, 1'b0, cf, uf, ct, ut);
    model_repair(none, 1'b1, 1'b0);
    check(cf == 1 && ct == 1 && ut == 0, $sformatf("map correction pulses %0d/%0d/%0d", cf, ct, ut));
    rd_check(A_CNT_MAP_CORR);
    rd_check(A_IRQ_STATUS);

    // Correctable and uncorrectable repair events pulse without a counter
    ev = none;
    ev.correctable = 1'b1;
    repair_events(ev, 1'b0, 1'b0, '0, 1'b0, cf, uf, ct, ut);
    check(cf == 1 && ct == 1 && ut == 0, "repair correctable event pulses once");
    ev = none;
    ev.uncorrectable = 1'b1;
    repair_events(ev, 1'b0, 1'b0, '0, 1'b0, cf, uf, ct, ut);
    check(uf == 1 && ut == 1 && ct == 0, "repair uncorrectable event pulses once");
    rd_check(A_IRQ_STATUS);

    // A failed change sets REPAIR_FAIL and pulses nothing by itself
    ev = none;
    ev.fail = 1'b1;
    repair_events(ev, 1'b0, 1'b0, '0, 1'b0, cf, uf, ct, ut);
    model_repair(ev, 1'b0, 1'b0);
    check(ct == 0 && ut == 0, "fail event alone pulses nothing");
    rd_check(A_IRQ_STATUS);
    wr(A_IRQ_STATUS, 32'h80);
    rd_check(A_IRQ_STATUS);

    // Map error: the rise sets REPAIR_FAIL and pulses once, however long the level lasts
    repair_events(none, 1'b0, 1'b1, '0, 1'b0, cf, uf, ct, ut);
    model_repair(none, 1'b0, 1'b1);
    check(uf == 1 && ut == 1 && ct == 0, $sformatf("map error pulses %0d/%0d", uf, ut));
    rd_check(A_IRQ_STATUS);
    wr(A_IRQ_STATUS, 32'h80);
    repeat (20) begin
      @(posedge clk);
      #1;
      check(!err_uncorr, "no pulse while the map error level stays");
    end
    rd_check(A_IRQ_STATUS);
    repair_events(none, 1'b0, 1'b0, '0, 1'b0, cf, uf, ct, ut);
    check(ut == 0 && ct == 0, "no pulse on the fall of the map error");
    repair_events(none, 1'b0, 1'b1, '0, 1'b0, cf, uf, ct, ut);
    model_repair(none, 1'b0, 1'b1);
    check(uf == 1 && ut == 1, "a second rise pulses again");
    rd_check(A_IRQ_STATUS);
    repair_events(none, 1'b0, 1'b0, '0, 1'b0, cf, uf, ct, ut);

    // Correctable events meeting in one cycle: one pulse, each counter counts its own
    ev = none;
    ev.commit = 1'b1;
    ev.correctable = 1'b1;
    repair_events(ev, 1'b1, 1'b0, e_corr, 1'b0, cf, uf, ct, ut, 3);
    model_repair(ev, 1'b1, 1'b0);
    model_ecc(e_corr);
    m_cnt[3] = sat_add(m_cnt[3], 3);
    check(cf == 1 && ct == 1 && ut == 0, $sformatf("met correctable events pulse %0d/%0d", cf, ct));
    rd_check(A_CNT_REPAIR);
    rd_check(A_CNT_MAP_CORR);
    rd_check(A_CNT_ECC_CORR);
    rd_check(A_CNT_VOTE_CORR);

    // Uncorrectable events meeting in one cycle: one pulse
    ev = none;
    ev.uncorrectable = 1'b1;
    ev.fail = 1'b1;
    repair_events(ev, 1'b0, 1'b1, e_uncorr, 1'b1, cf, uf, ct, ut, 0, 1'b1);
    model_repair(ev, 1'b0, 1'b1);
    model_ecc(e_uncorr);
    m_cnt[6] = sat_add(m_cnt[6], 1);
    m_cnt[7] = sat_add(m_cnt[7], 1);
    m_irq_status[2] = 1'b1;
    model_fault_push(st_fault, st_report);
    m_floor = model_sat_mode(2'd2);
    check(uf == 1 && ut == 1 && ct == 0, $sformatf("met uncorrectable events pulse %0d/%0d", uf,
                                                   ut));
    rd_check(A_CNT_UNCORR_TILE);
    rd_check(A_CNT_SELFTEST_FAIL);
    rd_check(A_CNT_ECC_UNCORR);
    rd_check(A_IRQ_STATUS);
    rd_check(A_FAULT_PASS);
    wr(A_FAULT_POP, 1);
    repair_events(none, 1'b0, 1'b0, '0, 1'b0, cf, uf, ct, ut);

    // Both kinds in one cycle give one pulse of each
    ev = none;
    ev.commit = 1'b1;
    repair_events(ev, 1'b0, 1'b1, '0, 1'b0, cf, uf, ct, ut);
    model_repair(ev, 1'b0, 1'b1);
    check(cf == 1 && uf == 1 && ct == 1 && ut == 1, "one pulse of each kind");
    repair_events(none, 1'b0, 1'b0, '0, 1'b0, cf, uf, ct, ut);

    // Back-to-back events pulse in consecutive cycles, one per event cycle
    @(negedge clk);
    map_corr_in = 1'b1;
    @(posedge clk);
    #1;
    check(err_corr, "first of two back-to-back pulses");
    @(negedge clk);
    map_corr_in = 1'b0;
    repair_event_in.commit = 1'b1;
    @(posedge clk);
    #1;
    check(err_corr, "second of two back-to-back pulses");
    @(negedge clk);
    repair_event_in = '0;
    @(posedge clk);
    #1;
    check(!err_corr, "pulses end");
    model_repair(none, 1'b1, 1'b0);
    model_repair('{commit: 1'b1, commit_auto: 1'b0, fail: 1'b0, correctable: 1'b0,
                   uncorrectable: 1'b0}, 1'b0, 1'b0);
    rd_check(A_CNT_REPAIR);
    rd_check(A_CNT_MAP_CORR);

    // Counter clears and W1C meeting events
    write_racing(A_CNT_REPAIR, 32'h0, 7, resp);
    m_cnt[10] = 0;
    model_repair('{commit: 1'b1, commit_auto: 1'b0, fail: 1'b0, correctable: 1'b0,
                   uncorrectable: 1'b0}, 1'b1, 1'b0);
    rd_check(A_CNT_REPAIR);
    rd_check(A_CNT_MAP_CORR);
    write_racing(A_CNT_MAP_CORR, 32'h0, 7, resp);
    m_cnt[11] = 0;
    model_repair('{commit: 1'b1, commit_auto: 1'b0, fail: 1'b0, correctable: 1'b0,
                   uncorrectable: 1'b0}, 1'b1, 1'b0);
    rd_check(A_CNT_MAP_CORR);
    rd_check(A_CNT_REPAIR);
    write_racing(A_IRQ_STATUS, 32'hC0, 8, resp);
    m_irq_status[7:6] = 2'b00;
    model_repair('{commit: 1'b0, commit_auto: 1'b0, fail: 1'b1, correctable: 1'b0,
                   uncorrectable: 1'b0}, 1'b0, 1'b0);
    rd_check(A_IRQ_STATUS);

    // The interrupt output follows the new bits
    wr(A_IRQ_STATUS, 32'hFF);
    wr(A_IRQ_ENABLE, 32'h40);
    check(!irq, "no interrupt before REPAIR_DONE");
    repair_events('{commit: 1'b1, commit_auto: 1'b0, fail: 1'b0, correctable: 1'b0,
                    uncorrectable: 1'b0}, 1'b0, 1'b0, '0, 1'b0, cf, uf, ct, ut);
    model_repair('{commit: 1'b1, commit_auto: 1'b0, fail: 1'b0, correctable: 1'b0,
                   uncorrectable: 1'b0}, 1'b0, 1'b0);
    check(irq, "REPAIR_DONE raises the interrupt");
    wr(A_IRQ_STATUS, 32'h40);
    @(posedge clk);
    #1;
    check(!irq, "REPAIR_DONE cleared");
    wr(A_IRQ_ENABLE, 32'h80);
    repair_events(none, 1'b0, 1'b1, '0, 1'b0, cf, uf, ct, ut);
    model_repair(none, 1'b0, 1'b1);
    check(irq, "REPAIR_FAIL raises the interrupt");
    repair_events(none, 1'b0, 1'b0, '0, 1'b0, cf, uf, ct, ut);
    wr(A_IRQ_ENABLE, 32'h00);
    wr(A_IRQ_STATUS, 32'hFF);
    rd_check(A_IRQ_STATUS);
    wr(A_CNT_REPAIR, 0);
    wr(A_CNT_MAP_CORR, 0);
    wr(A_CNT_UNCORR_TILE, 0);
    wr(A_CNT_SELFTEST_FAIL, 0);
    wr(A_MODE_FLOOR, 0);
  endtask

  task automatic test_fault_pass();
    fault_event_t f;
    $display("test: FAULT_PASS of self-test and job records");
    rd_check(A_FAULT_PASS);
    f = '{mode: MODE_DUAL, layer_id: 16'h0012, seq: 16'h0034, row: 5'd1, col: 5'd2, extra: 6'd0};
    push_fault(f);
    st_report = '{last_job_valid: 1'b1, last_job: 8'hC3, pair_valid: 1'b1, pair: 5'(PAIRS - 1)};
    selftest_failure('{mode: MODE_TRIPLE, layer_id: 16'hFFFF, seq: 16'd64, row: 5'd0, col: 5'd0,
                       extra: 6'd0});
    push_fault(f);
    st_report = '{last_job_valid: 1'b0, last_job: 8'h00, pair_valid: 1'b0, pair: 5'd0};
    selftest_failure('{mode: MODE_TRIPLE, layer_id: 16'hFFFF, seq: 16'd64, row: 5'd0, col: 5'd0,
                       extra: 6'd0});
    st_report = '{last_job_valid: 1'b1, last_job: 8'hFF, pair_valid: 1'b1, pair: 5'(PAIRS)};
    selftest_failure('{mode: MODE_TRIPLE, layer_id: 16'hFFFF, seq: 16'd64, row: 5'd0, col: 5'd0,
                       extra: 6'd0});
    push_fault(f);
    while (m_faults.size() > 0) begin
      rd_check(A_FAULT_PASS);
      rd_check(A_FAULT_INFO);
      wr(A_FAULT_POP, 1);
    end
    rd_check(A_FAULT_PASS);
    wr(A_MODE_FLOOR, 0);
    wr(A_CNT_SELFTEST_FAIL, 0);
    wr(A_CNT_MISMATCH, 0);
    wr(A_IRQ_STATUS, 32'hFF);
  endtask

  // Pulse commit_auto, or a plain commit, and apply the floor restore to the model
  task automatic commit_change(input bit automatic_change);
    @(negedge clk);
    repair_event_in.commit = 1'b1;
    repair_event_in.commit_auto = automatic_change;
    @(negedge clk);
    repair_event_in = '0;
    model_repair('{commit: 1'b1, commit_auto: automatic_change, fail: 1'b0, correctable: 1'b0,
                   uncorrectable: 1'b0}, 1'b0, 1'b0);
  endtask

  task automatic test_floor_restore();
    logic [1:0] resp;
    fault_event_t f;
    f = '{mode: MODE_TRIPLE, layer_id: 16'hFFFF, seq: 16'd64, row: 5'd0, col: 5'd0, extra: 6'd0};
    $display("test: MODE_FLOOR restored by an automatic repair");

    // The floor before the failed pass returns on the commit of the automatic change
    for (int v = 0; v < 3; v++) begin
      wr(A_MODE_FLOOR, v);
      selftest_failure(f);
      rd_check(A_MODE_FLOOR);
      commit_change(1'b1);
      m_floor = model_sat_mode(2'(v));
      rd_check(A_MODE_FLOOR);
      check(floor_mode == mode_e'(m_floor), $sformatf("floor %0d restored to the unit", v));
      wr(A_FAULT_POP, 1);
    end

    // A software write in between is kept
    wr(A_MODE_FLOOR, 0);
    selftest_failure(f);
    wr(A_MODE_FLOOR, 1);
    commit_change(1'b1);
    rd_check(A_MODE_FLOOR);
    check(floor_mode == MODE_DUAL, "written floor kept over the commit");
    wr(A_FAULT_POP, 1);

    // A software write of the raised value is kept too
    wr(A_MODE_FLOOR, 0);
    selftest_failure(f);
    wr(A_MODE_FLOOR, 2);
    commit_change(1'b1);
    rd_check(A_MODE_FLOOR);
    wr(A_FAULT_POP, 1);

    // A software change's commit restores nothing
    wr(A_MODE_FLOOR, 0);
    selftest_failure(f);
    commit_change(1'b0);
    rd_check(A_MODE_FLOOR);
    wr(A_FAULT_POP, 1);

    // An automatic commit without a failed pass since reset or since the last restore changes
    // nothing
    wr(A_MODE_FLOOR, 1);
    commit_change(1'b1);
    rd_check(A_MODE_FLOOR);

    // A floor write that meets the failure is lost, and the commit restores the floor of before
    wr(A_MODE_FLOOR, 1);
    write_racing(A_MODE_FLOOR, 32'h0, 6, resp);
    m_floor = model_sat_mode(2'd2);
    m_irq_status[2] = 1'b1;
    m_cnt[7] = sat_add(m_cnt[7], 1);
    model_fault_push('{mode: MODE_DUAL, layer_id: 16'hFFFF, seq: 16'd32, row: 5'd0, col: 5'd0,
                       extra: 6'd0}, st_report);
    rd_check(A_MODE_FLOOR);
    commit_change(1'b1);
    m_floor = 2'd1;
    rd_check(A_MODE_FLOOR);
    wr(A_FAULT_POP, 1);

    // A floor write in the cycle of the commit wins
    wr(A_MODE_FLOOR, 0);
    selftest_failure(f);
    write_racing(A_MODE_FLOOR, 32'h1, 9, resp);
    model_repair('{commit: 1'b1, commit_auto: 1'b1, fail: 1'b0, correctable: 1'b0,
                   uncorrectable: 1'b0}, 1'b0, 1'b0);
    m_floor = 2'd1;
    rd_check(A_MODE_FLOOR);
    wr(A_FAULT_POP, 1);

    // Reset forgets the saved floor
    wr(A_MODE_FLOOR, 0);
    selftest_failure(f);
    apply_reset(2);
    wr(A_MODE_FLOOR, 1);
    commit_change(1'b1);
    rd_check(A_MODE_FLOOR);
    rd_check(A_CNT_REPAIR);
    wr(A_MODE_FLOOR, 0);
    wr(A_CNT_REPAIR, 0);
    wr(A_IRQ_STATUS, 32'hFF);
  endtask

  // Tests
  task automatic test_reset_values();
    logic [31:0] data;
    logic [ 1:0] resp;
    $display("test: reset values and access types");
    foreach (reg_table[i]) begin
      axil_read_ex(reg_table[i].addr, 0, data, resp);
      if (reg_table[i].addr == A_CAPS) begin
        check(data == model_read(A_CAPS), $sformatf("CAPS = 0x%08h", data));
      end else begin
        check(data == reg_table[i].reset_value && resp == OKAY, $sformatf(
              "reset value of 0x%03h = 0x%08h", reg_table[i].addr, data));
      end
    end

    // Write ones and zeros to each register, then read back through the model
    foreach (reg_table[i]) begin
      if (reg_table[i].addr inside {A_JOB_PUSH}) continue;
      wr(reg_table[i].addr, 32'hFFFF_FFFF);
      rd_check(reg_table[i].addr);
      wr(reg_table[i].addr, $urandom, 4'($urandom));
      rd_check(reg_table[i].addr);
    end
    wr(A_CTRL, 32'h0);
    wr(A_MODE_FLOOR, 0);
    rd_check(A_CTRL);
    check(!enable && !stop && !layer_replay, "control outputs cleared");
  endtask

  task automatic test_unmapped();
    logic [11:0] addr;
    $display("test: unmapped offsets");
    for (int i = 0; i < 40; i++) begin
      do addr = {$urandom_range(0, 1023), 2'b00}; while (is_mapped(addr));
      wr(addr, $urandom);
      rd_check(addr);
    end
    foreach (reg_table[i]) rd_check(reg_table[i].addr);
    wr(12'hFFC, 32'h1);
    rd_check(12'hFFC);
    wr(12'h018, 32'h1);
    rd_check(12'h018);
  endtask

  task automatic test_channel_orders();
    logic [ 1:0] resp;
    logic [31:0] value;
    $display("test: AW and W orders with B and R backpressure");
    for (int order = 0; order < 4; order++) begin
      for (int i = 0; i < 8; i++) begin
        value = $urandom;
        axil_write_ex(A_ALERT_HOLDOFF, value, 4'hF, order, $urandom_range(0, 4), resp);
        void'(model_write(A_ALERT_HOLDOFF, value, 4'hF, 1'b0));
        check(resp == OKAY && alert_holdoff == value, $sformatf("order %0d write", order));
        rd_check(A_ALERT_HOLDOFF);
      end
    end
  endtask

  task automatic test_modes();
    $display("test: mode register saturation");
    for (int v = 0; v < 4; v++) begin
      wr(A_MODE_FLOOR, v);
      rd_check(A_MODE_FLOOR);
      check(floor_mode == mode_e'(model_sat_mode(2'(v))), "floor output");
      wr(A_ALERT_MODE, v);
      rd_check(A_ALERT_MODE);
      check(alert_mode == mode_e'(model_sat_mode(2'(v))), "alert output");
    end
    wr(A_AXI_ATTR, 32'h7654);
    check(arcache == 4'h4 && awcache == 4'h5 && arprot == 3'h6 && awprot == 3'h7,
          "attribute outputs");
    wr(A_MODE_FLOOR, 0);
  endtask

  task automatic test_job_queue();
    logic [1:0] resp;
    completion_t rec;
    $display("test: job queue");
    wr(A_IRQ_ENABLE, 6'h3F);
    wr(A_JOB_ADDR_HI, 8'h5A);
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      wr(A_JOB_ADDR_LO, 32'h1000_0000 + i * 64);
      wr(A_JOB_PUSH, {8'd0, 8'(i + 1), 16'(i + 3)});
    end
    rd_check(A_STATUS);
    check(irq == 1'b0, "no interrupt before a refusal");

    // Refused when full
    wr(A_JOB_PUSH, {8'd0, 8'hEE, 16'd5});
    rd_check(A_CNT_QUEUE_REFUSED);
    rd_check(A_IRQ_STATUS);
    check(irq == 1'b1, "refusal raises the interrupt");
    wr(A_IRQ_STATUS, 6'h20);
    rd_check(A_IRQ_STATUS);
    @(posedge clk);
    check(irq == 1'b0, "interrupt cleared");

    // A push meeting a pop on the full queue is accepted
    write_racing(A_JOB_PUSH, {8'd0, 8'h99, 16'd7}, 1, resp);
    begin
      job_t expected = m_jobs.pop_front();
      check(resp == OKAY, "push meeting a pop accepted");
      m_busy = 1'b1;
      void'(model_write(A_JOB_PUSH, {8'd0, 8'h99, 16'd7}, 4'hF, 1'b1));
      expected = expected;
    end
    rd_check(A_STATUS);

    // Refused on a zero count, even with room
    rec = '{id: 8'd1, status: STATUS_OK, desc_index: 16'd2, fail_addr: 40'd0};
    push_cpl(rec);
    take_job();
    wr(A_JOB_PUSH, {8'd0, 8'h42, 16'd0});
    rd_check(A_CNT_QUEUE_REFUSED);
    rd_check(A_STATUS);

    // Drain the queue through the command side
    while (m_jobs.size() > 0) begin
      rec = '{id: 8'($urandom), status: STATUS_OK, desc_index: 16'($urandom), fail_addr: 40'd0};
      push_cpl(rec);
      while (m_cpls.size() > 4) wr(A_CPL_POP, 1);
      take_job();
    end
    push_cpl(rec);
    while (m_cpls.size() > 0) wr(A_CPL_POP, 1);
    rd_check(A_STATUS);
    check(!job_queued, "no job queued once the queue is drained");
    wr(A_IRQ_STATUS, 6'h3F);
  endtask

  task automatic test_cpl_queue();
    completion_t rec;
    logic [1:0] resp;
    $display("test: completion queue");
    wr(A_CTRL, 0);
    wr(A_JOB_ADDR_LO, 32'h40);
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      wr(A_JOB_PUSH, {8'd0, 8'(i), 16'd1});
      take_job();
      rec = '{
          id: 8'(i),
          status: status_e'(i % 8),
          desc_index: 16'($urandom),
          fail_addr: {8'($urandom), 32'($urandom)}
      };
      push_cpl(rec);
      rd_check(A_IRQ_STATUS);
    end

    // A full completion queue holds the next job back
    wr(A_JOB_PUSH, {8'd0, 8'h55, 16'd1});
    repeat (3) @(posedge clk);
    check(!job_valid, "job held while the completion queue is full");
    check(job_queued, "the held job still shows as queued");
    rd_check(A_STATUS);
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      rd_check(A_CPL_STATUS);
      rd_check(A_CPL_INDEX);
      rd_check(A_CPL_ADDR_LO);
      rd_check(A_CPL_ADDR_HI);
      wr(A_CPL_POP, 32'h0, 4'h1);
      if (i == 0) begin
        @(posedge clk);
        check(job_valid, "job released once a record is popped");
      end
    end
    rd_check(A_CPL_STATUS);
    wr(A_CPL_POP, 1);
    rd_check(A_STATUS);

    // A pop of an empty queue meeting a record leaves the record
    take_job();
    rec = '{id: 8'h31, status: STATUS_POISON, desc_index: 16'd9, fail_addr: 40'h12_3456_7890};
    cpl = rec;
    write_racing(A_CPL_POP, 32'h1, 3, resp);
    m_cpls.push_back(rec);
    m_busy = 1'b0;
    m_irq_status[1] = 1'b1;
    check(resp == OKAY, "pop response");
    rd_check(A_STATUS);
    rd_check(A_CPL_STATUS);

    // A record meeting a pop of a non-empty queue: both act
    wr(A_JOB_PUSH, {8'd0, 8'h56, 16'd1});
    take_job();
    rec = '{id: 8'h32, status: STATUS_OK, desc_index: 16'd1, fail_addr: 40'h0};
    cpl = rec;
    write_racing(A_CPL_POP, 32'h1, 3, resp);
    void'(m_cpls.pop_front());
    m_cpls.push_back(rec);
    m_busy = 1'b0;
    m_irq_status[0] = 1'b1;
    rd_check(A_STATUS);
    rd_check(A_CPL_STATUS);
    while (m_cpls.size() > 0) wr(A_CPL_POP, 1);
    wr(A_IRQ_STATUS, 6'h3F);
    rd_check(A_IRQ_STATUS);
  endtask

  task automatic test_faults();
    fault_event_t f;
    logic [1:0] resp;
    $display("test: fault records");
    for (int i = 0; i < QUEUE_DEPTH + 2; i++) begin
      f = '{
          mode: mode_e'(i % 3),
          layer_id: 16'($urandom),
          seq: 16'($urandom),
          row: 5'($urandom),
          col: 5'($urandom),
          extra: 6'($urandom)
      };
      push_fault(f);
    end
    rd_check(A_STATUS);
    rd_check(A_CNT_MISMATCH);
    rd_check(A_CNT_FAULT_DROPPED);
    rd_check(A_FAULT_INFO);
    rd_check(A_FAULT_TILE);

    // Full queue: a record meeting a pop is stored
    write_racing(A_FAULT_POP, 32'h1, 2, resp);
    model_fault_pop();
    model_fault(
        '{mode: MODE_DUAL, layer_id: 16'hAB, seq: 16'h77, row: 5'd3, col: 5'd4, extra: 6'd2},
        1'b1);
    check(resp == OKAY, "fault pop response");
    rd_check(A_STATUS);
    rd_check(A_CNT_FAULT_DROPPED);
    rd_check(A_CNT_MISMATCH);
    while (m_faults.size() > 0) begin
      rd_check(A_FAULT_INFO);
      rd_check(A_FAULT_TILE);
      rd_check(A_FAULT_PASS);
      wr(A_FAULT_POP, 32'h0, 4'h8);
    end
    rd_check(A_FAULT_INFO);
    wr(A_FAULT_POP, 1);
    rd_check(A_STATUS);
  endtask

  task automatic test_races();
    logic [1:0] resp;
    $display("test: clearing writes meeting events");
    wr(A_IRQ_ENABLE, 6'h08);

    // W1C and a new event on the same bit
    @(negedge clk);
    ecc = '{corrected: 1'b1, uncorrectable: 1'b0, lane_uncorrectable: 1'b0, range_error: 1'b0, addr: 17'h0042, range_addr: '0};
    @(negedge clk);
    ecc = '0;
    model_ecc('{corrected: 1'b1, uncorrectable: 1'b0, lane_uncorrectable: 1'b0, range_error: 1'b0, addr: 17'h0042, range_addr: '0});
    rd_check(A_IRQ_STATUS);
    write_racing(A_IRQ_STATUS, 32'h08, 0, resp);
    model_ecc('{corrected: 1'b1, uncorrectable: 1'b0, lane_uncorrectable: 1'b0, range_error: 1'b0, addr: 17'h1234, range_addr: '0});
    rd_check(A_IRQ_STATUS);
    check(irq == 1'b1, "interrupt stays set");

    // Counter clear and a new event
    write_racing(A_CNT_ECC_CORR, 32'h0, 0, resp);
    m_cnt[0] = 0;
    model_ecc('{corrected: 1'b1, uncorrectable: 1'b0, lane_uncorrectable: 1'b0, range_error: 1'b0, addr: 17'h1234, range_addr: '0});
    rd_check(A_CNT_ECC_CORR);
    check(model_read(A_CNT_ECC_CORR) == 1, "model counts the racing event");

    // Counter clear and a fault with further mismatches
    write_racing(A_CNT_MISMATCH, 32'h0, 2, resp);
    m_cnt[2] = 0;
    model_fault(
        '{mode: MODE_DUAL, layer_id: 16'hAB, seq: 16'h77, row: 5'd3, col: 5'd4, extra: 6'd2},
        1'b0);
    rd_check(A_CNT_MISMATCH);
    while (m_faults.size() > 0) wr(A_FAULT_POP, 1);
    wr(A_IRQ_STATUS, 6'h3F);
    rd_check(A_IRQ_STATUS);

    // Read and write of one register accepted in one cycle
    @(negedge clk);
    awvalid = 1'b1;
    awaddr  = A_ALERT_HOLDOFF;
    wvalid  = 1'b1;
    wdata   = 32'hCAFE_0001;
    wstrb   = 4'hF;
    arvalid = 1'b1;
    araddr  = A_ALERT_HOLDOFF;
    @(posedge clk);
    check(awready && wready && arready, "write and read accepted together");
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    bready  = 1'b1;
    rready  = 1'b1;
    do @(posedge clk); while (!rvalid);
    check(rdata == m_holdoff, "read returns the value before the write");
    @(negedge clk);
    void'(model_write(A_ALERT_HOLDOFF, 32'hCAFE_0001, 4'hF, 1'b0));
    repeat (2) @(posedge clk);
    @(negedge clk);
    bready = 1'b0;
    rready = 1'b0;
    rd_check(A_ALERT_HOLDOFF);
  endtask

  task automatic test_events();
    ecc_event_t e;
    int corr_pulses;
    int uncorr_pulses;
    $display("test: error pulses, interrupts and ECC address");
    wr(A_IRQ_ENABLE, 6'h18);
    corr_pulses   = int'(m_cnt[0]);
    uncorr_pulses = int'(m_cnt[1]);
    fork
      begin
        for (int i = 0; i < 20; i++) begin
          @(negedge clk);
          e.corrected = $urandom_range(0, 1);
          e.uncorrectable = !e.corrected && $urandom_range(0, 1);
          e.range_error = $urandom_range(0, 1);
          e.addr = 17'($urandom);
          ecc = e;
          model_ecc(e);
        end
        @(negedge clk);
        ecc = '0;
      end
      begin
        repeat (24) begin
          @(posedge clk);
          corr_pulses += int'(err_corr);
          uncorr_pulses += int'(err_uncorr);
        end
        #1;
        corr_pulses -= int'(m_cnt[0]);
        uncorr_pulses -= int'(m_cnt[1]);
      end
    join
    check(corr_pulses == 0, $sformatf("corrected pulses off by %0d", corr_pulses));
    check(uncorr_pulses == 0, $sformatf("uncorrectable pulses off by %0d", uncorr_pulses));
    rd_check(A_CNT_ECC_CORR);
    rd_check(A_CNT_ECC_UNCORR);
    rd_check(A_ECC_ADDR);
    rd_check(A_IRQ_STATUS);
    check(irq == |(m_irq_status & m_irq_enable), "interrupt level");

    // One-cycle pulse per event
    @(negedge clk);
    ecc = '{corrected: 1'b1, uncorrectable: 1'b0, lane_uncorrectable: 1'b0, range_error: 1'b0, addr: 17'h5, range_addr: '0};
    @(negedge clk);
    ecc = '0;
    model_ecc('{corrected: 1'b1, uncorrectable: 1'b0, lane_uncorrectable: 1'b0, range_error: 1'b0, addr: 17'h5, range_addr: '0});
    check(err_corr, "correctable pulse");
    @(negedge clk);
    check(!err_corr, "correctable pulse lasts one cycle");

    // Interrupt follows status one cycle later and masks by enable
    wr(A_IRQ_ENABLE, 6'h00);
    @(posedge clk);
    check(!irq, "interrupt masked");
    wr(A_IRQ_STATUS, 6'h3F);
    wr(A_IRQ_ENABLE, 6'h3F);
    rd_check(A_IRQ_STATUS);
    check(!irq, "no interrupt with a clear status");
    wr(A_CNT_ECC_CORR, 0);
    wr(A_CNT_ECC_UNCORR, 0);
  endtask

  task automatic test_ecc_counts();
    int         corr_pulses;
    int         uncorr_pulses;
    int         corr_cycles;
    int         uncorr_cycles;
    logic [1:0] resp;
    $display("test: several ECC events in one cycle");
    wr(A_IRQ_STATUS, 6'h3F);
    wr(A_IRQ_ENABLE, 6'h18);

    // Random counts, one pulse per cycle with events
    corr_pulses   = 0;
    uncorr_pulses = 0;
    corr_cycles   = 0;
    uncorr_cycles = 0;
    fork
      begin
        for (int i = 0; i < 200; i++) begin
          int corrected;
          int uncorrectable;
          @(negedge clk);
          corrected = ($urandom_range(0, 2) == 0) ? 0 : $urandom_range(1, SPAD_BANKS);
          uncorrectable = ($urandom_range(0, 2) == 0) ? 0 : $urandom_range(1, SPAD_BANKS);
          if (corrected + uncorrectable > SPAD_BANKS) uncorrectable = SPAD_BANKS - corrected;
          ecc = counted_event(corrected, uncorrectable, $urandom_range(0, 3) == 0, 17'($urandom));
          ecc_count = '{
              corrected: SPAD_EVENT_COUNT_W'(corrected),
              uncorrectable: SPAD_EVENT_COUNT_W'(uncorrectable)
          };
          ecc_count_driven = 1'b1;
          model_ecc_count(ecc, corrected, uncorrectable);
          corr_cycles += int'(corrected != 0);
          uncorr_cycles += int'(uncorrectable != 0);
        end
        @(negedge clk);
        ecc = '0;
        ecc_count = '0;
        ecc_count_driven = 1'b0;
      end
      begin
        repeat (204) begin
          @(posedge clk);
          corr_pulses += int'(err_corr);
          uncorr_pulses += int'(err_uncorr);
        end
      end
    join
    check(corr_pulses == corr_cycles, $sformatf(
          "%0d corrected pulses for %0d cycles with events", corr_pulses, corr_cycles));
    check(uncorr_pulses == uncorr_cycles, $sformatf(
          "%0d uncorrectable pulses for %0d cycles with events", uncorr_pulses, uncorr_cycles));
    rd_check(A_CNT_ECC_CORR);
    rd_check(A_CNT_ECC_UNCORR);
    rd_check(A_ECC_ADDR);
    rd_check(A_IRQ_STATUS);

    // Sixteen events of each kind give one pulse each
    @(negedge clk);
    ecc = counted_event(16, 16, 1'b0, 17'h1_FFFF);
    ecc_count = '{corrected: 5'd16, uncorrectable: 5'd16};
    ecc_count_driven = 1'b1;
    model_ecc_count(ecc, 16, 16);
    @(negedge clk);
    ecc = '0;
    ecc_count = '0;
    ecc_count_driven = 1'b0;
    check(err_corr && err_uncorr, "one pulse of each for sixteen events");
    @(negedge clk);
    check(!err_corr && !err_uncorr, "the pulse for sixteen events lasts one cycle");
    rd_check(A_CNT_ECC_CORR);
    rd_check(A_CNT_ECC_UNCORR);
    rd_check(A_ECC_ADDR);

    // Clear meeting a count above one, on both counters
    write_racing(A_CNT_ECC_CORR, 32'h0, 5, resp);
    check(resp == OKAY, "clear of CNT_ECC_CORR responds OKAY");
    m_cnt[0] = 0;
    model_ecc_count(counted_event(7, 16, 1'b0, 17'h0ABC), 7, 16);
    rd_check(A_CNT_ECC_CORR);
    check(model_read(A_CNT_ECC_CORR) == 7, "model keeps the seven racing events");
    write_racing(A_CNT_ECC_UNCORR, 32'h0, 5, resp);
    m_cnt[1] = 0;
    model_ecc_count(counted_event(7, 16, 1'b0, 17'h0ABC), 7, 16);
    rd_check(A_CNT_ECC_UNCORR);
    rd_check(A_CNT_ECC_CORR);

`ifndef VERILATOR
    // Saturate from just below the limit with counts above one
    @(negedge clk);
    force dut.u_count.cnt_r[0] = 32'hFFFF_FFF0;
    force dut.u_count.cnt_r[1] = 32'hFFFF_FFFE;
    @(negedge clk);
    release dut.u_count.cnt_r[0];
    release dut.u_count.cnt_r[1];
    m_cnt[0] = 32'hFFFF_FFF0;
    m_cnt[1] = 32'hFFFF_FFFE;
    for (int i = 0; i < 3; i++) begin
      @(negedge clk);
      ecc = counted_event(9, 2, 1'b0, 17'(i));
      ecc_count = '{corrected: 5'd9, uncorrectable: 5'd2};
      ecc_count_driven = 1'b1;
      model_ecc_count(ecc, 9, 2);
      @(negedge clk);
      ecc = '0;
      ecc_count = '0;
      ecc_count_driven = 1'b0;
      rd_check(A_CNT_ECC_CORR);
      rd_check(A_CNT_ECC_UNCORR);
    end
    check(m_cnt[0] == 32'hFFFF_FFFF && m_cnt[1] == 32'hFFFF_FFFF, "model saturates both");

    // Clear a saturated counter in the cycle of a count
    write_racing(A_CNT_ECC_UNCORR, 32'h0, 5, resp);
    m_cnt[1] = 0;
    model_ecc_count(counted_event(7, 16, 1'b0, 17'h0ABC), 7, 16);
    rd_check(A_CNT_ECC_UNCORR);
    rd_check(A_CNT_ECC_CORR);
`else
    $display("saturation with counts needs force, which this simulator build skips");
`endif
    wr(A_CNT_ECC_CORR, 0);
    wr(A_CNT_ECC_UNCORR, 0);
    wr(A_IRQ_STATUS, 6'h3F);
    rd_check(A_IRQ_STATUS);
  endtask

  function automatic void model_recovery(input int votes, input bit rep, input bit esc,
                                         input bit unc);
    m_cnt[3] = sat_add(m_cnt[3], votes);
    m_cnt[4] = sat_add(m_cnt[4], int'(rep));
    m_cnt[5] = sat_add(m_cnt[5], int'(esc));
    m_cnt[6] = sat_add(m_cnt[6], int'(unc));
  endfunction

  task automatic test_recovery();
    ecc_event_t e;
    int corr_pulses;
    int uncorr_pulses;
    int corr_expect;
    int uncorr_expect;
    logic [1:0] resp;
    $display("test: vote, replay, escalation and uncorrectable tile counters and error pulses");
    corr_pulses   = 0;
    uncorr_pulses = 0;
    corr_expect   = 0;
    uncorr_expect = 0;
    fork
      begin
        for (int i = 0; i < 300; i++) begin
          int votes;
          @(negedge clk);
          votes = ($urandom_range(0, 3) == 0) ? $urandom_range(1, N * N / 4) : 0;
          vote_corrected = VOTE_COUNT_W'(votes);
          replay = ($urandom_range(0, 3) == 0);
          escalate = replay && $urandom_range(0, 1);
          uncorr_tile = !replay && ($urandom_range(0, 7) == 0);
          e = '0;
          e.corrected = ($urandom_range(0, 5) == 0);
          e.uncorrectable = !e.corrected && ($urandom_range(0, 7) == 0);
          e.addr = 17'($urandom);
          ecc = e;
          model_ecc(e);
          model_recovery(votes, replay, escalate, uncorr_tile);
          corr_expect += int'(e.corrected || votes != 0);
          uncorr_expect += int'(e.uncorrectable || uncorr_tile);
        end
        @(negedge clk);
        ecc = '0;
        vote_corrected = '0;
        replay = 1'b0;
        escalate = 1'b0;
        uncorr_tile = 1'b0;
      end
      begin
        repeat (304) begin
          @(posedge clk);
          corr_pulses += int'(err_corr);
          uncorr_pulses += int'(err_uncorr);
        end
      end
    join
    check(corr_pulses == corr_expect, $sformatf(
          "%0d correctable pulses, expected %0d", corr_pulses, corr_expect));
    check(uncorr_pulses == uncorr_expect, $sformatf(
          "%0d uncorrectable pulses, expected %0d", uncorr_pulses, uncorr_expect));
    rd_check(A_CNT_VOTE_CORR);
    rd_check(A_CNT_REPLAY);
    rd_check(A_CNT_ESCALATE);
    rd_check(A_CNT_UNCORR_TILE);
    rd_check(A_CNT_ECC_CORR);
    rd_check(A_CNT_ECC_UNCORR);
    check(m_cnt[3] > 0 && m_cnt[4] > 0 && m_cnt[5] > 0 && m_cnt[6] > 0,
          "every new counter counted");

    // One pulse for several corrected outputs of one tile
    @(negedge clk);
    vote_corrected = VOTE_COUNT_W'(7);
    @(negedge clk);
    vote_corrected = '0;
    model_recovery(7, 1'b0, 1'b0, 1'b0);
    check(err_corr, "correctable pulse for a tile's corrected votes");
    @(negedge clk);
    check(!err_corr, "one pulse for the tile");

    // Counter clears meeting new events
    write_racing(A_CNT_VOTE_CORR, 32'h0, 4, resp);
    m_cnt[3] = 0;
    model_recovery(5, 1'b1, 1'b1, 1'b1);
    rd_check(A_CNT_VOTE_CORR);
    check(model_read(A_CNT_VOTE_CORR) == 5, "racing vote count kept");
    write_racing(A_CNT_UNCORR_TILE, 32'h0, 4, resp);
    m_cnt[6] = 0;
    model_recovery(5, 1'b1, 1'b1, 1'b1);
    rd_check(A_CNT_UNCORR_TILE);
    rd_check(A_CNT_REPLAY);
    rd_check(A_CNT_ESCALATE);
    wr(A_CNT_VOTE_CORR, 0);
    wr(A_CNT_REPLAY, 0);
    wr(A_CNT_ESCALATE, 0);
    wr(A_CNT_UNCORR_TILE, 0);
    wr(A_CNT_ECC_CORR, 0);
    wr(A_CNT_ECC_UNCORR, 0);
    wr(A_IRQ_STATUS, 6'h3F);
    rd_check(A_CNT_VOTE_CORR);
  endtask

  task automatic test_status_and_control();
    $display("test: status inputs, control pulses, alert and flush");
    idle_in = 1'b1;
    halted_in = 1'b1;
    init_done_in = 1'b1;
    eff_mode_in = MODE_TRIPLE;
    rd_check(A_STATUS);
    idle_in = 1'b0;
    halted_in = 1'b0;
    eff_mode_in = MODE_DUAL;
    rd_check(A_STATUS);

    // Mode state field
    for (int m = 0; m <= 4; m++) begin
      mode_state_in = mode_state_e'(m);
      rd_check(A_STATUS);
    end
    mode_state_in = MST_RUN;

    // Alert through the synchronizer
    @(negedge clk);
    rad_alert_in = 1'b1;
    @(posedge clk);
    check(!rad_alert, "alert not yet through");
    @(posedge clk);
    @(posedge clk);
    #1;
    check(rad_alert, "alert after two flops");
    rd_check(A_STATUS);
    rad_alert_in = 1'b0;
    repeat (3) @(posedge clk);
    rd_check(A_STATUS);

    // Resume and flush act for one cycle
    fork
      wr(A_CTRL, 32'h0000_0105);
      begin
        int resume_cycles = 0;
        repeat (12) begin
          @(posedge clk);
          resume_cycles += int'(resume);
        end
        check(resume_cycles == 1, $sformatf("resume lasts one cycle (%0d)", resume_cycles));
      end
    join
    check(enable && !stop && layer_replay, "control bits");
    rd_check(A_CTRL);
    wr(A_JOB_PUSH, {8'd0, 8'd1, 16'd1});
    wr(A_JOB_PUSH, {8'd0, 8'd2, 16'd1});
    rd_check(A_STATUS);
    fork
      wr(A_CTRL, 32'h0000_0200, 4'h2);
      begin
        int flush_cycles = 0;
        repeat (12) begin
          @(posedge clk);
          flush_cycles += int'(flush);
        end
        check(flush_cycles == 1, "flush lasts one cycle");
      end
    join
    m_jobs.delete();
    rd_check(A_STATUS);
    rd_check(A_CTRL);
    check(!job_valid, "flushed queue offers nothing");
    wr(A_CTRL, 32'h0000_0002);
    check(stop && !enable, "stop bit");
    wr(A_CTRL, 0);
  endtask

  // Count the cycles in which a one-cycle output pulses while a write completes
  task automatic write_counting(input logic [11:0] addr, input logic [31:0] data, input bit restart,
                                output int pulses);
    pulses = 0;
    fork
      wr(addr, data);
      repeat (14) begin
        @(posedge clk);
        pulses += restart ? int'(rate_restart) : int'(selftest_start);
      end
    join
  endtask

  // Drive a self-test failure for one cycle and apply it to the model
  task automatic selftest_failure(input fault_event_t f);
    @(negedge clk);
    st_fail  = 1'b1;
    st_fault = f;
    @(posedge clk);
    #1;
    check(floor_mode == model_sat_mode(2'd2), "floor raised in the cycle after the failure");
    @(negedge clk);
    st_fail = 1'b0;
    st_fault = $urandom;
    m_irq_status[2] = 1'b1;
    m_cnt[7] = sat_add(m_cnt[7], 1);
    m_floor = model_sat_mode(2'd2);
    if (m_faults.size() < QUEUE_DEPTH) model_fault_push(f, st_report);
    else m_cnt[9] = sat_add(m_cnt[9], 1);
  endtask

  task automatic test_safety();
    int pulses;
    int uncorr_pulses;
    fault_event_t f;
    logic [1:0] resp;
    $display("test: safety registers, self-test start and failure reports");

    // Register values reach the safety unit
    wr(A_SELFTEST_INTERVAL, 32'h0000_1234);
    wr(A_SCRUB_INTERVAL, 32'h0000_0077, 4'h1);
    wr(A_SCRUB_INTERVAL_ALERT, 32'h0009_0005);
    wr(A_FAULT_THRESHOLD, 32'hFFFF_0302);
    check(safety_cfg.selftest_interval == m_st_interval, "self-test interval to the unit");
    check(safety_cfg.scrub_interval == m_scrub, "scrub interval to the unit");
    check(safety_cfg.scrub_interval_alert == m_scrub_alert, "alert scrub interval to the unit");
    check(safety_cfg.fault_threshold == 16'h0302, "thresholds to the unit");
    rd_check(A_FAULT_THRESHOLD);
    rd_check(A_SCRUB_INTERVAL);

    // START pulses once and reads as zero, PERIODIC is kept
    write_counting(A_SELFTEST_CTRL, 32'h3, 1'b0, pulses);
    check(pulses == 1, $sformatf("START pulses once (%0d)", pulses));
    check(safety_cfg.selftest_periodic, "PERIODIC set");
    rd_check(A_SELFTEST_CTRL);
    write_counting(A_SELFTEST_CTRL, 32'h0, 1'b0, pulses);
    check(pulses == 0, "no pulse without START");
    check(!safety_cfg.selftest_periodic, "PERIODIC cleared");

    // A write of either rate register restarts the window once
    write_counting(A_FAULT_WINDOW, 32'h0000_0100, 1'b1, pulses);
    check(pulses == 1, $sformatf("window write restarts (%0d)", pulses));
    check(safety_cfg.fault_window == 32'h100, "window to the unit");
    write_counting(A_FAULT_THRESHOLD, 32'h0000_0201, 1'b1, pulses);
    check(pulses == 1, "threshold write restarts");
    write_counting(A_SCRUB_INTERVAL, 32'h0000_0400, 1'b1, pulses);
    check(pulses == 0, "other writes do not restart");

    // Status inputs
    st_status_in = '{
        passes: 8'd3,
        abandoned: 1'b1,
        fail_subpass: 3'd4,
        timeout: 1'b1,
        running: 1'b1,
        fail: 1'b1,
        done: 1'b1
    };
    st_sig_in = 32'hDEAD_BEEF;
    sweeps_in = 32'd17;
    st_busy_in = 1'b1;
    mode_state_in = MST_REGROUP;
    rd_check(A_SELFTEST_STATUS);
    rd_check(A_SELFTEST_SIG);
    rd_check(A_SCRUB_SWEEPS);
    rd_check(A_STATUS);
    st_busy_in = 1'b0;
    mode_state_in = MST_RUN;
    rd_check(A_STATUS);

    // A failure writes a record, counts, interrupts, pulses the error output and raises the floor
    wr(A_MODE_FLOOR, 0);
    f = '{
        mode: MODE_TRIPLE,
        layer_id: 16'hFFFF,
        seq: 16'd64,
        row: 5'd0,
        col: 5'd0,
        extra: 6'd0
    };
    uncorr_pulses = 0;
    fork
      selftest_failure(f);
      repeat (6) begin
        @(posedge clk);
        uncorr_pulses += int'(err_uncorr);
      end
    join
    check(uncorr_pulses == 1, $sformatf("one uncorrectable pulse (%0d)", uncorr_pulses));
    rd_check(A_MODE_FLOOR);
    rd_check(A_CNT_SELFTEST_FAIL);
    rd_check(A_CNT_MISMATCH);
    rd_check(A_IRQ_STATUS);
    rd_check(A_FAULT_INFO);
    rd_check(A_FAULT_TILE);
    wr(A_FAULT_POP, 1);

    // A failure wins over a floor write in the same cycle
    write_racing(A_MODE_FLOOR, 32'h0, 6, resp);
    check(resp == OKAY, "raced floor write response");
    m_floor = model_sat_mode(2'd2);
    m_irq_status[2] = 1'b1;
    m_cnt[7] = sat_add(m_cnt[7], 1);
    model_fault_push('{mode: MODE_DUAL, layer_id: 16'hFFFF, seq: 16'd32, row: 5'd0, col: 5'd0,
                       extra: 6'd0}, st_report);
    rd_check(A_MODE_FLOOR);
    rd_check(A_CNT_SELFTEST_FAIL);
    rd_check(A_FAULT_TILE);
    wr(A_FAULT_POP, 1);

    // Software lowers the floor again
    wr(A_MODE_FLOOR, 0);
    rd_check(A_MODE_FLOOR);
    wr(A_CNT_SELFTEST_FAIL, 0);
    rd_check(A_CNT_SELFTEST_FAIL);
    wr(A_IRQ_STATUS, 32'h3F);
    rd_check(A_IRQ_STATUS);
  endtask

  task automatic test_perf();
    int job_len;
    int layer_len;
    completion_t rec;
    $display("test: cycle measurements");
    wr(A_JOB_PUSH, {8'd0, 8'd3, 16'd1});
    take_job();
    begin
      longint start_cycle;
      longint layer_end_cycle;
      longint cpl_cycle;
      layer_len = $urandom_range(3, 40);
      job_len   = layer_len + $urandom_range(2, 30);
      @(negedge clk);
      job_start   = 1'b1;
      layer_start = 1'b1;
      start_cycle = cycle;
      @(negedge clk);
      job_start   = 1'b0;
      layer_start = 1'b0;
      repeat (layer_len - 1) @(negedge clk);
      layer_end = 1'b1;
      layer_end_cycle = cycle;
      @(negedge clk);
      layer_end = 1'b0;
      repeat (job_len - layer_len - 1) @(negedge clk);
      rec = '{id: 8'd3, status: STATUS_OK, desc_index: 16'd0, fail_addr: 40'd0};
      cpl_cycle = cycle + 1;
      push_cpl(rec);
      m_perf_job   = 32'(cpl_cycle - start_cycle);
      m_perf_layer = 32'(layer_end_cycle - start_cycle);
    end
    rd_check(A_PERF_JOB);
    rd_check(A_PERF_LAYER);
    wr(A_CPL_POP, 1);
    wr(A_IRQ_STATUS, 6'h3F);
  endtask

  task automatic test_reset_mid_traffic();
    logic [31:0] data;
    logic [ 1:0] resp;
    $display("test: reset in mid-transaction and the first cycle after reset");
    wr(A_ALERT_HOLDOFF, 32'h1234_5678);

    // Address accepted, data not yet, then reset
    @(negedge clk);
    awvalid = 1'b1;
    awaddr  = A_ALERT_HOLDOFF;
    @(posedge clk);
    @(negedge clk);
    awvalid = 1'b0;
    arvalid = 1'b1;
    araddr  = A_ID;
    @(posedge clk);
    @(negedge clk);
    arvalid = 1'b0;
    apply_reset(3);
    repeat (4) begin
      @(posedge clk);
      check(!bvalid && !rvalid, "no response for a transaction cut by reset");
    end
    rd_check(A_ALERT_HOLDOFF);

    // Data alone after reset gets no response
    @(negedge clk);
    wvalid = 1'b1;
    wdata  = 32'h0000_0042;
    wstrb  = 4'hF;
    @(posedge clk);
    @(negedge clk);
    wvalid = 1'b0;
    repeat (4) begin
      @(posedge clk);
      check(!bvalid, "no response to data without address");
    end
    @(negedge clk);
    awvalid = 1'b1;
    awaddr  = A_MODE_FLOOR;
    @(posedge clk);
    @(negedge clk);
    awvalid = 1'b0;
    bready  = 1'b1;
    do @(posedge clk); while (!bvalid);
    check(bresp == OKAY, "response once the address arrives");
    @(negedge clk);
    bready = 1'b0;
    void'(model_write(A_MODE_FLOOR, 32'h42, 4'hF, 1'b0));
    rd_check(A_MODE_FLOOR);

    // Requests held through reset are accepted in the first cycle after it
    @(negedge clk);
    rst_n   = 1'b0;
    awvalid = 1'b1;
    awaddr  = A_JOB_ADDR_LO;
    wvalid  = 1'b1;
    wdata   = 32'hABCD_0040;
    arvalid = 1'b1;
    araddr  = A_ID;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    model_reset();
    @(posedge clk);
    check(awready && wready && arready, "accepted in the first cycle after reset");
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    bready  = 1'b1;
    rready  = 1'b1;
    do @(posedge clk); while (!rvalid);
    check(rdata == 32'h4348_5731 && rresp == OKAY, "first read after reset");
    @(negedge clk);
    bready = 1'b0;
    rready = 1'b0;
    void'(model_write(A_JOB_ADDR_LO, 32'hABCD_0040, 4'hF, 1'b0));
    rd_check(A_JOB_ADDR_LO);
    data = '0;
    resp = '0;
  endtask

  task automatic test_saturation();
    $display("test: counter saturation");
`ifndef VERILATOR
    // Start the counter two below its limit, since counting there takes 2^32 events
    @(negedge clk);
    force dut.u_count.cnt_r[0] = 32'hFFFF_FFFD;
    @(negedge clk);
    release dut.u_count.cnt_r[0];
    m_cnt[0] = 32'hFFFF_FFFD;
    for (int i = 0; i < 4; i++) begin
      @(negedge clk);
      ecc = '{corrected: 1'b1, uncorrectable: 1'b0, lane_uncorrectable: 1'b0, range_error: 1'b0, addr: 17'(i), range_addr: '0};
      model_ecc(ecc);
      @(negedge clk);
      ecc = '0;
      rd_check(A_CNT_ECC_CORR);
    end
    check(m_cnt[0] == 32'hFFFF_FFFF, "model saturates");
    wr(A_CNT_ECC_CORR, 0);
    rd_check(A_CNT_ECC_CORR);
    wr(A_IRQ_STATUS, 6'h3F);
`else
    $display("counter saturation needs force, which this simulator build skips");
`endif
  endtask

  task automatic test_random();
    logic [11:0] rw_regs[$] = '{
        A_CTRL,
        A_IRQ_ENABLE,
        A_JOB_ADDR_LO,
        A_JOB_ADDR_HI,
        A_MODE_FLOOR,
        A_ALERT_MODE,
        A_ALERT_HOLDOFF,
        A_AXI_ATTR,
        A_SELFTEST_INTERVAL,
        A_SCRUB_INTERVAL,
        A_SCRUB_INTERVAL_ALERT,
        A_FAULT_WINDOW,
        A_FAULT_THRESHOLD,
        A_SELFTEST_SIG,
        A_ID,
        A_CAPS,
        A_CNT_REPLAY
    };
    $display("test: random register traffic");
    for (int i = 0; i < 300; i++) begin
      logic [11:0] addr;
      case ($urandom_range(
          0, 5
      ))
        0: addr = {$urandom_range(0, 1023), 2'b00};
        default: addr = rw_regs[$urandom_range(0, rw_regs.size()-1)];
      endcase
      if (addr == A_CTRL || addr == A_JOB_PUSH || addr == A_CPL_POP || addr == A_FAULT_POP)
        addr = A_AXI_ATTR;
      if ($urandom_range(0, 1)) wr(addr, $urandom, 4'($urandom));
      else rd_check(addr);
    end
  endtask

  initial begin
    $display("chw_ctrl unit test, N %0d, TRIPLE %0d, INT4 %0d, DEPTHWISE %0d", N, ENABLE_TRIPLE,
             ENABLE_INT4, ENABLE_DEPTHWISE);
    build_table();
    model_reset();
    repeat (3) @(posedge clk);
    apply_reset(4);
    test_reset_values();
    test_unmapped();
    test_channel_orders();
    test_modes();
    test_job_queue();
    test_cpl_queue();
    test_faults();
    test_races();
    test_events();
    test_ecc_counts();
    test_recovery();
    test_status_and_control();
    test_safety();
    test_perf();
    test_saturation();
    test_random();
    test_reset_mid_traffic();
    test_repair_ctrl();
    test_repair_status();
    test_repair_events();
    test_fault_pass();
    test_floor_restore();
    check_repair_pulses("end of test");
    $display("%0d passed, %0d failed", pass_count, fail_count);
    if (fail_count != 0) $error("chw_ctrl unit test failed");
    $finish;
  end

endmodule
