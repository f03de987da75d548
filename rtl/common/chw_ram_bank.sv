// One-port RAM bank with a waiting write

module chw_ram_bank #(
    parameter  int WIDTH       = 256,
    parameter  int DEPTH       = 64,
    parameter  int MACRO_DEPTH = 256,
    parameter  int MACRO_WIDTH = 32,
    localparam int ADDR_W      = $clog2(DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Read, data one cycle later, and a hold of that data while the reader still uses it
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    input  logic              i_keep,
    output logic [ WIDTH-1:0] o_rdata,

    // Write, performed now or in the next cycle that has no read or hold
    input logic              i_we,
    input logic [ADDR_W-1:0] i_waddr,
    input logic [ WIDTH-1:0] i_wdata
);

  logic              busy;
  logic              wait_r;
  logic [ADDR_W-1:0] wait_addr_r;
  logic [ WIDTH-1:0] wait_data_r;
  logic              ram_ce;
  logic              ram_we;
  logic [ADDR_W-1:0] ram_addr;
  logic [ WIDTH-1:0] ram_wdata;

  // Give the port to the read, then to the waiting write, then to the new write
  // A read or a hold takes the cycle, so a read and a write never meet in the one port.
  assign busy      = i_re || i_keep;
  assign ram_ce    = i_re || (!i_keep && (wait_r || i_we));
  assign ram_we    = !busy;
  assign ram_addr  = i_re ? i_raddr : (wait_r ? wait_addr_r : i_waddr);
  assign ram_wdata = wait_r ? wait_data_r : i_wdata;

  // Park the write that finds the port taken, or that queues behind the waiting one
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= 1'b0;
    end else if (i_we) begin
      wait_r <= busy || wait_r;
    end else if (!busy) begin
      wait_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_we && (busy || wait_r)) begin
      wait_addr_r <= i_waddr;
      wait_data_r <= i_wdata;
    end
  end

  chw_ram_sp #(
      .WIDTH      (WIDTH),
      .DEPTH      (DEPTH),
      .MACRO_DEPTH(MACRO_DEPTH),
      .MACRO_WIDTH(MACRO_WIDTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_ce   (ram_ce),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(o_rdata)
  );

`ifndef SYNTHESIS
  // A write finds room: never a new write while the port is taken and a write already waits
  a_write_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_we && busy && wait_r))
  else $error("read and write meet in one one-port RAM with a write already waiting");

  // A read never takes a word whose write still waits
  a_read_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_re && wait_r |-> i_raddr != wait_addr_r)
  else $error("read of a word whose write still waits");

  // The port performs a write only in a cycle without a read or hold
  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_ce && ram_we |-> !i_re && !i_keep);

  // The port stays within the RAM
  a_addr_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_ce |-> (32'(ram_addr) < DEPTH));

  // A waiting write leaves in the first cycle without a read or hold
  a_wait_leaves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_r && !busy && !i_we |=> !wait_r);
`endif

endmodule
