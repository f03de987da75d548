// Chindwin-NPU top level

module chw_top
  import chw_pkg::*;
  import chw_safety_pkg::*;
#(
    parameter int N = ARRAY_DIM,
    parameter bit ENABLE_TRIPLE = 1'b1,
    parameter bit ENABLE_INT4 = 1'b1,
    parameter bit ENABLE_DEPTHWISE = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Lite slave
    input  logic                   i_axil_awvalid,
    output logic                   o_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] i_axil_awaddr,
    input  logic [            2:0] i_axil_awprot,
    input  logic                   i_axil_wvalid,
    output logic                   o_axil_wready,
    input  logic [AXIL_DATA_W-1:0] i_axil_wdata,
    input  logic [            3:0] i_axil_wstrb,
    output logic                   o_axil_bvalid,
    input  logic                   i_axil_bready,
    output logic [            1:0] o_axil_bresp,
    input  logic                   i_axil_arvalid,
    output logic                   o_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] i_axil_araddr,
    input  logic [            2:0] i_axil_arprot,
    output logic                   o_axil_rvalid,
    input  logic                   i_axil_rready,
    output logic [AXIL_DATA_W-1:0] o_axil_rdata,
    output logic [            1:0] o_axil_rresp,

    // AXI4 master
    output logic                  o_axi_awvalid,
    input  logic                  i_axi_awready,
    output logic [  AXI_ID_W-1:0] o_axi_awid,
    output logic [AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [           7:0] o_axi_awlen,
    output logic [           2:0] o_axi_awsize,
    output logic [           1:0] o_axi_awburst,
    output logic [           3:0] o_axi_awcache,
    output logic [           2:0] o_axi_awprot,
    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready,
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                  o_axi_wlast,
    input  logic                  i_axi_bvalid,
    output logic                  o_axi_bready,
    input  logic [  AXI_ID_W-1:0] i_axi_bid,
    input  logic [           1:0] i_axi_bresp,
    output logic                  o_axi_arvalid,
    input  logic                  i_axi_arready,
    output logic [  AXI_ID_W-1:0] o_axi_arid,
    output logic [AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [           7:0] o_axi_arlen,
    output logic [           2:0] o_axi_arsize,
    output logic [           1:0] o_axi_arburst,
    output logic [           3:0] o_axi_arcache,
    output logic [           2:0] o_axi_arprot,
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready,
    input  logic [  AXI_ID_W-1:0] i_axi_rid,
    input  logic [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [           1:0] i_axi_rresp,
    input  logic                  i_axi_rlast,

    // Interrupt, error pulses and radiation alert
    output logic o_irq,
    output logic o_err_correctable,
    output logic o_err_uncorrectable,
    input  logic i_rad_alert
);

  // Control and command signals
  logic                                                                 job_valid;
  job_t                                                                 job;
  logic                                                                 job_ready;
  logic                                                                 job_queued;
  logic                                                                 cpl_valid;
  completion_t                                                          cpl;
  logic                                                                 ctl_enable;
  logic                                                                 ctl_stop;
  logic                                                                 ctl_resume;
  logic                                                                 ctl_flush;
  logic                                                                 cmd_idle;
  logic                                                                 cmd_halted;
  mode_e                                                                floor_mode;
  mode_e                                                                alert_mode;
  logic             [                  31:0]                            alert_holdoff;
  logic                                                                 layer_replay;
  logic                                                                 rad_alert_sync;
  mode_e                                                                eff_mode;
  mode_state_e                                                          mode_state;
  logic                                                                 job_active;
  logic                                                                 job_block;
  mode_e                                                                policy_mode;
  logic             [                   3:0]                            arcache;
  logic             [                   3:0]                            awcache;
  logic             [                   2:0]                            arprot;
  logic             [                   2:0]                            awprot;
  logic                                                                 job_start_evt;
  logic                                                                 layer_start_evt;
  logic                                                                 layer_end_evt;

  // DMA signals
  logic                                                                 fetch_valid;
  fetch_req_t                                                           fetch;
  logic                                                                 fetch_ready;
  logic                                                                 fetch_beat_valid;
  logic             [        AXI_DATA_W-1:0]                            fetch_beat;
  logic                                                                 fetch_beat_last;
  logic                                                                 fetch_beat_error;
  logic                                                                 xfer_valid;
  xfer_t                                                                xfer;
  logic                                                                 xfer_ready;
  logic                                                                 xfer_done;
  xfer_result_t                                                         xfer_result;
  logic                                                                 dma_stop;
  logic                                                                 dma_idle;

  // Compute layer signals
  layer_cfg_t                                                           layer_cfg;
  logic                                                                 layer_start;
  logic                                                                 layer_abort;
  logic                                                                 cmd_layer_start;
  logic                                                                 cmd_layer_abort;
  ctx_t                                                                 layer_ctx;
  logic                                                                 layer_restart;
  ctx_t                                                                 restart_ctx;
  mode_e                                                                tile_mode;
  logic                                                                 issue_hold;
  logic                                                                 mode_flush;
  logic                                                                 chain_empty;
  logic                                                                 issuing_dw;
  logic                                                                 feed_flush;
  logic                                                                 feed_chain_empty;
  logic                                                                 layer_done;
  logic                                                                 compute_idle;
  logic                                                                 compute_poison;
  logic             [        LAYER_CTXS-1:0]                            poison_ctx;
  logic                                                                 seq_idle;
  // Issue done has no reader, because the depthwise engine takes whole layers
  /* verilator lint_off UNUSEDSIGNAL */
  logic             [        LAYER_CTXS-1:0]                            seq_issue_done;
  logic                                                                 issue_done;
  logic             [        LAYER_CTXS-1:0][      LAYER_ID_W-1:0]      layer_id;
  logic                                                                 seq_credit_ok;
  logic                                                                 seq_may_issue;
  logic                                                                 seq_credit_take;
  logic             [  SPAD_BYTE_ADDR_W-1:0]                            seq_write_lo;
  logic             [  SPAD_BYTE_ADDR_W-1:0]                            seq_write_hi;
  logic             [  SPAD_BYTE_ADDR_W-1:0]                            seq_read_lo;
  logic             [  SPAD_BYTE_ADDR_W-1:0]                            seq_read_hi;
  logic                                                                 seq_read_ok;
  logic                                                                 seq_retire;
  logic                                                                 seq_rewind;
  logic                                                                 seq_restart;
  ctx_t                                                                 seq_restart_ctx;
  logic                                                                 feed_release;
  logic                                                                 dw_credit_ok;
  logic                                                                 dw_may_issue;
  logic                                                                 dw_credit_take;
  ctx_t                                                                 dw_credit_take_ctx;
  logic             [          CREDIT_W-1:0]                            dw_credit_cancel;
  logic                                                                 dw_cancel;
  logic             [  SPAD_BYTE_ADDR_W-1:0]                            dw_read_lo;
  logic             [  SPAD_BYTE_ADDR_W-1:0]                            dw_read_hi;
  logic             [  SPAD_BYTE_ADDR_W-1:0]                            dw_write_lo;
  logic             [  SPAD_BYTE_ADDR_W-1:0]                            dw_write_hi;
  logic                                                                 dw_read_ok;
  logic                                                                 dw_issue_done;
  logic                                                                 dw_retire;
  logic                                                                 dw_rewind;
  logic                                                                 dw_restart;
  logic                                                                 dw_release;
  logic             [           EPOCH_W-1:0]                            epoch;
  logic             [        LAYER_CTXS-1:0][         EPOCH_W-1:0]      layer_floor;
  logic             [        LAYER_CTXS-1:0][         EPOCH_W-1:0]      epoch_floor;
  logic             [           EPOCH_W-1:0]                            st_floor_r;
  logic                                                                 check_dw;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                                 feed_idle;
  logic                                                                 feed_poison;
  logic             [        LAYER_CTXS-1:0]                            feed_poison_ctx;
  logic                                                                 drain_idle;
  logic                                                                 post_idle;
  logic                                                                 post_poison;
  logic             [        LAYER_CTXS-1:0]                            post_poison_ctx;
  // Context and written-tile outputs have no reader while every layer runs in context 0
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_t                                                                 retire_ctx;
  ctx_t                                                                 rewind_ctx;
  ctx_t                                                                 escalate_ctx;
  ctx_t                                                                 layer_done_ctx;
  logic                                                                 tile_written;
  ctx_t                                                                 tile_written_ctx;
  logic             [        LAYER_CTXS-1:0]                            pool_pending_valid;
  logic             [        LAYER_CTXS-1:0][SPAD_BYTE_ADDR_W-1:0]      pool_pending_lo;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                                 seq_start;
  // Read only by the depthwise engine, which a build can leave out
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                                 dw_start;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                                 dw_idle;
  logic                                                                 dw_poison;
  logic             [        LAYER_CTXS-1:0]                            dw_poison_ctx;
  logic                                                                 dw_chain_empty;
  drain_lane_t      [                 N-1:0][       CHAIN_PAR-1:0]      dw_drain;
  logic                                                                 dw_tag_valid;
  tile_tag_t                                                            dw_tag;
  drain_lane_t      [                 N-1:0][       CHAIN_PAR-1:0]      check_drain;
  logic                                                                 check_tag_valid;
  tile_tag_t                                                            check_tag;

  // Tiles, chains and pixels
  logic                                                                 tile_valid;
  tile_cmd_t                                                            tile;
  row_base_t        [                 N-1:0]                            tile_rows;
  logic                                                                 tile_ready;
  logic                                                                 credit_return;
  logic                                                                 retire;
  logic                                                                 rewind;
  act_lane_t        [                 N-1:0][       CHAIN_PAR-1:0]      act_lanes;
  logic             [                 N-1:0][       CHAIN_PAR-1:0][7:0] wgt_lanes;
  drain_lane_t      [                 N-1:0][       CHAIN_PAR-1:0]      drain_lanes;
  logic                                                                 tag_valid;
  tile_tag_t                                                            tag;
  logic                                                                 pix_valid;
  pix_hdr_t                                                             pix;
  logic             [                 N-1:0][           ACC_W-1:0]      pix_acc;
  logic                                                                 drain_pix_valid;
  logic                                                                 drain_pix_ready;
  logic                                                                 post_pix_ready;
  logic                                                                 drain_credit_return;
  logic                                                                 drain_retire;
  logic                                                                 drain_rewind;
  logic                                                                 drain_fault_valid;
  logic                                                                 drain_replay;
  logic                                                                 drain_escalate;
  logic                                                                 drain_uncorrectable;
  logic             [      VOTE_COUNT_W-1:0]                            drain_vote_corrected;
  act_lane_t        [                 N-1:0][       CHAIN_PAR-1:0]      feed_act_lanes;
  logic             [                 N-1:0][       CHAIN_PAR-1:0][7:0] feed_wgt_lanes;
  logic                                                                 feed_tag_valid;
  tile_tag_t                                                            feed_tag;
  logic                                                                 fault_valid;
  fault_event_t                                                         fault;
  logic                                                                 replay;
  logic                                                                 escalate;
  mode_e                                                                escalate_mode;
  logic                                                                 uncorrectable;
  logic             [      VOTE_COUNT_W-1:0]                            vote_corrected;

  // Safety unit
  safety_cfg_t                                                          safety_cfg;
  logic                                                                 selftest_start;
  logic                                                                 rate_restart;
  selftest_status_t                                                     selftest_status;
  logic             [                  31:0]                            selftest_sig;
  logic                                                                 selftest_busy;
  logic             [                  31:0]                            scrub_sweeps;
  logic                                                                 selftest_fail;
  fault_event_t                                                         selftest_fault;
  logic                                                                 st_active;
  logic                                                                 st_pass_active;
  logic                                                                 st_request;
  logic                                                                 st_grant;
  logic                                                                 st_clear;
  logic                                                                 st_check_clear;
  logic                                                                 st_test;
  act_lane_t        [                 N-1:0][       CHAIN_PAR-1:0]      st_act;
  logic             [                 N-1:0][       CHAIN_PAR-1:0][7:0] st_wgt;
  logic                                                                 st_tag_valid;
  tile_tag_t                                                            st_tag;
  logic                                                                 st_abort;
  logic                                                                 st_pix_ready;
  logic                                                                 drain_abort;
  logic             [                  31:0]                            scrub_interval;

  // Spare-column repair
  repair_cfg_t                                                          repair_cfg;
  logic                                                                 map_apply;
  repair_map_t                                                          map_new;
  repair_map_t                                                          map_in_use;
  repair_status_t                                                       repair_status;
  repair_event_t                                                        repair_event;
  pass_report_t                                                         selftest_report;
  logic                                                                 map_corrected;
  logic                                                                 map_event;
  logic                                                                 map_error;
  logic                                                                 drain_judged_live;
  logic                                                                 map_judged_live;

  // Scratchpad lanes
  logic                                                                 spad_init_done;
  ecc_event_t                                                           ecc_event;
  ecc_count_t                                                           ecc_count;
  logic                                                                 scrub_sweep;
  logic             [    SPAD_DMA_LANES-1:0]                            dma_req_valid;
  spad_req_t        [    SPAD_DMA_LANES-1:0]                            dma_req;
  logic             [    SPAD_DMA_LANES-1:0]                            dma_req_ready;
  logic             [    SPAD_DMA_LANES-1:0]                            dma_rsp_valid;
  spad_rsp_t        [    SPAD_DMA_LANES-1:0]                            dma_rsp;
  logic             [    SPAD_ACT_LANES-1:0]                            act_req_valid;
  spad_req_t        [    SPAD_ACT_LANES-1:0]                            act_req;
  logic             [    SPAD_ACT_LANES-1:0]                            act_req_ready;
  logic             [    SPAD_ACT_LANES-1:0]                            act_rsp_valid;
  spad_rsp_t        [    SPAD_ACT_LANES-1:0]                            act_rsp;
  logic             [    SPAD_WGT_LANES-1:0]                            wgt_req_valid;
  spad_req_t        [    SPAD_WGT_LANES-1:0]                            wgt_req;
  logic             [    SPAD_WGT_LANES-1:0]                            wgt_req_ready;
  logic             [    SPAD_WGT_LANES-1:0]                            wgt_rsp_valid;
  spad_rsp_t        [    SPAD_WGT_LANES-1:0]                            wgt_rsp;
  logic             [SPAD_POST_WR_LANES-1:0]                            pwr_req_valid;
  spad_req_t        [SPAD_POST_WR_LANES-1:0]                            pwr_req;
  logic             [SPAD_POST_WR_LANES-1:0]                            pwr_req_ready;
  logic             [SPAD_POST_RD_LANES-1:0]                            prd_req_valid;
  spad_req_t        [SPAD_POST_RD_LANES-1:0]                            prd_req;
  logic             [SPAD_POST_RD_LANES-1:0]                            prd_req_ready;
  logic             [SPAD_POST_RD_LANES-1:0]                            prd_rsp_valid;
  spad_rsp_t        [SPAD_POST_RD_LANES-1:0]                            prd_rsp;
  logic                                                                 pwr_lanes_empty;
  spad_clients_t                                                        spad_check_pending;
  logic             [SPAD_POST_WR_LANES-1:0]                            pwr_grant;
  logic             [     SPAD_DW_LANES-1:0]                            dw_req_valid;
  spad_req_t        [     SPAD_DW_LANES-1:0]                            dw_req;
  // Read only by the depthwise engine, which a build can leave out
  /* verilator lint_off UNUSEDSIGNAL */
  logic             [     SPAD_DW_LANES-1:0]                            dw_req_ready;
  logic             [     SPAD_DW_LANES-1:0]                            dw_rsp_valid;
  spad_rsp_t        [     SPAD_DW_LANES-1:0]                            dw_rsp;
  /* verilator lint_on UNUSEDSIGNAL */

  // Control interface
  chw_ctrl #(
      .N               (N),
      .ENABLE_TRIPLE   (ENABLE_TRIPLE),
      .ENABLE_INT4     (ENABLE_INT4),
      .ENABLE_DEPTHWISE(ENABLE_DEPTHWISE)
  ) u_ctrl (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_s_awvalid         (i_axil_awvalid),
      .o_s_awready         (o_axil_awready),
      .i_s_awaddr          (i_axil_awaddr),
      .i_s_awprot          (i_axil_awprot),
      .i_s_wvalid          (i_axil_wvalid),
      .o_s_wready          (o_axil_wready),
      .i_s_wdata           (i_axil_wdata),
      .i_s_wstrb           (i_axil_wstrb),
      .o_s_bvalid          (o_axil_bvalid),
      .i_s_bready          (i_axil_bready),
      .o_s_bresp           (o_axil_bresp),
      .i_s_arvalid         (i_axil_arvalid),
      .o_s_arready         (o_axil_arready),
      .i_s_araddr          (i_axil_araddr),
      .i_s_arprot          (i_axil_arprot),
      .o_s_rvalid          (o_axil_rvalid),
      .i_s_rready          (i_axil_rready),
      .o_s_rdata           (o_axil_rdata),
      .o_s_rresp           (o_axil_rresp),
      .o_irq               (o_irq),
      .o_err_correctable   (o_err_correctable),
      .o_err_uncorrectable (o_err_uncorrectable),
      .i_rad_alert         (i_rad_alert),
      .o_rad_alert         (rad_alert_sync),
      .o_job_valid         (job_valid),
      .o_job               (job),
      .i_job_ready         (job_ready),
      .o_job_queued        (job_queued),
      .i_cpl_valid         (cpl_valid),
      .i_cpl               (cpl),
      .o_enable            (ctl_enable),
      .o_stop              (ctl_stop),
      .o_resume            (ctl_resume),
      .o_flush             (ctl_flush),
      .i_idle              (cmd_idle),
      .i_halted            (cmd_halted),
      .o_floor_mode        (floor_mode),
      .o_alert_mode        (alert_mode),
      .o_alert_holdoff     (alert_holdoff),
      .o_layer_replay      (layer_replay),
      .i_eff_mode          (eff_mode),
      .i_mode_state        (mode_state),
      .o_safety_cfg        (safety_cfg),
      .o_selftest_start    (selftest_start),
      .o_rate_restart      (rate_restart),
      .i_selftest_status   (selftest_status),
      .i_selftest_sig      (selftest_sig),
      .i_selftest_busy     (selftest_busy),
      .i_scrub_sweeps      (scrub_sweeps),
      .i_selftest_fail     (selftest_fail),
      .i_selftest_fault    (selftest_fault),
      .i_selftest_report   (selftest_report),
      .o_repair_cfg        (repair_cfg),
      .i_repair_status     (repair_status),
      .i_repair_event      (repair_event),
      .i_map_corrected     (map_event),
      .i_map_error         (map_error),
      .o_arcache           (arcache),
      .o_awcache           (awcache),
      .o_arprot            (arprot),
      .o_awprot            (awprot),
      .i_ecc_event         (ecc_event),
      .i_ecc_count         (ecc_count),
      .i_spad_init_done    (spad_init_done),
      .i_fault_valid       (fault_valid),
      .i_fault             (fault),
      .i_job_start         (job_start_evt),
      .i_layer_start       (layer_start_evt),
      .i_layer_end         (layer_end_evt),
      .i_vote_corrected    (vote_corrected),
      .i_replay            (replay),
      .i_escalate          (escalate),
      .i_uncorrectable_tile(uncorrectable)
  );

  // Command processor
  chw_cmd #(
      .ENABLE_TRIPLE   (ENABLE_TRIPLE),
      .ENABLE_INT4     (ENABLE_INT4),
      .ENABLE_DEPTHWISE(ENABLE_DEPTHWISE)
  ) u_cmd (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_job_valid       (job_valid),
      .i_job             (job),
      .o_job_ready       (job_ready),
      .i_job_block       (job_block),
      .o_job_active      (job_active),
      .i_st_request      (st_request),
      .o_st_grant        (st_grant),
      .o_cpl_valid       (cpl_valid),
      .o_cpl             (cpl),
      .i_enable          (ctl_enable),
      .i_stop            (ctl_stop),
      .i_resume          (ctl_resume),
      .i_flush           (ctl_flush),
      .o_idle            (cmd_idle),
      .o_halted          (cmd_halted),
      .i_spad_init_done  (spad_init_done),
      .i_floor_mode      (floor_mode),
      .i_alert_mode      (alert_mode),
      .i_alert_holdoff   (alert_holdoff),
      .i_layer_replay    (layer_replay),
      .i_rad_alert_sync  (rad_alert_sync),
      .i_policy_mode     (policy_mode),
      .o_eff_mode        (eff_mode),
      .o_mode_state      (mode_state),
      .o_job_start       (job_start_evt),
      .o_layer_start_evt (layer_start_evt),
      .o_layer_end_evt   (layer_end_evt),
      .o_fetch_valid     (fetch_valid),
      .o_fetch           (fetch),
      .i_fetch_ready     (fetch_ready),
      .i_fetch_beat_valid(fetch_beat_valid),
      .i_fetch_beat      (fetch_beat),
      .i_fetch_beat_last (fetch_beat_last),
      .i_fetch_beat_error(fetch_beat_error),
      .o_xfer_valid      (xfer_valid),
      .o_xfer            (xfer),
      .i_xfer_ready      (xfer_ready),
      .i_xfer_done       (xfer_done),
      .i_xfer_result     (xfer_result),
      .o_dma_stop        (dma_stop),
      .i_dma_idle        (dma_idle),
      .o_layer_cfg       (layer_cfg),
      .o_layer_start     (cmd_layer_start),
      .o_layer_ctx       (layer_ctx),
      .o_layer_abort     (cmd_layer_abort),
      .o_layer_restart   (layer_restart),
      .o_restart_ctx     (restart_ctx),
      .o_tile_mode       (tile_mode),
      .o_issue_hold      (issue_hold),
      .o_flush           (mode_flush),
      .i_chain_empty     (chain_empty),
      .i_issue_done      (issue_done),
      .i_layer_done      (layer_done),
      .i_layer_done_ctx  (layer_done_ctx),
      .i_compute_idle    (compute_idle),
      .i_compute_poison  (compute_poison),
      .i_poison_ctx      (poison_ctx),
      .i_ecc_event       (ecc_event),
      .i_check_pending   (spad_check_pending),
      .i_escalate        (escalate),
      .i_escalate_ctx    (escalate_ctx),
      .i_escalate_mode   (escalate_mode),
      .i_uncorrectable   (uncorrectable),
      .i_map_error       (map_error)
  );

  // Restarts go to the layer control, which restarts only the newest layer
  assign layer_start = cmd_layer_start;
  assign layer_abort = cmd_layer_abort;

  // DMA
  chw_dma u_dma (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .o_m_awvalid       (o_axi_awvalid),
      .i_m_awready       (i_axi_awready),
      .o_m_awid          (o_axi_awid),
      .o_m_awaddr        (o_axi_awaddr),
      .o_m_awlen         (o_axi_awlen),
      .o_m_awsize        (o_axi_awsize),
      .o_m_awburst       (o_axi_awburst),
      .o_m_awcache       (o_axi_awcache),
      .o_m_awprot        (o_axi_awprot),
      .o_m_wvalid        (o_axi_wvalid),
      .i_m_wready        (i_axi_wready),
      .o_m_wdata         (o_axi_wdata),
      .o_m_wstrb         (o_axi_wstrb),
      .o_m_wlast         (o_axi_wlast),
      .i_m_bvalid        (i_axi_bvalid),
      .o_m_bready        (o_axi_bready),
      .i_m_bid           (i_axi_bid),
      .i_m_bresp         (i_axi_bresp),
      .o_m_arvalid       (o_axi_arvalid),
      .i_m_arready       (i_axi_arready),
      .o_m_arid          (o_axi_arid),
      .o_m_araddr        (o_axi_araddr),
      .o_m_arlen         (o_axi_arlen),
      .o_m_arsize        (o_axi_arsize),
      .o_m_arburst       (o_axi_arburst),
      .o_m_arcache       (o_axi_arcache),
      .o_m_arprot        (o_axi_arprot),
      .i_m_rvalid        (i_axi_rvalid),
      .o_m_rready        (o_axi_rready),
      .i_m_rid           (i_axi_rid),
      .i_m_rdata         (i_axi_rdata),
      .i_m_rresp         (i_axi_rresp),
      .i_m_rlast         (i_axi_rlast),
      .i_arcache         (arcache),
      .i_awcache         (awcache),
      .i_arprot          (arprot),
      .i_awprot          (awprot),
      .i_fetch_valid     (fetch_valid),
      .i_fetch           (fetch),
      .o_fetch_ready     (fetch_ready),
      .o_fetch_beat_valid(fetch_beat_valid),
      .o_fetch_beat      (fetch_beat),
      .o_fetch_beat_last (fetch_beat_last),
      .o_fetch_beat_error(fetch_beat_error),
      .i_xfer_valid      (xfer_valid),
      .i_xfer            (xfer),
      .o_xfer_ready      (xfer_ready),
      .o_xfer_done       (xfer_done),
      .o_xfer_result     (xfer_result),
      .i_stop            (dma_stop),
      .o_idle            (dma_idle),
      .o_spad_req_valid  (dma_req_valid),
      .o_spad_req        (dma_req),
      .i_spad_req_ready  (dma_req_ready),
      .i_spad_rsp_valid  (dma_rsp_valid),
      .i_spad_rsp        (dma_rsp),
      .i_spad_pending    (spad_check_pending.dma)
  );

  // Scratchpad
  chw_spad u_spad (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .o_init_done      (spad_init_done),
      .i_dma_req_valid  (dma_req_valid),
      .i_dma_req        (dma_req),
      .o_dma_req_ready  (dma_req_ready),
      .o_dma_rsp_valid  (dma_rsp_valid),
      .o_dma_rsp        (dma_rsp),
      .i_act_req_valid  (act_req_valid),
      .i_act_req        (act_req),
      .o_act_req_ready  (act_req_ready),
      .o_act_rsp_valid  (act_rsp_valid),
      .o_act_rsp        (act_rsp),
      .i_wgt_req_valid  (wgt_req_valid),
      .i_wgt_req        (wgt_req),
      .o_wgt_req_ready  (wgt_req_ready),
      .o_wgt_rsp_valid  (wgt_rsp_valid),
      .o_wgt_rsp        (wgt_rsp),
      .i_pwr_req_valid  (pwr_req_valid),
      .i_pwr_req        (pwr_req),
      .o_pwr_req_ready  (pwr_req_ready),
      .i_prd_req_valid  (prd_req_valid),
      .i_prd_req        (prd_req),
      .o_prd_req_ready  (prd_req_ready),
      .o_prd_rsp_valid  (prd_rsp_valid),
      .o_prd_rsp        (prd_rsp),
      .i_dw_req_valid   (dw_req_valid),
      .i_dw_req         (dw_req),
      .o_dw_req_ready   (dw_req_ready),
      .o_dw_rsp_valid   (dw_rsp_valid),
      .o_dw_rsp         (dw_rsp),
      .o_pwr_lanes_empty(pwr_lanes_empty),
      .o_check_pending  (spad_check_pending),
      .o_pwr_grant      (pwr_grant),
      .o_ecc_event      (ecc_event),
      .o_ecc_count      (ecc_count),
      .i_scrub_interval (scrub_interval),
      .o_scrub_sweep    (scrub_sweep)
  );

  // Start the engine that the layer's opcode names
  assign seq_start = layer_start && !layer_cfg.depthwise;
  assign dw_start  = layer_start && layer_cfg.depthwise;

  // Depthwise engine
  if (ENABLE_DEPTHWISE) begin : g_dw
    chw_dw #(
        .N            (N),
        .ENABLE_TRIPLE(ENABLE_TRIPLE)
    ) u_dw (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_cfg            (layer_cfg),
        .i_start          (dw_start),
        .i_start_ctx      (layer_ctx),
        .i_abort          (layer_abort),
        .i_mode           (tile_mode),
        .i_issue_hold     (issue_hold),
        .i_flush          (mode_flush && issuing_dw),
        .i_may_issue      (dw_may_issue),
        .i_release        (dw_release),
        .i_restart        (dw_restart),
        .i_epoch          (epoch),
        .o_issue_done     (dw_issue_done),
        .o_cancel         (dw_cancel),
        .i_credit_ok      (dw_credit_ok),
        .o_credit_take    (dw_credit_take),
        .o_credit_take_ctx(dw_credit_take_ctx),
        .o_credit_cancel  (dw_credit_cancel),
        .o_read_lo        (dw_read_lo),
        .o_read_hi        (dw_read_hi),
        .o_write_lo       (dw_write_lo),
        .o_write_hi       (dw_write_hi),
        .i_read_ok        (dw_read_ok),
        .o_chain_empty    (dw_chain_empty),
        .o_idle           (dw_idle),
        .o_poison         (dw_poison),
        .o_poison_ctx     (dw_poison_ctx),
        .o_req_valid      (dw_req_valid),
        .o_req            (dw_req),
        .i_req_ready      (dw_req_ready),
        .i_rsp_valid      (dw_rsp_valid),
        .i_rsp            (dw_rsp),
        .o_drain          (dw_drain),
        .o_tag_valid      (dw_tag_valid),
        .o_tag            (dw_tag),
        .i_retire         (dw_retire),
        .i_rewind         (dw_rewind)
    );
  end else begin : g_no_dw
    assign dw_credit_take     = 1'b0;
    assign dw_credit_take_ctx = '0;
    assign dw_credit_cancel   = '0;
    assign dw_read_lo         = '0;
    assign dw_read_hi         = '0;
    assign dw_write_lo        = '0;
    assign dw_write_hi        = '0;
    assign dw_cancel          = 1'b0;
    assign dw_issue_done      = 1'b1;
    assign dw_req_valid       = '0;
    assign dw_req             = '0;
    assign dw_chain_empty     = 1'b1;
    assign dw_idle            = 1'b1;
    assign dw_poison          = 1'b0;
    assign dw_poison_ctx      = '0;
    assign dw_drain           = '0;
    assign dw_tag_valid       = 1'b0;
    assign dw_tag             = '0;
  end

  // Feed the drain checker from the engine that layer control selects
  assign check_drain    = (check_dw && !st_active) ? dw_drain : drain_lanes;
  assign feed_tag_valid = check_dw ? dw_tag_valid : tag_valid;
  assign feed_tag       = check_dw ? dw_tag : tag;

  // Layer control
  chw_layer_ctl #(
      .N(N)
  ) u_layer_ctl (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_job_start         (job_start_evt),
      .i_layer_start       (layer_start),
      .i_layer_ctx         (layer_ctx),
      .i_layer_cfg         (layer_cfg),
      .i_layer_abort       (layer_abort),
      .i_layer_restart     (layer_restart),
      .i_restart_ctx       (restart_ctx),
      .i_compute_idle      (compute_idle),
      .o_issue_done        (issue_done),
      .o_layer_id          (layer_id),
      .o_seq_credit_ok     (seq_credit_ok),
      .o_seq_may_issue     (seq_may_issue),
      .i_seq_credit_take   (seq_credit_take),
      .i_seq_take_ctx      (tile.tag.ctx),
      .i_seq_write_lo      (seq_write_lo),
      .i_seq_write_hi      (seq_write_hi),
      .i_seq_issue_done    (seq_issue_done),
      .i_seq_read_ctx      (tile.tag.ctx),
      .i_seq_read_lo       (seq_read_lo),
      .i_seq_read_hi       (seq_read_hi),
      .o_seq_read_ok       (seq_read_ok),
      .o_seq_retire        (seq_retire),
      .o_seq_rewind        (seq_rewind),
      .o_seq_restart       (seq_restart),
      .o_seq_restart_ctx   (seq_restart_ctx),
      .i_feed_quiet        (feed_chain_empty),
      .o_feed_release      (feed_release),
      .o_dw_credit_ok      (dw_credit_ok),
      .o_dw_may_issue      (dw_may_issue),
      .i_dw_credit_take    (dw_credit_take),
      .i_dw_take_ctx       (dw_credit_take_ctx),
      .i_dw_credit_cancel  (dw_credit_cancel),
      .i_dw_write_lo       (dw_write_lo),
      .i_dw_write_hi       (dw_write_hi),
      .i_dw_read_lo        (dw_read_lo),
      .i_dw_read_hi        (dw_read_hi),
      .o_dw_read_ok        (dw_read_ok),
      .i_dw_cancel         (dw_cancel),
      .i_dw_issue_done     (dw_issue_done),
      .o_dw_retire         (dw_retire),
      .o_dw_rewind         (dw_rewind),
      .o_dw_restart        (dw_restart),
      .i_dw_quiet          (dw_chain_empty),
      .o_dw_release        (dw_release),
      .i_credit_return     (credit_return),
      .i_retire            (retire),
      .i_retire_ctx        (retire_ctx),
      .i_rewind            (rewind),
      .i_rewind_ctx        (rewind_ctx),
      .i_check_tag_valid   (check_tag_valid && !st_active),
      .i_check_tag         (check_tag),
      .o_epoch             (epoch),
      .o_epoch_floor       (layer_floor),
      .o_check_dw          (check_dw),
      .o_issuing_dw        (issuing_dw),
      .i_tile_written      (tile_written),
      .i_tile_written_ctx  (tile_written_ctx),
      .i_layer_done        (layer_done),
      .i_layer_done_ctx    (layer_done_ctx),
      .i_pool_pending_valid(pool_pending_valid),
      .i_pool_pending_lo   (pool_pending_lo)
  );

  // Tile sequencer
  chw_tileseq #(
      .N(N)
  ) u_tileseq (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (layer_cfg),
      .i_start      (seq_start),
      .i_start_ctx  (layer_ctx),
      .i_abort      (layer_abort),
      .i_restart    (seq_restart),
      .i_restart_ctx(seq_restart_ctx),
      .i_mode       (tile_mode),
      .i_issue_hold (issue_hold),
      .i_may_issue  (seq_may_issue),
      .i_epoch      (epoch),
      .o_issue_done (seq_issue_done),
      .o_idle       (seq_idle),
      .o_tile_valid (tile_valid),
      .o_tile       (tile),
      .o_tile_rows  (tile_rows),
      .i_tile_ready (tile_ready),
      .i_credit_ok  (seq_credit_ok),
      .o_credit_take(seq_credit_take),
      .o_write_lo   (seq_write_lo),
      .o_write_hi   (seq_write_hi),
      .o_read_lo    (seq_read_lo),
      .o_read_hi    (seq_read_hi),
      .i_read_ok    (seq_read_ok),
      .i_retire     (seq_retire),
      .i_rewind     (seq_rewind)
  );

  // Feeders and skew
  chw_feed #(
      .N          (N),
      .ENABLE_INT4(ENABLE_INT4)
  ) u_feed (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (layer_cfg),
      .i_start        (seq_start),
      .i_start_ctx    (layer_ctx),
      .i_abort        (layer_abort),
      .i_release      (feed_release),
      .i_flush        (feed_flush),
      .o_idle         (feed_idle),
      .o_chain_empty  (feed_chain_empty),
      .o_poison       (feed_poison),
      .o_poison_ctx   (feed_poison_ctx),
      .i_tile_valid   (tile_valid),
      .i_tile         (tile),
      .i_tile_rows    (tile_rows),
      .o_tile_ready   (tile_ready),
      .o_act_req_valid(act_req_valid),
      .o_act_req      (act_req),
      .i_act_req_ready(act_req_ready),
      .i_act_rsp_valid(act_rsp_valid),
      .i_act_rsp      (act_rsp),
      .o_wgt_req_valid(wgt_req_valid),
      .o_wgt_req      (wgt_req),
      .i_wgt_req_ready(wgt_req_ready),
      .i_wgt_rsp_valid(wgt_rsp_valid),
      .i_wgt_rsp      (wgt_rsp),
      .i_map_corrected(map_corrected),
      .o_act          (feed_act_lanes),
      .o_wgt          (feed_wgt_lanes),
      .o_tag_valid    (tag_valid),
      .o_tag          (tag)
  );

  // Safety unit
  chw_safety #(
      .N            (N),
      .ENABLE_TRIPLE(ENABLE_TRIPLE),
      .ENABLE_INT4  (ENABLE_INT4)
  ) u_safety (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (safety_cfg),
      .i_selftest_start (selftest_start),
      .i_rate_restart   (rate_restart),
      .i_rad_alert_sync (rad_alert_sync),
      .i_alert_holdoff  (alert_holdoff),
      .o_selftest_status(selftest_status),
      .o_selftest_sig   (selftest_sig),
      .o_selftest_busy  (selftest_busy),
      .o_scrub_sweeps   (scrub_sweeps),
      .o_selftest_fail  (selftest_fail),
      .o_selftest_fault (selftest_fault),
      .i_job_queued     (job_queued),
      .i_job_active     (job_active),
      .i_compute_idle   (compute_idle),
      .o_job_block      (job_block),
      .o_policy_mode    (policy_mode),
      .o_st_request     (st_request),
      .i_st_grant       (st_grant),
      .o_scrub_interval (scrub_interval),
      .i_scrub_sweep    (scrub_sweep),
      .o_st_active      (st_pass_active),
      .o_st_clear       (st_clear),
      .o_st_test        (st_test),
      .o_st_act         (st_act),
      .o_st_wgt         (st_wgt),
      .o_st_tag_valid   (st_tag_valid),
      .o_st_tag         (st_tag),
      .o_st_abort       (st_abort),
      .i_drain_idle     (drain_idle),
      .i_pix_valid      (drain_pix_valid),
      .i_pix            (pix),
      .i_pix_acc        (pix_acc),
      .o_pix_ready      (st_pix_ready),
      .i_credit_return  (drain_credit_return),
      .i_retire         (drain_retire),
      .i_rewind         (drain_rewind),
      .i_fault_valid    (drain_fault_valid),
      .i_fault          (fault),
      .i_escalate       (drain_escalate),
      .i_uncorrectable  (drain_uncorrectable),
      .i_vote_corrected (drain_vote_corrected),
      .i_repair_cfg     (repair_cfg),
      .o_repair_status  (repair_status),
      .o_repair_event   (repair_event),
      .o_selftest_report(selftest_report),
      .i_cpl_valid      (cpl_valid),
      .i_cpl_id         (cpl.id),
      .o_map_apply      (map_apply),
      .o_map_new        (map_new),
      .i_map            (map_in_use),
      .i_map_error      (map_error),
      .i_map_corrected  (map_corrected)
  );

  // Give the array and the checker to the self-test while pass-active and grant agree
  chw_safety_steer #(
      .N(N)
  ) u_steer (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_st_active  (st_pass_active),
      .i_st_grant   (st_grant),
      .o_owned      (st_active),
      .i_feed_act   (feed_act_lanes),
      .i_feed_wgt   (feed_wgt_lanes),
      .i_st_act     (st_act),
      .i_st_wgt     (st_wgt),
      .o_act        (act_lanes),
      .o_wgt        (wgt_lanes),
      .i_clear      (st_clear),
      .o_check_clear(st_check_clear)
  );

  assign check_tag_valid = st_active ? st_tag_valid : feed_tag_valid;
  assign check_tag       = st_active ? st_tag : feed_tag;

  // Let a correction under a judged PERF tile of a job become a map error
  // The self-test's tiles are never written, and depthwise results do not cross the array.
  assign map_judged_live = drain_judged_live && !st_active && !check_dw;

  // PE array
  chw_array #(
      .N          (N),
      .ENABLE_INT4(ENABLE_INT4)
  ) u_array (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_st_active    (st_pass_active),
      .i_st_grant     (st_grant),
      .i_clear        (st_clear),
      .i_test         (st_test),
      .i_map_apply    (map_apply),
      .i_map_grant    (st_grant),
      .i_map_new      (map_new),
      .i_judged_live  (map_judged_live),
      .o_map          (map_in_use),
      .o_map_corrected(map_corrected),
      .o_map_event    (map_event),
      .o_map_error    (map_error),
      .i_act          (act_lanes),
      .i_wgt          (wgt_lanes),
      .o_drain        (drain_lanes)
  );

  // Drain checker
  chw_drain #(
      .N            (N),
      .ENABLE_TRIPLE(ENABLE_TRIPLE)
  ) u_drain (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_abort         (drain_abort),
      .i_clear         (st_check_clear),
      .i_layer_id      (layer_id),
      .i_epoch_floor   (epoch_floor),
      .o_idle          (drain_idle),
      .i_drain         (check_drain),
      .i_tag_valid     (check_tag_valid),
      .i_tag           (check_tag),
      .i_map_corrected (map_corrected),
      .o_judged_live   (drain_judged_live),
      .o_pix_valid     (drain_pix_valid),
      .o_pix           (pix),
      .o_pix_acc       (pix_acc),
      .i_pix_ready     (drain_pix_ready),
      .o_credit_return (drain_credit_return),
      .o_retire        (drain_retire),
      .o_retire_ctx    (retire_ctx),
      .o_rewind        (drain_rewind),
      .o_rewind_ctx    (rewind_ctx),
      .o_fault_valid   (drain_fault_valid),
      .o_fault         (fault),
      .o_replay        (drain_replay),
      .o_escalate      (drain_escalate),
      .o_escalate_ctx  (escalate_ctx),
      .o_escalate_mode (escalate_mode),
      .o_uncorrectable (drain_uncorrectable),
      .o_vote_corrected(drain_vote_corrected)
  );

  // Keep the checker's results of a self-test away from the job path
  assign drain_abort = layer_abort || (st_abort && st_active);

  // Let the floors trail the self-test tags while a pass runs, because their epoch counts the
  // pass's tiles from zero. A floor half the epoch range behind the newest tag drops none of them.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !st_active) begin
      st_floor_r <= -EPOCH_W'((1 << (EPOCH_W - 1)) - 1);
    end else if (st_tag_valid) begin
      st_floor_r <= st_tag.epoch - EPOCH_W'((1 << (EPOCH_W - 1)) - 1);
    end
  end

  assign epoch_floor     = st_active ? {LAYER_CTXS{st_floor_r}} : layer_floor;
  assign pix_valid       = drain_pix_valid && !st_active;
  assign drain_pix_ready = st_active ? st_pix_ready : post_pix_ready;
  assign credit_return   = drain_credit_return && !st_active;
  assign retire          = drain_retire && !st_active;
  assign rewind          = drain_rewind && !st_active;
  assign fault_valid     = drain_fault_valid && !st_active;
  assign replay          = drain_replay && !st_active;
  assign escalate        = drain_escalate && !st_active;
  assign uncorrectable   = drain_uncorrectable && !st_active;
  assign vote_corrected  = st_active ? '0 : drain_vote_corrected;

  // Post-processing
  chw_post #(
      .N(N)
  ) u_post (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_cfg               (layer_cfg),
      .i_start             (layer_start),
      .i_start_ctx         (layer_ctx),
      .i_abort             (layer_abort),
      .o_layer_done        (layer_done),
      .o_layer_done_ctx    (layer_done_ctx),
      .o_tile_written      (tile_written),
      .o_tile_written_ctx  (tile_written_ctx),
      .o_pool_pending_valid(pool_pending_valid),
      .o_pool_pending_lo   (pool_pending_lo),
      .o_idle              (post_idle),
      .o_poison            (post_poison),
      .o_poison_ctx        (post_poison_ctx),
      .i_pix_valid         (pix_valid),
      .i_pix               (pix),
      .i_pix_acc           (pix_acc),
      .o_pix_ready         (post_pix_ready),
      .o_wr_req_valid      (pwr_req_valid),
      .o_wr_req            (pwr_req),
      .i_wr_req_ready      (pwr_req_ready),
      .o_rd_req_valid      (prd_req_valid),
      .o_rd_req            (prd_req),
      .i_rd_req_ready      (prd_req_ready),
      .i_rd_rsp_valid      (prd_rsp_valid),
      .i_rd_rsp            (prd_rsp),
      .i_wr_lanes_empty    (pwr_lanes_empty),
      .i_wr_grant          (pwr_grant)
  );

  // Drain and flush only the engine of the newest layer, which takes the new mode. The other
  // engine can still hold the older layer's tiles, which finish in their own mode.
  assign chain_empty    = issuing_dw ? dw_chain_empty : feed_chain_empty;
  assign feed_flush     = mode_flush && !issuing_dw;

  assign compute_idle   = seq_idle && feed_idle && drain_idle && post_idle && dw_idle;
  assign compute_poison = feed_poison || post_poison || dw_poison;
  assign poison_ctx     = feed_poison_ctx | post_poison_ctx | dw_poison_ctx;

`ifndef SYNTHESIS
  // Issue nothing from QUIESCE to REGROUP, and flush only empty skew lines
  a_no_issue_in_mode_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mode_state inside {MST_QUIESCE, MST_DRAIN, MST_REGROUP} |-> !(tile_valid && tile_ready));
  a_flush_feed_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) feed_flush |-> feed_chain_empty);

  // Lose no result at a switch of the checker input: the engine it does not select drains nothing
  logic array_drain_live;
  logic dw_drain_live;

  always_comb begin
    array_drain_live = 1'b0;
    dw_drain_live    = 1'b0;
    for (int j = 0; j < N; j++) begin
      for (int p = 0; p < CHAIN_PAR; p++) begin
        array_drain_live |= drain_lanes[j][p].valid;
        dw_drain_live |= dw_drain[j][p].valid;
      end
    end
  end

  a_unselected_array_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    check_dw && !st_active |-> !array_drain_live);
  a_unselected_dw_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !check_dw |-> !dw_drain_live);

  // Feed, accumulate and drain no job tile while pass-active or grant is set
  logic feed_lane_valid;
  always_comb begin
    feed_lane_valid = 1'b0;
    for (int i = 0; i < N; i++) begin
      for (int p = 0; p < CHAIN_PAR; p++) begin
        feed_lane_valid = feed_lane_valid || feed_act_lanes[i][p].ctrl.valid;
      end
    end
  end

  // Change the map only with no job and the compute units idle
  a_map_change_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $changed(
      map_in_use
  ) |-> $past(
      compute_idle, 2
  ) && !$past(
      job_active, 2
  ))
  else $error("repair map changed with a tile in flight");

  a_no_job_tile_in_selftest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (st_pass_active || st_grant) |-> !feed_lane_valid && !feed_tag_valid && !job_active
        && !pix_valid && !credit_return && !retire && !fault_valid)
  else $error("a job tile met the self-test's pass-active or grant register");
`endif

endmodule
