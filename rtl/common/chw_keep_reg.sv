// Register that synthesis must not merge

module chw_keep_reg #(
  parameter int WIDTH = 8
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic             i_en,
  input  logic [WIDTH-1:0] i_d,
  output logic [WIDTH-1:0] o_q
);

  // Keep each instance distinct. Redundant copies are fed identical data, and a merged register would be a shared point of failure.
  (* keep = "true", dont_touch = "true" *) logic [WIDTH-1:0] q_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_r <= '0;
    end else if (i_en) begin
      q_r <= i_d;
    end
  end

  assign o_q = q_r;

endmodule
