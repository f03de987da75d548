// Post-processing lanes and line buffer

module chw_post_lanes
  import chw_pkg::*;
#(
    parameter  int N     = ARRAY_DIM,
    parameter  int COLS  = 256,
    localparam int COL_W = $clog2(COLS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_adv,

    // Layer constants
    input logic        i_res_en,
    input logic [ 7:0] i_out_zp,
    input logic [ 7:0] i_clamp_lo,
    input logic [ 7:0] i_clamp_hi,
    input logic [31:0] i_res_mult,
    input logic [ 5:0] i_res_shift,
    input logic [ 7:0] i_res_zp,
    input logic        i_pool_en,
    input logic        i_average,
    input logic        i_pool3,

    // Stage operands of every lane
    input logic [N-1:0][ACC_W-1:0] i_acc,
    input logic [N-1:0][     31:0] i_bias,
    input logic [N-1:0][     31:0] i_mult,
    input logic [N-1:0][      5:0] i_shift,
    input logic [N-1:0][      7:0] i_res_bytes,

    // Line buffer read, at the read stage
    input logic             i_read,
    input logic [COL_W-1:0] i_read_col,
    input logic [    N-1:0] i_read_lanes,

    // Line buffer write, at the write stage
    input logic             i_write,
    input logic [COL_W-1:0] i_write_col,
    input logic [    N-1:0] i_write_lanes,

    // Raw sums and final results
    output logic [N-1:0][31:0] o_sums,
    output logic [N-1:0][ 7:0] o_results
);

  logic [N-1:0][ 7:0] values;
  logic [N-1:0][15:0] line_rows;
  logic [N-1:0][15:0] line_update;

  for (genvar p = 0; p < N; p++) begin : g_lane
    chw_post_lane u_lane (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_adv      (i_adv),
        .i_res_en   (i_res_en),
        .i_acc      (i_acc[p]),
        .i_bias     (i_bias[p]),
        .i_mult     (i_mult[p]),
        .i_shift    (i_shift[p]),
        .i_out_zp   (i_out_zp),
        .i_clamp_lo (i_clamp_lo),
        .i_clamp_hi (i_clamp_hi),
        .i_res_mult (i_res_mult),
        .i_res_shift(i_res_shift),
        .i_res_zp   (i_res_zp),
        .i_res_byte (i_res_bytes[p]),
        .o_sum      (o_sums[p]),
        .o_value    (values[p])
    );

    chw_post_pool u_pool (
        .i_clk    (i_clk),
        .i_adv    (i_adv),
        .i_pool_en(i_pool_en),
        .i_average(i_average),
        .i_pool3  (i_pool3),
        .i_update (i_write && i_write_lanes[p]),
        .i_rows   (line_rows[p]),
        .o_rows   (line_update[p]),
        .i_value  (values[p]),
        .o_value  (o_results[p])
    );

  end

  // Line buffer
  chw_post_line #(
      .N   (N),
      .COLS(COLS)
  ) u_line (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_adv        (i_adv),
      .i_read       (i_read),
      .i_read_col   (i_read_col),
      .i_read_lanes (i_read_lanes),
      .o_rows       (line_rows),
      .i_write      (i_write),
      .i_write_col  (i_write_col),
      .i_write_lanes(i_write_lanes),
      .i_rows       (line_update)
  );

`ifndef SYNTHESIS
  a_read_pooled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read |-> i_pool_en);
  a_write_pooled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write |-> i_pool_en);
`endif

endmodule
