// Simulation of the map copy separation harness

module tb;
  import chw_pkg::*;

  localparam int CLASSES = CHAIN_PAR * CHAIN_PAR;
  localparam int PHASE_CYCLES = 2000;

  logic        clk = 1'b0;
  logic        rst_n;
  logic        map_apply;
  logic        map_grant;
  repair_map_t map_new;
  int          phase;
  int          checks = 0;
  int          failures = 0;

  always #1 clk = ~clk;

  // One harness for each class whose register is upset
  for (genvar x = 0; x < CLASSES; x++) begin : g_cut
    chw_fv_map #(
        .CUT_CLASS(x)
    ) u_harness (
        .i_clk      (clk),
        .i_rst_n    (rst_n),
        .i_map_apply(map_apply),
        .i_map_grant(map_grant),
        .i_map_new  (map_new)
    );

    // Count the cycles where another class or the map in use moved
    always @(posedge clk) begin
      if (rst_n) begin
        checks++;
        if (!u_harness.others_match || u_harness.map_hit != u_harness.map_ref
            || u_harness.error_hit || u_harness.map_moved) begin
          failures++;
        end
      end
    end

    // Write a random value into the class's copy, then into its load register, every cycle
    logic [$bits(repair_map_t):0] value;
    always @(negedge clk) begin
      if (rst_n) begin
        value = ($bits(repair_map_t) + 1)'($urandom);
        if (phase == 0) begin
          force u_harness.u_hit.g_class[x].u_map_copy.q_r = value[$bits(repair_map_t)-1:0];
          release u_harness.u_hit.g_class[x].u_map_copy.q_r;
        end else begin
          force u_harness.u_hit.g_class[x].u_map_load.q_r = value;
          release u_harness.u_hit.g_class[x].u_map_load.q_r;
        end
      end
    end
  end

  // Cycle watchdog
  initial begin
    repeat (2 * PHASE_CYCLES + 1000) @(posedge clk);
    $error("map: watchdog, still running after %0d cycles", 2 * PHASE_CYCLES + 1000);
    $display("0 passed, 1 failed");
    $finish;
  end

  // Drive the load path at random, with apply and grant agreeing now and then
  initial begin
    map_apply = 1'b0;
    map_grant = 1'b0;
    map_new   = '0;
    for (phase = 0; phase < 2; phase++) begin
      rst_n = 1'b0;
      repeat (4) @(posedge clk);
      rst_n <= 1'b1;
      $display("map: %s upset in every class, %0d cycles", phase ? "load register" : "copy",
               PHASE_CYCLES);
      for (int cycle = 0; cycle < PHASE_CYCLES; cycle++) begin
        @(posedge clk);
        map_apply <= ($urandom_range(0, 3) == 0);
        map_grant <= ($urandom_range(0, 3) == 0);
        map_new   <= repair_map_t'($urandom);
      end
    end
    if (failures != 0) begin
      $error("map: %0d of %0d checks found a register reaching another class", failures, checks);
    end
    $display("%0d passed, %0d failed", checks - failures, failures);
    $finish;
  end

endmodule
