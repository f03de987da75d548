// Repair map copy separation harness

module chw_fv_map
  import chw_pkg::*;
#(
    parameter int CUT_CLASS = 0
) (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_map_apply,
    input logic        i_map_grant,
    input repair_map_t i_map_new
);

  // The proof script cuts one register of the second instance free, a map copy or a load
  // register of class CUT_CLASS, which then takes any value in any cycle as an upset or a stuck
  // bit would. The copies of every other class and the map in use must stay those of the first
  // instance, so no single register of the load path or the copies reaches two classes.
  localparam int CLASSES = CHAIN_PAR * CHAIN_PAR;

  repair_map_t [CHAIN_PAR-1:0][CHAIN_PAR-1:0] class_ref;
  repair_map_t [CHAIN_PAR-1:0][CHAIN_PAR-1:0] class_hit;
  repair_map_t                                map_ref;
  repair_map_t                                map_hit;
  logic                                       error_ref;
  logic                                       error_hit;
  logic        [          2:0]                load_r;
  repair_map_t                                map_past_r;
  logic                                       reset_past_r;

  chw_array_map u_ref (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_map_apply    (i_map_apply),
      .i_map_grant    (i_map_grant),
      .i_map_new      (i_map_new),
      .i_judged_live  (1'b0),
      .o_class_map    (class_ref),
      .o_map          (map_ref),
      .o_map_corrected(),
      .o_map_event    (),
      .o_map_error    (error_ref)
  );

  chw_array_map u_hit (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_map_apply    (i_map_apply),
      .i_map_grant    (i_map_grant),
      .i_map_new      (i_map_new),
      .i_judged_live  (1'b0),
      .o_class_map    (class_hit),
      .o_map          (map_hit),
      .o_map_corrected(),
      .o_map_event    (),
      .o_map_error    (error_hit)
  );

  // Compare every class but the one cut
  logic others_match;
  always_comb begin
    others_match = 1'b1;
    for (int x = 0; x < CLASSES; x++) begin
      if (x != CUT_CLASS && class_hit[x/CHAIN_PAR][x%CHAIN_PAR] != class_ref[x/CHAIN_PAR][x%CHAIN_PAR]) begin
        others_match = 1'b0;
      end
    end
  end

  // Follow apply and grant to the map in use, three registers later
  always_ff @(posedge i_clk) begin
    load_r       <= {load_r[1:0], i_map_apply && i_map_grant};
    map_past_r   <= map_ref;
    reset_past_r <= !i_rst_n;
  end

  logic map_moved;
  assign map_moved = !reset_past_r && (map_ref != map_past_r) && !load_r[2];

`ifdef FORMAL
  logic started_r = 1'b0;

  // Start in reset, then compare every cycle
  always @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!started_r) begin
      assume (!i_rst_n);
    end else if (i_rst_n) begin
      assert (others_match);
      assert (map_hit == map_ref);
      assert (!error_hit && !error_ref);
      assert (!map_moved);
    end
  end
`else
  a_other_classes_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) others_match)
  else $error("one map register reached another class's copy");
  a_map_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) map_hit == map_ref && !error_hit)
  else $error("one map register changed the map in use");
  a_map_moves_by_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !map_moved)
  else $error("the map in use changed without apply and grant");
`endif

endmodule
