// Post-processing and writeback

module chw_post
  import chw_pkg::*;
#(
  parameter int N = ARRAY_DIM,
  parameter bit ENABLE_INT4 = 1'b1
) (
  input  logic                                 i_clk,
  input  logic                                 i_rst_n,

  // Layer control
  input  layer_cfg_t                           i_cfg,
  input  logic                                 i_start,
  input  logic                                 i_abort,
  output logic                                 o_layer_done,
  output logic                                 o_idle,
  output logic                                 o_poison,

  // Checked pixels from the drain checker
  input  logic                                 i_pix_valid,
  input  pix_hdr_t                             i_pix,
  input  logic      [N-1:0][ACC_W-1:0]         i_pix_acc,
  output logic                                 o_pix_ready,

  // Scratchpad write lanes
  output logic      [SPAD_POST_WR_LANES-1:0]   o_wr_req_valid,
  output spad_req_t [SPAD_POST_WR_LANES-1:0]   o_wr_req,
  input  logic      [SPAD_POST_WR_LANES-1:0]   i_wr_req_ready,

  // Scratchpad read lanes for parameters and residuals
  output logic      [SPAD_POST_RD_LANES-1:0]   o_rd_req_valid,
  output spad_req_t [SPAD_POST_RD_LANES-1:0]   o_rd_req,
  input  logic      [SPAD_POST_RD_LANES-1:0]   i_rd_req_ready,
  input  logic      [SPAD_POST_RD_LANES-1:0]   i_rd_rsp_valid,
  input  spad_rsp_t [SPAD_POST_RD_LANES-1:0]   i_rd_rsp
);

endmodule
