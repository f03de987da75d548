// Drain checker

module chw_drain
  import chw_pkg::*;
#(
  parameter int N = ARRAY_DIM,
  parameter bit ENABLE_TRIPLE = 1'b1
) (
  input  logic                                  i_clk,
  input  logic                                  i_rst_n,
  input  logic                                  i_abort,
  input  logic [LAYER_ID_W-1:0]                 i_layer_id,
  output logic                                  o_idle,

  // Drain lanes from the array
  input  drain_lane_t [N-1:0][CHAIN_PAR-1:0]    i_drain,

  // Tags of fed tiles
  input  logic                                  i_tag_valid,
  input  tile_tag_t                             i_tag,

  // Checked pixels to post-processing
  output logic                                  o_pix_valid,
  output pix_hdr_t                              o_pix,
  output logic        [N-1:0][ACC_W-1:0]        o_pix_acc,
  input  logic                                  i_pix_ready,

  // Credit, retire and rewind to the sequencer
  output logic                                  o_credit_return,
  output logic                                  o_retire,
  output logic                                  o_rewind,

  // Mismatch events
  output logic                                  o_fault_valid,
  output fault_event_t                          o_fault
);

endmodule
