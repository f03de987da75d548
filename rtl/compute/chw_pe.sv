// Processing element

module chw_pe
  import chw_pkg::*;
#(
    parameter bit ENABLE_INT4 = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Activation chain
    input  act_lane_t i_act,
    output act_lane_t o_act,

    // Weight chain
    input  logic [7:0] i_wgt,
    output logic [7:0] o_wgt,

    // Drain chain, in from the PE two rows down and out towards rows 0 and 1
    input  drain_lane_t i_drain,
    output drain_lane_t o_drain
);

  localparam int PROD_W = 16;

  // Operand hop registers
  operand_ctrl_t              ctrl_r;
  logic          [       7:0] act_r;
  logic          [       7:0] wgt_r;

  // Product stage
  logic signed   [PROD_W-1:0] prod_nxt;
  logic signed   [PROD_W-1:0] prod_r;
  logic                       prod_valid_r;
  logic                       prod_first_r;
  logic                       prod_last_r;

  // Accumulate stage
  logic          [ ACC_W-1:0] sum;
  logic          [ ACC_W-1:0] acc_r;
  logic                       drain_valid_r;
  logic          [ ACC_W-1:0] drain_data_r;

  // Register operands and flags
  // Copies of one output on different chains carry the same bytes and flags, so each hop is a
  // register that synthesis keeps apart. The operand bytes need no reset.
  chw_keep_reg #(
      .WIDTH($bits(operand_ctrl_t))
  ) u_ctrl_hop (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (i_act.ctrl),
      .o_q    (ctrl_r)
  );

  chw_keep_reg #(
      .WIDTH(8)
  ) u_act_hop (
      .i_clk  (i_clk),
      .i_rst_n(1'b1),
      .i_en   (1'b1),
      .i_d    (i_act.data),
      .o_q    (act_r)
  );

  chw_keep_reg #(
      .WIDTH(8)
  ) u_wgt_hop (
      .i_clk  (i_clk),
      .i_rst_n(1'b1),
      .i_en   (1'b1),
      .i_d    (i_wgt),
      .o_q    (wgt_r)
  );

  assign o_act.ctrl = ctrl_r;
  assign o_act.data = act_r;
  assign o_wgt      = wgt_r;

  // Multiply one byte pair or two nibble pairs
  always_comb begin
    logic signed [PROD_W-1:0] prod_int8;
    logic signed [PROD_W-1:0] prod_int4;
    prod_int8 = PROD_W'($signed(act_r) * $signed(wgt_r));
    prod_int4 = PROD_W'($signed(act_r[3:0]) * $signed(wgt_r[3:0])) +
        PROD_W'($signed(act_r[7:4]) * $signed(wgt_r[7:4]));
    prod_nxt = (ENABLE_INT4 && ctrl_r.int4) ? prod_int4 : prod_int8;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prod_valid_r <= 1'b0;
      prod_first_r <= 1'b0;
      prod_last_r  <= 1'b0;
    end else begin
      prod_valid_r <= ctrl_r.valid;
      prod_first_r <= ctrl_r.first;
      prod_last_r  <= ctrl_r.last;
    end
  end

  always_ff @(posedge i_clk) begin
    prod_r <= prod_nxt;
  end

  // Accumulate valid products
  assign sum = (prod_first_r ? '0 : acc_r) + ACC_W'(prod_r);

  always_ff @(posedge i_clk) begin
    if (prod_valid_r) begin
      acc_r <= sum;
    end
  end

  // Load the finished sum into the shadow, otherwise shift the drain chain
  // The shadow is this PE's stage of the drain chain. Last operands of consecutive tiles are at
  // least N cycles apart, so a load never lands on a result in transit.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_valid_r <= 1'b0;
    end else if (prod_valid_r && prod_last_r) begin
      drain_valid_r <= 1'b1;
    end else begin
      drain_valid_r <= i_drain.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (prod_valid_r && prod_last_r) begin
      drain_data_r <= sum;
    end else begin
      drain_data_r <= i_drain.data;
    end
  end

  assign o_drain.valid = drain_valid_r;
  assign o_drain.data  = drain_data_r;

`ifndef SYNTHESIS
  a_drain_no_overwrite :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (prod_valid_r && prod_last_r) |-> !i_drain.valid)
  else $error("shadow load overwrote a draining result");
`endif

endmodule
