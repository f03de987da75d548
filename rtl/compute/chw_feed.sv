// Activation and weight feeders with skew

module chw_feed
  import chw_pkg::*;
#(
  parameter int N = ARRAY_DIM,
  parameter bit ENABLE_INT4 = 1'b1
) (
  input  logic                                 i_clk,
  input  logic                                 i_rst_n,

  // Layer control
  input  layer_cfg_t                           i_cfg,
  input  logic                                 i_abort,
  input  logic                                 i_flush,
  output logic                                 o_idle,
  output logic                                 o_poison,

  // Tile commands from the sequencer
  input  logic                                 i_tile_valid,
  input  tile_cmd_t                            i_tile,
  input  row_base_t [N-1:0]                    i_tile_rows,
  output logic                                 o_tile_ready,

  // Scratchpad lanes
  output logic      [SPAD_ACT_LANES-1:0]       o_act_req_valid,
  output spad_req_t [SPAD_ACT_LANES-1:0]       o_act_req,
  input  logic      [SPAD_ACT_LANES-1:0]       i_act_req_ready,
  input  logic      [SPAD_ACT_LANES-1:0]       i_act_rsp_valid,
  input  spad_rsp_t [SPAD_ACT_LANES-1:0]       i_act_rsp,
  output logic      [SPAD_WGT_LANES-1:0]       o_wgt_req_valid,
  output spad_req_t [SPAD_WGT_LANES-1:0]       o_wgt_req,
  input  logic      [SPAD_WGT_LANES-1:0]       i_wgt_req_ready,
  input  logic      [SPAD_WGT_LANES-1:0]       i_wgt_rsp_valid,
  input  spad_rsp_t [SPAD_WGT_LANES-1:0]       i_wgt_rsp,

  // Skewed chain lanes into the array
  output act_lane_t [N-1:0][CHAIN_PAR-1:0]     o_act,
  output logic      [N-1:0][CHAIN_PAR-1:0][7:0] o_wgt,

  // Tag of each fed tile, to the drain checker
  output logic                                 o_tag_valid,
  output tile_tag_t                            o_tag
);

endmodule
