// PE array

module chw_array
  import chw_pkg::*;
#(
    parameter int N = ARRAY_DIM,
    parameter bit ENABLE_INT4 = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Self-test controls, which act only while pass-active and grant agree
    input logic i_st_active,
    input logic i_st_grant,
    input logic i_clear,
    input logic i_test,

    input  act_lane_t   [N-1:0][CHAIN_PAR-1:0]      i_act,
    input  logic        [N-1:0][CHAIN_PAR-1:0][7:0] i_wgt,
    output drain_lane_t [N-1:0][CHAIN_PAR-1:0]      o_drain
);

  // Chain taps at the output of every PE, indexed [row][column]
  act_lane_t   [N-1:0][        N-1:0]      act_tap;
  logic        [N-1:0][        N-1:0][7:0] wgt_tap;
  drain_lane_t [N-1:0][        N-1:0]      drain_tap;

  // Test controls of each column and row parity
  logic        [N-1:0][CHAIN_PAR-1:0]      test_r;
  logic        [N-1:0][CHAIN_PAR-1:0]      clear_r;

  // Register the agreement of pass-active and grant beside the PEs it drives
  // Each pair of registers serves the PEs of one column and row parity. The copies of an output
  // differ in column or in row parity in every mode, so an upset here reaches one copy only.
  for (genvar j = 0; j < N; j++) begin : g_ctl_col
    for (genvar q = 0; q < CHAIN_PAR; q++) begin : g_par
      chw_keep_reg #(
          .WIDTH(2)
      ) u_ctl (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_en   (1'b1),
          .i_d    ({i_st_active && i_st_grant && i_test, i_st_active && i_st_grant && i_clear}),
          .o_q    ({test_r[j][q], clear_r[j][q]})
      );
    end
  end

  for (genvar i = 0; i < N; i++) begin : g_row
    for (genvar j = 0; j < N; j++) begin : g_col
      act_lane_t act_in;
      logic [7:0] wgt_in;
      drain_lane_t drain_in;

      // Enter activation chain (i, j mod 2) at column j mod 2
      if (j < CHAIN_PAR) begin : g_act_head
        assign act_in = i_act[i][j];
      end else begin : g_act_hop
        assign act_in = act_tap[i][j-CHAIN_PAR];
      end

      // Enter weight chain (j, i mod 2) at row i mod 2
      if (i < CHAIN_PAR) begin : g_wgt_head
        assign wgt_in = i_wgt[j][i];
      end else begin : g_wgt_hop
        assign wgt_in = wgt_tap[i-CHAIN_PAR][j];
      end

      // Drain chain (j, i mod 2) flows towards row i mod 2
      if (i + CHAIN_PAR < N) begin : g_drain_hop
        assign drain_in = drain_tap[i+CHAIN_PAR][j];
      end else begin : g_drain_tail
        assign drain_in = '0;
      end

      chw_pe #(
          .ENABLE_INT4(ENABLE_INT4),
          .DRAIN_TAIL (i + CHAIN_PAR >= N)
      ) u_pe (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_clear(clear_r[j][i%CHAIN_PAR]),
          .i_test (test_r[j][i%CHAIN_PAR]),
          .i_act  (act_in),
          .o_act  (act_tap[i][j]),
          .i_wgt  (wgt_in),
          .o_wgt  (wgt_tap[i][j]),
          .i_drain(drain_in),
          .o_drain(drain_tap[i][j])
      );
    end
  end

  // Drain lanes leave at the PEs of rows 0 and 1
  for (genvar j = 0; j < N; j++) begin : g_drain_out
    for (genvar p = 0; p < CHAIN_PAR; p++) begin : g_par
      assign o_drain[j][p] = drain_tap[p][j];
    end
  end

endmodule
