// Scratchpad RAM fault probe

package chw_tb_probe_pkg;

  class chw_ram_probe;
    string path;
    int width;
    int depth;
    int flips;
    int armed_row = -1;
    bit [127:0] mask;

    function void arm(int row, bit [127:0] mask);
      armed_row = row;
      this.mask = mask;
    endfunction

    function void disarm();
      armed_row = -1;
    endfunction
  endclass

  chw_ram_probe probes[$];

  // Return the probes of RAMs with the given shape
  function automatic void find(int width, int depth, ref chw_ram_probe found[$]);
    found.delete();
    foreach (probes[i])
    if (probes[i].width == width && probes[i].depth == depth) found.push_back(probes[i]);
  endfunction

endpackage

module chw_tb_ram_probe #(
    parameter  int WIDTH  = 72,
    parameter  int DEPTH  = 6144,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input logic              i_clk,
    input logic              i_ce,
    input logic              i_we,
    input logic [ADDR_W-1:0] i_addr,
    input logic [ WIDTH-1:0] i_wdata
);
  logic [WIDTH-1:0] flipped;
  chw_tb_probe_pkg::chw_ram_probe self_probe;
  bit forcing;

  // Register this instance
  initial begin
    self_probe = new();
    self_probe.path = $sformatf("%m");
    self_probe.width = WIDTH;
    self_probe.depth = DEPTH;
    chw_tb_probe_pkg::probes.push_back(self_probe);
  end

  // Corrupt the next write of the armed row. The wrapper's storage is not
  // visible from here, so two bits of the write data are flipped while the
  // row is written, which leaves a word that reads as uncorrectable.
  // This file is the only one that names a module inside the design.
  initial
    forever begin
      @(negedge i_clk);
      if (forcing) release chw_ram_sp.i_wdata;
      forcing = 0;
      if (self_probe.armed_row >= 0 && i_ce === 1'b1 && i_we === 1'b1 &&
          i_addr == ADDR_W'(self_probe.armed_row)) begin
        flipped = i_wdata ^ self_probe.mask[WIDTH-1:0];
        force chw_ram_sp.i_wdata = flipped;
        forcing = 1;
        self_probe.flips++;
        self_probe.disarm();
      end
    end
endmodule

bind chw_ram_sp chw_tb_ram_probe #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_tb_ram_probe (
    .i_clk  (i_clk),
    .i_ce   (i_ce),
    .i_we   (i_we),
    .i_addr (i_addr),
    .i_wdata(i_wdata)
);
