// Processing element

module chw_pe
  import chw_pkg::*;
#(
    parameter bit ENABLE_INT4 = 1'b1,
    parameter bit DRAIN_TAIL  = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Self-test controls
    input logic i_clear,
    input logic i_test,

    // Activation chain
    input  act_lane_t i_act,
    output act_lane_t o_act,

    // Weight chain
    input  logic [7:0] i_wgt,
    output logic [7:0] o_wgt,

    // Drain chain, in from the PE two rows down and out towards rows 0 and 1
    // The last PE of a chain takes no drain input.
    /* verilator lint_off UNUSEDSIGNAL */
    input  drain_lane_t i_drain,
    /* verilator lint_on UNUSEDSIGNAL */
    output drain_lane_t o_drain
);

  localparam int PROD_W = 16;

  // Operand hop registers
  operand_ctrl_t              ctrl_r;
  logic          [       7:0] act_r;
  logic          [       7:0] wgt_r;

  // Product stage
  // Keep the INT8 product as one wire, so that the INT4 flag selects only after the multiplier.
  // Synthesis otherwise folds the flag into the partial products, and the flag with its fan-out
  // tree then starts the longest path through the adder tree.
  (* keep = "true" *)
  logic signed   [PROD_W-1:0] prod_int8;
  logic signed   [PROD_W-1:0] prod_int4;
  logic signed   [PROD_W-1:0] prod_nxt;
  logic signed   [PROD_W-1:0] prod_r;
  logic                       prod_valid_r;
  logic                       prod_first_r;
  logic                       prod_last_r;

  // Accumulate stage
  logic          [ ACC_W-1:0] sum_acc;
  logic          [ ACC_W-1:0] sum_first;
  logic          [ ACC_W-1:0] sum;
  logic          [ ACC_W-1:0] acc_r;
  logic                       drain_valid_r;
  logic          [ ACC_W-1:0] drain_data_r;
  drain_lane_t                drain_in;

  // Register operands and flags
  // Copies of one output on different chains carry the same bytes and flags, so each hop is a
  // register that synthesis keeps apart. The operand bytes need no reset. A clear drops the
  // flags in flight, so that no operand of an abandoned self-test reaches a later tile.
  chw_keep_reg #(
      .WIDTH($bits(operand_ctrl_t))
  ) u_ctrl_hop (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (i_clear ? '0 : i_act.ctrl),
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

  // Multiply one byte pair and two nibble pairs
  always_comb begin
    prod_int8 = PROD_W'($signed(act_r) * $signed(wgt_r));
    prod_int4 = PROD_W'($signed(act_r[3:0]) * $signed(wgt_r[3:0])) +
        PROD_W'($signed(act_r[7:4]) * $signed(wgt_r[7:4]));
  end

  // Select the product of the operand's format
  assign prod_nxt = (ENABLE_INT4 && ctrl_r.int4) ? prod_int4 : prod_int8;

  // Empty the product stage and the shadow on a clear
  // Only the flags and valid bits are cleared. Every tile starts from its first operand and a
  // drained value counts only with its valid bit, so the data left behind is never read.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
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

  // Add the product to the accumulator, or start a tile from the product alone
  // The first-flag select follows the adder, so that the flag's fan-out stays off the carry
  // path. In a self-test the upper half of a tile's first sum also takes the byte-swapped
  // product by exclusive or, so that a short tile drives accumulator bits 16 to 31 both ways.
  // Outside a pass i_test is low.
  assign sum_acc = acc_r + ACC_W'(prod_r);

  always_comb begin
    sum_first = ACC_W'(prod_r);
    sum_first[ACC_W-1:ACC_W-PROD_W] = sum_first[ACC_W-1:ACC_W-PROD_W]
        ^ ({prod_r[7:0], prod_r[15:8]} & {PROD_W{i_test}});
  end

  assign sum = prod_first_r ? sum_first : sum_acc;

  // Accumulate valid products
  always_ff @(posedge i_clk) begin
    if (prod_valid_r) begin
      acc_r <= sum;
    end
  end

  // Shift in zero at the far end of a drain chain
  assign drain_in = DRAIN_TAIL ? '0 : i_drain;

  // Load the finished sum into the shadow, otherwise shift the drain chain
  // The shadow is this PE's stage of the drain chain. Last operands of consecutive tiles are at
  // least N cycles apart, so a load never lands on a result in transit.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      drain_valid_r <= 1'b0;
    end else if (prod_valid_r && prod_last_r) begin
      drain_valid_r <= 1'b1;
    end else begin
      drain_valid_r <= drain_in.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (prod_valid_r && prod_last_r) begin
      drain_data_r <= sum;
    end else begin
      drain_data_r <= drain_in.data;
    end
  end

  assign o_drain.valid = drain_valid_r;
  assign o_drain.data  = drain_data_r;

`ifndef SYNTHESIS
  a_drain_no_overwrite :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (prod_valid_r && prod_last_r) |-> !drain_in.valid)
  else $error("shadow load overwrote a draining result");
  a_preload_only_in_test :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_test && prod_first_r |-> sum == ACC_W'(prod_r))
  else $error("accumulator preloaded outside a self-test");
  a_clear_empties :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_clear |=> ctrl_r == '0 && !prod_valid_r && !prod_first_r && !prod_last_r && !drain_valid_r)
  else $error("clear left state in the PE");
`endif

endmodule
