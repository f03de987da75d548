// Command processor

module chw_cmd
  import chw_pkg::*;
#(
  parameter bit ENABLE_TRIPLE = 1'b1,
  parameter bit ENABLE_INT4 = 1'b1,
  parameter bit ENABLE_DEPTHWISE = 1'b1
) (
  input  logic                   i_clk,
  input  logic                   i_rst_n,

  // Job queue
  input  logic                   i_job_valid,
  input  job_t                   i_job,
  output logic                   o_job_ready,

  // Completion queue
  output logic                   o_cpl_valid,
  output completion_t            o_cpl,

  // Block control
  input  logic                   i_enable,
  input  logic                   i_stop,
  input  logic                   i_resume,
  input  logic                   i_flush,
  output logic                   o_idle,
  output logic                   o_halted,
  input  logic                   i_spad_init_done,

  // Mode control
  input  mode_e                  i_floor_mode,
  input  mode_e                  i_alert_mode,
  input  logic [31:0]            i_alert_holdoff,
  input  logic                   i_layer_replay,
  input  logic                   i_rad_alert,
  output mode_e                  o_eff_mode,

  // Measurements
  output logic                   o_job_start,
  output logic                   o_layer_start_evt,
  output logic                   o_layer_end_evt,

  // Descriptor fetch through the DMA
  output logic                   o_fetch_valid,
  output fetch_req_t             o_fetch,
  input  logic                   i_fetch_ready,
  input  logic                   i_fetch_beat_valid,
  input  logic [AXI_DATA_W-1:0]  i_fetch_beat,
  input  logic                   i_fetch_beat_last,
  input  logic                   i_fetch_beat_error,

  // Transfers
  output logic                   o_xfer_valid,
  output xfer_t                  o_xfer,
  input  logic                   i_xfer_ready,
  input  logic                   i_xfer_done,
  input  xfer_result_t           i_xfer_result,
  output logic                   o_dma_stop,
  input  logic                   i_dma_idle,

  // Compute layers
  output layer_cfg_t             o_layer_cfg,
  output logic                   o_layer_start,
  output logic                   o_layer_abort,
  output mode_e                  o_tile_mode,
  input  logic                   i_layer_done,
  input  logic                   i_compute_idle,
  input  logic                   i_compute_poison,
  input  logic                   i_spad_range_error
);

endmodule
