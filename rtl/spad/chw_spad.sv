// Scratchpad

module chw_spad
  import chw_pkg::*;
(
  input  logic                                 i_clk,
  input  logic                                 i_rst_n,
  output logic                                 o_init_done,

  // DMA lanes, read and write
  input  logic      [SPAD_DMA_LANES-1:0]       i_dma_req_valid,
  input  spad_req_t [SPAD_DMA_LANES-1:0]       i_dma_req,
  output logic      [SPAD_DMA_LANES-1:0]       o_dma_req_ready,
  output logic      [SPAD_DMA_LANES-1:0]       o_dma_rsp_valid,
  output spad_rsp_t [SPAD_DMA_LANES-1:0]       o_dma_rsp,

  // Activation feeder lanes, read only
  input  logic      [SPAD_ACT_LANES-1:0]       i_act_req_valid,
  input  spad_req_t [SPAD_ACT_LANES-1:0]       i_act_req,
  output logic      [SPAD_ACT_LANES-1:0]       o_act_req_ready,
  output logic      [SPAD_ACT_LANES-1:0]       o_act_rsp_valid,
  output spad_rsp_t [SPAD_ACT_LANES-1:0]       o_act_rsp,

  // Weight feeder lanes, read only
  input  logic      [SPAD_WGT_LANES-1:0]       i_wgt_req_valid,
  input  spad_req_t [SPAD_WGT_LANES-1:0]       i_wgt_req,
  output logic      [SPAD_WGT_LANES-1:0]       o_wgt_req_ready,
  output logic      [SPAD_WGT_LANES-1:0]       o_wgt_rsp_valid,
  output spad_rsp_t [SPAD_WGT_LANES-1:0]       o_wgt_rsp,

  // Post-processing write lanes
  input  logic      [SPAD_POST_WR_LANES-1:0]   i_pwr_req_valid,
  input  spad_req_t [SPAD_POST_WR_LANES-1:0]   i_pwr_req,
  output logic      [SPAD_POST_WR_LANES-1:0]   o_pwr_req_ready,

  // Post-processing read lanes
  input  logic      [SPAD_POST_RD_LANES-1:0]   i_prd_req_valid,
  input  spad_req_t [SPAD_POST_RD_LANES-1:0]   i_prd_req,
  output logic      [SPAD_POST_RD_LANES-1:0]   o_prd_req_ready,
  output logic      [SPAD_POST_RD_LANES-1:0]   o_prd_rsp_valid,
  output spad_rsp_t [SPAD_POST_RD_LANES-1:0]   o_prd_rsp,

  // Depthwise engine lanes, read only
  input  logic      [SPAD_DW_LANES-1:0]        i_dw_req_valid,
  input  spad_req_t [SPAD_DW_LANES-1:0]        i_dw_req,
  output logic      [SPAD_DW_LANES-1:0]        o_dw_req_ready,
  output logic      [SPAD_DW_LANES-1:0]        o_dw_rsp_valid,
  output spad_rsp_t [SPAD_DW_LANES-1:0]        o_dw_rsp,

  // Error events
  output ecc_event_t                           o_ecc_event
);

endmodule
