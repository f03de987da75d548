// Chain lane byte register and skew line

module chw_feed_chain #(
    parameter int WIDTH = 9,
    parameter int DELAY = 0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_flush,
    input  logic [WIDTH-1:0] i_lane,
    output logic [WIDTH-1:0] o_lane,
    output logic             o_parity_error
);

  logic             clear_n;
  logic [WIDTH-1:0] stage   [DELAY+1];

  // Clear the whole line on flush
  assign clear_n = i_rst_n && !i_flush;

  // Byte register
  chw_keep_reg #(
      .WIDTH(WIDTH)
  ) u_byte (
      .i_clk  (i_clk),
      .i_rst_n(clear_n),
      .i_en   (1'b1),
      .i_d    (i_lane),
      .o_q    (stage[0])
  );

  // Skew stages
  for (genvar s = 1; s <= DELAY; s++) begin : g_skew
    chw_keep_reg #(
        .WIDTH(WIDTH)
    ) u_skew (
        .i_clk  (i_clk),
        .i_rst_n(clear_n),
        .i_en   (1'b1),
        .i_d    (stage[s-1]),
        .o_q    (stage[s])
    );
  end

  assign o_lane = stage[DELAY];

  // Check data bits 7:0 against the parity bit above them
  assign o_parity_error = ^o_lane[8:0];

`ifndef SYNTHESIS
  initial begin
    assert (WIDTH >= 9)
    else $error("chain lane must hold a byte and its parity");
  end
`endif

endmodule
