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
    input fv_mode_sources_t i_sources,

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

  logic              chain_empty;
  logic              flush;
  logic              tile_ready;
  logic              credit_ok;
  logic  [GAP_W-1:0] since_end;
  logic              started;
  logic              retired_r = 1'b0;
  mode_e             retired_mode_r;

  chw_fv_modes_control #(
      .ID_W   (FV_ID_W),
      .END_GAP(END_GAP)
  ) u_control (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (i_cfg),
      .i_start      (i_start),
      .i_start_ctx  (i_start_ctx),
      .i_abort      (i_abort),
      .i_sources    (i_sources),
      .i_chain_empty(chain_empty),
      .o_flush      (flush),
      .i_tile_end   (u_slice.u_feed.tile_end),
      .o_since_end  (since_end),
      .i_tile_valid (i_tile_valid),
      .i_tile       (i_tile),
      .i_tile_ready (tile_ready),
      .o_started    (started)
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
      .o_tag_valid    (),
      .o_tag          (),
      .o_pix_valid    (),
      .o_pix          (),
      .i_pix_ready    (i_pix_ready),
      .o_retire       (),
      .o_rewind       ()
  );

  // Keep the mode of the last tile retired since reset for the reach check
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retired_r <= 1'b0;
    end else if (u_slice.u_drain.commit) begin
      retired_r      <= 1'b1;
      retired_mode_r <= u_slice.u_drain.head_mode;
    end
  end

  // Space the tile ends and offer tiles only while a credit is free
  always @(posedge i_clk) begin
    // Space the last operands of two tiles at least END_GAP cycles apart.
    // The feeder's own spacing counters are cut free, and the feed task proves that they keep
    // MIN_TILE cycles, more than END_GAP. The shorter gap lets the proof reach two tiles sooner.
    if (u_slice.u_feed.tile_end) begin
      assume (int'(since_end) >= END_GAP - 1);
    end
    if (i_tile_valid) begin
      assume (credit_ok);
    end
    // Number the tiles in the helper invariants as the harness does
    if (i_rst_n) begin
      assert (u_slice.g_lemmas.u_fv_lemmas.next_id_r == u_control.next_id_r);
    end
    if (started && i_rst_n) begin
      cover (u_slice.u_drain.commit && retired_r && (retired_mode_r == MODE_PERF)
             && (u_slice.u_drain.head_mode == MODE_TRIPLE));
    end
  end

endmodule
