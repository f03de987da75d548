// Single-port RAM wrapper

module chw_ram_sp #(
    parameter  int WIDTH       = 72,
    parameter  int DEPTH       = 6144,
    parameter  int MACRO_DEPTH = 2048,
    parameter  int MACRO_WIDTH = 39,
    localparam int ADDR_W      = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_ce,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  // Refuse a macro that the platform does not have, in every build
  localparam bit KNOWN_MACRO = (MACRO_DEPTH == 64 && MACRO_WIDTH inside {21, 25, 28, 256})
      || (MACRO_DEPTH == 128 && MACRO_WIDTH == 64)
      || (MACRO_DEPTH == 256 && MACRO_WIDTH inside {32, 34, 256})
      || (MACRO_DEPTH == 2048 && MACRO_WIDTH == 39);

  if (!KNOWN_MACRO) begin : g_unknown_macro
    $error("chw_ram_sp: the platform has no fakeram7_%0dx%0d", MACRO_DEPTH, MACRO_WIDTH);
  end

`ifdef CHW_ASAP7_MACROS
  localparam int MACRO_THRESHOLD = 4096;
  localparam bit USE_MACROS = (WIDTH * DEPTH > MACRO_THRESHOLD);
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (!USE_MACROS) begin : g_behavioural
    logic [WIDTH-1:0] mem_r   [DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_ce) begin
        if (i_we) begin
          mem_r[i_addr] <= i_wdata;
        end else begin
          rdata_r <= mem_r[i_addr];
        end
      end
    end

    assign o_rdata = rdata_r;
  end
`ifdef CHW_ASAP7_MACROS
  if (USE_MACROS) begin : g_macro
    // Tile geometry of the named fakeram7 macro, padded to whole macros
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int TILE_ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int TILE_COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int PAD_WIDTH = TILE_COLS * MACRO_WIDTH;
    localparam int SEL_W = (TILE_ROWS > 1) ? $clog2(TILE_ROWS) : 1;
    localparam int FULL_ADDR_W = (ADDR_W > MACRO_ADDR_W) ? ADDR_W : MACRO_ADDR_W;

    logic [ FULL_ADDR_W-1:0]                full_addr;
    logic [MACRO_ADDR_W-1:0]                macro_addr;
    logic [       SEL_W-1:0]                tile_row;
    logic [       SEL_W-1:0]                read_row_r;
    logic [   TILE_ROWS-1:0]                tile_ce;
    logic [   PAD_WIDTH-1:0]                wdata_pad;
    logic [    2**SEL_W-1:0][PAD_WIDTH-1:0] rdata_tile;

    // Split the address into tile row and macro address
    assign full_addr  = FULL_ADDR_W'(i_addr);
    assign macro_addr = full_addr[MACRO_ADDR_W-1:0];

    if (TILE_ROWS > 1) begin : g_row_select
      assign tile_row = SEL_W'(full_addr[FULL_ADDR_W-1:MACRO_ADDR_W]);
    end else begin : g_row_single
      assign tile_row = '0;
    end

    assign wdata_pad = PAD_WIDTH'(i_wdata);

    for (genvar row = 0; row < TILE_ROWS; row++) begin : g_row
      assign tile_ce[row] = i_ce && (tile_row == SEL_W'(row));

      for (genvar col = 0; col < TILE_COLS; col++) begin : g_col
        if (MACRO_DEPTH == 2048 && MACRO_WIDTH == 39) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (i_clk),
              .ce_in  (tile_ce[row]),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rdata_tile[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_DEPTH == 64 && MACRO_WIDTH == 21) begin : g_64x21
          fakeram7_64x21 u_macro (
              .clk    (i_clk),
              .ce_in  (tile_ce[row]),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rdata_tile[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_DEPTH == 64 && MACRO_WIDTH == 25) begin : g_64x25
          fakeram7_64x25 u_macro (
              .clk    (i_clk),
              .ce_in  (tile_ce[row]),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rdata_tile[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_DEPTH == 64 && MACRO_WIDTH == 28) begin : g_64x28
          fakeram7_64x28 u_macro (
              .clk    (i_clk),
              .ce_in  (tile_ce[row]),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rdata_tile[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_DEPTH == 64 && MACRO_WIDTH == 256) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (i_clk),
              .ce_in  (tile_ce[row]),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rdata_tile[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_DEPTH == 128 && MACRO_WIDTH == 64) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (i_clk),
              .ce_in  (tile_ce[row]),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rdata_tile[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 32) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (i_clk),
              .ce_in  (tile_ce[row]),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rdata_tile[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 34) begin : g_256x34
          fakeram7_256x34 u_macro (
              .clk    (i_clk),
              .ce_in  (tile_ce[row]),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rdata_tile[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (i_clk),
              .ce_in  (tile_ce[row]),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rdata_tile[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    // Tie off the unused select codes
    for (genvar row = TILE_ROWS; row < 2 ** SEL_W; row++) begin : g_row_unused
      assign rdata_tile[row] = '0;
    end

    // Remember which tile row was read
    always_ff @(posedge i_clk) begin
      if (i_ce && !i_we) begin
        read_row_r <= tile_row;
      end
    end

    assign o_rdata = rdata_tile[read_row_r][WIDTH-1:0];
  end
`endif

endmodule
