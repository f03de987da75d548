// Control interface

module chw_ctrl
  import chw_pkg::*;
#(
  parameter bit ENABLE_TRIPLE = 1'b1,
  parameter bit ENABLE_INT4 = 1'b1,
  parameter bit ENABLE_DEPTHWISE = 1'b1
) (
  input  logic                   i_clk,
  input  logic                   i_rst_n,

  // AXI4-Lite slave
  input  logic                   i_s_awvalid,
  output logic                   o_s_awready,
  input  logic [AXIL_ADDR_W-1:0] i_s_awaddr,
  input  logic [2:0]             i_s_awprot,
  input  logic                   i_s_wvalid,
  output logic                   o_s_wready,
  input  logic [AXIL_DATA_W-1:0] i_s_wdata,
  input  logic [3:0]             i_s_wstrb,
  output logic                   o_s_bvalid,
  input  logic                   i_s_bready,
  output logic [1:0]             o_s_bresp,
  input  logic                   i_s_arvalid,
  output logic                   o_s_arready,
  input  logic [AXIL_ADDR_W-1:0] i_s_araddr,
  input  logic [2:0]             i_s_arprot,
  output logic                   o_s_rvalid,
  input  logic                   i_s_rready,
  output logic [AXIL_DATA_W-1:0] o_s_rdata,
  output logic [1:0]             o_s_rresp,

  // Interrupt and error pulses
  output logic                   o_irq,
  output logic                   o_err_correctable,
  output logic                   o_err_uncorrectable,

  // Radiation alert
  input  logic                   i_rad_alert,
  output logic                   o_rad_alert,

  // Job queue
  output logic                   o_job_valid,
  output job_t                   o_job,
  input  logic                   i_job_ready,

  // Completion queue
  input  logic                   i_cpl_valid,
  input  completion_t            i_cpl,

  // Block control
  output logic                   o_enable,
  output logic                   o_stop,
  output logic                   o_resume,
  output logic                   o_flush,
  input  logic                   i_idle,
  input  logic                   i_halted,

  // Mode control
  output mode_e                  o_floor_mode,
  output mode_e                  o_alert_mode,
  output logic [31:0]            o_alert_holdoff,
  output logic                   o_layer_replay,
  input  mode_e                  i_eff_mode,

  // AXI4 master attributes
  output logic [3:0]             o_arcache,
  output logic [3:0]             o_awcache,
  output logic [2:0]             o_arprot,
  output logic [2:0]             o_awprot,

  // Events and measurements
  input  ecc_event_t             i_ecc_event,
  input  logic                   i_spad_init_done,
  input  logic                   i_fault_valid,
  input  fault_event_t           i_fault,
  input  logic                   i_job_start,
  input  logic                   i_layer_start,
  input  logic                   i_layer_end
);

endmodule
