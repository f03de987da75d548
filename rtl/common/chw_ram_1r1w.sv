// Two-port RAM wrapper, one read and one write port

module chw_ram_1r1w #(
    parameter  int WIDTH  = 64,
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    // Reset of the user, which only the assertions read
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic              i_rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wmask,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

`ifdef CHW_ASAP7_MACROS
  localparam int MACRO_THRESHOLD = 4096;
  localparam bit USE_MACROS = (WIDTH * DEPTH > MACRO_THRESHOLD);
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (!USE_MACROS) begin : g_behavioural
    logic [WIDTH-1:0] mem_r   [DEPTH];
    logic [WIDTH-1:0] rdata_r;

    // Write the masked bits, read one cycle later
    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem_r[i_waddr] <= (mem_r[i_waddr] & ~i_wmask) | (i_wdata & i_wmask);
      end
      if (i_re) begin
        rdata_r <= mem_r[i_raddr];
      end
    end

    assign o_rdata = rdata_r;
  end
`ifdef CHW_ASAP7_MACROS
  if (USE_MACROS) begin : g_macro
    // Pick the smallest register-file macro that holds the depth, or tile the deepest one
    localparam int MACRO_KIND = (DEPTH <= 32) ? 0 : (DEPTH <= 64) ? 1 : 2;
    localparam int MACRO_DEPTH = (MACRO_KIND == 0) ? 32 : (MACRO_KIND == 1) ? 64 : 128;
    localparam int MACRO_WIDTH = (MACRO_KIND == 0) ? 46 : 64;
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int TILE_ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int TILE_COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int PAD_WIDTH = TILE_COLS * MACRO_WIDTH;
    localparam int SEL_W = (TILE_ROWS > 1) ? $clog2(TILE_ROWS) : 1;
    localparam int FULL_ADDR_W = MACRO_ADDR_W + SEL_W;

    logic [ FULL_ADDR_W-1:0]                wr_full;
    logic [ FULL_ADDR_W-1:0]                rd_full;
    logic [       SEL_W-1:0]                wr_row;
    logic [       SEL_W-1:0]                rd_row;
    logic [       SEL_W-1:0]                read_sel;
    logic [MACRO_ADDR_W-1:0]                wr_addr;
    logic [MACRO_ADDR_W-1:0]                rd_addr;
    logic [   PAD_WIDTH-1:0]                wdata_pad;
    logic [   PAD_WIDTH-1:0]                wmask_pad;
    logic [    2**SEL_W-1:0][PAD_WIDTH-1:0] rdata_tile;

    // Split each address into tile row and macro address
    assign wr_full   = FULL_ADDR_W'(i_waddr);
    assign rd_full   = FULL_ADDR_W'(i_raddr);
    assign wr_addr   = wr_full[MACRO_ADDR_W-1:0];
    assign rd_addr   = rd_full[MACRO_ADDR_W-1:0];
    assign wr_row    = (TILE_ROWS > 1) ? wr_full[FULL_ADDR_W-1:MACRO_ADDR_W] : '0;
    assign rd_row    = (TILE_ROWS > 1) ? rd_full[FULL_ADDR_W-1:MACRO_ADDR_W] : '0;

    // Pad the word, leaving the pad bits unwritten
    assign wdata_pad = PAD_WIDTH'(i_wdata);
    assign wmask_pad = PAD_WIDTH'(i_wmask);

    for (genvar row = 0; row < TILE_ROWS; row++) begin : g_row
      logic write_row;
      logic read_row;

      assign write_row = i_we && (wr_row == SEL_W'(row));
      assign read_row  = i_re && (rd_row == SEL_W'(row));

      for (genvar col = 0; col < TILE_COLS; col++) begin : g_col
        if (MACRO_KIND == 0) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (i_clk),
              .ren_in   (read_row),
              .raddr_in (rd_addr),
              .rdata_out(rdata_tile[row][col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (i_clk),
              .wen_in   (write_row),
              .waddr_in (wr_addr),
              .wmask_in (wmask_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wdata_in (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_KIND == 1) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (i_clk),
              .ren_in   (read_row),
              .raddr_in (rd_addr),
              .rdata_out(rdata_tile[row][col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (i_clk),
              .wen_in   (write_row),
              .waddr_in (wr_addr),
              .wmask_in (wmask_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wdata_in (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (i_clk),
              .ren_in   (read_row),
              .raddr_in (rd_addr),
              .rdata_out(rdata_tile[row][col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (i_clk),
              .wen_in   (write_row),
              .waddr_in (wr_addr),
              .wmask_in (wmask_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wdata_in (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    // Tie off the unused select codes
    for (genvar row = TILE_ROWS; row < 2 ** SEL_W; row++) begin : g_row_unused
      assign rdata_tile[row] = '0;
    end

    // Remember which tile row was read
    // The macros hold their output between reads, and so does the selected row.
    if (TILE_ROWS > 1) begin : g_read_row
      logic [SEL_W-1:0] read_row_r;

      always_ff @(posedge i_clk) begin
        if (i_re) begin
          read_row_r <= rd_row;
        end
      end

      assign read_sel = read_row_r;
    end else begin : g_read_row_single
      assign read_sel = '0;
    end

    assign o_rdata = rdata_tile[read_sel][WIDTH-1:0];
  end
`endif

`ifndef SYNTHESIS
  a_no_read_of_written_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_we && i_re && (|i_wmask)) |-> (i_waddr != i_raddr))
  else $error("word read in the cycle it is written");
  a_write_addr_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_we |-> (32'(i_waddr) < DEPTH));
  a_read_addr_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_re |-> (32'(i_raddr) < DEPTH));
`endif

endmodule
