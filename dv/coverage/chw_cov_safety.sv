// Self-test cover points

module chw_cov_safety
  import chw_pkg::*;
  import chw_safety_pkg::*;
(
    input logic             i_clk,
    input logic             i_rst_n,
    input selftest_status_t i_status,
    input logic             i_fail,
    input logic             i_clear,
    input logic             i_clear_step
);

  // Pass outcomes, in the cycle the status takes them
  c_selftest_pass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $changed(
      i_status.passes
  ) && i_status.done && !i_status.fail);
  c_selftest_fail_signature :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_fail && !i_status.timeout);
  c_selftest_fail_timeout :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_fail && i_status.timeout);

  // Clear pulse of the clear step, apart from an abandon
  c_selftest_clear_step :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_clear && i_clear_step);

endmodule

bind chw_safety chw_cov_safety u_cov_safety (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_status    (o_selftest_status),
    .i_fail      (o_selftest_fail),
    .i_clear     (o_st_clear),
    .i_clear_step(state_r == PASS_CLEAR)
);
