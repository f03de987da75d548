// Mode state machine

module chw_cmd_mode
  import chw_pkg::*;
#(
    parameter bit ENABLE_TRIPLE = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Mode sources
    input mode_e        i_floor_mode,
    input mode_e        i_alert_mode,
    input logic  [31:0] i_alert_holdoff,
    input logic         i_rad_alert_sync,
    input mode_e        i_policy_mode,
    input logic         i_layer_replay,
    input logic         i_escalate,
    input ctx_t         i_escalate_ctx,
    input mode_e        i_escalate_mode,

    // Layer contexts
    input logic                        i_start_layer,
    input ctx_t                        i_start_ctx,
    input mode_e                       i_start_min_mode,
    input logic                        i_change_req,
    // Only the kernel size is read, by the assertions
    /* verilator lint_off UNUSEDSIGNAL */
    input layer_cfg_t                  i_layer_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [LAYER_CTXS-1:0] i_ctx_busy,
    input mode_e                       i_ctx_min_mode  [LAYER_CTXS],
    input logic                        i_layer_done,
    input ctx_t                        i_layer_done_ctx,
    input logic                        i_layer_running,
    input logic                        i_layer_leave,
    input logic                        i_job_run,
    input logic                        i_abort,
    input logic                        i_chain_empty,

    // Tile issue control
    output mode_state_e o_mode_state,
    output mode_e       o_tile_mode,
    output mode_e       o_start_mode,
    output mode_e       o_eff_mode,
    output logic        o_issue_hold,
    output logic        o_flush,
    output logic        o_change_start,
    output logic        o_restart
);

  // Registers
  mode_state_e        mode_state_r;
  mode_state_e        mode_state_nxt;
  logic               hold_r;
  logic               hold_nxt;
  logic               flush_r;
  logic               restart_r;
  logic               rise_seen_r;
  logic               rise_seen_nxt;
  mode_e              tile_mode_r;
  mode_e              change_mode_r;
  mode_e              fault_level_r  [LAYER_CTXS];
  logic        [31:0] alert_left_r;
  mode_e              alert_level_r;
  mode_e              eff_mode_r;

  // Per-cycle decisions
  mode_e              floor_mode;
  mode_e              alert_mode;
  mode_e              policy_mode;
  mode_e              escalate_mode;
  mode_e              escalate_level;
  logic               alert_on;
  mode_e              base_mode;
  mode_e              flight_mode;
  mode_e              layer_level;
  mode_e              run_mode;
  mode_e              start_mode;
  logic               mode_rise;
  logic               drain_done;
  logic               replay_take;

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

  // Collect the levels of the layers in flight
  // An escalation joins in its own cycle, so that the state machine sees the rise at once.
  assign escalate_level = (i_ctx_busy[i_escalate_ctx] && i_escalate) ? escalate_mode : MODE_PERF;
  assign base_mode = mode_max(mode_max(floor_mode, alert_level_r), policy_mode);

  always_comb begin
    flight_mode = escalate_level;
    layer_level = MODE_PERF;
    for (int c = 0; c < LAYER_CTXS; c++) begin
      if (i_ctx_busy[c]) begin
        flight_mode = mode_max(flight_mode, mode_max(i_ctx_min_mode[c], fault_level_r[c]));
        layer_level = mode_max(layer_level, mode_max(i_ctx_min_mode[c], fault_level_r[c]));
      end
    end
  end

  assign run_mode  = mode_max(base_mode, flight_mode);
  assign mode_rise = i_layer_running && (run_mode > tile_mode_r);

  // Start a layer in the mode of its own levels, and never below the tile mode while another
  // layer is in flight, so that a rewind into that layer never replays in a lower mode.
  always_comb begin
    start_mode = mode_max(base_mode, i_start_min_mode);
    if (i_ctx_busy != '0) begin
      start_mode = mode_max(start_mode, mode_max(tile_mode_r, flight_mode));
    end
  end

  assign drain_done = (mode_state_r == MST_DRAIN) && i_chain_empty && !i_layer_leave && !i_abort;

  // Note a rise for the layers in flight from the cycle the sequence is entered to the end of
  // DRAIN. A sequence entered only for a waiting start restarts nothing, because a depthwise
  // cancel takes that start's request away and the restart would then hit the depthwise layer.
  always_comb begin
    rise_seen_nxt = 1'b0;
    case (mode_state_r)
      MST_RUN, MST_RESUME: rise_seen_nxt = mode_rise;
      MST_QUIESCE, MST_DRAIN: rise_seen_nxt = rise_seen_r || mode_rise;
      default: rise_seen_nxt = 1'b0;
    endcase
  end

  assign replay_take = drain_done && i_layer_replay && i_job_run && !i_change_req && rise_seen_nxt;

  // Step the mode state machine
  always_comb begin
    mode_state_nxt = mode_state_r;
    case (mode_state_r)
      MST_RUN: begin
        if (mode_rise || i_change_req) begin
          mode_state_nxt = MST_QUIESCE;
        end
      end
      MST_QUIESCE: mode_state_nxt = MST_DRAIN;
      MST_DRAIN: begin
        if (drain_done) begin
          mode_state_nxt = MST_REGROUP;
        end
      end
      MST_REGROUP: mode_state_nxt = MST_RESUME;
      MST_RESUME: mode_state_nxt = mode_rise ? MST_QUIESCE : MST_RUN;
      default: mode_state_nxt = MST_RUN;
    endcase

    // Return to RUN once the last layer in flight leaves its run
    if (i_layer_leave) begin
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
      mode_state_r <= MST_RUN;
      hold_r       <= 1'b0;
      flush_r      <= 1'b0;
      restart_r    <= 1'b0;
      rise_seen_r  <= 1'b0;
    end else begin
      mode_state_r <= mode_state_nxt;
      hold_r       <= hold_nxt;
      flush_r      <= drain_done;
      restart_r    <= replay_take;
      rise_seen_r  <= rise_seen_nxt && (mode_state_nxt != MST_RUN);
    end
  end

  // Keep the mode that a waiting layer start asked for until the sequence ends. A depthwise
  // engine cancels its queued tiles in QUIESCE, and where these were the older layer's last tiles
  // the start request falls until they are issued again. REGROUP must still take the start's mode,
  // or the tiles come back in the old mode and the start asks for the same change forever.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (mode_state_nxt == MST_RUN)) begin
      change_mode_r <= MODE_PERF;
    end else if (i_change_req) begin
      change_mode_r <= mode_max(change_mode_r, start_mode);
    end
  end

  // Tile mode, changed at a layer start and on entering REGROUP
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tile_mode_r <= MODE_PERF;
    end else if (i_start_layer) begin
      tile_mode_r <= start_mode;
    end else if (drain_done) begin
      tile_mode_r <= mode_max(tile_mode_r, mode_max(run_mode, change_mode_r));
    end
  end

  // Escalation fault level of each context, from its escalation to the end of its layer
  // Clear it also while the context is free, which covers the layers that a job abort cancels.
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < LAYER_CTXS; c++) begin
      if (!i_rst_n) begin
        fault_level_r[c] <= MODE_PERF;
      end else if ((i_start_layer && (i_start_ctx == ctx_t'(c)))
                   || (i_layer_done && (i_layer_done_ctx == ctx_t'(c))) || !i_ctx_busy[c]) begin
        fault_level_r[c] <= MODE_PERF;
      end else if (i_escalate && (i_escalate_ctx == ctx_t'(c))) begin
        fault_level_r[c] <= mode_max(fault_level_r[c], escalate_level);
      end
    end
  end

  // Alert level holds for the hold-off after the alert falls
  assign alert_on = i_rad_alert_sync || (alert_left_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alert_left_r  <= '0;
      alert_level_r <= MODE_PERF;
      eff_mode_r    <= MODE_PERF;
    end else begin
      if (i_rad_alert_sync) begin
        alert_left_r <= i_alert_holdoff;
      end else if (alert_left_r != '0) begin
        alert_left_r <= alert_left_r - 1'b1;
      end
      alert_level_r <= alert_on ? alert_mode : MODE_PERF;
      eff_mode_r    <= mode_max(base_mode, layer_level);
    end
  end

  // Outputs
  assign o_mode_state   = mode_state_r;
  assign o_tile_mode    = tile_mode_r;
  assign o_start_mode   = start_mode;
  assign o_eff_mode     = eff_mode_r;
  assign o_flush        = flush_r;
  assign o_change_start = drain_done && i_change_req;
  assign o_restart      = restart_r;

  // Stop issue in the cycle of an escalation, whose rewind arrives with it
  assign o_issue_hold   = hold_r || (i_escalate && (i_ctx_busy != '0));

`ifndef SYNTHESIS
  // Bound DRAIN by the layer's tile length, with room for feed bubbles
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
    k_len = int'(i_layer_cfg.kh) * int'(i_layer_cfg.kw)
          * (i_layer_cfg.int4 ? (int'(i_layer_cfg.c_in) + 1) / 2 : int'(i_layer_cfg.c_in));
    state_bound = 8 * ((k_len > 32) ? k_len : 32) + 2048;
  end

  // Tile mode
  a_tile_mode_rises :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && !i_start_layer |=> tile_mode_r >= $past(
      tile_mode_r
  ));
  a_tile_mode_regroup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && (o_tile_mode != $past(
      o_tile_mode
  )) && !$past(
      i_start_layer
  ) |-> mode_state_r == MST_REGROUP);
  a_start_no_fall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start_layer && (i_ctx_busy != '0) |-> start_mode >= tile_mode_r);
  a_start_covers_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start_layer |-> start_mode >= flight_mode);

  // An overlapped start that changes the tile mode waits for the end of DRAIN
  a_start_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start_layer && (i_ctx_busy != '0) && (start_mode != tile_mode_r) |-> drain_done);
  // A sequence entered for a layer start ends with that start or with the mode it asked for
  a_change_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (mode_state_r == MST_REGROUP) && !$past(
      i_start_layer
  ) |-> tile_mode_r >= change_mode_r);
  a_start_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start_layer && !drain_done |-> (mode_state_r == MST_RUN) && !mode_rise);

  // States
  a_quiesce_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mode_state_r == MST_QUIESCE |=> mode_state_r != MST_QUIESCE);
  a_resume_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mode_state_r == MST_RESUME |=> mode_state_r != MST_RESUME);
  a_regroup_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mode_state_r == MST_REGROUP |=> mode_state_r != MST_REGROUP);
  a_state_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mode_state_r == MST_DRAIN |-> int'(state_cycles_r) < state_bound);
  a_state_in_layer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mode_state_r != MST_RUN |-> i_ctx_busy != '0);
  a_hold_states :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mode_state_r inside {MST_QUIESCE, MST_DRAIN, MST_REGROUP} |-> o_issue_hold);
  a_hold_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mode_state_r == MST_RUN && !i_escalate |-> !o_issue_hold);
  a_flush_regroup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_flush |-> (mode_state_r == MST_REGROUP) && $past(
      mode_state_r == MST_DRAIN
  ));
  a_flush_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_flush |-> i_chain_empty);

  // A restart comes with the flush of REGROUP and never with a layer start
  a_restart_regroup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_restart |-> o_flush);
  a_restart_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_restart |-> !$past(i_start_layer));

  // The fault level of a context ends with its layer
  for (genvar c = 0; c < LAYER_CTXS; c++) begin : g_fault_idle
    a_fault_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_ctx_busy[c] && !$past(
        i_ctx_busy[c]
    ) |-> fault_level_r[c] == MODE_PERF);
  end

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
    i_rst_n && mode_state_r == MST_QUIESCE ##1 mode_state_r == MST_RUN);
  c_drain_regroup :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    mode_state_r == MST_DRAIN ##1 mode_state_r == MST_REGROUP);
  c_drain_run :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && mode_state_r == MST_DRAIN ##1 mode_state_r == MST_RUN);
  c_regroup_resume :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    mode_state_r == MST_REGROUP ##1 mode_state_r == MST_RESUME);
  c_regroup_restart :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_restart);
  c_regroup_start :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_change_start);
  c_regroup_start_only :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    drain_done && i_layer_replay && i_job_run && !i_change_req && !rise_seen_nxt);
  c_regroup_run :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && mode_state_r == MST_REGROUP ##1 mode_state_r == MST_RUN);
  c_resume_run :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && mode_state_r == MST_RESUME ##1 mode_state_r == MST_RUN);
  c_resume_quiesce :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    mode_state_r == MST_RESUME ##1 mode_state_r == MST_QUIESCE);
  c_escalate_hold :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) mode_state_r == MST_RUN && o_issue_hold);
`endif

endmodule
