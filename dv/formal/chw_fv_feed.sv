// Feeder with its one mode per tile checker

module chw_fv_feed
  import chw_pkg::*;
#(
    parameter int N = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Layer control
    input  layer_cfg_t i_cfg,
    input  logic       i_start,
    input  logic       i_start_ctx,
    input  logic       i_abort,
    input  logic       i_flush,
    output logic       o_idle,
    output logic       o_chain_empty,

    // Tile stream
    input  logic              i_tile_valid,
    input  tile_cmd_t         i_tile,
    input  row_base_t [N-1:0] i_tile_rows,
    output logic              o_tile_ready,

    // Scratchpad lanes
    output logic      [SPAD_ACT_LANES-1:0] o_act_req_valid,
    output spad_req_t [SPAD_ACT_LANES-1:0] o_act_req,
    input  logic      [SPAD_ACT_LANES-1:0] i_act_req_ready,
    input  logic      [SPAD_ACT_LANES-1:0] i_act_rsp_valid,
    input  spad_rsp_t [SPAD_ACT_LANES-1:0] i_act_rsp,
    output logic      [SPAD_WGT_LANES-1:0] o_wgt_req_valid,
    output spad_req_t [SPAD_WGT_LANES-1:0] o_wgt_req,
    input  logic      [SPAD_WGT_LANES-1:0] i_wgt_req_ready,
    input  logic      [SPAD_WGT_LANES-1:0] i_wgt_rsp_valid,
    input  spad_rsp_t [SPAD_WGT_LANES-1:0] i_wgt_rsp,

    // Chain lanes at the array input and the returned tags
    output act_lane_t [N-1:0][CHAIN_PAR-1:0] o_act,
    output logic                             o_tag_valid,
    output tile_tag_t                        o_tag
);

  chw_feed #(
      .N(N)
  ) u_feed (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_map_corrected(1'b0),
      .i_cfg          (i_cfg),
      .i_start        (i_start),
      .i_start_ctx    (i_start_ctx),
      .i_abort        (i_abort),
      .i_release      (1'b1),
      .i_flush        (i_flush),
      .o_idle         (o_idle),
      .o_chain_empty  (o_chain_empty),
      .o_poison       (),
      .i_tile_valid   (i_tile_valid),
      .i_tile         (i_tile),
      .i_tile_rows    (i_tile_rows),
      .o_tile_ready   (o_tile_ready),
      .o_act_req_valid(o_act_req_valid),
      .o_act_req      (o_act_req),
      .i_act_req_ready(i_act_req_ready),
      .i_act_rsp_valid(i_act_rsp_valid),
      .i_act_rsp      (i_act_rsp),
      .o_wgt_req_valid(o_wgt_req_valid),
      .o_wgt_req      (o_wgt_req),
      .i_wgt_req_ready(i_wgt_req_ready),
      .i_wgt_rsp_valid(i_wgt_rsp_valid),
      .i_wgt_rsp      (i_wgt_rsp),
      .o_act          (o_act),
      .o_wgt          (),
      .o_tag_valid    (o_tag_valid),
      .o_tag          (o_tag)
  );

  // Observe the router stage by hierarchical reference
  chw_fv_modes #(
      .N(N)
  ) u_check (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_cur_seq  (u_feed.cur_r.tag.seq),
      .i_op_valid (u_feed.op_valid_r),
      .i_op_mode  (u_feed.op_mode_r),
      .i_act      (o_act),
      .i_tag_valid(o_tag_valid),
      .i_tag      (o_tag),
      .i_wgt_route('0),
      .o_lane     (),
      .o_wgt      ()
  );

endmodule
