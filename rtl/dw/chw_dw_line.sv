// Depthwise line buffer

module chw_dw_line
  import chw_pkg::*;
  import chw_dw_pkg::*;
#(
    parameter  int N      = ARRAY_DIM,
    localparam int LANE_W = N * 8,
    localparam int LB_W   = DW_SLOTS * LANE_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Write of one slot of one column, by column parity and column pair, with its address, slot
    // and data one cycle ahead of the enable
    input logic [             1:0] i_we,
    input logic [DW_LB_ADDR_W-1:0] i_waddr,
    input logic [   DW_SLOT_W-1:0] i_wslot,
    input logic [      LANE_W-1:0] i_wdata,

    // Reads of up to two columns of opposite parity, in the slots of the streaming tile
    input  logic [         1:0]                   i_re,
    input  logic [         1:0][DW_LB_ADDR_W-1:0] i_raddr,
    input  logic [DW_SLOTS-1:0]                   i_rslots,
    output logic [         1:0][        LB_W-1:0] o_rdata
);

  localparam int BANKS = 4;
  localparam int BANK_DEPTH = DW_MAX_IN_W / BANKS;
  localparam int MACRO_DEPTH = 256;
  localparam int MACRO_WIDTH = 32;

  logic [       BANKS-1:0][DW_SLOTS-1:0][LANE_W-1:0] bank_rdata;
  logic [             1:0]                           half_r;
  logic [DW_LB_ADDR_W-1:0]                           waddr_r;
  logic [   DW_SLOT_W-1:0]                           wslot_r;
  logic [      LANE_W-1:0]                           wdata_r;

  // Register the write's address, slot and data in front of the RAMs every cycle
  // The fetch registers only the enable, so that the wait registers of the RAMs load from these
  // registers and not from the fetch's response buffers.
  always_ff @(posedge i_clk) begin
    waddr_r <= i_waddr;
    wslot_r <= i_wslot;
    wdata_r <= i_wdata;
  end

  // Bank the buffer by column modulo four and by slot, one RAM each
  // Column c sits in bank c mod 4 at word c / 4, and each slot in a RAM of its own, so that no
  // write needs a mask. A step reads at most two neighbouring columns and the next step the columns
  // after them, so a bank is read in two cycles in a row only where one tile ends and the next
  // begins. A write that meets a read waits in its RAM for the next cycle without one.
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    localparam int PARITY = b % 2;
    localparam int HALF = b / 2;

    logic read_bank;
    logic write_bank;

    assign read_bank  = i_re[PARITY] && (i_raddr[PARITY][0] == 1'(HALF));
    assign write_bank = i_we[PARITY] && (waddr_r[0] == 1'(HALF));

    for (genvar s = 0; s < DW_SLOTS; s++) begin : g_slot
      chw_ram_bank #(
          .WIDTH      (LANE_W),
          .DEPTH      (BANK_DEPTH),
          .MACRO_DEPTH(MACRO_DEPTH),
          .MACRO_WIDTH(MACRO_WIDTH)
      ) u_ram (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_re   (read_bank && i_rslots[s]),
          .i_raddr(i_raddr[PARITY][DW_LB_ADDR_W-1:1]),
          .i_keep (1'b0),
          .o_rdata(bank_rdata[b][s]),
          .i_we   (write_bank && (wslot_r == DW_SLOT_W'(s))),
          .i_waddr(waddr_r[DW_LB_ADDR_W-1:1]),
          .i_wdata(wdata_r)
      );
    end
  end

  // Remember which bank of each parity was read
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < 2; p++) begin
      if (i_re[p]) begin
        half_r[p] <= i_raddr[p][0];
      end
    end
  end

  // Return each parity's column in the word layout of the stream, slot by slot
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int s = 0; s < DW_SLOTS; s++) begin
        o_rdata[p][s*LANE_W+:LANE_W] = bank_rdata[2*half_r[p]+p][s];
      end
    end
  end

`ifndef SYNTHESIS
  // A column is written in one slot at a time, into one bank
  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_we));

  // A column is never written in the cycle that it is read
  for (genvar p = 0; p < 2; p++) begin : g_clash_check
    a_no_clash :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_we[p] && i_re[p] |-> i_raddr[p] != waddr_r);
  end
`endif

endmodule
