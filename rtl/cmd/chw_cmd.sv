// Command processor

module chw_cmd
  import chw_pkg::*;
#(
    parameter bit ENABLE_TRIPLE = 1'b1,
    parameter bit ENABLE_INT4 = 1'b1,
    parameter bit ENABLE_DEPTHWISE = 1'b1,
    parameter int DESC_SLOTS = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Job queue
    input  logic i_job_valid,
    input  job_t i_job,
    output logic o_job_ready,
    input  logic i_job_block,
    output logic o_job_active,

    // Array grant to the self-test
    input  logic i_st_request,
    output logic o_st_grant,

    // Completion queue
    output logic        o_cpl_valid,
    output completion_t o_cpl,

    // Block control
    input  logic i_enable,
    input  logic i_stop,
    input  logic i_resume,
    // Queued jobs are removed by the control interface, so flush needs nothing here
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic i_flush,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic o_idle,
    output logic o_halted,
    input  logic i_spad_init_done,

    // Mode control
    input  mode_e              i_floor_mode,
    input  mode_e              i_alert_mode,
    input  logic        [31:0] i_alert_holdoff,
    input  logic               i_layer_replay,
    input  logic               i_rad_alert_sync,
    input  mode_e              i_policy_mode,
    output mode_e              o_eff_mode,
    output mode_state_e        o_mode_state,

    // Measurements
    output logic o_job_start,
    output logic o_layer_start_evt,
    output logic o_layer_end_evt,

    // Descriptor fetch through the DMA
    output logic                        o_fetch_valid,
    output fetch_req_t                  o_fetch,
    input  logic                        i_fetch_ready,
    input  logic                        i_fetch_beat_valid,
    input  logic       [AXI_DATA_W-1:0] i_fetch_beat,
    input  logic                        i_fetch_beat_last,
    input  logic                        i_fetch_beat_error,

    // Transfers
    output logic         o_xfer_valid,
    output xfer_t        o_xfer,
    input  logic         i_xfer_ready,
    input  logic         i_xfer_done,
    // The response code is not part of the completion record
    /* verilator lint_off UNUSEDSIGNAL */
    input  xfer_result_t i_xfer_result,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         o_dma_stop,
    input  logic         i_dma_idle,

    // Compute layers
    output layer_cfg_t                     o_layer_cfg,
    output logic                           o_layer_start,
    output ctx_t                           o_layer_ctx,
    output logic                           o_layer_abort,
    output logic                           o_layer_restart,
    output ctx_t                           o_restart_ctx,
    output mode_e                          o_tile_mode,
    output logic                           o_issue_hold,
    output logic                           o_flush,
    input  logic                           i_chain_empty,
    input  logic                           i_issue_done,
    input  logic                           i_layer_done,
    input  ctx_t                           i_layer_done_ctx,
    input  logic                           i_compute_idle,
    input  logic                           i_compute_poison,
    input  logic          [LAYER_CTXS-1:0] i_poison_ctx,
    // Corrected reads are counted by the control interface
    /* verilator lint_off UNUSEDSIGNAL */
    input  ecc_event_t                     i_ecc_event,
    /* verilator lint_on UNUSEDSIGNAL */
    input  spad_clients_t                  i_check_pending,

    // Recovery requests from the drain checker
    input logic  i_escalate,
    input ctx_t  i_escalate_ctx,
    input mode_e i_escalate_mode,
    input logic  i_uncorrectable,

    // Repair map copies of the array without a majority
    input logic i_map_error
);

  localparam int DESC_SHIFT = $clog2(DESC_BYTES);

  // Post-processing reports a layer done two cycles after the grant of its last write at the
  // earliest. The layer ends here once that write's range check has reported.
  localparam int POST_DONE_LATENCY = 2;
  localparam int LAYER_END_DELAY = SPAD_CHECK_LATENCY - POST_DONE_LATENCY;

  typedef enum logic [1:0] {
    JOB_IDLE,
    JOB_RUN,
    JOB_ABORT,
    JOB_HALT
  } job_state_e;

  // Job
  job_state_e                         job_state_r;
  logic        [        JOB_ID_W-1:0] job_id_r;
  logic        [    DESC_COUNT_W-1:0] job_last_idx_r;

  // Array grant to the self-test
  logic                               st_grant_nxt;
  logic                               st_grant_r;
  logic                               st_granted_nxt;
  logic                               st_granted_r;

  // Descriptors read ahead for a queued job during a self-test pass
  logic                               ahead_valid_r;
  logic                               ahead_error_r;
  job_t                               ahead_job_r;

  // Decoded head descriptor
  logic                               dec_valid;
  logic                               dec_is_layer;
  logic                               dec_wait;
  logic                               dec_error;
  xfer_t                              dec_xfer;
  layer_cfg_t                         dec_layer;
  logic        [    DESC_COUNT_W-1:0] dec_idx;
  logic        [      AXI_ADDR_W-1:0] dec_addr;
  logic        [    DESC_COUNT_W-1:0] fill_idx;
  logic        [      AXI_ADDR_W-1:0] fill_addr;
  logic                               fetch_take;
  logic                               first_fetch;
  logic                               fetch_started;
  logic                               fetch_idle;
  logic                               beats_idle;

  // Running transfer
  logic                               all_started_r;
  logic        [    DESC_COUNT_W-1:0] last_idx_r;
  logic                               xfer_valid_r;
  xfer_t                              xfer_r;
  logic                               xfer_busy_r;
  logic        [    DESC_COUNT_W-1:0] xfer_idx_r;

  // Layer contexts. The newest context is the issuing layer, the other one, while busy, the
  // retiring layer.
  logic        [      LAYER_CTXS-1:0] ctx_busy_r;
  logic        [    DESC_COUNT_W-1:0] ctx_idx_r         [     LAYER_CTXS];
  mode_e                              ctx_min_mode_r    [     LAYER_CTXS];
  ctx_t                               newest_ctx_r;
  ctx_t                               oldest_ctx_r;
  logic                               cancel_r;
  layer_cfg_t                         layer_cfg_r;
  logic                               layer_start_r;
  logic                               layer_abort_r;
  logic                               layer_start_evt_r;
  logic                               issue_guard_r;

  // Written layers waiting for the range check of their last write
  logic        [ LAYER_END_DELAY-1:0] end_valid_r;
  ctx_t                               end_ctx_r         [LAYER_END_DELAY];

  // Abort record and completion
  status_e                            abort_status_r;
  logic        [    DESC_COUNT_W-1:0] abort_idx_r;
  logic        [      AXI_ADDR_W-1:0] abort_addr_r;
  logic        [SPAD_BYTE_ADDR_W-1:0] spad_fault_addr_r;
  logic        [      AXI_ADDR_W-1:0] spad_fault_addr;
  logic                               cpl_valid_r;
  completion_t                        cpl_r;
  logic                               idle_r;

  // Per-cycle decisions
  logic                               ahead_on;
  logic                               ahead_same;
  logic                               ahead_keep;
  logic                               ahead_start;
  logic                               job_take;
  logic                               job_load;
  logic                               fetch_run;
  logic                               head_ready;
  logic                               start_xfer;
  logic                               start_layer;
  logic                               start_direct;
  logic                               start_overlap;
  logic                               overlap_ready;
  logic                               change_req;
  logic                               change_start;
  logic                               restart;
  logic                               restart_take;
  mode_e                              start_mode;
  mode_state_e                        mode_state;
  mode_e                              tile_mode;
  logic                               no_layer;
  logic                               one_layer;
  logic                               issue_done;
  logic                               layer_leave;
  logic                               layer_written;
  logic                               layer_end;
  ctx_t                               layer_end_ctx;
  logic                               newest_written;
  logic                               xfer_fail;
  logic                               abort_any;
  status_e                            abort_status;
  logic        [    DESC_COUNT_W-1:0] abort_idx;
  logic        [      AXI_ADDR_W-1:0] abort_addr;
  logic        [    DESC_COUNT_W-1:0] run_idx;
  logic        [      LAYER_CTXS-1:0] poison_busy;
  ctx_t                               poison_ctx;
  logic        [    DESC_COUNT_W-1:0] poison_idx;
  logic                               job_finished;
  logic                               abort_drained;

  // Read the first descriptors of the queued job while a self-test pass blocks its take
  // A read error keeps the descriptors read ahead marked bad until the take, so that the job is
  // not read again and again during the pass. It then reads them over the bus and aborts there.
  assign ahead_on = (job_state_r == JOB_IDLE) && i_job_valid && i_job_block && i_enable && !i_stop;
  assign ahead_same = ahead_valid_r && (i_job == ahead_job_r);
  assign ahead_keep = ahead_same && !ahead_error_r;
  assign ahead_start = ahead_on && !ahead_valid_r && fetch_idle;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ahead_valid_r <= 1'b0;
      ahead_error_r <= 1'b0;
      ahead_job_r   <= '0;
    end else if (job_take || (ahead_valid_r && !ahead_same && fetch_idle)) begin
      ahead_valid_r <= 1'b0;
      ahead_error_r <= 1'b0;
    end else if (ahead_start) begin
      ahead_valid_r <= 1'b1;
      ahead_error_r <= 1'b0;
      ahead_job_r   <= i_job;
    end else if (ahead_valid_r && i_fetch_beat_valid && i_fetch_beat_error) begin
      ahead_error_r <= 1'b1;
    end
  end

  // Grant the array to the self-test only while no job runs and the compute units are empty
  // The grant is formed again from the request in every cycle, so an upset lasts one cycle. It is
  // one of the two registers that must agree before the self-test drives the array, and the
  // repair map loads only while it is set. Idle compute units are needed only for the first grant
  // of a request. The granted flag lets a grant lost to an upset return during the pass, which
  // fills the compute units itself.
  assign st_granted_nxt = i_st_request && !o_job_active && (st_grant_r || st_granted_r);
  assign st_grant_nxt = i_st_request && !o_job_active
                        && (st_grant_r || st_granted_r || i_compute_idle);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      st_granted_r <= 1'b0;
    end else begin
      st_granted_r <= st_granted_nxt;
    end
  end

  chw_keep_reg #(
      .WIDTH(1)
  ) u_st_grant (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (st_grant_nxt),
      .o_q    (st_grant_r)
  );

  assign o_st_grant = st_grant_r;

  // Take a job, keeping the descriptors read ahead where they belong to it
  assign o_job_ready = (job_state_r == JOB_IDLE) && i_enable && i_spad_init_done && !i_stop
                       && !i_job_block && !st_grant_r && (ahead_keep || fetch_idle);
  assign job_take = o_job_ready && i_job_valid;
  assign job_load = (job_take && !ahead_keep) || ahead_start;
  assign fetch_run   = (job_state_r == JOB_RUN)
                     || ((job_state_r == JOB_IDLE) && ahead_keep && i_enable && !i_stop);

  // Descriptor fetch and decode
  chw_cmd_fetch #(
      .ENABLE_TRIPLE   (ENABLE_TRIPLE),
      .ENABLE_INT4     (ENABLE_INT4),
      .ENABLE_DEPTHWISE(ENABLE_DEPTHWISE),
      .DESC_SLOTS      (DESC_SLOTS)
  ) u_fetch (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_job_load        (job_load),
      .i_job_addr        ({i_job.desc_addr[AXI_ADDR_W-1:DESC_SHIFT], DESC_SHIFT'(0)}),
      .i_job_count       (i_job.count),
      .i_run             (fetch_run),
      .i_stop            (i_stop),
      .i_abort           (abort_any),
      .o_fetch_valid     (o_fetch_valid),
      .o_fetch           (o_fetch),
      .i_fetch_ready     (i_fetch_ready),
      .i_fetch_beat_valid(i_fetch_beat_valid),
      .i_fetch_beat      (i_fetch_beat),
      .i_fetch_beat_last (i_fetch_beat_last),
      .o_fetch_take      (fetch_take),
      .o_first_fetch     (first_fetch),
      .o_fetch_started   (fetch_started),
      .o_fetch_idle      (fetch_idle),
      .o_beats_idle      (beats_idle),
      .o_head_valid      (dec_valid),
      .o_head_is_layer   (dec_is_layer),
      .o_head_wait       (dec_wait),
      .o_head_error      (dec_error),
      .o_head_xfer       (dec_xfer),
      .o_head_layer      (dec_layer),
      .o_head_idx        (dec_idx),
      .o_head_addr       (dec_addr),
      .i_head_take       (start_xfer || start_layer),
      .o_fill_idx        (fill_idx),
      .o_fill_addr       (fill_addr)
  );

  // Count the layers in flight
  assign no_layer = (ctx_busy_r == '0);
  assign one_layer = (ctx_busy_r[0] != ctx_busy_r[1]);

  // Read the issue-done level only from the second cycle after a start or restart, when it
  // belongs to the newest layer
  assign issue_done = i_issue_done && !layer_start_r && !restart && !issue_guard_r;

  // Start the head descriptor in job order
  // A transfer waits for the one before it, and with WAIT for every layer in flight. A layer with
  // WAIT starts only with nothing in flight. Without WAIT it may start once the one layer in
  // flight has issued its last tile. Where that start needs a tile mode other than the feeders'
  // one, it waits for the end of DRAIN, so no chain lane changes routing while it holds operands.
  assign head_ready = (job_state_r == JOB_RUN) && !i_stop && !abort_any && dec_valid && !dec_error
                      && !cancel_r;
  assign start_xfer = head_ready && !dec_is_layer && !xfer_busy_r && (!dec_wait || no_layer);

  assign start_direct = head_ready && dec_is_layer && no_layer && (!dec_wait || !xfer_busy_r)
                        && (mode_state == MST_RUN);
  assign overlap_ready = head_ready && dec_is_layer && one_layer && !dec_wait && issue_done;
  assign change_req = overlap_ready && (start_mode != tile_mode);
  assign start_overlap = overlap_ready
                       && (change_start || ((mode_state == MST_RUN) && !change_req));
  assign start_layer = start_direct || start_overlap;

  // Transfer handover
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      xfer_valid_r <= 1'b0;
      xfer_busy_r  <= 1'b0;
    end else begin
      if (start_xfer) begin
        xfer_valid_r <= 1'b1;
        xfer_busy_r  <= 1'b1;
      end else begin
        if (xfer_valid_r && i_xfer_ready) begin
          xfer_valid_r <= 1'b0;
        end
        if (i_xfer_done) begin
          xfer_busy_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start_xfer) begin
      xfer_r     <= dec_xfer;
      xfer_idx_r <= dec_idx;
    end
  end

  if (LAYER_END_DELAY < 2) begin : g_end_delay_check
    $error("chw_cmd: the layer end delay line needs two stages");
  end

  // End a written layer once the range check of its last write has reported
  // Until then the layer stays in flight, so a range error still names it and nothing that
  // waits for it starts.
  assign layer_written = i_layer_done && ctx_busy_r[i_layer_done_ctx];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_valid_r <= '0;
    end else begin
      end_valid_r <= {end_valid_r[LAYER_END_DELAY-2:0], layer_written};
    end
  end

  always_ff @(posedge i_clk) begin
    end_ctx_r[0] <= i_layer_done_ctx;
    for (int stage = 1; stage < LAYER_END_DELAY; stage++) begin
      end_ctx_r[stage] <= end_ctx_r[stage-1];
    end
  end

  assign layer_end_ctx = end_ctx_r[LAYER_END_DELAY-1];
  assign layer_end = end_valid_r[LAYER_END_DELAY-1] && ctx_busy_r[layer_end_ctx];

  // Find whether the newest layer has been written, ended or not
  always_comb begin
    newest_written = layer_written && (i_layer_done_ctx == newest_ctx_r);
    for (int stage = 0; stage < LAYER_END_DELAY; stage++) begin
      newest_written |= end_valid_r[stage] && (end_ctx_r[stage] == newest_ctx_r);
    end
  end

  // Find where the last layer in flight leaves its run, on done or on a job abort
  assign layer_leave = no_layer || cancel_r || (job_state_r == JOB_ABORT)
                     || (one_layer && layer_end);

  // Mode state machine, tile mode and effective mode
  // A mode rise is taken while any layer is in flight, since a rewind can re-enter either one.
  chw_cmd_mode #(
      .ENABLE_TRIPLE(ENABLE_TRIPLE)
  ) u_mode (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_floor_mode    (i_floor_mode),
      .i_alert_mode    (i_alert_mode),
      .i_alert_holdoff (i_alert_holdoff),
      .i_rad_alert_sync(i_rad_alert_sync),
      .i_policy_mode   (i_policy_mode),
      .i_layer_replay  (i_layer_replay),
      .i_escalate      (i_escalate),
      .i_escalate_ctx  (i_escalate_ctx),
      .i_escalate_mode (i_escalate_mode),
      .i_start_layer   (start_layer),
      .i_start_ctx     (!newest_ctx_r),
      .i_start_min_mode(dec_layer.min_mode),
      .i_change_req    (change_req),
      .i_layer_cfg     (layer_cfg_r),
      .i_ctx_busy      (ctx_busy_r),
      .i_ctx_min_mode  (ctx_min_mode_r),
      .i_layer_done    (layer_end),
      .i_layer_done_ctx(layer_end_ctx),
      .i_layer_running (!no_layer && !cancel_r),
      .i_layer_leave   (layer_leave),
      .i_job_run       (job_state_r == JOB_RUN),
      .i_abort         (abort_any),
      .i_chain_empty   (i_chain_empty),
      .o_mode_state    (mode_state),
      .o_tile_mode     (tile_mode),
      .o_start_mode    (start_mode),
      .o_eff_mode      (o_eff_mode),
      .o_issue_hold    (o_issue_hold),
      .o_flush         (o_flush),
      .o_change_start  (change_start),
      .o_restart       (restart)
  );

  // Start, finish and cancel layers
  // A job abort cancels both layers. The contexts free once the compute units report idle after
  // the abort pulse.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_busy_r        <= '0;
      newest_ctx_r      <= ctx_t'(1);
      oldest_ctx_r      <= '0;
      cancel_r          <= 1'b0;
      layer_start_r     <= 1'b0;
      layer_start_evt_r <= 1'b0;
      layer_abort_r     <= 1'b0;
      issue_guard_r     <= 1'b0;
    end else begin
      layer_start_r     <= start_layer;
      layer_start_evt_r <= start_layer;
      layer_abort_r     <= 1'b0;
      issue_guard_r     <= layer_start_r || restart;

      if (job_take) begin
        newest_ctx_r <= ctx_t'(1);
      end else if (start_layer) begin
        newest_ctx_r <= !newest_ctx_r;
        if (no_layer || (one_layer && layer_end)) begin
          oldest_ctx_r <= !newest_ctx_r;
        end
      end
      if (layer_end && !start_layer) begin
        oldest_ctx_r <= !layer_end_ctx;
      end

      for (int c = 0; c < LAYER_CTXS; c++) begin
        if (start_layer && (newest_ctx_r != ctx_t'(c))) begin
          ctx_busy_r[c] <= 1'b1;
        end else if (layer_end && (layer_end_ctx == ctx_t'(c))) begin
          ctx_busy_r[c] <= 1'b0;
        end else if ((job_state_r == JOB_ABORT) && !cancel_r) begin
          ctx_busy_r[c] <= 1'b0;
        end
      end

      if ((job_state_r == JOB_ABORT) && !cancel_r
          && ((ctx_busy_r & ~(layer_end ? (LAYER_CTXS'(1) << layer_end_ctx) : '0)) != '0)) begin
        cancel_r      <= 1'b1;
        layer_abort_r <= 1'b1;
      end else if (cancel_r && !layer_abort_r && i_compute_idle) begin
        cancel_r <= 1'b0;
      end
    end
  end

  // Layer settings
  // Reset them, so that a unit that compares o_layer_cfg with its own copy never sees an unknown
  // value after reset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      layer_cfg_r <= '0;
    end else if (start_layer) begin
      layer_cfg_r <= dec_layer;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < LAYER_CTXS; c++) begin
      if (!i_rst_n) begin
        ctx_idx_r[c]      <= '0;
        ctx_min_mode_r[c] <= MODE_PERF;
      end else if (start_layer && (newest_ctx_r != ctx_t'(c))) begin
        ctx_idx_r[c]      <= dec_idx;
        ctx_min_mode_r[c] <= dec_layer.min_mode;
      end
    end
  end

  // Remember the last uncorrectable scratchpad word
  // A compute unit reports poison a few cycles after the scratchpad's event, so the abort takes the
  // address from here.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spad_fault_addr_r <= '0;
    end else if (i_ecc_event.lane_uncorrectable) begin
      spad_fault_addr_r <= {i_ecc_event.addr, 3'b000};
    end
  end

  assign spad_fault_addr = i_ecc_event.lane_uncorrectable ? AXI_ADDR_W'({i_ecc_event.addr, 3'b000})
                                                     : AXI_ADDR_W'(spad_fault_addr_r);

  // Abort causes, in priority order where several meet in one cycle
  // Poison names the layer whose read found the word, and the older one where both layers found
  // one. A range abort names the oldest layer in flight, the first descriptor not yet finished,
  // because the scratchpad's event carries no context. An uncorrectable tile names its own
  // layer, whose context comes on i_escalate_ctx.
  assign xfer_fail = i_xfer_done && xfer_busy_r && (i_xfer_result.error || i_xfer_result.poison);
  assign run_idx     = !no_layer ? ctx_idx_r[ctx_busy_r[oldest_ctx_r] ? oldest_ctx_r : !oldest_ctx_r]
                     : (xfer_busy_r ? xfer_idx_r : last_idx_r);
  assign poison_busy = i_poison_ctx & ctx_busy_r;
  assign poison_ctx = poison_busy[oldest_ctx_r] ? oldest_ctx_r : !oldest_ctx_r;
  assign poison_idx = (poison_busy != '0) ? ctx_idx_r[poison_ctx] : run_idx;

  always_comb begin
    abort_any    = 1'b1;
    abort_status = STATUS_OK;
    abort_idx    = '0;
    abort_addr   = '0;
    if (xfer_fail) begin
      abort_status = i_xfer_result.error ? STATUS_BUS_ERROR : STATUS_POISON;
      abort_idx    = xfer_idx_r;
      abort_addr   = i_xfer_result.addr;
    end else if (i_compute_poison) begin
      abort_status = STATUS_POISON;
      abort_idx    = poison_idx;
      abort_addr   = spad_fault_addr;
    end else if (i_ecc_event.range_error) begin
      abort_status = STATUS_RANGE_ERROR;
      abort_idx    = run_idx;
      abort_addr   = AXI_ADDR_W'({i_ecc_event.range_addr, 3'b000});
    end else if (i_uncorrectable && !no_layer) begin
      abort_status = STATUS_MISMATCH;
      abort_idx    = ctx_busy_r[i_escalate_ctx] ? ctx_idx_r[i_escalate_ctx] : run_idx;
      abort_addr   = '0;
    end else if (i_map_error) begin
      abort_status = STATUS_MAP_ERROR;
      abort_idx    = run_idx;
      abort_addr   = '0;
    end else if (i_fetch_beat_valid && i_fetch_beat_error) begin
      abort_status = STATUS_BUS_ERROR;
      abort_idx    = fill_idx;
      abort_addr   = fill_addr;
    end else if (dec_valid && dec_error && !i_stop) begin
      abort_status = STATUS_DESC_ERROR;
      abort_idx    = dec_idx;
      abort_addr   = dec_addr;
    end else begin
      abort_any = 1'b0;
    end
    abort_any = abort_any && (job_state_r == JOB_RUN);
  end

  // Job ends
  // Complete a job only once no scratchpad access has a range check to report, so that the event
  // of a late access can reach neither this record nor the next job
  assign job_finished  = (job_state_r == JOB_RUN) && all_started_r && !xfer_busy_r && no_layer
                         && i_compute_idle && (i_check_pending == '0) && !abort_any;
  assign abort_drained = (job_state_r == JOB_ABORT) && beats_idle && !o_fetch_valid && !xfer_busy_r
                         && no_layer && !cancel_r && i_dma_idle && i_compute_idle
                         && (i_check_pending == '0);

  // Job state, start bookkeeping and completion
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_state_r    <= JOB_IDLE;
      job_id_r       <= '0;
      job_last_idx_r <= '0;
      all_started_r  <= 1'b0;
      last_idx_r     <= '0;
      abort_status_r <= STATUS_OK;
      abort_idx_r    <= '0;
      abort_addr_r   <= '0;
      cpl_valid_r    <= 1'b0;
      cpl_r          <= '0;
    end else begin
      cpl_valid_r <= 1'b0;
      if (start_xfer || start_layer) begin
        last_idx_r    <= dec_idx;
        all_started_r <= (dec_idx == job_last_idx_r);
      end
      case (job_state_r)
        JOB_IDLE: begin
          if (job_take) begin
            job_state_r    <= JOB_RUN;
            job_id_r       <= i_job.id;
            job_last_idx_r <= i_job.count - 1'b1;
            all_started_r  <= 1'b0;
            last_idx_r     <= '0;
          end
        end
        JOB_RUN: begin
          if (abort_any) begin
            job_state_r    <= JOB_ABORT;
            abort_status_r <= abort_status;
            abort_idx_r    <= abort_idx;
            abort_addr_r   <= abort_addr;
          end else if (job_finished) begin
            job_state_r      <= JOB_IDLE;
            cpl_valid_r      <= 1'b1;
            cpl_r.id         <= job_id_r;
            cpl_r.status     <= STATUS_OK;
            cpl_r.desc_index <= job_last_idx_r;
            cpl_r.fail_addr  <= '0;
          end
        end
        JOB_ABORT: begin
          if (abort_drained) begin
            job_state_r      <= JOB_HALT;
            cpl_valid_r      <= 1'b1;
            cpl_r.id         <= job_id_r;
            cpl_r.status     <= abort_status_r;
            cpl_r.desc_index <= abort_idx_r;
            cpl_r.fail_addr  <= abort_addr_r;
          end
        end
        JOB_HALT: begin
          if (i_resume) begin
            job_state_r <= JOB_IDLE;
          end
        end
        default: job_state_r <= JOB_IDLE;
      endcase
    end
  end

  // Idle status
  // Under stop the DMA's idle follows the bus alone, and a descriptor read that it took but has
  // not issued must not hold idle low, so the beats owed to the fetch count only without stop.
  // A self-test pass is no layer, so the compute units that it keeps busy while it holds the
  // array do not hold idle low either.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_r <= 1'b0;
    end else begin
      idle_r <= i_dma_idle && (i_compute_idle || st_grant_r) && (beats_idle || i_stop)
                && no_layer && !cancel_r && !fetch_take && !(xfer_valid_r && i_xfer_ready);
    end
  end

  // Drop a restart that meets or follows the write of the layer's last tile, which has then
  // finished in the old mode and must not run again
  assign restart_take = restart && !newest_written;

  // Outputs
  assign o_cpl_valid = cpl_valid_r;
  assign o_cpl = cpl_r;
  assign o_idle = idle_r;
  assign o_halted = (job_state_r == JOB_HALT);
  assign o_mode_state = mode_state;
  assign o_tile_mode = tile_mode;
  assign o_job_start       = (first_fetch && ((job_state_r == JOB_RUN) || job_take))
                           || (job_take && ahead_keep && fetch_started);
  assign o_layer_start_evt = layer_start_evt_r;
  assign o_layer_end_evt = layer_written && (i_layer_done_ctx == newest_ctx_r);
  assign o_xfer_valid = xfer_valid_r;
  assign o_xfer = xfer_r;
  assign o_dma_stop = i_stop;
  assign o_layer_cfg = layer_cfg_r;
  assign o_layer_start = layer_start_r;
  assign o_layer_ctx = newest_ctx_r;
  assign o_layer_abort = layer_abort_r;
  assign o_layer_restart = restart_take;
  assign o_restart_ctx = newest_ctx_r;
  assign o_job_active      = job_take || (job_state_r == JOB_RUN) || (job_state_r == JOB_ABORT)
                             || cpl_valid_r;

`ifndef SYNTHESIS
  // Transfers
  a_xfer_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_xfer_valid && !i_xfer_ready |=> o_xfer_valid && $stable(
      o_xfer
  ));
  a_xfer_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_xfer_done |-> xfer_busy_r && !xfer_valid_r);
  a_one_xfer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_xfer |-> !xfer_busy_r);

  // Layers start into a free context, at most two in flight, contexts in turn
  a_start_free_ctx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start_layer |-> !ctx_busy_r[!newest_ctx_r]);
  a_start_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start_layer |-> no_layer || (one_layer && ctx_busy_r[newest_ctx_r] && issue_done && !dec_wait));
  a_wait_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start_layer && dec_wait |-> no_layer && !xfer_busy_r);
  a_ctx_alternate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_layer_start |-> o_layer_ctx != $past(
      newest_ctx_r
  ));
  a_oldest_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    one_layer && !cancel_r |-> ctx_busy_r[oldest_ctx_r] && ctx_busy_r[newest_ctx_r]);
  a_layer_cfg_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_layer_start && $past(
      i_rst_n
  ) |-> $stable(
      o_layer_cfg
  ));

  // Layers are written once each and end in start order
  a_layer_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_layer_done && !cancel_r && (job_state_r != JOB_ABORT) |-> ctx_busy_r[i_layer_done_ctx]);
  logic written_waiting;

  always_comb begin
    written_waiting = 1'b0;
    for (int stage = 0; stage < LAYER_END_DELAY; stage++) begin
      written_waiting |= end_valid_r[stage] && (end_ctx_r[stage] == i_layer_done_ctx);
    end
  end

  a_layer_written_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) layer_written |-> !written_waiting);
  a_layer_end_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    layer_end && !cancel_r && (job_state_r != JOB_ABORT) |-> (layer_end_ctx == oldest_ctx_r));

  // Nothing completes before the range checks of its scratchpad accesses have reported. Post
  // writes are checked only where no other layer is in flight, since the scratchpad does not
  // tell the two layers' writes apart.
  a_xfer_end_checked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_xfer_done |-> !i_check_pending.dma);
  a_layer_end_checked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    layer_end && !ctx_busy_r[!layer_end_ctx] |-> !i_check_pending.post_wr);
  a_cpl_checked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (job_finished || abort_drained) |-> (i_check_pending == '0));
  a_range_in_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ecc_event.range_error |-> (job_state_r == JOB_ABORT)
        || ((job_state_r == JOB_RUN) && (xfer_busy_r || !no_layer)));
  a_escalate_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_escalate && !no_layer && !cancel_r && (job_state_r == JOB_RUN) |-> ctx_busy_r[i_escalate_ctx]);
  a_poison_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_compute_poison && !cancel_r && (job_state_r == JOB_RUN)
    |-> (i_poison_ctx != '0) && ((i_poison_ctx & ~ctx_busy_r) == '0));

  // A restart names the issuing layer and aborts nothing
  a_restart_newest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_layer_restart |-> ctx_busy_r[o_restart_ctx] && !o_layer_abort && !o_layer_start);
  a_abort_in_layer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_layer_abort |-> cancel_r);
  a_cancel_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cancel_r |-> no_layer);

  // Jobs
  a_job_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_take |-> (i_job.count != '0));
  a_start_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (start_xfer || start_layer) |-> (job_state_r == JOB_RUN) && !i_stop);
  a_cpl_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cpl_valid |=> !o_cpl_valid);
  a_halt_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_halted |-> !o_fetch_valid && !o_xfer_valid && beats_idle && !xfer_busy_r);
  a_job_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (job_state_r inside {JOB_RUN, JOB_ABORT}) || o_cpl_valid |-> o_job_active);
  a_job_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_block |-> !job_take);
  a_grant_no_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) st_grant_r |-> !job_take)
  else $error("a job was taken while the array was granted to the self-test");

  // The grant of an idle array: set only between jobs with the compute units empty, and held
  // only while no job is active
  a_grant_idle_array :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    st_grant_nxt && !st_grant_r && !st_granted_r |-> !o_job_active && i_compute_idle
        && (job_state_r inside {JOB_IDLE, JOB_HALT}) && no_layer && !cancel_r && !xfer_busy_r)
  else $error("the array was granted with a job running or the compute units busy");
  a_grant_held_no_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) st_grant_nxt |-> !o_job_active);

  // A map error ends a running job with its own status where nothing before it in priority meets
  a_map_error_aborts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (job_state_r == JOB_RUN) && i_map_error |=> (job_state_r == JOB_ABORT));
  a_idle_no_fetch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (job_state_r == JOB_IDLE) && !ahead_valid_r |-> fetch_idle);
  a_ahead_idle_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ahead_valid_r |-> (job_state_r == JOB_IDLE));
  a_take_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_take && !ahead_keep |-> fetch_idle);

  // Cover overlapped starts, starts behind a mode change and read-ahead hits
  c_overlap_start :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start_overlap && !change_start);
  c_change_start :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start_overlap && change_start);
  c_two_layers :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ctx_busy_r == '1);
  c_ahead_take :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) job_take && ahead_keep);
`endif

endmodule
