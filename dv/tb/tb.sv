// Top-level testbench

module tb #(
    parameter int N = chw_pkg::ARRAY_DIM,
    parameter bit ENABLE_TRIPLE = 1'b1,
    parameter bit ENABLE_INT4 = 1'b1,
    parameter bit ENABLE_DEPTHWISE = 1'b1
);
  import chw_model_pkg::*;
  import chw_tb_pkg::*;
  import chw_tests_pkg::*;

  logic clk;
  longint unsigned max_cycles;

  chw_sys_if sys (.clk(clk));
  chw_axil_if axil (.clk(clk));
  chw_axi_if axi (.clk(clk));

  // Clock and cycle count
  initial clk = 1'b0;
  always #5 clk = ~clk;

  initial sys.cycle = 0;
  always @(posedge clk) sys.cycle <= sys.cycle + 1;

  chw_top #(
      .N               (N),
      .ENABLE_TRIPLE   (ENABLE_TRIPLE),
      .ENABLE_INT4     (ENABLE_INT4),
      .ENABLE_DEPTHWISE(ENABLE_DEPTHWISE)
  ) u_dut (
      .i_clk              (clk),
      .i_rst_n            (sys.rst_n),
      .i_axil_awvalid     (axil.awvalid),
      .o_axil_awready     (axil.awready),
      .i_axil_awaddr      (axil.awaddr),
      .i_axil_awprot      (3'd0),
      .i_axil_wvalid      (axil.wvalid),
      .o_axil_wready      (axil.wready),
      .i_axil_wdata       (axil.wdata),
      .i_axil_wstrb       (axil.wstrb),
      .o_axil_bvalid      (axil.bvalid),
      .i_axil_bready      (axil.bready),
      .o_axil_bresp       (axil.bresp),
      .i_axil_arvalid     (axil.arvalid),
      .o_axil_arready     (axil.arready),
      .i_axil_araddr      (axil.araddr),
      .i_axil_arprot      (3'd0),
      .o_axil_rvalid      (axil.rvalid),
      .i_axil_rready      (axil.rready),
      .o_axil_rdata       (axil.rdata),
      .o_axil_rresp       (axil.rresp),
      .o_axi_awvalid      (axi.awvalid),
      .i_axi_awready      (axi.awready),
      .o_axi_awid         (axi.awid),
      .o_axi_awaddr       (axi.awaddr),
      .o_axi_awlen        (axi.awlen),
      .o_axi_awsize       (axi.awsize),
      .o_axi_awburst      (axi.awburst),
      .o_axi_awcache      (axi.awcache),
      .o_axi_awprot       (axi.awprot),
      .o_axi_wvalid       (axi.wvalid),
      .i_axi_wready       (axi.wready),
      .o_axi_wdata        (axi.wdata),
      .o_axi_wstrb        (axi.wstrb),
      .o_axi_wlast        (axi.wlast),
      .i_axi_bvalid       (axi.bvalid),
      .o_axi_bready       (axi.bready),
      .i_axi_bid          (axi.bid),
      .i_axi_bresp        (axi.bresp),
      .o_axi_arvalid      (axi.arvalid),
      .i_axi_arready      (axi.arready),
      .o_axi_arid         (axi.arid),
      .o_axi_araddr       (axi.araddr),
      .o_axi_arlen        (axi.arlen),
      .o_axi_arsize       (axi.arsize),
      .o_axi_arburst      (axi.arburst),
      .o_axi_arcache      (axi.arcache),
      .o_axi_arprot       (axi.arprot),
      .i_axi_rvalid       (axi.rvalid),
      .o_axi_rready       (axi.rready),
      .i_axi_rid          (axi.rid),
      .i_axi_rdata        (axi.rdata),
      .i_axi_rresp        (axi.rresp),
      .i_axi_rlast        (axi.rlast),
      .o_irq              (sys.irq),
      .o_err_correctable  (sys.err_correctable),
      .o_err_uncorrectable(sys.err_uncorrectable),
      .i_rad_alert        (sys.rad_alert)
  );

  // Outputs quiet in reset, reported once per reset
  logic rst_held;
  bit [2:0] rst_reported;
  always @(posedge clk) rst_held <= !sys.rst_n;

  always @(posedge clk) begin
    if (sys.rst_n) rst_reported <= '0;
    if (rst_held && !sys.rst_n) begin
      if (!rst_reported[0] && (axil.awready !== 1'b0 || axil.wready !== 1'b0 || axil.arready !== 1'b0 ||
                               axil.bvalid !== 1'b0 || axil.rvalid !== 1'b0)) begin
        chw_log::check(0, "AXI-Lite ready or valid not low in reset");
        rst_reported[0] <= 1'b1;
      end
      if (!rst_reported[1] && (axi.awvalid !== 1'b0 || axi.wvalid !== 1'b0 || axi.arvalid !== 1'b0)) begin
        chw_log::check(0, "AXI master valid not low in reset");
        rst_reported[1] <= 1'b1;
      end
      if (!rst_reported[2] && (sys.irq !== 1'b0 || sys.err_correctable !== 1'b0 ||
                               sys.err_uncorrectable !== 1'b0)) begin
        chw_log::check(0, "interrupt or error output not low in reset");
        rst_reported[2] <= 1'b1;
      end
    end
  end

  // Master requests held until accepted
  property p_stable_ar;
    @(posedge clk) disable iff (!sys.rst_n) axi.arvalid && !axi.arready |=> axi.arvalid && $stable(
        axi.araddr
    ) && $stable(
        axi.arlen
    );
  endproperty

  property p_stable_aw;
    @(posedge clk) disable iff (!sys.rst_n) axi.awvalid && !axi.awready |=> axi.awvalid && $stable(
        axi.awaddr
    ) && $stable(
        axi.awlen
    );
  endproperty

  property p_stable_w;
    @(posedge clk) disable iff (!sys.rst_n) axi.wvalid && !axi.wready |=> axi.wvalid && $stable(
        axi.wdata
    ) && $stable(
        axi.wstrb
    ) && $stable(
        axi.wlast
    );
  endproperty

  property p_stable_axil_r;
    @(posedge clk) disable iff (!sys.rst_n) axil.rvalid && !axil.rready |=> axil.rvalid && $stable(
        axil.rdata
    ) && $stable(
        axil.rresp
    );
  endproperty

  property p_stable_axil_b;
    @(posedge clk) disable iff (!sys.rst_n) axil.bvalid && !axil.bready |=> axil.bvalid && $stable(
        axil.bresp
    );
  endproperty

  a_stable_ar :
  assert property (p_stable_ar)
  else chw_log::check(0, "AXI AR request changed or dropped before ARREADY");
  a_stable_aw :
  assert property (p_stable_aw)
  else chw_log::check(0, "AXI AW request changed or dropped before AWREADY");
  a_stable_w :
  assert property (p_stable_w)
  else chw_log::check(0, "AXI W beat changed or dropped before WREADY");
  a_stable_axil_r :
  assert property (p_stable_axil_r)
  else chw_log::check(0, "AXI-Lite R response changed or dropped before RREADY");
  a_stable_axil_b :
  assert property (p_stable_axil_b)
  else chw_log::check(0, "AXI-Lite B response changed or dropped before BREADY");

  chw_env env;

  // Print the summary and end; Verilator needs an explicit failing exit
  function automatic void finish();
    if (env != null) env.close_monitors();
    chw_log::summary();
`ifdef VERILATOR
    if (chw_log::failed != 0) $fatal(1, "%0d checks failed", chw_log::failed);
`endif
    $finish;
  endfunction

  // Cycle watchdog
  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 64'd2_000_000;
    wait (sys.cycle >= max_cycles);
    chw_log::fail_always($sformatf("watchdog: test still running after %0d cycles", max_cycles));
    finish();
  end

  // Select and run the test
  initial begin
    string name;
    int seed;
    chw_test t;
    sys.rst_n = 1'b0;
    sys.rad_alert = 1'b0;
    if (!$value$plusargs("test=%s", name)) name = "smoke";
    if ($value$plusargs("seed=%d", seed)) begin
      process::self().srandom(seed);
      $display("test %s, seed %0d", name, seed);
    end else $display("test %s, seed from the simulator", name);
    env = new(sys, axi, axil);
    env.model.set_build(ENABLE_TRIPLE, ENABLE_INT4, ENABLE_DEPTHWISE);
    if (!ENABLE_TRIPLE || !ENABLE_INT4 || !ENABLE_DEPTHWISE)
      $display("build options: TRIPLE %0d, INT4 %0d, depthwise %0d", ENABLE_TRIPLE, ENABLE_INT4,
               ENABLE_DEPTHWISE);
    t   = chw_tests_pkg::create(name, env);
    if (t == null) begin
      chw_log::check(0, $sformatf("unknown test %s", name));
    end else begin
      env.start();
      t.run();
    end
    finish();
  end
endmodule
