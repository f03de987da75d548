// Mode state machine and tile offer of the one mode per tile proofs

module chw_fv_modes_control
  import chw_pkg::*;
  import chw_fv_pkg::*;
#(
    // Low bits of the tile number that must count up by one per tile handed over
    parameter int ID_W = SEQ_W,
    // Cycles at which the count since the last operand of a tile stops
    parameter int END_GAP = 32,
    localparam int GAP_W = $clog2(END_GAP + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Layer control
    input layer_cfg_t i_cfg,
    input logic       i_start,
    input logic       i_start_ctx,
    input logic       i_abort,

    // Mode sources and command processor state
    input fv_mode_sources_t i_sources,

    // Feeder flush and tile ends
    input  logic             i_chain_empty,
    output logic             o_flush,
    input  logic             i_tile_end,
    output logic [GAP_W-1:0] o_since_end,

    // Tile stream
    input logic      i_tile_valid,
    input tile_cmd_t i_tile,
    input logic      i_tile_ready,

    // High from the second cycle on
    output logic o_started
);

  mode_e             ctx_min_mode     [LAYER_CTXS];
  logic              issue_hold;
  logic  [ ID_W-1:0] next_id_r;
  logic  [GAP_W-1:0] since_end_r;
  logic              started_r = 1'b0;

  // Unpack the minimum modes of the contexts
  for (genvar c = 0; c < LAYER_CTXS; c++) begin : g_ctx
    assign ctx_min_mode[c] = i_sources.ctx_min_mode[c];
  end

  // Drive the flush and the issue hold from the mode state machine
  chw_cmd_mode u_mode (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_floor_mode    (i_sources.floor_mode),
      .i_alert_mode    (i_sources.alert_mode),
      .i_alert_holdoff (32'd3),
      .i_rad_alert_sync     (i_sources.rad_alert),
      .i_policy_mode   (i_sources.policy_mode),
      .i_layer_replay  (i_sources.layer_replay),
      .i_escalate      (i_sources.escalate),
      .i_escalate_ctx  (i_sources.escalate_ctx),
      .i_escalate_mode (i_sources.escalate_mode),
      .i_start_layer   (i_start),
      .i_start_ctx     (i_start_ctx),
      .i_start_min_mode(i_sources.start_min_mode),
      .i_change_req    (i_sources.change_req),
      .i_layer_cfg     (i_cfg),
      .i_ctx_busy      (i_sources.ctx_busy),
      .i_ctx_min_mode  (ctx_min_mode),
      .i_layer_done    (i_sources.layer_done),
      .i_layer_done_ctx(i_sources.layer_done_ctx),
      .i_layer_running (i_sources.layer_running),
      .i_layer_leave   (i_sources.layer_leave),
      .i_job_run       (i_sources.job_run),
      .i_abort         (i_abort),
      .i_chain_empty   (i_chain_empty),
      .o_mode_state    (),
      .o_tile_mode     (),
      .o_start_mode    (),
      .o_eff_mode      (),
      .o_issue_hold    (issue_hold),
      .o_flush         (o_flush),
      .o_change_start  (),
      .o_restart       ()
  );

  // Number the tiles in hand-over order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_id_r <= '0;
    end else if (i_tile_valid && i_tile_ready) begin
      next_id_r <= next_id_r + 1'b1;
    end
  end

  // Count the cycles since the last operand of a tile left the feeder
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_end_r <= GAP_W'(END_GAP);
    end else if (i_tile_end) begin
      since_end_r <= '0;
    end else if (since_end_r != GAP_W'(END_GAP)) begin
      since_end_r <= since_end_r + 1'b1;
    end
  end

  assign o_since_end = since_end_r;
  assign o_started   = started_r;

  // Start in reset, and offer tiles only while the mode state machine lets them issue
  always @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!started_r) begin
      assume (!i_rst_n);
    end
    // Keep the chain lanes empty from the end of DRAIN to the flush a cycle later.
    // The lanes' idle flags are cut free here, so the empty flag could otherwise fall in between.
    if (o_flush) begin
      assume (i_chain_empty);
    end
    if (i_tile_valid) begin
      assume (!issue_hold);
      assume (i_tile.tag.mode != 2'd3);
      assume (i_tile.tag.seq[ID_W-1:0] == next_id_r);
    end
  end

endmodule
