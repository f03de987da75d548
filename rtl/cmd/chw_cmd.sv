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
    input  mode_e        i_floor_mode,
    input  mode_e        i_alert_mode,
    input  logic  [31:0] i_alert_holdoff,
    input  logic         i_layer_replay,
    input  logic         i_rad_alert,
    input  mode_e        i_policy_mode,
    output mode_e        o_eff_mode,
    output mode_state_e  o_mode_state,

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
    output layer_cfg_t o_layer_cfg,
    output logic       o_layer_start,
    output logic       o_layer_abort,
    output mode_e      o_tile_mode,
    output logic       o_issue_hold,
    output logic       o_flush,
    input  logic       i_chain_empty,
    input  logic       i_layer_done,
    input  logic       i_compute_idle,
    input  logic       i_compute_poison,
    // Corrected reads are counted by the control interface
    /* verilator lint_off UNUSEDSIGNAL */
    input  ecc_event_t i_ecc_event,
    /* verilator lint_on UNUSEDSIGNAL */

    // Recovery requests from the drain checker
    input logic  i_escalate,
    input mode_e i_escalate_mode,
    input logic  i_uncorrectable
);

  localparam int SLOT_W = (DESC_SLOTS > 1) ? $clog2(DESC_SLOTS) : 1;
  localparam int SLOT_CNT_W = $clog2(DESC_SLOTS + 1);
  localparam int BEAT_CNT_W = $clog2(2 * DESC_SLOTS + 1);
  localparam int BEAT_BYTES = AXI_DATA_W / 8;
  localparam int BEATS_PER_DESC = DESC_BYTES / BEAT_BYTES;
  localparam int DESC_SHIFT = $clog2(DESC_BYTES);
  localparam int PAGE_DESCS = 4096 / DESC_BYTES;
  localparam int PAGE_W = $clog2(PAGE_DESCS + 1);
  localparam int DESC_BITS = DESC_BYTES * 8;

  typedef enum logic [1:0] {
    JOB_IDLE,
    JOB_RUN,
    JOB_ABORT,
    JOB_HALT
  } job_state_e;

  // Layer run state. LAYER_RESTART aborts the compute units and starts the layer again when a
  // mode change under CTRL.LAYER_REPLAY reaches REGROUP.
  typedef enum logic [1:0] {
    LAYER_IDLE,
    LAYER_RUN,
    LAYER_CANCEL,
    LAYER_RESTART
  } layer_state_e;

  // Job
  job_state_e                          job_state_r;
  logic         [        JOB_ID_W-1:0] job_id_r;
  logic         [    DESC_COUNT_W-1:0] job_last_idx_r;

  // Fetch
  logic                                fetch_valid_r;
  fetch_req_t                          fetch_req_r;
  logic         [      AXI_ADDR_W-1:0] fetch_addr_r;
  logic         [    DESC_COUNT_W-1:0] fetch_left_r;
  logic                                fetch_started_r;
  logic         [      SLOT_CNT_W-1:0] slots_used_r;
  logic         [      BEAT_CNT_W-1:0] beats_out_r;
  logic         [          SLOT_W-1:0] fill_slot_r;
  logic                                fill_half_r;
  logic         [    DESC_COUNT_W-1:0] fill_idx_r;
  logic         [      DESC_SLOTS-1:0] slot_full_r;
  logic         [       DESC_BITS-1:0] slot_r            [DESC_SLOTS];
  logic         [          SLOT_W-1:0] rd_slot_r;

  // Decoded head descriptor
  logic                                dec_valid_r;
  logic                                dec_is_layer_r;
  logic                                dec_wait_r;
  logic                                dec_error_r;
  xfer_t                               dec_xfer_r;
  layer_cfg_t                          dec_layer_r;
  logic         [    DESC_COUNT_W-1:0] dec_idx_r;
  logic         [      AXI_ADDR_W-1:0] dec_addr_r;
  logic         [    DESC_COUNT_W-1:0] next_idx_r;
  logic         [      AXI_ADDR_W-1:0] next_addr_r;

  // Running transfer and layer
  logic                                all_started_r;
  logic         [    DESC_COUNT_W-1:0] last_idx_r;
  logic                                xfer_valid_r;
  xfer_t                               xfer_r;
  logic                                xfer_busy_r;
  logic         [    DESC_COUNT_W-1:0] xfer_idx_r;
  layer_state_e                        layer_state_r;
  layer_cfg_t                          layer_cfg_r;
  logic                                layer_start_r;
  logic                                layer_abort_r;
  logic         [    DESC_COUNT_W-1:0] layer_idx_r;
  logic                                layer_start_evt_r;
  mode_e                               tile_mode_r;
  mode_e                               fault_level_r;

  // Mode state machine
  mode_state_e                         mode_state_r;
  mode_state_e                         mode_state_nxt;
  logic                                hold_r;
  logic                                hold_nxt;
  logic                                flush_r;
  logic                                regroup_replay_r;

  // Abort record and completion
  status_e                             abort_status_r;
  logic         [    DESC_COUNT_W-1:0] abort_idx_r;
  logic         [      AXI_ADDR_W-1:0] abort_addr_r;
  logic         [SPAD_BYTE_ADDR_W-1:0] spad_fault_addr_r;
  logic         [      AXI_ADDR_W-1:0] spad_fault_addr;
  logic                                cpl_valid_r;
  completion_t                         cpl_r;

  // Modes and idle
  logic         [                31:0] alert_left_r;
  mode_e                               alert_level_r;
  mode_e                               eff_mode_r;
  logic                                idle_r;

  // Decode outputs
  logic                                dec_is_layer;
  logic                                dec_wait;
  logic                                dec_error;
  xfer_t                               dec_xfer;
  layer_cfg_t                          dec_layer;

  // Per-cycle decisions
  logic                                job_take;
  logic                                fetch_take;
  // The top bit is needed only with eight descriptor slots
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [                 4:0] fetch_beats;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                fetch_load;
  logic         [      SLOT_CNT_W-1:0] slots_free;
  logic         [          PAGE_W-1:0] page_left;
  logic         [      SLOT_CNT_W-1:0] fetch_descs;
  logic                                beat_take;
  logic                                beat_desc_done;
  logic         [      AXI_ADDR_W-1:0] req_addr_head;

  // Request queue flags read by the assertions only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                req_addr_valid;
  logic                                req_push_ready;
  logic         [      SLOT_CNT_W-1:0] req_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                dec_load;
  logic                                can_start;
  logic                                start_xfer;
  logic                                start_layer;
  logic                                layer_done_take;
  logic                                xfer_fail;
  logic                                abort_any;
  status_e                             abort_status;
  logic         [    DESC_COUNT_W-1:0] abort_idx;
  logic         [      AXI_ADDR_W-1:0] abort_addr;
  logic         [    DESC_COUNT_W-1:0] run_idx;
  logic                                job_finished;
  logic                                abort_drained;
  mode_e                               floor_mode;
  mode_e                               alert_mode;
  mode_e                               policy_mode;
  mode_e                               escalate_mode;
  mode_e                               escalate_level;
  logic                                alert_on;
  logic                                layer_active;
  mode_e                               level_mode;
  mode_e                               layer_level;
  mode_e                               run_mode;
  logic                                layer_running;
  logic                                layer_leave;
  logic                                mode_rise;
  logic                                drain_done;
  logic                                replay_take;
  logic                                restart_go;

  // Limit a mode to what the build has
  function automatic mode_e build_mode(input mode_e mode);
    if (mode >= MODE_TRIPLE) begin
      return ENABLE_TRIPLE ? MODE_TRIPLE : MODE_DUAL;
    end
    return mode;
  endfunction

  assign floor_mode    = build_mode(i_floor_mode);
  assign alert_mode    = build_mode(i_alert_mode);
  assign escalate_mode = build_mode(i_escalate_mode);
  assign policy_mode   = build_mode(i_policy_mode);

  // Take a job
  assign o_job_ready = (job_state_r == JOB_IDLE) && i_enable && i_spad_init_done && !i_stop
                       && !i_job_block;
  assign job_take    = o_job_ready && i_job_valid;

  // Size the next fetch by free slots, descriptors left and the 4 KiB page
  assign slots_free = SLOT_CNT_W'(DESC_SLOTS) - slots_used_r;
  assign page_left  = PAGE_W'(PAGE_DESCS) - PAGE_W'(fetch_addr_r[11:DESC_SHIFT]);

  always_comb begin
    fetch_descs = slots_free;
    if (fetch_left_r < DESC_COUNT_W'(fetch_descs)) begin
      fetch_descs = SLOT_CNT_W'(fetch_left_r);
    end
    if (page_left < PAGE_W'(fetch_descs)) begin
      fetch_descs = SLOT_CNT_W'(page_left);
    end
  end

  assign fetch_load = (job_state_r == JOB_RUN) && !abort_any && !i_stop && !fetch_valid_r
                      && (fetch_left_r != '0) && (slots_free != '0);
  assign fetch_take = fetch_valid_r && i_fetch_ready;
  assign fetch_beats = {1'b0, fetch_req_r.beats_m1} + 5'd1;

  // Fetch request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_valid_r   <= 1'b0;
      fetch_req_r     <= '0;
      fetch_addr_r    <= '0;
      fetch_left_r    <= '0;
      fetch_started_r <= 1'b0;
      beats_out_r     <= '0;
    end else begin
      if (job_take) begin
        fetch_addr_r    <= {i_job.desc_addr[AXI_ADDR_W-1:DESC_SHIFT], DESC_SHIFT'(0)};
        fetch_left_r    <= i_job.count;
        fetch_started_r <= 1'b0;
      end else if (fetch_load) begin
        fetch_valid_r        <= 1'b1;
        fetch_req_r.addr     <= fetch_addr_r;
        fetch_req_r.beats_m1 <= 4'(BEATS_PER_DESC * fetch_descs - 1);
        fetch_addr_r         <= fetch_addr_r + (AXI_ADDR_W'(fetch_descs) << DESC_SHIFT);
        fetch_left_r         <= fetch_left_r - DESC_COUNT_W'(fetch_descs);
      end else if (fetch_take) begin
        fetch_valid_r   <= 1'b0;
        fetch_started_r <= 1'b1;
      end
      beats_out_r <= beats_out_r + (fetch_take ? BEAT_CNT_W'(fetch_beats) : '0)
          - BEAT_CNT_W'(i_fetch_beat_valid);
    end
  end

  // Keep each accepted request's address for the error report
  chw_fifo #(
      .WIDTH(AXI_ADDR_W),
      .DEPTH(DESC_SLOTS)
  ) u_req_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(fetch_take),
      .o_push_ready(req_push_ready),
      .i_push_data (fetch_req_r.addr),
      .o_pop_valid (req_addr_valid),
      .i_pop_ready (i_fetch_beat_valid && i_fetch_beat_last),
      .o_pop_data  (req_addr_head),
      .o_count     (req_count)
  );

  // Fill descriptor slots beat by beat, in request order
  assign beat_take      = i_fetch_beat_valid;
  assign beat_desc_done = beat_take && fill_half_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_slot_r <= '0;
      fill_half_r <= 1'b0;
      fill_idx_r  <= '0;
    end else if (job_take) begin
      fill_slot_r <= '0;
      fill_half_r <= 1'b0;
      fill_idx_r  <= '0;
    end else if (beat_take) begin
      fill_half_r <= !fill_half_r;
      if (beat_desc_done) begin
        fill_slot_r <= (fill_slot_r == SLOT_W'(DESC_SLOTS - 1)) ? '0 : fill_slot_r + 1'b1;
        fill_idx_r  <= fill_idx_r + 1'b1;
      end
    end
  end

  // Slot contents need no reset
  always_ff @(posedge i_clk) begin
    if (beat_take) begin
      slot_r[fill_slot_r][AXI_DATA_W*fill_half_r+:AXI_DATA_W] <= i_fetch_beat;
    end
  end

  // Decode the oldest filled slot
  chw_cmd_decode #(
      .ENABLE_TRIPLE   (ENABLE_TRIPLE),
      .ENABLE_INT4     (ENABLE_INT4),
      .ENABLE_DEPTHWISE(ENABLE_DEPTHWISE)
  ) u_decode (
      .i_desc    (slot_r[rd_slot_r]),
      .o_is_layer(dec_is_layer),
      .o_wait    (dec_wait),
      .o_xfer    (dec_xfer),
      .o_layer   (dec_layer),
      .o_error   (dec_error)
  );

  assign dec_load = (job_state_r == JOB_RUN) && slot_full_r[rd_slot_r] && (!dec_valid_r || start_xfer || start_layer);

  // Slot occupancy and the decoded head register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slots_used_r <= '0;
      slot_full_r  <= '0;
      rd_slot_r    <= '0;
      dec_valid_r  <= 1'b0;
      next_idx_r   <= '0;
      next_addr_r  <= '0;
    end else if (job_take) begin
      slots_used_r <= '0;
      slot_full_r  <= '0;
      rd_slot_r    <= '0;
      dec_valid_r  <= 1'b0;
      next_idx_r   <= '0;
      next_addr_r  <= {i_job.desc_addr[AXI_ADDR_W-1:DESC_SHIFT], DESC_SHIFT'(0)};
    end else begin
      slots_used_r <= slots_used_r + (fetch_load ? fetch_descs : '0) - SLOT_CNT_W'(dec_load);
      for (int s = 0; s < DESC_SLOTS; s++) begin
        if (beat_desc_done && (fill_slot_r == SLOT_W'(s))) begin
          slot_full_r[s] <= 1'b1;
        end else if (dec_load && (rd_slot_r == SLOT_W'(s))) begin
          slot_full_r[s] <= 1'b0;
        end
      end
      if (dec_load) begin
        rd_slot_r   <= (rd_slot_r == SLOT_W'(DESC_SLOTS - 1)) ? '0 : rd_slot_r + 1'b1;
        dec_valid_r <= 1'b1;
        next_idx_r  <= next_idx_r + 1'b1;
        next_addr_r <= next_addr_r + AXI_ADDR_W'(DESC_BYTES);
      end else if (start_xfer || start_layer || (job_state_r != JOB_RUN)) begin
        dec_valid_r <= 1'b0;
      end
    end
  end

  // Decoded fields need no reset
  always_ff @(posedge i_clk) begin
    if (dec_load) begin
      dec_is_layer_r <= dec_is_layer;
      dec_wait_r     <= dec_wait;
      dec_error_r    <= dec_error;
      dec_xfer_r     <= dec_xfer;
      dec_layer_r    <= dec_layer;
      dec_idx_r      <= next_idx_r;
      dec_addr_r     <= next_addr_r;
    end
  end

  // Start the head descriptor in job order. WAIT needs every earlier descriptor finished. A layer also
  // waits for the compute units to report idle, so that no unit still holds the previous layer.
  always_comb begin
    if (dec_is_layer_r) begin
      can_start = (layer_state_r == LAYER_IDLE) && i_compute_idle && (!dec_wait_r || !xfer_busy_r);
    end else begin
      can_start = !xfer_busy_r && (!dec_wait_r || (layer_state_r == LAYER_IDLE));
    end
  end

  assign start_xfer  = (job_state_r == JOB_RUN) && !i_stop && !abort_any && dec_valid_r && !dec_error_r
                       && can_start && !dec_is_layer_r;
  assign start_layer = (job_state_r == JOB_RUN) && !i_stop && !abort_any && dec_valid_r && !dec_error_r
                       && can_start && dec_is_layer_r;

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
      xfer_r     <= dec_xfer_r;
      xfer_idx_r <= dec_idx_r;
    end
  end

  // Layer run
  assign layer_done_take = (layer_state_r == LAYER_RUN) && i_layer_done;
  assign layer_active = (layer_state_r == LAYER_RUN) || (layer_state_r == LAYER_RESTART);

  // Collect the effective mode of the running layer
  // An escalation joins in its own cycle, so that the state machine sees the rise at once.
  assign escalate_level = (layer_active && i_escalate) ? escalate_mode : MODE_PERF;
  assign level_mode = mode_max(mode_max(floor_mode, alert_level_r),
                               mode_max(layer_cfg_r.min_mode, policy_mode));
  assign run_mode = mode_max(level_mode, mode_max(fault_level_r, escalate_level));
  assign layer_running = (layer_state_r == LAYER_RUN);
  assign mode_rise = layer_running && (run_mode > tile_mode_r);

  // Find where the layer leaves its run, on done or on a job abort
  assign layer_leave = (layer_running && (i_layer_done || (job_state_r == JOB_ABORT)))
                     || (layer_state_r == LAYER_IDLE) || (layer_state_r == LAYER_CANCEL);

  assign drain_done = (mode_state_r == MST_DRAIN) && i_chain_empty && !layer_leave && !abort_any;
  assign replay_take = drain_done && i_layer_replay && (job_state_r == JOB_RUN);
  assign restart_go = (layer_state_r == LAYER_RESTART) && !layer_abort_r && i_compute_idle
                      && (job_state_r == JOB_RUN);

  // Step the mode state machine
  always_comb begin
    mode_state_nxt = mode_state_r;
    case (mode_state_r)
      MST_RUN: begin
        if (mode_rise) begin
          mode_state_nxt = MST_QUIESCE;
        end
      end
      MST_QUIESCE: mode_state_nxt = MST_DRAIN;
      MST_DRAIN: begin
        if (drain_done) begin
          mode_state_nxt = MST_REGROUP;
        end
      end
      MST_REGROUP: begin
        if (!regroup_replay_r || restart_go) begin
          mode_state_nxt = MST_RESUME;
        end
      end
      MST_RESUME: mode_state_nxt = mode_rise ? MST_QUIESCE : MST_RUN;
      default: mode_state_nxt = MST_RUN;
    endcase

    // Return to RUN once the layer leaves its run
    if (layer_leave) begin
      mode_state_nxt = MST_RUN;
    end
  end

  // Hold tile issue from QUIESCE to REGROUP, and through RESUME where a further rise waits
  always_comb begin
    hold_nxt = 1'b0;
    case (mode_state_nxt)
      MST_QUIESCE, MST_DRAIN, MST_REGROUP: hold_nxt = 1'b1;
      MST_RESUME: hold_nxt = mode_rise;
      default: hold_nxt = 1'b0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_state_r     <= MST_RUN;
      hold_r           <= 1'b0;
      flush_r          <= 1'b0;
      regroup_replay_r <= 1'b0;
    end else begin
      mode_state_r <= mode_state_nxt;
      hold_r       <= hold_nxt;
      flush_r      <= drain_done;
      if (drain_done) begin
        regroup_replay_r <= replay_take;
      end
    end
  end

  // Layer run, abort and restart
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      layer_state_r     <= LAYER_IDLE;
      layer_start_r     <= 1'b0;
      layer_start_evt_r <= 1'b0;
      layer_abort_r     <= 1'b0;
      tile_mode_r       <= MODE_PERF;
      fault_level_r     <= MODE_PERF;
    end else begin
      layer_start_r     <= start_layer;
      layer_start_evt_r <= start_layer;
      layer_abort_r     <= 1'b0;
      fault_level_r     <= mode_max(fault_level_r, escalate_level);

      // Change the tile mode only on entering REGROUP and while a replay waits in it
      if (drain_done || ((mode_state_r == MST_REGROUP) && (layer_state_r == LAYER_RESTART))) begin
        tile_mode_r <= mode_max(tile_mode_r, run_mode);
      end

      case (layer_state_r)
        LAYER_IDLE: begin
          if (start_layer) begin
            layer_state_r <= LAYER_RUN;
            tile_mode_r   <= mode_max(mode_max(floor_mode, alert_level_r),
                                      mode_max(dec_layer_r.min_mode, policy_mode));
            fault_level_r <= MODE_PERF;
          end
        end
        LAYER_RUN: begin
          if (i_layer_done) begin
            layer_state_r <= LAYER_IDLE;
          end else if (job_state_r == JOB_ABORT) begin
            layer_state_r <= LAYER_CANCEL;
            layer_abort_r <= 1'b1;
          end else if (replay_take) begin
            layer_state_r <= LAYER_RESTART;
            layer_abort_r <= 1'b1;
          end
        end
        // Sample idle only after the units have seen the abort pulse
        LAYER_CANCEL: begin
          if (!layer_abort_r && i_compute_idle) begin
            layer_state_r <= LAYER_IDLE;
          end
        end
        // Start the same layer again from its first tile once the compute units are empty
        LAYER_RESTART: begin
          if (restart_go) begin
            layer_state_r <= LAYER_RUN;
            layer_start_r <= 1'b1;
          end else if (!layer_abort_r && i_compute_idle) begin
            layer_state_r <= LAYER_IDLE;
          end
        end
        default: layer_state_r <= LAYER_IDLE;
      endcase
    end
  end

  // Layer configuration holds from start to done and needs no reset
  always_ff @(posedge i_clk) begin
    if (start_layer) begin
      layer_cfg_r <= dec_layer_r;
      layer_idx_r <= dec_idx_r;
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
  assign xfer_fail = i_xfer_done && xfer_busy_r && (i_xfer_result.error || i_xfer_result.poison);
  assign run_idx   = (layer_state_r != LAYER_IDLE) ? layer_idx_r : (xfer_busy_r ? xfer_idx_r : last_idx_r);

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
      abort_idx    = run_idx;
      abort_addr   = spad_fault_addr;
    end else if (i_ecc_event.range_error) begin
      abort_status = STATUS_RANGE_ERROR;
      abort_idx    = run_idx;
      abort_addr   = AXI_ADDR_W'({i_ecc_event.addr, 3'b000});
    end else if (i_uncorrectable && (layer_state_r != LAYER_IDLE)) begin
      abort_status = STATUS_MISMATCH;
      abort_idx    = run_idx;
      abort_addr   = '0;
    end else if (i_fetch_beat_valid && i_fetch_beat_error) begin
      abort_status = STATUS_BUS_ERROR;
      abort_idx    = fill_idx_r;
      abort_addr   = req_addr_head;
    end else if (dec_valid_r && dec_error_r && !i_stop) begin
      abort_status = STATUS_DESC_ERROR;
      abort_idx    = dec_idx_r;
      abort_addr   = dec_addr_r;
    end else begin
      abort_any = 1'b0;
    end
    abort_any = abort_any && (job_state_r == JOB_RUN);
  end

  // Job ends
  assign job_finished  = (job_state_r == JOB_RUN) && all_started_r && !xfer_busy_r
                         && (layer_state_r == LAYER_IDLE) && !abort_any;
  assign abort_drained = (job_state_r == JOB_ABORT) && (beats_out_r == '0) && !fetch_valid_r
                         && !xfer_busy_r && (layer_state_r == LAYER_IDLE) && i_dma_idle && i_compute_idle;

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
        last_idx_r    <= dec_idx_r;
        all_started_r <= (dec_idx_r == job_last_idx_r);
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

  // Show the minimum mode and fault level of the running layer in the effective mode
  always_comb begin
    layer_level = MODE_PERF;
    if (layer_state_r != LAYER_IDLE) begin
      layer_level = mode_max(layer_cfg_r.min_mode, fault_level_r);
    end
  end

  // Alert level holds for the hold-off after the alert falls
  assign alert_on = i_rad_alert || (alert_left_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alert_left_r  <= '0;
      alert_level_r <= MODE_PERF;
      eff_mode_r    <= MODE_PERF;
      idle_r        <= 1'b0;
    end else begin
      if (i_rad_alert) begin
        alert_left_r <= i_alert_holdoff;
      end else if (alert_left_r != '0) begin
        alert_left_r <= alert_left_r - 1'b1;
      end
      alert_level_r <= alert_on ? alert_mode : MODE_PERF;
      eff_mode_r <= mode_max(mode_max(floor_mode, alert_level_r), mode_max(layer_level, policy_mode));
      idle_r        <= i_dma_idle && i_compute_idle && (beats_out_r == '0) && (layer_state_r == LAYER_IDLE)
                       && !fetch_take && !(xfer_valid_r && i_xfer_ready);
    end
  end

  // Outputs
  assign o_cpl_valid       = cpl_valid_r;
  assign o_cpl             = cpl_r;
  assign o_idle            = idle_r;
  assign o_halted          = (job_state_r == JOB_HALT);
  assign o_eff_mode        = eff_mode_r;
  assign o_job_start       = fetch_take && !fetch_started_r;
  assign o_layer_start_evt = layer_start_evt_r;
  assign o_layer_end_evt   = layer_done_take;
  assign o_fetch_valid     = fetch_valid_r;
  assign o_fetch           = fetch_req_r;
  assign o_xfer_valid      = xfer_valid_r;
  assign o_xfer            = xfer_r;
  assign o_dma_stop        = i_stop;
  assign o_layer_cfg       = layer_cfg_r;
  assign o_layer_start     = layer_start_r;
  assign o_layer_abort     = layer_abort_r;
  assign o_tile_mode       = tile_mode_r;
  assign o_mode_state      = mode_state_r;
  assign o_flush           = flush_r;
  assign o_job_active      = job_take || (job_state_r == JOB_RUN) || (job_state_r == JOB_ABORT)
                             || cpl_valid_r;

  // Stop issue in the cycle of an escalation, whose rewind arrives with it
  assign o_issue_hold      = hold_r || (layer_active && i_escalate);

`ifndef SYNTHESIS
  localparam int MAX_FETCH_DESCS = 16 / BEATS_PER_DESC;

  initial begin
    assert (DESC_SLOTS >= 2 && DESC_SLOTS <= MAX_FETCH_DESCS)
    else $error("DESC_SLOTS must be 2 to %0d", MAX_FETCH_DESCS);
  end

  // Fetch requests
  a_fetch_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fetch_valid && !i_fetch_ready |=> o_fetch_valid && $stable(
      o_fetch
  ));
  a_fetch_whole_descs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fetch_valid |-> (o_fetch.beats_m1[0] == 1'b1) && (o_fetch.addr[DESC_SHIFT-1:0] == '0));
  a_fetch_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fetch_valid |-> (13'(o_fetch.addr[11:0]) + 13'(BEAT_BYTES) * (13'(o_fetch.beats_m1) + 13'd1)) <= 13'd4096);
  a_fetch_not_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(o_fetch_valid) |-> !$past(i_stop));
  a_beat_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fetch_beat_valid |-> (beats_out_r != '0) && req_addr_valid);
  a_req_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fetch_take |-> req_push_ready);
  a_req_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_count <= slots_used_r);
  a_slots_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slots_used_r <= SLOT_CNT_W'(DESC_SLOTS));
  a_beats_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(beats_out_r) <= BEATS_PER_DESC * 32'(slots_used_r));

  // Transfers
  a_xfer_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_xfer_valid && !i_xfer_ready |=> o_xfer_valid && $stable(
      o_xfer
  ));
  a_xfer_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_xfer_done |-> xfer_busy_r && !xfer_valid_r);
  a_one_xfer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_xfer |-> !xfer_busy_r);

  // Layers
  a_layer_cfg_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (layer_state_r != LAYER_IDLE) && $past(
      layer_state_r != LAYER_IDLE
  ) |-> $stable(
      o_layer_cfg
  ) && (tile_mode_r >= $past(
      tile_mode_r
  )));
  a_tile_mode_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) layer_active |-> o_tile_mode >= tile_mode_r);
  a_restart_after_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_layer_start && !o_layer_start_evt |-> $past(
      layer_state_r == LAYER_RESTART && i_compute_idle
  ));
  a_layer_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_layer_done |-> (layer_state_r != LAYER_IDLE) && !o_layer_start);
  a_one_layer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start_layer |-> (layer_state_r == LAYER_IDLE));
  a_abort_in_layer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_layer_abort |-> (layer_state_r == LAYER_CANCEL) || (layer_state_r == LAYER_RESTART));

  // Mode state machine
  // Bound DRAIN and a replaying REGROUP by the layer's tile length, with room for feed bubbles
  // and the drain checker's abort window.
  localparam int STATE_COUNT_W = 24;

  logic [STATE_COUNT_W-1:0] state_cycles_r;
  int                       state_bound;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (mode_state_nxt != mode_state_r)) begin
      state_cycles_r <= '0;
    end else if (state_cycles_r != '1) begin
      state_cycles_r <= state_cycles_r + 1'b1;
    end
  end

  always_comb begin
    int k_len;
    k_len = int'(layer_cfg_r.kh) * int'(layer_cfg_r.kw)
          * (layer_cfg_r.int4 ? (int'(layer_cfg_r.c_in) + 1) / 2 : int'(layer_cfg_r.c_in));
    state_bound = 8 * ((k_len > 32) ? k_len : 32) + 2048;
  end

  a_quiesce_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mode_state_r == MST_QUIESCE |=> mode_state_r != MST_QUIESCE);
  a_resume_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mode_state_r == MST_RESUME |=> mode_state_r != MST_RESUME);
  a_regroup_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mode_state_r == MST_REGROUP && !regroup_replay_r |=> mode_state_r != MST_REGROUP);
  a_state_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mode_state_r inside {MST_DRAIN, MST_REGROUP} |-> int'(state_cycles_r) < state_bound);
  a_state_in_layer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mode_state_r != MST_RUN |-> layer_state_r != LAYER_IDLE);
  a_hold_states :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mode_state_r inside {MST_QUIESCE, MST_DRAIN, MST_REGROUP} |-> o_issue_hold);
  a_hold_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mode_state_r == MST_RUN && !i_escalate |-> !o_issue_hold);
  a_flush_regroup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_flush |-> (mode_state_r == MST_REGROUP) && $past(mode_state_r == MST_DRAIN));
  a_flush_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_flush |-> i_chain_empty);
  a_tile_mode_regroup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_tile_mode != $past(o_tile_mode)) && !o_layer_start |-> mode_state_r == MST_REGROUP);

  // Cover every state and transition
  c_run :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) mode_state_r == MST_RUN);
  c_quiesce :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) mode_state_r == MST_QUIESCE);
  c_drain :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) mode_state_r == MST_DRAIN);
  c_regroup :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) mode_state_r == MST_REGROUP);
  c_resume :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) mode_state_r == MST_RESUME);
  c_run_quiesce :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    mode_state_r == MST_RUN ##1 mode_state_r == MST_QUIESCE);
  c_quiesce_drain :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    mode_state_r == MST_QUIESCE ##1 mode_state_r == MST_DRAIN);
  c_quiesce_run :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    mode_state_r == MST_QUIESCE ##1 mode_state_r == MST_RUN);
  c_drain_regroup :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    mode_state_r == MST_DRAIN ##1 mode_state_r == MST_REGROUP);
  c_drain_run :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    mode_state_r == MST_DRAIN ##1 mode_state_r == MST_RUN);
  c_regroup_resume :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    mode_state_r == MST_REGROUP ##1 mode_state_r == MST_RESUME);
  c_regroup_replay_resume :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    mode_state_r == MST_REGROUP && regroup_replay_r ##1 mode_state_r == MST_RESUME);
  c_regroup_run :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    mode_state_r == MST_REGROUP ##1 mode_state_r == MST_RUN);
  c_resume_run :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    mode_state_r == MST_RESUME ##1 mode_state_r == MST_RUN);
  c_resume_quiesce :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    mode_state_r == MST_RESUME ##1 mode_state_r == MST_QUIESCE);
  c_escalate_hold :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    mode_state_r == MST_RUN && o_issue_hold);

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
    o_halted |-> !o_fetch_valid && !o_xfer_valid && (beats_out_r == '0) && !xfer_busy_r);
  a_job_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (job_state_r inside {JOB_RUN, JOB_ABORT}) || o_cpl_valid |-> o_job_active);
  a_job_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_block |-> !job_take);
  a_idle_no_fetch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (job_state_r == JOB_IDLE) |-> (beats_out_r == '0) && !fetch_valid_r);
`endif

endmodule
