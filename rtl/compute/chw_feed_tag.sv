// Tile tag return after the skew lines

module chw_feed_tag
  import chw_pkg::*;
#(
    parameter int N = ARRAY_DIM
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // Operand entering the chain lanes
    input logic i_operand_valid,
    input logic i_operand_last,

    // Tag of a tile whose last operand is being fed
    input logic      i_push,
    input tile_tag_t i_push_tag,

    // Lane parity checks
    input logic [N-1:0][CHAIN_PAR-1:0] i_act_parity_error,
    input logic [N-1:0][CHAIN_PAR-1:0] i_wgt_parity_error,

    // Map copy disagreement, one cycle after the cycle it steered
    input logic i_map_corrected,

    output logic      o_tag_valid,
    output tile_tag_t o_tag,
    output logic      o_idle
);

  localparam int SKEW_MAX = (N - 1) / 2;
  localparam int TAG_QUEUE = 2;
  localparam int COUNT_W = $clog2(SKEW_MAX + 4);

  logic      [             SKEW_MAX:0] skew_error;
  logic      [             SKEW_MAX:0] align_r;
  logic                                align_out;
  logic      [           SKEW_MAX+1:0] marker_r;
  logic                                tile_error_r;
  logic                                room;
  logic      [$clog2(TAG_QUEUE+1)-1:0] count;
  logic                                head_valid;
  tile_tag_t                           head;
  logic                                pop;
  logic                                tag_valid_r;
  tile_tag_t                           tag_r;
  logic      [            COUNT_W-1:0] busy_count_r;

  // Gather lane parity errors by skew depth
  // A map copy disagreement counts as an error on every lane, and also on the operands that
  // left the lanes in the cycle before, because the pulse comes one cycle after the cycle that
  // the wrong copy steered.
  always_comb begin
    skew_error = {(SKEW_MAX + 1) {i_map_corrected}};
    for (int i = 0; i < N; i++) begin
      skew_error[i/2] = skew_error[i/2] || (|i_act_parity_error[i]) || (|i_wgt_parity_error[i]);
    end
  end

  assign align_out = align_r[SKEW_MAX] || i_map_corrected;

  // Undo the skew so that each error lines up with its operand
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      align_r      <= '0;
      marker_r     <= '0;
      tile_error_r <= 1'b0;
    end else begin
      align_r[0] <= skew_error[0];
      for (int d = 1; d <= SKEW_MAX; d++) begin
        align_r[d] <= align_r[d-1] || skew_error[d];
      end
      marker_r <= {marker_r[SKEW_MAX:0], i_operand_valid && i_operand_last};
      if (marker_r[SKEW_MAX+1]) begin
        tile_error_r <= 1'b0;
      end else begin
        tile_error_r <= tile_error_r || align_out;
      end
    end
  end

  // Tags of tiles whose last operand is in the skew lines
  assign pop = marker_r[SKEW_MAX+1];

  chw_fifo #(
      .WIDTH($bits(tile_tag_t)),
      .DEPTH(TAG_QUEUE)
  ) u_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(i_push),
      .o_push_ready(room),
      .i_push_data (i_push_tag),
      .o_pop_valid (head_valid),
      .i_pop_ready (pop),
      .o_pop_data  (head),
      .o_count     (count)
  );

  // Send the tag once the last operand has left the longest skew line
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_valid_r <= 1'b0;
    end else begin
      tag_valid_r <= pop && head_valid && !i_flush;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pop) begin
      tag_r              <= head;
      tag_r.parity_error <= head.parity_error || tile_error_r || align_out;
    end
  end

  assign o_tag_valid = tag_valid_r;
  assign o_tag       = tag_r;

  // Count down the cycles an operand needs to leave the skew lines
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      busy_count_r <= '0;
    end else if (i_operand_valid) begin
      busy_count_r <= COUNT_W'(SKEW_MAX + 3);
    end else if (busy_count_r != '0) begin
      busy_count_r <= busy_count_r - 1'b1;
    end
  end

  assign o_idle = (busy_count_r == '0) && !head_valid && (marker_r == '0) && !tag_valid_r;

`ifndef SYNTHESIS
  a_tag_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> (room || pop));
  a_tag_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(count) <= TAG_QUEUE);
  a_tag_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) pop |-> head_valid);
`endif

endmodule
