// Scrub cover points of one scratchpad bank

module chw_cov_bank (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    input logic i_scrub,
    input logic i_corrected,
    input logic i_uncorrectable
);

  logic scrub_done;

  assign scrub_done = i_valid && i_scrub;

  // Scrub read outcomes
  c_scrub_clean :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    scrub_done && !i_corrected && !i_uncorrectable);
  c_scrub_corrected :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) scrub_done && i_corrected);
  c_scrub_uncorrectable :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) scrub_done && i_uncorrectable);

endmodule

// The outcome is read at the write-back stage, which the bank keeps internal
bind chw_spad_bank chw_cov_bank u_cov_bank (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_valid        (s4_valid_r),
    .i_scrub        (s4_scrub_r),
    .i_corrected    (s4_corr_r),
    .i_uncorrectable(s4_uncorr_r)
);
