// Post-processing writer tap

module chw_post_tap
  import chw_pkg::*;
#(
    parameter  int N        = ARRAY_DIM,
    localparam int WR_LANES = SPAD_POST_WR_LANES,
    localparam int GROUPS   = (N + 7) / 8,
    localparam int USE_W    = WR_LANES * GROUPS,
    localparam int GROUP_W  = (GROUPS > 1) ? $clog2(GROUPS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,
    input logic i_adv,

    // Output format
    input logic i_int4,
    input logic i_int32,

    // Raw pixel at stage 0 and written pixel a stage ahead of the last
    input logic         i_raw_valid,
    input logic [N-1:0] i_raw_mask,
    input logic         i_tap_valid,
    input logic [N-1:0] i_tap_mask,

    // Pixel at the writer, for the checks only
    input logic         i_writer_valid,
    input logic [N-1:0] i_writer_mask,

    // Writer's view of its pixel
    output logic                o_valid,
    output logic [   USE_W-1:0] o_used,
    output logic [WR_LANES-1:0] o_first_used,
    output logic                o_first_last,
    output logic [ GROUP_W-1:0] o_group_first,
    output logic [ GROUP_W-1:0] o_group_final,

    // Writer's view in the next cycle, for its stall
    output logic                o_valid_nxt,
    output logic [WR_LANES-1:0] o_first_used_nxt,
    output logic                o_first_last_nxt
);

  logic [   USE_W-1:0] used_raw;
  logic [   USE_W-1:0] used_tap;
  logic [WR_LANES-1:0] first_used;
  logic [ GROUP_W-1:0] group_first;
  logic [ GROUP_W-1:0] group_final;
  logic                valid_nxt;
  logic [WR_LANES-1:0] first_used_nxt;
  logic                first_last_nxt;
  logic                valid_r;
  logic [   USE_W-1:0] used_r;
  logic [WR_LANES-1:0] first_used_r;
  logic                first_last_r;
  logic [ GROUP_W-1:0] group_first_r;
  logic [ GROUP_W-1:0] group_final_r;

  // Mark the written words of a pixel, for a raw pixel per group of eight positions
  function automatic logic [USE_W-1:0] word_usage(input logic [N-1:0] mask);
    logic [USE_W-1:0] used;
    used = '0;
    for (int p = 0; p < N; p++) begin
      if (mask[p]) begin
        if (i_int32) begin
          used[WR_LANES*(p/8)+(p%8)/2] = 1'b1;
        end else if (i_int4) begin
          used[p/16] = 1'b1;
        end else begin
          used[p/8] = 1'b1;
        end
      end
    end
    return used;
  endfunction

  // Find the first and last word groups of a raw pixel, a stage ahead of the writer
  always_comb used_raw = word_usage(i_raw_mask);
  always_comb used_tap = word_usage(i_tap_mask);

  always_comb begin
    group_first = '0;
    group_final = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (used_raw[WR_LANES*g+:WR_LANES] != '0) begin
        group_first = GROUP_W'(g);
      end
    end
    for (int g = 0; g < GROUPS; g++) begin
      if (used_raw[WR_LANES*g+:WR_LANES] != '0) begin
        group_final = GROUP_W'(g);
      end
    end
  end

  // Register the writer's view of the pixel at its tap, stage 1 for raw pixels and the last
  // stage otherwise
  always_comb begin
    first_used = used_raw[WR_LANES-1:0];
    for (int g = GROUPS - 1; g > 0; g--) begin
      if (GROUP_W'(g) == group_first) begin
        first_used = used_raw[WR_LANES*g+:WR_LANES];
      end
    end
  end

  // Give the next cycle's view to the writer's stall. The stall register clears itself on a
  // reset or an abort.
  always_comb begin
    valid_nxt      = valid_r;
    first_used_nxt = first_used_r;
    first_last_nxt = first_last_r;
    if (i_adv) begin
      valid_nxt      = i_int32 ? i_raw_valid : i_tap_valid;
      first_used_nxt = i_int32 ? first_used : used_tap[WR_LANES-1:0];
      first_last_nxt = !i_int32 || (group_first == group_final);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    first_used_r <= first_used_nxt;
    first_last_r <= first_last_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (i_adv) begin
      used_r        <= i_int32 ? used_raw : used_tap;
      group_first_r <= group_first;
      group_final_r <= group_final;
    end
  end

  assign o_valid          = valid_r;
  assign o_used           = used_r;
  assign o_first_used     = first_used_r;
  assign o_first_last     = first_last_r;
  assign o_group_first    = group_first_r;
  assign o_group_final    = group_final_r;

  assign o_valid_nxt      = valid_nxt;
  assign o_first_used_nxt = first_used_nxt;
  assign o_first_last_nxt = first_last_nxt;

`ifndef SYNTHESIS
  a_writer_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r == i_writer_valid);
  a_writer_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r |-> used_r == word_usage(
      i_writer_mask
  ));
`endif

endmodule
