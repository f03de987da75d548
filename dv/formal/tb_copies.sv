// Simulation of the copy separation harness

module tb;
  import chw_pkg::*;

  localparam int N = 4;
  localparam int TILE_CYCLES = 8;
  localparam int RUN_CYCLES = 4000;

`ifdef TB_CLASS
  localparam logic [1:0] CLASS = 2'(`TB_CLASS);
`else
  localparam logic [1:0] CLASS = 2'd0;
`endif

  logic                                      clk = 1'b0;
  logic                                      rst_n;
  act_lane_t     [N-1:0][CHAIN_PAR-1:0]      act_shared;
  act_lane_t     [N-1:0][CHAIN_PAR-1:0]      act_other;
  logic          [N-1:0][CHAIN_PAR-1:0][7:0] wgt_shared;
  logic          [N-1:0][CHAIN_PAR-1:0][7:0] wgt_other;
  operand_ctrl_t                             ctrl;
  logic                                      clear;
  logic                                      test;
  int                                        phase;
  int                                        failures = 0;
  logic                                      map_apply;
  logic                                      map_grant;
  repair_map_t                               map_new;

  always #1 clk = ~clk;

  chw_fv_copies #(
      .N    (N),
      .CLASS(CLASS)
  ) u_harness (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_clear     (clear),
      .i_test      (test),
      .i_act_shared(act_shared),
      .i_act_other (act_other),
      .i_wgt_shared(wgt_shared),
      .i_wgt_other (wgt_other),
      .i_map_apply (map_apply),
      .i_map_grant (map_grant),
      .i_map_new   (map_new)
  );

  // Stand in for the proof's cut points on the second array's map copies
  // The copy of the class under test follows the first array's, and every other copy takes a
  // random value in every cycle.
  for (genvar y = 0; y < CHAIN_PAR * CHAIN_PAR; y++) begin : g_cut
    repair_map_t value;
    always @(negedge clk) begin
      if (rst_n) begin
        value = (y == CLASS) ? u_harness.u_ref.u_map.copy[y] : repair_map_t'($urandom);
        force u_harness.u_mixed.u_map.g_class[y].u_map_copy.q_r = value;
        release u_harness.u_mixed.u_map.g_class[y].u_map_copy.q_r;
      end
    end
  end

  // Count failed comparisons as checks
  always @(negedge clk) begin
    if (rst_n && !u_harness.match) begin
      failures++;
    end
  end

  // Cycle watchdog
  initial begin
    repeat (RUN_CYCLES + 1000) @(posedge clk);
    $error("copies: watchdog, still running after %0d cycles", RUN_CYCLES + 1000);
    $display("0 passed, 1 failed");
    $finish;
  end

  // Drive tiles with common flags and random bytes
  initial begin
    rst_n = 1'b0;
    phase = 0;
    act_shared = '0;
    act_other = '0;
    wgt_shared = '0;
    wgt_other = '0;
    clear = 1'b0;
    test = 1'b0;
    map_apply = 1'b0;
    map_grant = 1'b0;
    map_new = '0;
    // Let the free load path change the map under tiles, which the top level never does
    $assertoff(0, tb.u_harness.u_ref.a_map_change_empty);
    $assertoff(0, tb.u_harness.u_mixed.a_map_change_empty);
    // Let random clears cut tiles whose later operands still arrive, which a pass never does
    $assertoff(0, tb.u_harness.u_ref.a_tile_after_clear_first);
    $assertoff(0, tb.u_harness.u_mixed.a_tile_after_clear_first);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    $display("copies: class %0d, %0d cycles of random operands", CLASS, RUN_CYCLES);
    for (int cycle = 0; cycle < RUN_CYCLES; cycle++) begin
      @(posedge clk);
      ctrl.valid = ($urandom_range(0, 7) != 0) || (phase == TILE_CYCLES - 1);
      ctrl.first = (phase == 0);
      ctrl.last = (phase == TILE_CYCLES - 1);
      ctrl.int4 = 1'($urandom_range(0, 1));
      phase = (phase + 1) % TILE_CYCLES;
      clear <= ($urandom_range(0, 199) == 0);
      map_apply <= ($urandom_range(0, 15) == 0);
      map_grant <= ($urandom_range(0, 1) == 0);
      map_new <= repair_map_t'($urandom);
      test <= (cycle / 1000) % 2 == 1;
      for (int i = 0; i < N; i++) begin
        for (int p = 0; p < CHAIN_PAR; p++) begin
          act_shared[i][p] <= '{ctrl: ctrl, data: 8'($urandom)};
          act_other[i][p]  <= '{ctrl: ctrl, data: 8'($urandom)};
          wgt_shared[i][p] <= 8'($urandom);
          wgt_other[i][p]  <= 8'($urandom);
        end
      end
    end
    @(posedge clk);
    if (failures != 0) begin
      $error("copies: %0d cycles where a class depended on another class's lanes", failures);
    end
    $display("%0d passed, %0d failed", (failures == 0) ? 1 : 0, (failures == 0) ? 0 : 1);
    $finish;
  end

endmodule
