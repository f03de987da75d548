// Pooling lane

module chw_post_pool (
    input logic i_clk,
    input logic i_adv,

    // Layer constants
    input logic i_pool_en,
    input logic i_average,
    input logic i_pool3,

    // Line buffer column, two rows, and its update
    input  logic        i_update,
    input  logic [15:0] i_rows,
    output logic [15:0] o_rows,

    // Stage 14 value and stage 18 result
    input  logic [7:0] i_value,
    output logic [7:0] o_value
);

  localparam int VERT_W = 10;
  localparam int WIN_W = 12;
  localparam int RECIP_SHIFT = 15;
  localparam logic [10:0] RECIP_18 = 11'd1821;

  logic signed [       7:0] row1;
  logic signed [       7:0] row2;
  logic signed [       7:0] value;
  logic signed [VERT_W-1:0] h1_r;
  logic signed [VERT_W-1:0] h2_r;
  logic signed [VERT_W-1:0] vert;
  logic signed [ WIN_W-1:0] window;

  logic signed [ WIN_W-1:0] win_s15;
  logic        [       7:0] y_s15;
  logic        [   WIN_W:0] twice_plus9_s16;
  logic        [       7:0] quarter_s16;
  logic                     neg_s16;
  logic        [       7:0] max_s16;
  logic        [       7:0] y_s16;
  logic        [       7:0] quot_s17;
  logic                     neg_s17;
  logic        [       7:0] max_s17;
  logic        [       7:0] y_s17;
  logic        [       7:0] out_s18;

  // Shift the column by one row
  assign value  = i_value;
  assign row1   = i_rows[7:0];
  assign row2   = i_rows[15:8];
  assign o_rows = {row1, value};

  // Reduce the column, then the window
  function automatic logic signed [VERT_W-1:0] max2(input logic signed [VERT_W-1:0] a,
                                                    input logic signed [VERT_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  always_comb begin
    logic signed [VERT_W-1:0] v0;
    logic signed [VERT_W-1:0] v1;
    logic signed [VERT_W-1:0] v2;
    v0 = VERT_W'(value);
    v1 = VERT_W'(row1);
    v2 = VERT_W'(row2);
    if (i_average) begin
      vert   = v0 + v1 + (i_pool3 ? v2 : '0);
      window = WIN_W'(vert) + WIN_W'(h1_r) + (i_pool3 ? WIN_W'(h2_r) : '0);
    end else begin
      vert   = max2(max2(v0, v1), i_pool3 ? v2 : v0);
      window = WIN_W'(max2(max2(vert, h1_r), i_pool3 ? h2_r : vert));
    end
  end

  // Shift the column history
  always_ff @(posedge i_clk) begin
    if (i_update) begin
      h2_r <= h1_r;
      h1_r <= vert;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_adv) begin
      win_s15 <= window;
      y_s15   <= i_value;
    end
  end

  // Take the magnitude, already offset for each divisor
  // The offsets are added to the window sum here, so that the stage after holds only the
  // reciprocal multiply. For a negative sum, ~x stands for -x - 1.
  logic [WIN_W:0] twice_plus9;
  logic [WIN_W:0] mag_plus2;
  always_comb begin
    if (win_s15[WIN_W-1]) begin
      twice_plus9 = {~win_s15, 1'b0} + (WIN_W + 1)'(11);
      mag_plus2   = {1'b0, ~win_s15} + (WIN_W + 1)'(3);
    end else begin
      twice_plus9 = {win_s15, 1'b0} + (WIN_W + 1)'(9);
      mag_plus2   = {1'b0, win_s15} + (WIN_W + 1)'(2);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_adv) begin
      twice_plus9_s16 <= twice_plus9;
      quarter_s16     <= 8'(mag_plus2 >> 2);
      neg_s16         <= win_s15[WIN_W-1];
      max_s16         <= win_s15[7:0];
      y_s16           <= y_s15;
    end
  end

  // Divide by 4 or 9, rounding half up on the magnitude
  logic [7:0] ninth;
  assign ninth = 8'((23'(twice_plus9_s16) * 23'(RECIP_18)) >> RECIP_SHIFT);

  always_ff @(posedge i_clk) begin
    if (i_adv) begin
      quot_s17 <= i_pool3 ? ninth : quarter_s16;
      neg_s17  <= neg_s16;
      max_s17  <= max_s16;
      y_s17    <= y_s16;
    end
  end

  // Restore the sign and select the result
  always_ff @(posedge i_clk) begin
    if (i_adv) begin
      if (!i_pool_en) begin
        out_s18 <= y_s17;
      end else if (!i_average) begin
        out_s18 <= max_s17;
      end else begin
        out_s18 <= neg_s17 ? -quot_s17 : quot_s17;
      end
    end
  end

  assign o_value = out_s18;

endmodule
