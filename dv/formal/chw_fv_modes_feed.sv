// One mode per tile proof harness for the feeder

module chw_fv_modes_feed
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
    input spad_rsp_t [SPAD_WGT_LANES-1:0] i_wgt_rsp
);

  localparam int MIN_TILE = 32;
  localparam int GAP_W = $clog2(MIN_TILE + 1);

  logic             chain_empty;
  logic             flush;
  logic             tile_ready;
  logic [GAP_W-1:0] since_end;

  chw_fv_modes_control #(
      .ID_W   (SEQ_W),
      .END_GAP(MIN_TILE)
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
      .o_started    ()
  );

  chw_fv_feed #(
      .N(N)
  ) u_slice (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (i_cfg),
      .i_start        (i_start),
      .i_start_ctx    (i_start_ctx),
      .i_abort        (i_abort),
      .i_flush        (flush),
      .o_idle         (),
      .o_chain_empty  (chain_empty),
      .i_tile_valid   (i_tile_valid),
      .i_tile         (i_tile),
      .i_tile_rows    (i_tile_rows),
      .o_tile_ready   (tile_ready),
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
      .o_act          (),
      .o_tag_valid    (),
      .o_tag          ()
  );

  // Space the last operands of two tiles at least MIN_TILE cycles apart, for the slice proof
  always @(posedge i_clk) begin
    if (i_rst_n && u_slice.u_feed.tile_end) begin
      assert (int'(since_end) >= MIN_TILE - 1);
    end
  end

endmodule
