// Simulation model of the ASAP7 64x256 single-port RAM macro

module fakeram7_64x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  5:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  logic [255:0] mem_r[64];
  logic [255:0] rdata_r;

  // Write, or read with one cycle of latency
  // The output is left unknown after a write so that a design relying on it fails.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem_r[addr_in] <= wd_in;
        rdata_r        <= 'x;
      end else begin
        rdata_r <= mem_r[addr_in];
      end
    end
  end

  assign rd_out = rdata_r;

endmodule
