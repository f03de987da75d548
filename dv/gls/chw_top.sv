// Gate-level netlist wrapper

module chw_top
  import chw_pkg::*;
#(
    parameter int N = 4,
    parameter bit ENABLE_TRIPLE = 1'b1,
    parameter bit ENABLE_INT4 = 1'b1,
    parameter bit ENABLE_DEPTHWISE = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Lite slave
    input  logic                   i_axil_awvalid,
    output logic                   o_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] i_axil_awaddr,
    input  logic [            2:0] i_axil_awprot,
    input  logic                   i_axil_wvalid,
    output logic                   o_axil_wready,
    input  logic [AXIL_DATA_W-1:0] i_axil_wdata,
    input  logic [            3:0] i_axil_wstrb,
    output logic                   o_axil_bvalid,
    input  logic                   i_axil_bready,
    output logic [            1:0] o_axil_bresp,
    input  logic                   i_axil_arvalid,
    output logic                   o_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] i_axil_araddr,
    input  logic [            2:0] i_axil_arprot,
    output logic                   o_axil_rvalid,
    input  logic                   i_axil_rready,
    output logic [AXIL_DATA_W-1:0] o_axil_rdata,
    output logic [            1:0] o_axil_rresp,

    // AXI4 master
    output logic                  o_axi_awvalid,
    input  logic                  i_axi_awready,
    output logic [  AXI_ID_W-1:0] o_axi_awid,
    output logic [AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [           7:0] o_axi_awlen,
    output logic [           2:0] o_axi_awsize,
    output logic [           1:0] o_axi_awburst,
    output logic [           3:0] o_axi_awcache,
    output logic [           2:0] o_axi_awprot,
    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready,
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                  o_axi_wlast,
    input  logic                  i_axi_bvalid,
    output logic                  o_axi_bready,
    input  logic [  AXI_ID_W-1:0] i_axi_bid,
    input  logic [           1:0] i_axi_bresp,
    output logic                  o_axi_arvalid,
    input  logic                  i_axi_arready,
    output logic [  AXI_ID_W-1:0] o_axi_arid,
    output logic [AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [           7:0] o_axi_arlen,
    output logic [           2:0] o_axi_arsize,
    output logic [           1:0] o_axi_arburst,
    output logic [           3:0] o_axi_arcache,
    output logic [           2:0] o_axi_arprot,
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready,
    input  logic [  AXI_ID_W-1:0] i_axi_rid,
    input  logic [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [           1:0] i_axi_rresp,
    input  logic                  i_axi_rlast,

    // Interrupt, error pulses and radiation alert
    output logic o_irq,
    output logic o_err_correctable,
    output logic o_err_uncorrectable,
    input  logic i_rad_alert
);

  bit reset_seen;
  bit reported;
  longint unsigned cycles_after_reset;

  chw_top_gates u_gates (.*);

  // Check that every control output is known from the first cycle after reset
  always @(posedge i_clk) begin
    if (i_rst_n === 1'b0) begin
      reset_seen <= 1'b1;
      cycles_after_reset <= 0;
    end else if (reset_seen) begin
      if (!reported && $isunknown(
              {o_axil_awready, o_axil_wready, o_axil_bvalid, o_axil_arready, o_axil_rvalid,
               o_axi_awvalid, o_axi_wvalid, o_axi_bready, o_axi_arvalid, o_axi_rready,
               o_irq, o_err_correctable, o_err_uncorrectable}
          )) begin
        $error(
            "gates: a control output is unknown %0d cycles after reset: AXI-Lite aw/w/b/ar/r %b%b%b%b%b, AXI aw/w/b/ar/r %b%b%b%b%b, irq/errors %b%b%b",
            cycles_after_reset, o_axil_awready, o_axil_wready, o_axil_bvalid, o_axil_arready,
            o_axil_rvalid, o_axi_awvalid, o_axi_wvalid, o_axi_bready, o_axi_arvalid, o_axi_rready,
            o_irq, o_err_correctable, o_err_uncorrectable);
        reported <= 1'b1;
      end else if (cycles_after_reset == 0) begin
        $display("gates: every control output is known in the first cycle after reset");
      end
      cycles_after_reset <= cycles_after_reset + 1;
    end
  end

  // Dump the netlist over a window of cycles, to trace unknown values
  initial begin
    string dump_file;
    longint unsigned dump_from;
    longint unsigned dump_cycles;
    if ($value$plusargs("gates_dump=%s", dump_file)) begin
      if (!$value$plusargs("gates_dump_from=%d", dump_from)) dump_from = 0;
      if (!$value$plusargs("gates_dump_cycles=%d", dump_cycles)) dump_cycles = 100;
      wait (reset_seen && i_rst_n === 1'b1 && cycles_after_reset == dump_from);
      $display("gates: dumping %0d cycles into %s", dump_cycles, dump_file);
      $dumpfile(dump_file);
      $dumpvars(0, u_gates);
      wait (cycles_after_reset == dump_from + dump_cycles);
      $dumpoff;
      $dumpflush;
    end
  end
endmodule
