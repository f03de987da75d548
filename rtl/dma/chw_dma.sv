// DMA engine

module chw_dma
  import chw_pkg::*;
(
  input  logic                                 i_clk,
  input  logic                                 i_rst_n,

  // AXI4 master
  output logic                                 o_m_awvalid,
  input  logic                                 i_m_awready,
  output logic [AXI_ID_W-1:0]                  o_m_awid,
  output logic [AXI_ADDR_W-1:0]                o_m_awaddr,
  output logic [7:0]                           o_m_awlen,
  output logic [2:0]                           o_m_awsize,
  output logic [1:0]                           o_m_awburst,
  output logic [3:0]                           o_m_awcache,
  output logic [2:0]                           o_m_awprot,
  output logic                                 o_m_wvalid,
  input  logic                                 i_m_wready,
  output logic [AXI_DATA_W-1:0]                o_m_wdata,
  output logic [AXI_STRB_W-1:0]                o_m_wstrb,
  output logic                                 o_m_wlast,
  input  logic                                 i_m_bvalid,
  output logic                                 o_m_bready,
  input  logic [AXI_ID_W-1:0]                  i_m_bid,
  input  logic [1:0]                           i_m_bresp,
  output logic                                 o_m_arvalid,
  input  logic                                 i_m_arready,
  output logic [AXI_ID_W-1:0]                  o_m_arid,
  output logic [AXI_ADDR_W-1:0]                o_m_araddr,
  output logic [7:0]                           o_m_arlen,
  output logic [2:0]                           o_m_arsize,
  output logic [1:0]                           o_m_arburst,
  output logic [3:0]                           o_m_arcache,
  output logic [2:0]                           o_m_arprot,
  input  logic                                 i_m_rvalid,
  output logic                                 o_m_rready,
  input  logic [AXI_ID_W-1:0]                  i_m_rid,
  input  logic [AXI_DATA_W-1:0]                i_m_rdata,
  input  logic [1:0]                           i_m_rresp,
  input  logic                                 i_m_rlast,

  // Attributes from the registers
  input  logic [3:0]                           i_arcache,
  input  logic [3:0]                           i_awcache,
  input  logic [2:0]                           i_arprot,
  input  logic [2:0]                           i_awprot,

  // Descriptor fetch
  input  logic                                 i_fetch_valid,
  input  fetch_req_t                           i_fetch,
  output logic                                 o_fetch_ready,
  output logic                                 o_fetch_beat_valid,
  output logic [AXI_DATA_W-1:0]                o_fetch_beat,
  output logic                                 o_fetch_beat_last,
  output logic                                 o_fetch_beat_error,

  // Transfers
  input  logic                                 i_xfer_valid,
  input  xfer_t                                i_xfer,
  output logic                                 o_xfer_ready,
  output logic                                 o_xfer_done,
  output xfer_result_t                         o_xfer_result,
  input  logic                                 i_stop,
  output logic                                 o_idle,

  // Scratchpad lanes
  output logic      [SPAD_DMA_LANES-1:0]       o_spad_req_valid,
  output spad_req_t [SPAD_DMA_LANES-1:0]       o_spad_req,
  input  logic      [SPAD_DMA_LANES-1:0]       i_spad_req_ready,
  input  logic      [SPAD_DMA_LANES-1:0]       i_spad_rsp_valid,
  input  spad_rsp_t [SPAD_DMA_LANES-1:0]       i_spad_rsp
);

endmodule
