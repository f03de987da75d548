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
    input logic i_rst_n,

    // Writes, one port per column pair
    input logic [GROUPS-1:0]                           i_wr_en,
    input logic [GROUPS-1:0][   ADDR_W-1:0]            i_wr_addr,
    input logic [     N-1:0][CHAIN_PAR-1:0][ACC_W-1:0] i_wr_data,

    // Reads of one row step across all columns
    input  logic [N/4-1:0]                           i_rd_en,
    input  logic [N/4-1:0][   ADDR_W-1:0]            i_rd_addr,
    output logic [  N-1:0][CHAIN_PAR-1:0][ACC_W-1:0] o_rd_data,
    output logic [  N-1:0]                           o_rd_corrected,
    output logic [  N-1:0]                           o_rd_uncorrectable
);

  localparam int CHECK_W = chw_secded_pkg::check_bits(ACC_W);
  localparam int CODE_W = ACC_W + CHECK_W;
  localparam int DEPTH = HOLD_SLOTS << ROW_W;
  localparam int PAIR_COLS = 2;
  localparam int BANK_COLS = 2 * PAIR_COLS;
  localparam int BANKS = N / BANK_COLS;
  localparam int PAIR_WORDS = PAIR_COLS * CHAIN_PAR;
  localparam int BANK_WORDS = BANK_COLS * CHAIN_PAR;
  localparam int BANK_W = BANK_WORDS * CODE_W;

  // Encode every drain lane
  logic [N-1:0][CHAIN_PAR-1:0][CODE_W-1:0] wr_code;
  logic [N-1:0][CHAIN_PAR-1:0][CODE_W-1:0] rd_code;

  for (genvar j = 0; j < N; j++) begin : g_encode
    for (genvar p = 0; p < CHAIN_PAR; p++) begin : g_par
      logic [CHECK_W-1:0] check;

      chw_secded_enc #(
          .DATA_W(ACC_W)
      ) u_enc (
          .i_data (i_wr_data[j][p]),
          .o_check(check)
      );

      assign wr_code[j][p] = {check, i_wr_data[j][p]};
    end
  end

  // One RAM per two column pairs
  // Column pair g writes row step k in cycle 2k + g of its tile, so pairs 2b and 2b + 1 write the
  // same word in consecutive cycles and never together. The write mask keeps the other pair's
  // half. Pairs of one parity write different row steps in one cycle and need RAMs of their own.
  // Take the address of pair 2b for both writes. The fill holds each address for the cycle after
  // its write and tiles come at least N cycles apart, so pair 2b still shows row step k when pair
  // 2b + 1 writes it. A select between the two addresses could glitch on the macro's address pins,
  // which the equivalence checker refuses.
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    localparam int EVEN = 2 * b;
    localparam int ODD = 2 * b + 1;

    logic              we;
    logic [ADDR_W-1:0] waddr;
    logic [BANK_W-1:0] wmask;
    logic [BANK_W-1:0] wdata;
    logic [BANK_W-1:0] rdata;

    assign we    = i_wr_en[EVEN] || i_wr_en[ODD];
    assign waddr = i_wr_addr[EVEN];
    assign wmask = {{(BANK_W / 2) {i_wr_en[ODD]}}, {(BANK_W / 2) {i_wr_en[EVEN]}}};
    assign wdata = wr_code[b*BANK_COLS+:BANK_COLS];

    chw_ram_1r1w #(
        .WIDTH(BANK_W),
        .DEPTH(DEPTH)
    ) u_ram (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_we   (we),
        .i_waddr(waddr),
        .i_wmask(wmask),
        .i_wdata(wdata),
        .i_re   (i_rd_en[b]),
        .i_raddr(i_rd_addr[b]),
        .o_rdata(rdata)
    );

    assign rd_code[b*BANK_COLS+:BANK_COLS] = rdata;
  end

  // Decode and correct every lane
  for (genvar j = 0; j < N; j++) begin : g_decode
    logic [CHAIN_PAR-1:0] corrected;
    logic [CHAIN_PAR-1:0] uncorrectable;

    for (genvar p = 0; p < CHAIN_PAR; p++) begin : g_par
      chw_secded_dec #(
          .DATA_W(ACC_W)
      ) u_dec (
          .i_data         (rd_code[j][p][ACC_W-1:0]),
          .i_check        (rd_code[j][p][CODE_W-1:ACC_W]),
          .o_data         (o_rd_data[j][p]),
          .o_corrected    (corrected[p]),
          .o_uncorrectable(uncorrectable[p])
      );
    end

    assign o_rd_corrected[j]     = |corrected;
    assign o_rd_uncorrectable[j] = |uncorrectable;
  end

`ifndef SYNTHESIS
  a_banks_whole :
  assert property (@(posedge i_clk) (N % BANK_COLS == 0) && (BANK_W / 2 == PAIR_WORDS * CODE_W));

  for (genvar b = 0; b < BANKS; b++) begin : g_bank_check
    a_pairs_apart :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_wr_en[2*b] && i_wr_en[2*b+1]))
    else $error("both column pairs of a hold buffer RAM written in one cycle");
    a_pairs_one_address :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_en[2*b+1] |-> (i_wr_addr[2*b+1] == i_wr_addr[2*b]))
    else $error("column pairs of a hold buffer RAM write one row step at two addresses");
  end
`endif

endmodule
