// Pooling line buffer

module chw_post_line
  import chw_pkg::*;
#(
    parameter  int N     = ARRAY_DIM,
    parameter  int COLS  = 256,
    localparam int COL_W = $clog2(COLS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_adv,

    // Read stage
    input  logic                   i_read,
    input  logic [COL_W-1:0]       i_read_col,
    input  logic [    N-1:0]       i_read_lanes,
    output logic [    N-1:0][15:0] o_rows,

    // Write stage, one stage behind the read
    input logic                   i_write,
    input logic [COL_W-1:0]       i_write_col,
    input logic [    N-1:0]       i_write_lanes,
    input logic [    N-1:0][15:0] i_rows
);

  localparam int QUARTERS = (N >= 4) ? 4 : 1;
  localparam int QUARTER = N / QUARTERS;
  localparam int QUARTER_W = QUARTER * 16;
  localparam int BANKS = 4;
  localparam int BANK_W = $clog2(BANKS);
  localparam int BANK_DEPTH = COLS / BANKS;
  localparam int MACRO_DEPTH = 256;
  localparam int MACRO_WIDTH = 32;

  logic [  BANK_W-1:0]                               read_bank;
  logic [  BANK_W-1:0]                               write_bank;
  logic [  BANK_W-1:0]                               read_bank_r;
  logic [QUARTERS-1:0]                               read_quarters;
  logic [QUARTERS-1:0]                               write_quarters;
  logic [QUARTERS-1:0][BANKS-1:0]                    keep_r;
  logic [QUARTERS-1:0][BANKS-1:0][QUARTER-1:0][15:0] bank_rdata;
  logic [       N-1:0][     15:0]                    write_rows;

  assign read_bank  = i_read_col[BANK_W-1:0];
  assign write_bank = i_write_col[BANK_W-1:0];

  // Find the quarters that the band touches
  always_comb begin
    for (int q = 0; q < QUARTERS; q++) begin
      read_quarters[q]  = i_read && (|i_read_lanes[q*QUARTER+:QUARTER]);
      write_quarters[q] = i_write && (|i_write_lanes[q*QUARTER+:QUARTER]);
    end
  end

  // Write back the value read for the lanes outside the band
  // A RAM has no write mask, and a band split later into sub-bands must find the state of its
  // lanes unchanged. The pixel in the write stage read the same column in the cycle before, so the
  // output of its RAM still holds the stored value of every lane of the quarter.
  always_comb begin
    for (int l = 0; l < N; l++) begin
      write_rows[l] = i_write_lanes[l] ? i_rows[l] : o_rows[l];
    end
  end

  // Hold each RAM's output from its read until the pipeline next advances
  // The pool stage uses the output until then, and a waiting write would replace it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      keep_r <= '0;
    end else if (i_adv) begin
      for (int q = 0; q < QUARTERS; q++) begin
        for (int b = 0; b < BANKS; b++) begin
          keep_r[q][b] <= read_quarters[q] && (read_bank == BANK_W'(b));
        end
      end
    end
  end

  // Bank each quarter of the lanes by column modulo four, one RAM each
  // The read stage takes the column after the one that the write stage writes, so the two meet in
  // one RAM only where a row ends on a column that is one more than a multiple of four, or where a
  // tile jumps. The write then waits in its RAM for the next cycle without a read or hold.
  for (genvar q = 0; q < QUARTERS; q++) begin : g_quarter
    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      chw_ram_bank #(
          .WIDTH      (QUARTER_W),
          .DEPTH      (BANK_DEPTH),
          .MACRO_DEPTH(MACRO_DEPTH),
          .MACRO_WIDTH(MACRO_WIDTH)
      ) u_ram (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_re   (read_quarters[q] && (read_bank == BANK_W'(b))),
          .i_raddr(i_read_col[COL_W-1:BANK_W]),
          .i_keep (keep_r[q][b] && !i_adv),
          .o_rdata(bank_rdata[q][b]),
          .i_we   (write_quarters[q] && (write_bank == BANK_W'(b))),
          .i_waddr(i_write_col[COL_W-1:BANK_W]),
          .i_wdata(write_rows[q*QUARTER+:QUARTER])
      );
    end
  end

  // Remember which bank was read
  always_ff @(posedge i_clk) begin
    if (i_read) begin
      read_bank_r <= read_bank;
    end
  end

  always_comb begin
    for (int q = 0; q < QUARTERS; q++) begin
      o_rows[q*QUARTER+:QUARTER] = bank_rdata[q][read_bank_r];
    end
  end

`ifndef SYNTHESIS
  logic [COL_W-1:0] read_col_r;
  logic [QUARTERS-1:0] read_quarters_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_quarters_r <= '0;
    end else if (i_adv) begin
      read_quarters_r <= read_quarters;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_adv) begin
      read_col_r <= i_read_col;
    end
  end

  // Every quarter written was read for the same column at the last advance
  a_write_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_write |-> i_adv && ((write_quarters & ~read_quarters_r) == '0) && (i_write_col == read_col_r));
`endif

endmodule
