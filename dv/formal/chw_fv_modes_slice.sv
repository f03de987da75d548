// One mode per tile proof harness from the feeder to the drain checker

module chw_fv_modes_slice
  import chw_pkg::*;
  import chw_fv_pkg::*;
#(
    parameter int N = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Layer control
    input layer_cfg_t i_cfg,
    input logic       i_start,
    input logic       i_start_ctx,
    input logic       i_abort,

    // Mode sources and command processor state
    input mode_e       i_floor_mode,
    input mode_e       i_alert_mode,
    input logic        i_rad_alert,
    input mode_e       i_policy_mode,
    input logic        i_layer_replay,
    input logic        i_escalate,
    input logic        i_escalate_ctx,
    input mode_e       i_escalate_mode,
    input mode_e       i_start_min_mode,
    input logic        i_change_req,
    input logic  [1:0] i_ctx_busy,
    input mode_e       i_ctx_min_mode  [2],
    input logic        i_layer_done,
    input logic        i_layer_done_ctx,
    input logic        i_layer_running,
    input logic        i_layer_leave,
    input logic        i_job_run,

    // Tile stream
    input logic              i_tile_valid,
    input tile_cmd_t         i_tile,
    input row_base_t [N-1:0] i_tile_rows,

    // Scratchpad lanes
    input logic      [SPAD_ACT_LANES-1:0] i_act_req_ready,
    input logic      [SPAD_ACT_LANES-1:0] i_act_rsp_valid,
    input spad_rsp_t [SPAD_ACT_LANES-1:0] i_act_rsp,
    input logic      [SPAD_WGT_LANES-1:0] i_wgt_req_ready,
    input logic      [SPAD_WGT_LANES-1:0] i_wgt_rsp_valid,
    input spad_rsp_t [SPAD_WGT_LANES-1:0] i_wgt_rsp,

    // Drain checker context and pixel output
    input logic [1:0][LAYER_ID_W-1:0] i_layer_id,
    input logic [1:0][   EPOCH_W-1:0] i_epoch_floor,
    input logic                       i_pix_ready
);

  localparam int END_GAP = 2 * N + 4;
  localparam int GAP_W = $clog2(END_GAP + 1);

  logic                    chain_empty;
  logic                    flush;
  logic                    issue_hold;
  logic                    tile_ready;
  logic                    credit_ok;
  logic                    tag_valid;
  tile_tag_t               tag;
  logic      [FV_ID_W-1:0] next_id_r;
  logic      [  GAP_W-1:0] since_end_r;

  // Drive the flush and the issue hold from the mode state machine
  chw_cmd_mode u_mode (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_floor_mode    (i_floor_mode),
      .i_alert_mode    (i_alert_mode),
      .i_alert_holdoff (32'd3),
      .i_rad_alert     (i_rad_alert),
      .i_policy_mode   (i_policy_mode),
      .i_layer_replay  (i_layer_replay),
      .i_escalate      (i_escalate),
      .i_escalate_ctx  (i_escalate_ctx),
      .i_escalate_mode (i_escalate_mode),
      .i_start_layer   (i_start),
      .i_start_ctx     (i_start_ctx),
      .i_start_min_mode(i_start_min_mode),
      .i_change_req    (i_change_req),
      .i_layer_cfg     (i_cfg),
      .i_ctx_busy      (i_ctx_busy),
      .i_ctx_min_mode  (i_ctx_min_mode),
      .i_layer_done    (i_layer_done),
      .i_layer_done_ctx(i_layer_done_ctx),
      .i_layer_running (i_layer_running),
      .i_layer_leave   (i_layer_leave),
      .i_job_run       (i_job_run),
      .i_abort         (i_abort),
      .i_chain_empty   (chain_empty),
      .o_mode_state    (),
      .o_tile_mode     (),
      .o_start_mode    (),
      .o_eff_mode      (),
      .o_issue_hold    (issue_hold),
      .o_flush         (flush),
      .o_change_start  (),
      .o_restart       ()
  );

  chw_fv_slice #(
      .N(N)
  ) u_slice (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (i_cfg),
      .i_start        (i_start),
      .i_start_ctx    (i_start_ctx),
      .i_abort        (i_abort),
      .i_flush        (flush),
      .o_chain_empty  (chain_empty),
      .o_idle         (),
      .i_tile_valid   (i_tile_valid),
      .i_tile         (i_tile),
      .i_tile_rows    (i_tile_rows),
      .o_tile_ready   (tile_ready),
      .o_credit_ok    (credit_ok),
      .o_act_req_valid(),
      .o_act_req      (),
      .i_act_req_ready(i_act_req_ready),
      .i_act_rsp_valid(i_act_rsp_valid),
      .i_act_rsp      (i_act_rsp),
      .o_wgt_req_valid(),
      .o_wgt_req      (),
      .i_wgt_req_ready(i_wgt_req_ready),
      .i_wgt_rsp_valid(i_wgt_rsp_valid),
      .i_wgt_rsp      (i_wgt_rsp),
      .i_layer_id     (i_layer_id),
      .i_epoch_floor  (i_epoch_floor),
      .o_tag_valid    (tag_valid),
      .o_tag          (tag),
      .o_pix_valid    (),
      .o_pix          (),
      .i_pix_ready    (i_pix_ready),
      .o_retire       (),
      .o_rewind       ()
  );

  // Count the cycles since the last operand of a tile left the feeder
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_end_r <= GAP_W'(END_GAP);
    end else if (u_slice.u_feed.tile_end) begin
      since_end_r <= '0;
    end else if (since_end_r != GAP_W'(END_GAP)) begin
      since_end_r <= since_end_r + 1'b1;
    end
  end

  // Number the tiles in hand-over order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_id_r <= '0;
    end else if (i_tile_valid && tile_ready) begin
      next_id_r <= next_id_r + 1'b1;
    end
  end

  logic  started_r = 1'b0;
  logic  retired_r = 1'b0;
  mode_e retired_mode_r;

  // Keep the mode of the last tile retired since reset for the reach check
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retired_r <= 1'b0;
    end else if (u_slice.u_drain.commit) begin
      retired_r      <= 1'b1;
      retired_mode_r <= u_slice.u_drain.head_mode;
    end
  end

  // Start in reset, and offer tiles only while the mode state machine and the credits let them issue
  always @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!started_r) begin
      assume (!i_rst_n);
    end
    // Keep the chain lanes empty from the end of DRAIN to the flush a cycle later.
    // The lanes' idle flags are cut free here, so the empty flag could otherwise fall in between.
    if (flush) begin
      assume (chain_empty);
    end
    // Space the last operands of two tiles at least END_GAP cycles apart.
    // The feeder's own spacing counters are cut free, and the feed task proves that they keep
    // MIN_TILE cycles, more than END_GAP. The shorter gap lets the proof reach two tiles sooner.
    if (u_slice.u_feed.tile_end) begin
      assume (int'(since_end_r) >= END_GAP - 1);
    end
    if (i_tile_valid) begin
      assume (!issue_hold);
      assume (credit_ok);
      assume (i_tile.tag.mode != 2'd3);
      assume (i_tile.tag.seq[FV_ID_W-1:0] == next_id_r);
    end
    if (started_r && i_rst_n) begin
      cover (u_slice.u_drain.commit && retired_r && (retired_mode_r == MODE_PERF)
             && (u_slice.u_drain.head_mode == MODE_TRIPLE));
    end
  end

endmodule
