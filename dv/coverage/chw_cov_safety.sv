// Self-test cover points

module chw_cov_safety
  import chw_pkg::*;
  import chw_safety_pkg::*;
(
    input logic             i_clk,
    input logic             i_rst_n,
    input selftest_status_t i_status,
    input logic             i_fail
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

endmodule

bind chw_safety chw_cov_safety u_cov_safety (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_status(o_selftest_status),
    .i_fail  (o_selftest_fail)
);
