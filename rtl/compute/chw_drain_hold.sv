// Drain hold buffer

module chw_drain_hold
  import chw_pkg::*;
  import chw_drain_pkg::*;
#(
    parameter int N = ARRAY_DIM,
    localparam int GROUPS = N / 2,
    localparam int ROW_W = (GROUPS > 1) ? $clog2(GROUPS) : 1,
    localparam int ADDR_W = SLOT_W + ROW_W
) (
    input logic i_clk,

    // Writes, one port per column pair
    input logic [GROUPS-1:0]                           i_wr_en,
    input logic [GROUPS-1:0][   ADDR_W-1:0]            i_wr_addr,
    input logic [     N-1:0][CHAIN_PAR-1:0][ACC_W-1:0] i_wr_data,

    // Reads of one row step across all columns
    input  logic                                        i_rd_en,
    input  logic [ADDR_W-1:0]                           i_rd_addr,
    output logic [     N-1:0][CHAIN_PAR-1:0][ACC_W-1:0] o_rd_data,
    output logic [     N-1:0]                           o_rd_corrected,
    output logic [     N-1:0]                           o_rd_uncorrectable
);

  localparam int CHECK_W = chw_secded_pkg::check_bits(ACC_W);
  localparam int DEPTH = HOLD_SLOTS << ROW_W;

  // One protected word per drain lane and row step
  // Lane (j, 0) holds row 2k and lane (j, 1) row 2k + 1 of row step k. Words of 32 bits keep
  // each RAM below the macro size.
  for (genvar j = 0; j < N; j++) begin : g_col
    logic [CHAIN_PAR-1:0] corrected;
    logic [CHAIN_PAR-1:0] uncorrectable;

    for (genvar p = 0; p < CHAIN_PAR; p++) begin : g_par
      logic [CHECK_W-1:0] wr_check;
      logic [  ACC_W-1:0] rd_word;
      logic [CHECK_W-1:0] rd_check;

      chw_secded_enc #(
          .DATA_W(ACC_W)
      ) u_enc (
          .i_data (i_wr_data[j][p]),
          .o_check(wr_check)
      );

      chw_ram_1r1w #(
          .WIDTH(ACC_W + CHECK_W),
          .DEPTH(DEPTH)
      ) u_ram (
          .i_clk  (i_clk),
          .i_we   (i_wr_en[j/2]),
          .i_waddr(i_wr_addr[j/2]),
          .i_wmask('1),
          .i_wdata({wr_check, i_wr_data[j][p]}),
          .i_re   (i_rd_en),
          .i_raddr(i_rd_addr),
          .o_rdata({rd_check, rd_word})
      );

      chw_secded_dec #(
          .DATA_W(ACC_W)
      ) u_dec (
          .i_data         (rd_word),
          .i_check        (rd_check),
          .o_data         (o_rd_data[j][p]),
          .o_corrected    (corrected[p]),
          .o_uncorrectable(uncorrectable[p])
      );
    end

    assign o_rd_corrected[j]     = |corrected;
    assign o_rd_uncorrectable[j] = |uncorrectable;
  end

endmodule
