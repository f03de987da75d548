// Sequential multiply-add

module chw_post_mulseq #(
    parameter int A_W = 10,
    parameter int B_W = 20,
    localparam int COUNT_W = $clog2(A_W + 1)
) (
    input  logic           i_clk,
    input  logic           i_rst_n,
    input  logic           i_clear,
    input  logic           i_start,
    input  logic [B_W-1:0] i_init,
    input  logic [A_W-1:0] i_a0,
    input  logic [B_W-1:0] i_b0,
    input  logic [A_W-1:0] i_a1,
    input  logic [B_W-1:0] i_b1,
    output logic           o_busy,
    output logic           o_done,
    output logic [B_W-1:0] o_result
);

  logic               busy_r;
  logic               done_r;
  logic [COUNT_W-1:0] count_r;
  logic [    A_W-1:0] a0_r;
  logic [    A_W-1:0] a1_r;
  logic [    B_W-1:0] b0_r;
  logic [    B_W-1:0] b1_r;
  logic [    B_W-1:0] sum_r;
  logic [    B_W-1:0] term0;
  logic [    B_W-1:0] term1;

  // Select the partial products of this bit
  assign term0 = a0_r[0] ? b0_r : '0;
  assign term1 = a1_r[0] ? b1_r : '0;

  // Control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      busy_r  <= 1'b0;
      done_r  <= 1'b0;
      count_r <= '0;
    end else begin
      done_r <= 1'b0;
      if (i_start) begin
        busy_r  <= 1'b1;
        count_r <= COUNT_W'(A_W);
      end else if (busy_r) begin
        count_r <= count_r - 1'b1;
        if (count_r == COUNT_W'(1)) begin
          busy_r <= 1'b0;
          done_r <= 1'b1;
        end
      end
    end
  end

  // Shift and accumulate, low bit first
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      a0_r  <= i_a0;
      a1_r  <= i_a1;
      b0_r  <= i_b0;
      b1_r  <= i_b1;
      sum_r <= i_init;
    end else if (busy_r) begin
      a0_r  <= a0_r >> 1;
      a1_r  <= a1_r >> 1;
      b0_r  <= b0_r << 1;
      b1_r  <= b1_r << 1;
      sum_r <= sum_r + term0 + term1;
    end
  end

  assign o_busy   = busy_r;
  assign o_done   = done_r;
  assign o_result = sum_r;

`ifndef SYNTHESIS
  a_no_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r);
`endif

endmodule
