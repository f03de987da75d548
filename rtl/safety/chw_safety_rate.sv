// Fault level from the recent mismatch rate

module chw_safety_rate
  import chw_pkg::*;
  import chw_safety_pkg::*;
#(
    parameter bit ENABLE_TRIPLE = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Window and thresholds
    input logic [31:0] i_window,
    input logic [15:0] i_threshold,
    input logic        i_restart,

    // Mismatched tiles
    input logic i_fault,

    output mode_e o_level
);

  localparam int COUNT_W = 8;

  logic  [       31:0] left_r;
  logic  [COUNT_W-1:0] count_r;
  logic  [COUNT_W-1:0] count_nxt;
  logic  [        7:0] dual_at;
  logic  [        7:0] triple_at;
  logic                window_end;
  mode_e               reached;
  mode_e               window_level_r;
  mode_e               level_r;

  assign dual_at   = i_threshold[7:0];
  assign triple_at = i_threshold[15:8];

  // Count mismatched tiles in the window, saturating
  assign count_nxt = (i_fault && (count_r != '1)) ? count_r + 1'b1 : count_r;

  // Find the highest threshold that the count has reached
  always_comb begin
    reached = MODE_PERF;
    if ((dual_at != '0) && (count_nxt >= dual_at)) begin
      reached = MODE_DUAL;
    end
    if ((triple_at != '0) && (count_nxt >= triple_at)) begin
      reached = ENABLE_TRIPLE ? MODE_TRIPLE : MODE_DUAL;
    end
  end

  // End a window in its last cycle, counting down from its length
  assign window_end = (left_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      left_r         <= FAULT_WINDOW_RESET - 1'b1;
      count_r        <= '0;
      window_level_r <= MODE_PERF;
      level_r        <= MODE_PERF;
    end else if (i_window == '0) begin
      left_r         <= '0;
      count_r        <= '0;
      window_level_r <= MODE_PERF;
      level_r        <= MODE_PERF;
    end else if (i_restart) begin
      left_r         <= i_window - 1'b1;
      count_r        <= '0;
      window_level_r <= MODE_PERF;
    end else if (window_end) begin
      left_r         <= i_window - 1'b1;
      count_r        <= '0;
      window_level_r <= MODE_PERF;
      level_r        <= mode_max(window_level_r, reached);
    end else begin
      left_r         <= left_r - 1'b1;
      count_r        <= count_nxt;
      window_level_r <= mode_max(window_level_r, reached);
      level_r        <= mode_max(level_r, reached);
    end
  end

  assign o_level = level_r;

`ifndef SYNTHESIS
  a_level_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (level_r != 2'd3) && (ENABLE_TRIPLE || level_r != MODE_TRIPLE));
  a_level_covers_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) level_r >= window_level_r);
  a_count_resets :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) window_end |=> count_r == '0);
`endif

endmodule
