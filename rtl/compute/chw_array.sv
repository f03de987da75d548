// PE array

module chw_array
  import chw_pkg::*;
#(
  parameter int N = ARRAY_DIM,
  parameter bit ENABLE_INT4 = 1'b1
) (
  input  logic                                  i_clk,
  input  logic                                  i_rst_n,
  input  act_lane_t   [N-1:0][CHAIN_PAR-1:0]    i_act,
  input  logic        [N-1:0][CHAIN_PAR-1:0][7:0] i_wgt,
  output drain_lane_t [N-1:0][CHAIN_PAR-1:0]    o_drain
);

endmodule
