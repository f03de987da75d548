// Drain chain tail PE for the stuck-at netlist

module chw_st_pe_tail
  import chw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Self-test controls
    input logic i_clear,
    input logic i_test,

    // Activation chain
    input  act_lane_t i_act,
    output act_lane_t o_act,

    // Weight chain
    input  logic [7:0] i_wgt,
    output logic [7:0] o_wgt,

    // Drain chain out towards rows 0 and 1
    output drain_lane_t o_drain
);

  chw_pe #(
      .DRAIN_TAIL(1'b1)
  ) u_pe (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_test (i_test),
      .i_act  (i_act),
      .o_act  (o_act),
      .i_wgt  (i_wgt),
      .o_wgt  (o_wgt),
      .i_drain('0),
      .o_drain(o_drain)
  );

endmodule
