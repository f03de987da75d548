// Single-port RAM wrapper

module chw_ram_sp #(
    parameter  int WIDTH  = 72,
    parameter  int DEPTH  = 6144,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_ce,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

`ifdef CHW_ASAP7_MACROS
  // Tile geometry of fakeram7_2048x39
  localparam int MACRO_DEPTH = 2048;
  localparam int MACRO_WIDTH = 39;
  localparam int MACRO_ADDR_W = 11;
  localparam int TILE_ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int TILE_COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int PAD_WIDTH = TILE_COLS * MACRO_WIDTH;
  localparam bit USE_MACROS = (DEPTH >= MACRO_DEPTH) && (DEPTH % MACRO_DEPTH == 0);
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
    localparam int SEL_W = (TILE_ROWS > 1) ? $clog2(TILE_ROWS) : 1;

    logic [    SEL_W-1:0]                tile_row;
    logic [    SEL_W-1:0]                read_row_r;
    logic [PAD_WIDTH-1:0]                wdata_pad;
    logic [ 2**SEL_W-1:0][PAD_WIDTH-1:0] rdata_tile;

    // Split the address into tile row and macro address
    if (TILE_ROWS > 1) begin : g_row_select
      assign tile_row = SEL_W'(i_addr[ADDR_W-1:MACRO_ADDR_W]);
    end else begin : g_row_single
      assign tile_row = '0;
    end

    assign wdata_pad = PAD_WIDTH'(i_wdata);

    for (genvar row = 0; row < TILE_ROWS; row++) begin : g_row
      for (genvar col = 0; col < TILE_COLS; col++) begin : g_col
        fakeram7_2048x39 u_macro (
            .clk    (i_clk),
            .ce_in  (i_ce && (tile_row == SEL_W'(row))),
            .we_in  (i_we),
            .addr_in(i_addr[MACRO_ADDR_W-1:0]),
            .wd_in  (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (rdata_tile[row][col*MACRO_WIDTH+:MACRO_WIDTH])
        );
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
