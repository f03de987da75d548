// Copy separation harness for the PE array

module chw_fv_copies
  import chw_pkg::*;
#(
    parameter int N = 4,
    parameter logic [1:0] CLASS = 2'd0
) (
    input logic                                    i_clk,
    input logic                                    i_rst_n,
    input logic                                    i_clear,
    input logic                                    i_test,
    input act_lane_t   [N-1:0][CHAIN_PAR-1:0]      i_act_shared,
    input act_lane_t   [N-1:0][CHAIN_PAR-1:0]      i_act_other,
    input logic        [N-1:0][CHAIN_PAR-1:0][7:0] i_wgt_shared,
    input logic        [N-1:0][CHAIN_PAR-1:0][7:0] i_wgt_other,
    input logic                                    i_map_apply,
    input logic                                    i_map_grant,
    input repair_map_t                             i_map_new
);

  // Every PE (i, j) belongs to class 2 * (i mod 2) + (j mod 2). The copies of one output sit in
  // different classes in DUAL and TRIPLE, so a class whose outputs depend only on its own lanes
  // shares no register with another class.
  act_lane_t   [N-1:0][CHAIN_PAR-1:0]      act_mixed;
  logic        [N-1:0][CHAIN_PAR-1:0][7:0] wgt_mixed;
  drain_lane_t [N-1:0][CHAIN_PAR-1:0]      drain_ref;
  drain_lane_t [N-1:0][CHAIN_PAR-1:0]      drain_mixed;
  logic        [N-1:0][CHAIN_PAR-1:0]      class_drain;

  // Both arrays take the same load path, left free. The proof script cuts every map copy free,
  // so the map may take any value and change in any cycle. The copy of the class under test is one
  // free value shared by both arrays, and every other copy is free in each array on its own, so
  // the class's lanes must depend on its own copy alone.

  // Give the second array the shared lanes of the class under test only
  for (genvar i = 0; i < N; i++) begin : g_lane
    for (genvar p = 0; p < CHAIN_PAR; p++) begin : g_par
      localparam logic [1:0] ACT_CLASS = 2'(2 * (i % 2) + p);
      localparam logic [1:0] WGT_CLASS = 2'(2 * p + (i % 2));
      assign act_mixed[i][p]   = (CLASS == ACT_CLASS) ? i_act_shared[i][p] : i_act_other[i][p];
      assign wgt_mixed[i][p]   = (CLASS == WGT_CLASS) ? i_wgt_shared[i][p] : i_wgt_other[i][p];
      assign class_drain[i][p] = (CLASS == WGT_CLASS);
    end
  end

  chw_array #(
      .N(N)
  ) u_ref (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_map_apply    (i_map_apply),
      .i_map_grant    (i_map_grant),
      .i_map_new      (i_map_new),
      .i_judged_live  (1'b0),
      .o_map          (),
      .o_map_corrected(),
      .o_map_event    (),
      .o_map_error    (),
      .i_st_active    (1'b1),
      .i_st_grant     (1'b1),
      .i_clear        (i_clear),
      .i_test         (i_test),
      .i_act          (i_act_shared),
      .i_wgt          (i_wgt_shared),
      .o_drain        (drain_ref)
  );

  chw_array #(
      .N(N)
  ) u_mixed (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_map_apply    (i_map_apply),
      .i_map_grant    (i_map_grant),
      .i_map_new      (i_map_new),
      .i_judged_live  (1'b0),
      .o_map          (),
      .o_map_corrected(),
      .o_map_event    (),
      .o_map_error    (),
      .i_st_active    (1'b1),
      .i_st_grant     (1'b1),
      .i_clear        (i_clear),
      .i_test         (i_test),
      .i_act          (act_mixed),
      .i_wgt          (wgt_mixed),
      .o_drain        (drain_mixed)
  );

  // Compare the drain lanes of the class under test
  logic match;
  always_comb begin
    match = 1'b1;
    for (int j = 0; j < N; j++) begin
      for (int p = 0; p < CHAIN_PAR; p++) begin
        if (class_drain[j][p] && (drain_ref[j][p] != drain_mixed[j][p])) begin
          match = 1'b0;
        end
      end
    end
  end

`ifdef FORMAL
  logic started_r = 1'b0;

  // Start in reset, then compare every cycle
  always @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!started_r) begin
      assume (!i_rst_n);
    end else begin
      assert (match);
    end
  end
`else
  a_class_separate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) match)
  else $error("a class of PEs depends on another class's lanes");
`endif

endmodule
