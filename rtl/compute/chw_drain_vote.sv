// Bitwise majority voter

module chw_drain_vote
  import chw_pkg::*;
(
    input  logic [ACC_W-1:0] i_copy_a,
    input  logic [ACC_W-1:0] i_copy_b,
    input  logic [ACC_W-1:0] i_copy_c,
    output logic [ACC_W-1:0] o_vote
);

  assign o_vote = (i_copy_a & i_copy_b) | (i_copy_a & i_copy_c) | (i_copy_b & i_copy_c);

`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown({i_copy_a, i_copy_b}) && i_copy_a == i_copy_b) begin
      a_agreeing_pair_wins : assert final (o_vote == i_copy_a);
    end
  end
`endif

endmodule
