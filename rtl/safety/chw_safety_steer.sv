// Self-test steering of the array lanes and checker clear

module chw_safety_steer
  import chw_pkg::*;
#(
    parameter int N = ARRAY_DIM
) (
    input logic i_clk,
    input logic i_rst_n,

    // Pass-active of the safety unit and grant of the command processor
    input  logic i_st_active,
    input  logic i_st_grant,
    output logic o_owned,

    // Chain lanes of the feeder and of the self-test, and the lanes into the array
    input  act_lane_t [N-1:0][CHAIN_PAR-1:0]      i_feed_act,
    input  logic      [N-1:0][CHAIN_PAR-1:0][7:0] i_feed_wgt,
    input  act_lane_t [N-1:0][CHAIN_PAR-1:0]      i_st_act,
    input  logic      [N-1:0][CHAIN_PAR-1:0][7:0] i_st_wgt,
    output act_lane_t [N-1:0][CHAIN_PAR-1:0]      o_act,
    output logic      [N-1:0][CHAIN_PAR-1:0][7:0] o_wgt,

    // Clear of the drain checker
    input  logic i_clear,
    output logic o_check_clear
);

  logic agree;
  logic owned;
  logic owned_r;
  logic check_clear_r;

  // Own the checker's side by a majority of pass-active, grant and the ownership's own register
  // Ownership starts only where pass-active and grant agree, and it ends only once both have
  // fallen. One upset of any of the three therefore neither hands a job's results to the
  // self-test nor lets a pass's results reach the job path.
  assign agree = i_st_active && i_st_grant;
  assign owned = agree || (owned_r && (i_st_active || i_st_grant));

  chw_keep_reg #(
      .WIDTH(1)
  ) u_owned (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (owned),
      .o_q    (owned_r)
  );

  assign o_owned = owned;

  // Give each lane its own select register
  // Synthesis must keep them apart, since one shared select would move every copy's lanes at once.
  for (genvar i = 0; i < N; i++) begin : g_lane
    for (genvar p = 0; p < CHAIN_PAR; p++) begin : g_par
      logic act_sel;
      logic wgt_sel;

      chw_keep_reg #(
          .WIDTH(1)
      ) u_act_sel (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_en   (1'b1),
          .i_d    (agree),
          .o_q    (act_sel)
      );

      chw_keep_reg #(
          .WIDTH(1)
      ) u_wgt_sel (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_en   (1'b1),
          .i_d    (agree),
          .o_q    (wgt_sel)
      );

      assign o_act[i][p] = act_sel ? i_st_act[i][p] : i_feed_act[i][p];
      assign o_wgt[i][p] = wgt_sel ? i_st_wgt[i][p] : i_feed_wgt[i][p];
    end
  end

  // Clear the checker in the cycle in which the array's own registers clear the PEs
  // The register is set only where both registers agree, and its output needs them again, so an
  // upset of it alone cannot clear the checker during a job.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_clear_r <= 1'b0;
    end else begin
      check_clear_r <= agree && i_clear;
    end
  end

  assign o_check_clear = check_clear_r && agree;

`ifndef SYNTHESIS
  a_check_clear_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_check_clear |-> o_owned);
`endif

endmodule
