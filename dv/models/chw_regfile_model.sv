// Simulation model of a 1R1W register-file macro with a bit write mask

module chw_regfile_model #(
    parameter  int WIDTH  = 64,
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              rclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [ WIDTH-1:0] rdata_out,
    input  logic              wclk,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [ WIDTH-1:0] wmask_in,
    input  logic [ WIDTH-1:0] wdata_in
);

  logic [WIDTH-1:0] mem_r  [DEPTH];
  logic [WIDTH-1:0] rdata_r;

  // Write the bits whose mask is set
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_r[waddr_in] <= (mem_r[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read on the clock edge and hold the word until the next read
  // A read of the word being written returns unknown bits where the mask is set, so that a
  // design relying on either order fails.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      if (wen_in && waddr_in == raddr_in) begin
        rdata_r <= (mem_r[raddr_in] & ~wmask_in) | ({WIDTH{1'bx}} & wmask_in);
      end else begin
        rdata_r <= mem_r[raddr_in];
      end
    end
  end

  assign rdata_out = rdata_r;

endmodule
