// Tile sequencer

module chw_tileseq
  import chw_pkg::*;
#(
  parameter int N = ARRAY_DIM
) (
  input  logic                    i_clk,
  input  logic                    i_rst_n,

  // Layer control
  input  layer_cfg_t              i_cfg,
  input  logic                    i_start,
  input  logic                    i_abort,
  input  mode_e                   i_mode,
  output logic                    o_issue_done,
  output logic                    o_idle,

  // Tile commands to the feeders
  output logic                    o_tile_valid,
  output tile_cmd_t               o_tile,
  output row_base_t [N-1:0]       o_tile_rows,
  input  logic                    i_tile_ready,

  // Credits and retire from the drain checker
  input  logic                    i_credit_return,
  input  logic                    i_retire,
  input  logic                    i_rewind
);

endmodule
