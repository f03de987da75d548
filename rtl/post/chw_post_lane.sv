// Requantizer lane

module chw_post_lane
  import chw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_adv,
    input logic i_res_en,

    // Stage 0 operands
    input logic [ACC_W-1:0] i_acc,
    input logic [     31:0] i_bias,
    input logic [     31:0] i_mult,

    // Stage 4 shift, registered with the stage 5 product
    input logic [5:0] i_shift,

    // Layer constants
    input logic [ 7:0] i_out_zp,
    input logic [ 7:0] i_clamp_lo,
    input logic [ 7:0] i_clamp_hi,
    input logic [31:0] i_res_mult,
    input logic [ 5:0] i_res_shift,
    input logic [ 7:0] i_res_zp,

    // Stage 9 residual byte
    input logic [7:0] i_res_byte,

    output logic [31:0] o_sum,
    output logic [ 7:0] o_value
);

  localparam logic signed [31:0] MAX32 = 32'sh7fff_ffff;
  localparam logic signed [31:0] MIN32 = 32'sh8000_0000;
  localparam int RES_PROD_W = 41;

  // Stage registers
  logic signed [          31:0] sum_s1;
  logic signed [          31:0] mult_s1;
  logic        [           3:0] sum_sign_s1;
  logic        [           3:0] mult_sign_s1;
  logic signed [          16:0] part_s2      [4][4];
  logic        [          31:0] ll_s3;
  logic signed [          32:0] lh_s3;
  logic signed [          32:0] hl_s3;
  logic signed [          31:0] hh_s3;
  logic        [          33:0] lo_s4;
  logic signed [          31:0] hi_s4;
  logic signed [          63:0] prod_s5;
  logic        [           5:0] shift_s5;
  logic        [          31:0] quot_s6;
  logic                         inc_s6;
  logic                         over_s6;
  logic                         under_s6;
  logic signed [          31:0] q_s7;
  logic signed [           8:0] diff_s10;
  logic signed [          31:0] v_s8;
  logic signed [RES_PROD_W-1:0] rprod_s11;
  logic signed [          31:0] v_s9;
  logic signed [          31:0] v_s10;
  logic signed [          31:0] v_s11;
  logic signed [          31:0] v_s12;
  logic        [          31:0] rquot_s12;
  logic                         rinc_s12;
  logic                         rover_s12;
  logic                         runder_s12;
  logic signed [          31:0] w_s13;
  logic signed [           7:0] y_s14;

  // Saturate a 33-bit sum to 32 bits
  function automatic logic signed [31:0] sat33(input logic signed [32:0] x);
    if (x[32] != x[31]) begin
      return x[32] ? MIN32 : MAX32;
    end
    return x[31:0];
  endfunction

  // Add bias with saturation
  logic signed [32:0] bias_sum;
  logic signed [31:0] sum_sat;
  assign bias_sum = {i_acc[ACC_W-1], i_acc} + {i_bias[31], i_bias};
  assign sum_sat  = sat33(bias_sum);

  always_ff @(posedge i_clk) begin
    if (i_adv) begin
      sum_s1  <= sum_sat;
      mult_s1 <= i_mult;
    end
  end

  // Copy each operand's sign bit once per product that it extends
  // A sign bit drives both top bits of its byte in four products, and one register driving all
  // of them left the slowest path of the lane. Synthesis must keep the copies apart.
  for (genvar k = 0; k < 4; k++) begin : g_sign
    chw_keep_reg #(
        .WIDTH(2)
    ) u_sign (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (i_adv),
        .i_d    ({sum_sat[31], i_mult[31]}),
        .o_q    ({sum_sign_s1[k], mult_sign_s1[k]})
    );
  end

  // Form sixteen 8x8 partial products
  // A 16x8 product leaves too little of the period for the register setup. Each byte is widened
  // to nine signed bits, signed for the top byte of an operand, so every product fits 17 bits.
  logic signed [8:0] a_byte[4][4];
  logic signed [8:0] b_byte[4][4];
  always_comb begin
    for (int i = 0; i < 4; i++) begin
      for (int j = 0; j < 4; j++) begin
        a_byte[i][j] = {1'b0, sum_s1[8*i+:8]};
        b_byte[i][j] = {1'b0, mult_s1[8*j+:8]};
      end
    end
    for (int k = 0; k < 4; k++) begin
      a_byte[3][k] = {{2{sum_sign_s1[k]}}, sum_s1[30:24]};
      b_byte[k][3] = {{2{mult_sign_s1[k]}}, mult_s1[30:24]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_adv) begin
      for (int i = 0; i < 4; i++) begin
        for (int j = 0; j < 4; j++) begin
          part_s2[i][j] <= 17'(a_byte[i][j] * b_byte[i][j]);
        end
      end
    end
  end

  // Join the byte products into four 16x16 products
  // The low product bytes of each pair start at byte i of the sum and byte j of the multiplier.
  function automatic logic signed [33:0] join16(input int i, input int j);
    return 34'(part_s2[i][j]) + (34'(part_s2[i][j+1]) <<< 8) + (34'(part_s2[i+1][j]) <<< 8)
        + (34'(part_s2[i+1][j+1]) <<< 16);
  endfunction

  always_ff @(posedge i_clk) begin
    if (i_adv) begin
      ll_s3 <= 32'(join16(0, 0));
      lh_s3 <= 33'(join16(0, 2));
      hl_s3 <= 33'(join16(2, 0));
      hh_s3 <= 32'(join16(2, 2));
    end
  end

  // Add the cross products into both halves
  always_ff @(posedge i_clk) begin
    if (i_adv) begin
      lo_s4 <= {2'b00, ll_s3} + {2'b00, lh_s3[15:0], 16'h0000} + {2'b00, hl_s3[15:0], 16'h0000};
      hi_s4 <= hh_s3 + 32'(signed'(lh_s3[32:16])) + 32'(signed'(hl_s3[32:16]));
    end
  end

  // Propagate the low carry
  always_ff @(posedge i_clk) begin
    if (i_adv) begin
      prod_s5  <= {hi_s4 + 32'(lo_s4[33:32]), lo_s4[31:0]};
      shift_s5 <= i_shift;
    end
  end

  // Shift right and find the rounding increment
  logic signed [63:0] prod_shifted;
  logic        [63:0] half;
  logic               round_bit;
  logic               sticky;
  assign prod_shifted = prod_s5 >>> shift_s5;
  assign half         = (shift_s5 == 6'd0) ? 64'd0 : (64'd1 << (shift_s5 - 6'd1));
  assign round_bit    = |(prod_s5 & half);
  assign sticky       = |(prod_s5 & (half - 64'd1));

  always_ff @(posedge i_clk) begin
    if (i_adv) begin
      quot_s6  <= prod_shifted[31:0];
      inc_s6   <= round_bit && (!prod_s5[63] || sticky);
      over_s6  <= !prod_shifted[63] && (prod_shifted[62:31] != '0);
      under_s6 <= prod_shifted[63] && (prod_shifted[62:31] != '1);
    end
  end

  // Round and saturate
  always_ff @(posedge i_clk) begin
    if (i_adv) begin
      if (under_s6) begin
        q_s7 <= MIN32;
      end else if (over_s6 || (inc_s6 && quot_s6 == MAX32)) begin
        q_s7 <= MAX32;
      end else begin
        q_s7 <= quot_s6 + 32'(inc_s6);
      end
    end
  end

  // Add the output zero point
  always_ff @(posedge i_clk) begin
    if (i_adv) begin
      v_s8 <= sat33({q_s7[31], q_s7} + 33'(signed'(i_out_zp)));
    end
  end

  // Hold the value until the residual term is ready. The residual byte is taken three stages
  // after the output zero point, which leaves time for its read to return without a stall.
  always_ff @(posedge i_clk) begin
    if (i_adv) begin
      v_s9  <= v_s8;
      v_s10 <= v_s9;
      v_s11 <= v_s10;
    end
  end

  // Remove the residual zero point and scale
  always_ff @(posedge i_clk) begin
    if (i_adv) begin
      diff_s10  <= {i_res_byte[7], i_res_byte} - {i_res_zp[7], i_res_zp};
      rprod_s11 <= diff_s10 * signed'(i_res_mult);
    end
  end

  // Shift the residual product
  logic signed [RES_PROD_W-1:0] rprod_shifted;
  logic        [RES_PROD_W-1:0] rhalf;
  assign rprod_shifted = rprod_s11 >>> i_res_shift;
  assign rhalf = (i_res_shift == 6'd0) ? '0 : (RES_PROD_W'(1) << (i_res_shift - 6'd1));

  // Shifts past the product width round every value to zero
  logic rzero;
  assign rzero = (32'(i_res_shift) >= RES_PROD_W);

  always_ff @(posedge i_clk) begin
    if (i_adv) begin
      v_s12 <= v_s11;
      rquot_s12 <= rzero ? '0 : rprod_shifted[31:0];
      rinc_s12   <= !rzero && |(rprod_s11 & rhalf) && (!rprod_s11[RES_PROD_W-1] || |(rprod_s11 & (rhalf - 1'b1)));
      rover_s12 <= !rzero && !rprod_shifted[RES_PROD_W-1] && (rprod_shifted[RES_PROD_W-2:31] != '0);
      runder_s12 <= !rzero && rprod_shifted[RES_PROD_W-1] && (rprod_shifted[RES_PROD_W-2:31] != '1);
    end
  end

  // Add the residual term with saturation
  logic signed [31:0] rterm;
  logic               rcarry;
  logic signed [32:0] res_sum;
  always_comb begin
    rterm  = rquot_s12;
    rcarry = rinc_s12 && (rquot_s12 != MAX32);
    if (rover_s12) begin
      rterm  = MAX32;
      rcarry = 1'b0;
    end else if (runder_s12) begin
      rterm  = MIN32;
      rcarry = 1'b0;
    end
    if (!i_res_en) begin
      rterm  = '0;
      rcarry = 1'b0;
    end
  end
  assign res_sum = {v_s12[31], v_s12} + {rterm[31], rterm} + 33'(rcarry);

  always_ff @(posedge i_clk) begin
    if (i_adv) begin
      w_s13 <= sat33(res_sum);
    end
  end

  // Clamp to the combined output range, whose low bound never exceeds the high one
  logic signed [31:0] lo_ext;
  logic signed [31:0] hi_ext;
  assign lo_ext = 32'(signed'(i_clamp_lo));
  assign hi_ext = 32'(signed'(i_clamp_hi));

  always_ff @(posedge i_clk) begin
    if (i_adv) begin
      if (w_s13 > hi_ext) begin
        y_s14 <= i_clamp_hi;
      end else if (w_s13 < lo_ext) begin
        y_s14 <= i_clamp_lo;
      end else begin
        y_s14 <= w_s13[7:0];
      end
    end
  end

  assign o_sum   = sum_s1;
  assign o_value = y_s14;

`ifndef SYNTHESIS
  a_sign_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_adv |=> sum_sign_s1 === {4{sum_s1[31]}} && mult_sign_s1 === {4{mult_s1[31]}});
`endif

endmodule
