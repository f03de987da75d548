// Pooling line buffer

module chw_post_line
  import chw_pkg::*;
#(
    parameter  int N     = ARRAY_DIM,
    parameter  int COLS  = 256,
    localparam int COL_W = $clog2(COLS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_adv,

    // Read stage
    input  logic                   i_read,
    input  logic [COL_W-1:0]       i_read_col,
    input  logic [    N-1:0]       i_read_lanes,
    output logic [    N-1:0][15:0] o_rows,

    // Write stage and the stage ahead of it
    input logic [    N-1:0]       i_next_lanes,
    input logic                   i_write,
    input logic [COL_W-1:0]       i_write_col,
    input logic [    N-1:0]       i_write_lanes,
    input logic [    N-1:0][15:0] i_rows
);

  localparam int ROT_STEPS = (N >= 4) ? 4 : 1;
  localparam int ROT_STEP = N / ROT_STEPS;

  logic [N-1:0][15:0] line_mask;
  logic [N-1:0]       line_lanes;

  // Line buffer of two rows per column, one RAM per quarter of the lanes
  // Only the band's lanes are written, so that a band split later into sub-bands keeps the
  // state of the other lanes. Sub-bands start on quarter boundaries, and the last pixel of one
  // sub-band can write the column that the first pixel of the next reads in the same cycle. Each
  // quarter is therefore read and written only for its own lanes, so that the read never meets
  // the write of the same word.
  for (genvar q = 0; q < ROT_STEPS; q++) begin : g_line
    logic                write_quarter;
    logic                read_quarter;
    logic [ROT_STEP-1:0] lanes_next;

    // Copy the write stage's lane mask for the macros' mask pins alone
    // Each lane's bit drives sixteen mask pins, which must not load the lane's own logic. While
    // the pipeline stalls, the copy reloads the write stage's mask, which holds the same bits,
    // instead of its own output, because a hold loop through the loaded pins is too slow.
    assign lanes_next = i_adv ? i_next_lanes[q*ROT_STEP+:ROT_STEP] :
        i_write_lanes[q*ROT_STEP+:ROT_STEP];

    chw_keep_reg #(
        .WIDTH(ROT_STEP)
    ) u_lanes (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (1'b1),
        .i_d    (lanes_next),
        .o_q    (line_lanes[q*ROT_STEP+:ROT_STEP])
    );

    for (genvar l = 0; l < ROT_STEP; l++) begin : g_lane_mask
      assign line_mask[q*ROT_STEP+l] = {16{line_lanes[q*ROT_STEP+l]}};
    end

    assign write_quarter = i_write && (|i_write_lanes[q*ROT_STEP+:ROT_STEP]);
    assign read_quarter  = i_read && (|i_read_lanes[q*ROT_STEP+:ROT_STEP]);

    chw_ram_1r1w #(
        .WIDTH(ROT_STEP * 16),
        .DEPTH(COLS)
    ) u_line (
        .i_clk  (i_clk),
        .i_we   (write_quarter),
        .i_waddr(i_write_col),
        .i_wmask(line_mask[q*ROT_STEP+:ROT_STEP]),
        .i_wdata(i_rows[q*ROT_STEP+:ROT_STEP]),
        .i_re   (read_quarter),
        .i_raddr(i_read_col),
        .o_rdata(o_rows[q*ROT_STEP+:ROT_STEP])
    );
  end

`ifndef SYNTHESIS
  a_mask_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write |-> line_lanes == i_write_lanes);
`endif

endmodule
