// Control interface

module chw_ctrl
  import chw_pkg::*;
  import chw_safety_pkg::*;
  import chw_ctrl_pkg::*;
#(
    parameter int N = ARRAY_DIM,
    parameter bit ENABLE_TRIPLE = 1'b1,
    parameter bit ENABLE_INT4 = 1'b1,
    parameter bit ENABLE_DEPTHWISE = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Lite slave
    input  logic                   i_s_awvalid,
    output logic                   o_s_awready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Protection attributes are ignored and offsets are word aligned
    input  logic [AXIL_ADDR_W-1:0] i_s_awaddr,
    input  logic [            2:0] i_s_awprot,
    input  logic                   i_s_wvalid,
    output logic                   o_s_wready,
    input  logic [AXIL_DATA_W-1:0] i_s_wdata,
    input  logic [            3:0] i_s_wstrb,
    output logic                   o_s_bvalid,
    input  logic                   i_s_bready,
    output logic [            1:0] o_s_bresp,
    input  logic                   i_s_arvalid,
    output logic                   o_s_arready,
    input  logic [AXIL_ADDR_W-1:0] i_s_araddr,
    input  logic [            2:0] i_s_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                   o_s_rvalid,
    input  logic                   i_s_rready,
    output logic [AXIL_DATA_W-1:0] o_s_rdata,
    output logic [            1:0] o_s_rresp,

    // Interrupt and error pulses
    output logic o_irq,
    output logic o_err_correctable,
    output logic o_err_uncorrectable,

    // Radiation alert
    input  logic i_rad_alert,
    output logic o_rad_alert,

    // Job queue
    output logic o_job_valid,
    output job_t o_job,
    input  logic i_job_ready,
    output logic o_job_queued,

    // Completion queue
    input logic        i_cpl_valid,
    input completion_t i_cpl,

    // Block control
    output logic o_enable,
    output logic o_stop,
    output logic o_resume,
    output logic o_flush,
    input  logic i_idle,
    input  logic i_halted,

    // Mode control
    output mode_e              o_floor_mode,
    output mode_e              o_alert_mode,
    output logic        [31:0] o_alert_holdoff,
    output logic               o_layer_replay,
    input  mode_e              i_eff_mode,
    input  mode_state_e        i_mode_state,

    // AXI4 master attributes
    output logic [3:0] o_arcache,
    output logic [3:0] o_awcache,
    output logic [2:0] o_arprot,
    output logic [2:0] o_awprot,

    // Events and measurements
    // The lane flag of an uncorrectable event is for the command processor's abort address
    /* verilator lint_off UNUSEDSIGNAL */
    input ecc_event_t   i_ecc_event,
    /* verilator lint_on UNUSEDSIGNAL */
    input ecc_count_t   i_ecc_count,
    input logic         i_spad_init_done,
    input logic         i_fault_valid,
    input fault_event_t i_fault,
    input logic         i_job_start,
    input logic         i_layer_start,
    input logic         i_layer_end,

    // Recovery events from the drain checker
    input logic [VOTE_COUNT_W-1:0] i_vote_corrected,
    input logic                    i_replay,
    input logic                    i_escalate,
    input logic                    i_uncorrectable_tile,

    // Safety unit
    output safety_cfg_t             o_safety_cfg,
    output logic                    o_selftest_start,
    output logic                    o_rate_restart,
    input  selftest_status_t        i_selftest_status,
    input  logic             [31:0] i_selftest_sig,
    input  logic                    i_selftest_busy,
    input  logic             [31:0] i_scrub_sweeps,
    input  logic                    i_selftest_fail,
    input  fault_event_t            i_selftest_fault,
    input  pass_report_t            i_selftest_report,

    // Spare-column repair
    output repair_cfg_t    o_repair_cfg,
    input  repair_status_t i_repair_status,
    input  repair_event_t  i_repair_event,
    input  logic           i_map_corrected,
    input  logic           i_map_error
);

  localparam int LEVEL_W = $clog2(QUEUE_DEPTH + 2);
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam mode_e ALERT_MODE_RESET = ENABLE_TRIPLE ? MODE_TRIPLE : MODE_DUAL;

  // Write channel state
  logic                                 aw_full_r;
  logic         [      REG_W-1:0]       aw_word_r;
  logic                                 w_full_r;
  logic         [AXIL_DATA_W-1:0]       w_data_r;
  logic         [            3:0]       w_strb_r;
  logic                                 bvalid_r;
  logic         [            1:0]       bresp_r;

  // Read channel state
  logic                                 rd_pend_r;
  logic         [      REG_W-1:0]       rd_word_r;
  logic                                 rvalid_r;
  logic         [AXIL_DATA_W-1:0]       rdata_r;
  logic         [            1:0]       rresp_r;

  // Programmed registers
  logic                                 ctrl_enable_r;
  logic                                 ctrl_stop_r;
  logic                                 ctrl_replay_r;
  logic                                 resume_r;
  logic                                 flush_r;
  logic         [      IRQ_W-1:0]       irq_status_r;
  logic         [      IRQ_W-1:0]       irq_enable_r;
  logic                                 irq_r;
  logic         [           31:0]       job_addr_lo_r;
  logic         [            7:0]       job_addr_hi_r;
  mode_e                                floor_mode_r;
  mode_e                                alert_mode_r;
  logic         [           31:0]       alert_holdoff_r;
  logic         [           14:0]       axi_attr_r;
  safety_cfg_t                          safety_cfg;

  // Status and measurements
  logic         [    NUM_CNT-1:0][31:0] cnt;
  logic         [    NUM_CNT-1:0]       cnt_clear;
  logic                                 ecc_uncorr;
  logic         [           16:0]       ecc_addr;
  logic                                 err_corr;
  logic                                 err_uncorr;
  logic                                 busy;
  logic         [           31:0]       perf_job;
  logic         [           31:0]       perf_layer;

  // Write decode
  logic                                 wr_en;
  logic                                 wr_any_strb;
  logic                                 wr_mapped;
  logic                                 wr_ctrl;
  logic                                 wr_irq_status;
  logic                                 wr_irq_enable;
  logic                                 wr_job_addr_lo;
  logic                                 wr_job_addr_hi;
  logic                                 wr_job_push;
  logic                                 wr_cpl_pop;
  logic                                 wr_mode_floor;
  logic                                 wr_alert_mode;
  logic                                 wr_alert_holdoff;
  logic                                 wr_fault_pop;
  logic                                 wr_cnt_clear;
  logic                                 wr_axi_attr;
  logic                                 wr_repair_ctrl;
  logic         [           31:0]       wr_byte_mask;

  // Queues
  logic         [    LEVEL_W-1:0]       job_level;
  job_t                                 job_new;
  logic                                 push_refused;
  logic                                 cpl_fifo_valid;
  completion_t                          cpl_head;
  logic         [    LEVEL_W-1:0]       cpl_level;
  logic                                 fault_fifo_valid;
  fault_event_t                         fault_head;
  pass_report_t                         fault_head_report;
  logic         [    LEVEL_W-1:0]       fault_level;
  logic                                 fault_dropped;
  logic                                 fault_in_valid;

  // Events
  logic         [      IRQ_W-1:0]       irq_events;
  logic                                 rad_alert_sync;
  logic         [AXIL_DATA_W-1:0]       rd_mux;
  logic                                 rd_mapped;

  // Spare-column repair
  logic                                 repair_refused;
  logic                                 floor_restore;
  mode_e                                floor_saved;
  logic                                 repair_done;
  logic                                 repair_fail;
  logic                                 cnt_repair;
  logic                                 cnt_map_corr;
  logic                                 repair_corr;
  logic                                 repair_uncorr;
  logic         [           31:0]       repair_ctrl_word;
  logic         [           31:0]       repair_status_word;
  logic         [           31:0]       repair_fail_map_word;

  // Saturate a written mode to the build
  function automatic mode_e sat_mode(input logic [1:0] value);
    if (value >= 2'd2) begin
      return ENABLE_TRIPLE ? MODE_TRIPLE : MODE_DUAL;
    end
    return mode_e'(value);
  endfunction

  // Merge written bytes under the strobes
  function automatic logic [31:0] merge_bytes(input logic [31:0] old_value, input logic [31:0] data,
                                              input logic [31:0] mask);
    return (old_value & ~mask) | (data & mask);
  endfunction

  // AXI4-Lite handshakes
  // Gate ready and valid with the reset itself. The ports are then quiet from the first cycle of a
  // synchronous reset, and ready is open in the first cycle after it.
  assign o_s_awready = i_rst_n && !aw_full_r && !bvalid_r;
  assign o_s_wready = i_rst_n && !w_full_r && !bvalid_r;
  assign o_s_arready = i_rst_n && !rd_pend_r && !rvalid_r;
  assign o_s_bvalid = i_rst_n && bvalid_r;
  assign o_s_bresp = bresp_r;
  assign o_s_rvalid = i_rst_n && rvalid_r;
  assign o_s_rdata = rdata_r;
  assign o_s_rresp = rresp_r;

  // Decode the held write
  assign wr_en = aw_full_r && w_full_r;
  assign wr_any_strb = |w_strb_r;
  assign wr_ctrl = wr_en && (aw_word_r == REG_CTRL);
  assign wr_irq_status = wr_en && (aw_word_r == REG_IRQ_STATUS);
  assign wr_irq_enable = wr_en && (aw_word_r == REG_IRQ_ENABLE);
  assign wr_job_addr_lo = wr_en && (aw_word_r == REG_JOB_ADDR_LO);
  assign wr_job_addr_hi = wr_en && (aw_word_r == REG_JOB_ADDR_HI);
  assign wr_job_push = wr_en && (aw_word_r == REG_JOB_PUSH) && wr_any_strb;
  assign wr_cpl_pop = wr_en && (aw_word_r == REG_CPL_POP) && wr_any_strb;
  assign wr_mode_floor = wr_en && (aw_word_r == REG_MODE_FLOOR) && w_strb_r[0];
  assign wr_alert_mode = wr_en && (aw_word_r == REG_ALERT_MODE) && w_strb_r[0];
  assign wr_alert_holdoff = wr_en && (aw_word_r == REG_ALERT_HOLDOFF);
  assign wr_fault_pop = wr_en && (aw_word_r == REG_FAULT_POP) && wr_any_strb;
  assign wr_axi_attr = wr_en && (aw_word_r == REG_AXI_ATTR);
  assign wr_repair_ctrl = wr_en && (aw_word_r == REG_REPAIR_CTRL);
  assign wr_cnt_clear     = wr_en && (aw_word_r >= REG_CNT_FIRST)
                            && (aw_word_r < REG_CNT_FIRST + REG_W'(NUM_CNT));

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      wr_byte_mask[8*b+:8] = {8{w_strb_r[b]}};
    end
  end

  // Check the write offset against the map
  always_comb begin
    case (aw_word_r)
      REG_ID, REG_CAPS, REG_CTRL, REG_STATUS, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_JOB_ADDR_LO,
      REG_JOB_ADDR_HI, REG_JOB_PUSH, REG_CPL_STATUS, REG_CPL_INDEX, REG_CPL_ADDR_LO,
      REG_CPL_ADDR_HI, REG_CPL_POP, REG_MODE_FLOOR, REG_ALERT_MODE, REG_ALERT_HOLDOFF,
      REG_FAULT_INFO, REG_FAULT_TILE, REG_FAULT_POP, REG_ECC_ADDR, REG_AXI_ATTR, REG_PERF_JOB,
      REG_PERF_LAYER, REG_SELFTEST_CTRL, REG_SELFTEST_INTERVAL, REG_SELFTEST_STATUS,
      REG_SELFTEST_SIG, REG_SCRUB_INTERVAL, REG_SCRUB_INTERVAL_ALERT, REG_SCRUB_SWEEPS,
      REG_FAULT_WINDOW, REG_FAULT_THRESHOLD, REG_FAULT_PASS, REG_REPAIR_CTRL, REG_REPAIR_STATUS,
      REG_REPAIR_FAIL_MAP:
      wr_mapped = 1'b1;
      default:
      wr_mapped = (aw_word_r >= REG_CNT_FIRST) && (aw_word_r < REG_CNT_FIRST + REG_W'(NUM_CNT));
    endcase
  end

  assign job_new.id = w_data_r[23:16];
  assign job_new.count = w_data_r[15:0];
  assign job_new.desc_addr = {job_addr_hi_r, job_addr_lo_r};

  // Write channel
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_full_r <= 1'b0;
      w_full_r  <= 1'b0;
      bvalid_r  <= 1'b0;
      bresp_r   <= RESP_OKAY;
    end else begin
      if (wr_en) begin
        aw_full_r <= 1'b0;
        w_full_r  <= 1'b0;
        bvalid_r  <= 1'b1;
        bresp_r   <= (!wr_mapped || push_refused || repair_refused) ? RESP_SLVERR : RESP_OKAY;
      end else begin
        if (i_s_awvalid && o_s_awready) begin
          aw_full_r <= 1'b1;
        end
        if (i_s_wvalid && o_s_wready) begin
          w_full_r <= 1'b1;
        end
        if (bvalid_r && i_s_bready) begin
          bvalid_r <= 1'b0;
        end
      end
    end
  end

  // Held write address and data need no reset
  always_ff @(posedge i_clk) begin
    if (i_s_awvalid && o_s_awready) begin
      aw_word_r <= i_s_awaddr[AXIL_ADDR_W-1:2];
    end
    if (i_s_wvalid && o_s_wready) begin
      w_data_r <= i_s_wdata;
      w_strb_r <= i_s_wstrb;
    end
  end

  // Control, mode and attribute registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_enable_r   <= 1'b0;
      ctrl_stop_r     <= 1'b0;
      ctrl_replay_r   <= 1'b0;
      resume_r        <= 1'b0;
      flush_r         <= 1'b0;
      irq_enable_r    <= '0;
      job_addr_lo_r   <= '0;
      job_addr_hi_r   <= '0;
      floor_mode_r    <= MODE_PERF;
      alert_mode_r    <= ALERT_MODE_RESET;
      alert_holdoff_r <= HOLDOFF_RESET;
      axi_attr_r      <= '0;
    end else begin
      resume_r <= wr_ctrl && w_data_r[8] && wr_any_strb;
      flush_r  <= wr_ctrl && w_data_r[9] && wr_any_strb;
      if (wr_ctrl && w_strb_r[0]) begin
        ctrl_enable_r <= w_data_r[0];
        ctrl_stop_r   <= w_data_r[1];
        ctrl_replay_r <= w_data_r[2];
      end
      if (wr_irq_enable && w_strb_r[0]) begin
        irq_enable_r <= w_data_r[IRQ_W-1:0];
      end
      if (wr_job_addr_lo) begin
        job_addr_lo_r <= merge_bytes(job_addr_lo_r, w_data_r, wr_byte_mask);
      end
      if (wr_job_addr_hi && w_strb_r[0]) begin
        job_addr_hi_r <= w_data_r[7:0];
      end
      // Raise the floor on a failed self-test, which wins over a write in the same cycle
      if (i_selftest_fail) begin
        floor_mode_r <= sat_mode(2'd2);
      end else if (wr_mode_floor) begin
        floor_mode_r <= sat_mode(w_data_r[1:0]);
      end else if (floor_restore) begin
        floor_mode_r <= floor_saved;
      end
      if (wr_alert_mode) begin
        alert_mode_r <= sat_mode(w_data_r[1:0]);
      end
      if (wr_alert_holdoff) begin
        alert_holdoff_r <= merge_bytes(alert_holdoff_r, w_data_r, wr_byte_mask);
      end
      if (wr_axi_attr) begin
        axi_attr_r <=
            merge_bytes({17'd0, axi_attr_r}, w_data_r, wr_byte_mask & 32'h0000_77FF) [14:0];
      end
    end
  end

  // Self-test, scrub and fault-rate registers
  chw_ctrl_safety u_safety_regs (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_wr_en         (wr_en),
      .i_wr_word       (aw_word_r),
      .i_wr_data       (w_data_r),
      .i_wr_strb       (w_strb_r),
      .o_safety_cfg    (safety_cfg),
      .o_selftest_start(o_selftest_start),
      .o_rate_restart  (o_rate_restart)
  );

  // Job, completion and fault queues
  chw_ctrl_queue #(
      .LEVEL_W(LEVEL_W)
  ) u_queue (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_push             (wr_job_push),
      .i_push_job         (job_new),
      .o_push_refused     (push_refused),
      .i_flush            (wr_ctrl && w_data_r[9] && wr_any_strb),
      .i_cpl_pop          (wr_cpl_pop),
      .i_fault_pop        (wr_fault_pop),
      .o_job_valid        (o_job_valid),
      .o_job              (o_job),
      .i_job_ready        (i_job_ready),
      .o_job_level        (job_level),
      .o_job_queued       (o_job_queued),
      .o_busy             (busy),
      .i_cpl_valid        (i_cpl_valid),
      .i_cpl              (i_cpl),
      .o_cpl_head_valid   (cpl_fifo_valid),
      .o_cpl_head         (cpl_head),
      .o_cpl_level        (cpl_level),
      .i_fault_valid      (i_fault_valid),
      .i_fault            (i_fault),
      .i_selftest_fail    (i_selftest_fail),
      .i_selftest_fault   (i_selftest_fault),
      .i_selftest_report  (i_selftest_report),
      .o_fault_in_valid   (fault_in_valid),
      .o_fault_dropped    (fault_dropped),
      .o_fault_head_valid (fault_fifo_valid),
      .o_fault_head       (fault_head),
      .o_fault_head_report(fault_head_report),
      .o_fault_level      (fault_level)
  );

  // Collect interrupt events
  always_comb begin
    irq_events                    = '0;
    irq_events[IRQ_JOB_DONE]      = i_cpl_valid && (i_cpl.status == STATUS_OK);
    irq_events[IRQ_JOB_ABORT]     = i_cpl_valid && (i_cpl.status != STATUS_OK);
    irq_events[IRQ_FAULT]         = fault_in_valid;
    irq_events[IRQ_ECC_CORR]      = i_ecc_event.corrected;
    irq_events[IRQ_ECC_UNCORR]    = i_ecc_event.uncorrectable;
    irq_events[IRQ_QUEUE_REFUSED] = push_refused;
    irq_events[IRQ_REPAIR_DONE]   = repair_done;
    irq_events[IRQ_REPAIR_FAIL]   = repair_fail;
  end

  // Interrupt status, where an event wins over a clearing write
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      irq_status_r <= (irq_status_r & ~((wr_irq_status && w_strb_r[0]) ? w_data_r[IRQ_W-1:0] : '0))
          | irq_events;
      irq_r <= |(irq_status_r & irq_enable_r);
    end
  end

  // Counters and measurements
  always_comb begin
    for (int i = 0; i < NUM_CNT; i++) begin
      cnt_clear[i] = wr_cnt_clear && (aw_word_r == REG_CNT_FIRST + REG_W'(i));
    end
  end

  chw_ctrl_count u_count (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_ecc_event         (i_ecc_event),
      .i_ecc_count         (i_ecc_count),
      .i_fault_valid       (i_fault_valid),
      .i_fault             (i_fault),
      .i_vote_corrected    (i_vote_corrected),
      .i_replay            (i_replay),
      .i_escalate          (i_escalate),
      .i_uncorrectable_tile(i_uncorrectable_tile),
      .i_selftest_fail     (i_selftest_fail),
      .i_push_refused      (push_refused),
      .i_fault_dropped     (fault_dropped),
      .i_repair_commit     (cnt_repair),
      .i_map_corrected     (cnt_map_corr),
      .i_repair_corr       (repair_corr),
      .i_repair_uncorr     (repair_uncorr),
      .i_clear             (cnt_clear),
      .o_count             (cnt),
      .o_ecc_uncorr        (ecc_uncorr),
      .o_ecc_addr          (ecc_addr),
      .o_err_corr          (err_corr),
      .o_err_uncorr        (err_uncorr),
      .i_job_start         (i_job_start),
      .i_cpl_valid         (i_cpl_valid),
      .i_layer_start       (i_layer_start),
      .i_layer_end         (i_layer_end),
      .o_perf_job          (perf_job),
      .o_perf_layer        (perf_layer)
  );

  // Repair control, status and events
  chw_ctrl_repair #(
      .N(N)
  ) u_repair (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_wr           (wr_repair_ctrl),
      .i_wr_data      (w_data_r),
      .i_wr_strb      (w_strb_r),
      .o_wr_refused   (repair_refused),
      .o_repair_cfg   (o_repair_cfg),
      .i_repair_status(i_repair_status),
      .i_repair_event (i_repair_event),
      .i_map_corrected(i_map_corrected),
      .i_map_error    (i_map_error),
      .i_selftest_fail(i_selftest_fail),
      .i_floor_write  (wr_mode_floor),
      .i_floor_mode   (floor_mode_r),
      .o_floor_restore(floor_restore),
      .o_floor_saved  (floor_saved),
      .o_repair_done  (repair_done),
      .o_repair_fail  (repair_fail),
      .o_cnt_repair   (cnt_repair),
      .o_cnt_map_corr (cnt_map_corr),
      .o_err_corr     (repair_corr),
      .o_err_uncorr   (repair_uncorr),
      .o_ctrl_word    (repair_ctrl_word),
      .o_status_word  (repair_status_word),
      .o_fail_map_word(repair_fail_map_word)
  );

  // Radiation alert synchronizer
  chw_sync2 #(
      .WIDTH(1)
  ) u_alert_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(i_rad_alert),
      .o_sync (rad_alert_sync)
  );

  // Read multiplexer
  always_comb begin
    rd_mux    = '0;
    rd_mapped = 1'b1;
    case (rd_word_r)
      REG_ID: rd_mux = BLOCK_ID;
      REG_CAPS: begin
        rd_mux[7:0]   = 8'(N);
        rd_mux[8]     = ENABLE_TRIPLE;
        rd_mux[9]     = ENABLE_INT4;
        rd_mux[10]    = ENABLE_DEPTHWISE;
        rd_mux[11]    = 1'b1;
        rd_mux[19:16] = 4'(HOLD_SLOTS);
        rd_mux[23:20] = 4'(QUEUE_DEPTH);
      end
      REG_CTRL: rd_mux[2:0] = {ctrl_replay_r, ctrl_stop_r, ctrl_enable_r};
      REG_STATUS: begin
        rd_mux[0]     = i_idle;
        rd_mux[1]     = i_halted;
        rd_mux[2]     = i_spad_init_done;
        rd_mux[3]     = rad_alert_sync;
        rd_mux[5:4]   = i_eff_mode;
        rd_mux[6]     = busy;
        rd_mux[11:8]  = job_level;
        rd_mux[15:12] = cpl_level;
        rd_mux[19:16] = fault_level;
        rd_mux[22:20] = i_mode_state;
        rd_mux[23]    = i_selftest_busy;
      end
      REG_IRQ_STATUS: rd_mux[IRQ_W-1:0] = irq_status_r;
      REG_IRQ_ENABLE: rd_mux[IRQ_W-1:0] = irq_enable_r;
      REG_JOB_ADDR_LO: rd_mux = job_addr_lo_r;
      REG_JOB_ADDR_HI: rd_mux[7:0] = job_addr_hi_r;
      REG_CPL_STATUS: begin
        if (cpl_fifo_valid) begin
          rd_mux[31]    = 1'b1;
          rd_mux[23:16] = cpl_head.id;
          rd_mux[3:0]   = cpl_head.status;
        end
      end
      REG_CPL_INDEX: rd_mux[15:0] = cpl_fifo_valid ? cpl_head.desc_index : '0;
      REG_CPL_ADDR_LO: rd_mux = cpl_fifo_valid ? cpl_head.fail_addr[31:0] : '0;
      REG_CPL_ADDR_HI: rd_mux[7:0] = cpl_fifo_valid ? cpl_head.fail_addr[39:32] : '0;
      REG_MODE_FLOOR: rd_mux[1:0] = floor_mode_r;
      REG_ALERT_MODE: rd_mux[1:0] = alert_mode_r;
      REG_ALERT_HOLDOFF: rd_mux = alert_holdoff_r;
      REG_FAULT_INFO: begin
        if (fault_fifo_valid) begin
          rd_mux[31]    = 1'b1;
          rd_mux[17:16] = fault_head.mode;
          rd_mux[15:10] = fault_head.extra;
          rd_mux[9:5]   = fault_head.col;
          rd_mux[4:0]   = fault_head.row;
        end
      end
      REG_FAULT_TILE: begin
        if (fault_fifo_valid) begin
          rd_mux = {fault_head.layer_id, fault_head.seq};
        end
      end
      REG_FAULT_PASS: begin
        if (fault_fifo_valid) begin
          rd_mux[7:0]            = fault_head_report.last_job;
          rd_mux[8]              = fault_head_report.last_job_valid;
          rd_mux[16+:MAP_PAIR_W] = fault_head_report.pair;
          rd_mux[21]             = fault_head_report.pair_valid;
        end
      end
      REG_ECC_ADDR: begin
        rd_mux[31]   = ecc_uncorr;
        rd_mux[16:0] = ecc_addr;
      end
      REG_AXI_ATTR: rd_mux[14:0] = axi_attr_r;
      REG_PERF_JOB: rd_mux = perf_job;
      REG_PERF_LAYER: rd_mux = perf_layer;
      REG_SELFTEST_CTRL: rd_mux[1] = safety_cfg.selftest_periodic;
      REG_SELFTEST_INTERVAL: rd_mux = safety_cfg.selftest_interval;
      REG_SELFTEST_STATUS: rd_mux[15:0] = i_selftest_status;
      REG_SELFTEST_SIG: rd_mux = i_selftest_sig;
      REG_SCRUB_INTERVAL: rd_mux = safety_cfg.scrub_interval;
      REG_SCRUB_INTERVAL_ALERT: rd_mux = safety_cfg.scrub_interval_alert;
      REG_SCRUB_SWEEPS: rd_mux = i_scrub_sweeps;
      REG_FAULT_WINDOW: rd_mux = safety_cfg.fault_window;
      REG_FAULT_THRESHOLD: rd_mux[15:0] = safety_cfg.fault_threshold;
      REG_REPAIR_CTRL: rd_mux = repair_ctrl_word;
      REG_REPAIR_STATUS: rd_mux = repair_status_word;
      REG_REPAIR_FAIL_MAP: rd_mux = repair_fail_map_word;
      REG_JOB_PUSH, REG_CPL_POP, REG_FAULT_POP: rd_mux = '0;
      default: begin
        rd_mapped = 1'b0;
        for (int i = 0; i < NUM_CNT; i++) begin
          if (rd_word_r == REG_CNT_FIRST + REG_W'(i)) begin
            rd_mux    = cnt[i];
            rd_mapped = 1'b1;
          end
        end
      end
    endcase
  end

  // Read channel, address registered before the multiplexer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_pend_r <= 1'b0;
      rvalid_r  <= 1'b0;
      rresp_r   <= RESP_OKAY;
    end else begin
      if (i_s_arvalid && o_s_arready) begin
        rd_pend_r <= 1'b1;
      end else if (rd_pend_r) begin
        rd_pend_r <= 1'b0;
        rvalid_r  <= 1'b1;
        rresp_r   <= rd_mapped ? RESP_OKAY : RESP_SLVERR;
      end else if (rvalid_r && i_s_rready) begin
        rvalid_r <= 1'b0;
      end
    end
  end

  // Read address and data need no reset
  always_ff @(posedge i_clk) begin
    if (i_s_arvalid && o_s_arready) begin
      rd_word_r <= i_s_araddr[AXIL_ADDR_W-1:2];
    end
    if (rd_pend_r) begin
      rdata_r <= rd_mux;
    end
  end

  // Outputs
  assign o_irq               = i_rst_n && irq_r;
  assign o_err_correctable   = i_rst_n && err_corr;
  assign o_err_uncorrectable = i_rst_n && err_uncorr;
  assign o_rad_alert         = rad_alert_sync;
  assign o_enable            = ctrl_enable_r;
  assign o_stop              = ctrl_stop_r;
  assign o_resume            = resume_r;
  assign o_flush             = flush_r;
  assign o_floor_mode        = floor_mode_r;
  assign o_alert_mode        = alert_mode_r;
  assign o_alert_holdoff     = alert_holdoff_r;
  assign o_layer_replay      = ctrl_replay_r;
  assign o_arcache           = axi_attr_r[3:0];
  assign o_awcache           = axi_attr_r[7:4];
  assign o_arprot            = axi_attr_r[10:8];
  assign o_awprot            = axi_attr_r[14:12];
  assign o_safety_cfg        = safety_cfg;

`ifndef SYNTHESIS
  // AXI4-Lite response stability
  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && bvalid_r && !i_s_bready |=> bvalid_r && $stable(
      bresp_r
  ));
  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && rvalid_r && !i_s_rready |=> rvalid_r && $stable(
      rdata_r
  ) && $stable(
      rresp_r
  ));

  // One write and one read at a time
  a_no_aw_while_b :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    bvalid_r |-> !o_s_awready && !o_s_wready);
  a_no_ar_while_r :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (rvalid_r || rd_pend_r) |-> !o_s_arready);

  // Interrupt follows status and enable by one cycle
  a_irq_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |=> o_irq == $past(
      |(irq_status_r & irq_enable_r)
  ));

  // Modes stay encodable
  a_modes_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (floor_mode_r != 2'd3) && (alert_mode_r != 2'd3)
    && (ENABLE_TRIPLE || ((floor_mode_r != MODE_TRIPLE) && (alert_mode_r != MODE_TRIPLE))));
`endif

endmodule
