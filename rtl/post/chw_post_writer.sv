// Output writer

module chw_post_writer
  import chw_pkg::*;
#(
    parameter int N = ARRAY_DIM,
    localparam int LANES = SPAD_POST_WR_LANES,
    localparam int GROUPS = (N + 7) / 8,
    localparam int GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1,
    localparam int INT8_LEADS = (N < 8) ? 8 / N : 1,
    localparam int INT4_LEADS = (N < 16) ? 16 / N : 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    // Layer format
    input logic i_int4,
    input logic i_int32,

    // Pixel from the pipeline
    input  logic                              i_valid,
    input  logic                              i_hold,
    input  logic [SPAD_WORD_ADDR_W-1:0]       i_word_addr,
    input  logic [                 2:0]       i_lead,
    input  logic [               N-1:0]       i_mask,
    input  logic [    LANES*GROUPS-1:0]       i_word_used,
    input  logic [         GROUP_W-1:0]       i_group_first,
    input  logic [         GROUP_W-1:0]       i_group_final,
    input  logic [           LANES-1:0]       i_first_used,
    input  logic                              i_first_last,
    input  logic                              i_valid_nxt,
    input  logic [           LANES-1:0]       i_first_used_nxt,
    input  logic                              i_first_last_nxt,
    input  logic [               N-1:0][ 7:0] i_values,
    input  logic [               N-1:0][31:0] i_sums,
    output logic                              o_stall,

    // Scratchpad write lanes
    output logic      [LANES-1:0] o_wr_req_valid,
    output spad_req_t [LANES-1:0] o_wr_req,
    input  logic      [LANES-1:0] i_wr_req_ready,

    output logic             o_busy,
    output logic [LANES-1:0] o_push
);

  localparam int FIFO_DEPTH = 4;
  localparam int REQ_W = $bits(spad_req_t);
  localparam int COUNT_W = $clog2(FIFO_DEPTH + 1);

  logic                                 mid_r;
  logic      [GROUP_W-1:0]              group_r;
  logic      [  LANES-1:0]              mid_used_r;
  logic                                 mid_last_r;
  logic                                 mid_nxt;
  logic      [  LANES-1:0]              mid_used_nxt;
  logic                                 mid_last_nxt;
  logic      [ GROUPS-1:0]              group_used;
  logic      [GROUP_W-1:0]              group;
  logic      [GROUP_W-1:0]              group_next;
  logic                                 group_last;
  spad_req_t [  LANES-1:0]              word;
  logic      [  LANES-1:0]              push;
  logic      [  LANES-1:0]              needed;
  logic      [  LANES-1:0]              push_ready;
  logic                                 take;
  logic      [  LANES-1:0]              needed_nxt;
  logic                                 last_nxt;
  logic      [  LANES-1:0][COUNT_W-1:0] count_nxt;
  logic                                 ready_nxt;
  logic                                 stall_nxt;
  logic                                 ready_r;
  logic                                 stall_r;
  logic      [  LANES-1:0]              fifo_valid;
  spad_req_t [  LANES-1:0]              fifo_head;
  logic      [  LANES-1:0]              fifo_pop;
  logic      [  LANES-1:0][COUNT_W-1:0] fifo_count;
  logic      [  LANES-1:0]              out_valid_r;
  spad_req_t [  LANES-1:0]              out_r;

  // Walk the groups of eight positions that hold channels
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_used[g] = |i_word_used[LANES*g+:LANES];
    end
    group = mid_r ? group_r : i_group_first;
    group_next = group;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (group_used[g] && (GROUP_W'(g) > group)) begin
        group_next = GROUP_W'(g);
      end
    end
    group_last = mid_r ? mid_last_r : i_first_last;
  end

  // Pack the words of one cycle. Below 8 positions for INT8, and below 16 for INT4, a band
  // fills only part of its word, and i_lead gives the byte that its first position goes to.
  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      word[j].write = 1'b1;
      word[j].mask  = '0;
      word[j].wdata = '0;
      word[j].addr  = i_word_addr + SPAD_WORD_ADDR_W'(j);
      if (i_int32) begin
        word[j].addr = i_word_addr + SPAD_WORD_ADDR_W'(4 * 32'(group) + j);
        for (int h = 0; h < 2; h++) begin
          for (int g = 0; g < GROUPS; g++) begin
            if ((GROUP_W'(g) == group) && (8 * g + 2 * j + h < N)) begin
              word[j].mask[4*h+:4] = {4{i_mask[(8*g+2*j+h)%N]}};
              word[j].wdata[32*h+:32] = i_sums[(8*g+2*j+h)%N];
            end
          end
        end
      end else if (i_int4) begin
        for (int b = 0; b < 8; b++) begin
          for (int h = 0; h < 2; h++) begin
            for (int k = 0; k < INT4_LEADS; k++) begin
              if ((INT4_LEADS == 1 || i_lead == 3'(k * N / 2))
                  && (16 * j + 2 * b + h >= k * N) && (16 * j + 2 * b + h < (k + 1) * N)) begin
                if (i_mask[(16*j+2*b+h+N*INT4_LEADS-k*N)%N]) begin
                  word[j].mask[b] = 1'b1;
                  word[j].wdata[8*b+4*h+:4] = i_values[(16*j+2*b+h+N*INT4_LEADS-k*N)%N][3:0];
                end
              end
            end
          end
        end
      end else begin
        for (int b = 0; b < 8; b++) begin
          for (int k = 0; k < INT8_LEADS; k++) begin
            if ((INT8_LEADS == 1 || i_lead == 3'(k * N))
                && (8 * j + b >= k * N) && (8 * j + b < (k + 1) * N)) begin
              word[j].mask[b]       = i_mask[(8*j+b+N*INT8_LEADS-k*N)%N];
              word[j].wdata[8*b+:8] = i_values[(8*j+b+N*INT8_LEADS-k*N)%N];
            end
          end
        end
      end
    end
  end

  // Push every word with bytes to write, all lanes together
  always_comb begin
    needed = mid_r ? mid_used_r : i_first_used;
    take   = i_valid && ready_r && !i_hold;
    for (int j = 0; j < LANES; j++) begin
      push[j] = take && needed[j];
    end
  end

  // Step to the next group of a raw pixel
  always_comb begin
    mid_nxt      = mid_r;
    mid_used_nxt = mid_used_r;
    mid_last_nxt = mid_last_r;
    if (take) begin
      mid_nxt      = !group_last;
      mid_used_nxt = i_word_used[LANES*group_next+:LANES];
      mid_last_nxt = (group_next == i_group_final);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      mid_r   <= 1'b0;
      group_r <= '0;
    end else if (take) begin
      mid_r   <= mid_nxt;
      group_r <= group_next;
    end
  end

  always_ff @(posedge i_clk) begin
    mid_used_r <= mid_used_nxt;
    mid_last_r <= mid_last_nxt;
  end

  // Form the next cycle's stall from the queue counts and their push and pop, so that the
  // pipeline advance and the pushes start at registers. The next counts are exact, so the stall
  // is the one that the counts give in that cycle, and no spare queue entry is needed.
  always_comb begin
    needed_nxt = mid_nxt ? mid_used_nxt : i_first_used_nxt;
    last_nxt   = mid_nxt ? mid_last_nxt : i_first_last_nxt;
    ready_nxt  = 1'b1;
    for (int j = 0; j < LANES; j++) begin
      count_nxt[j] = fifo_count[j] + COUNT_W'(push[j]) - COUNT_W'(fifo_pop[j]);
      if (needed_nxt[j] && (count_nxt[j] == COUNT_W'(FIFO_DEPTH))) begin
        ready_nxt = 1'b0;
      end
    end
    stall_nxt = i_valid_nxt && !(ready_nxt && last_nxt);
  end

  // Start from empty queues after a reset or an abort
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      ready_r <= 1'b1;
      stall_r <= 1'b0;
    end else begin
      ready_r <= ready_nxt;
      stall_r <= stall_nxt;
    end
  end

  assign o_stall = stall_r;

  for (genvar j = 0; j < LANES; j++) begin : g_lane
    chw_fifo #(
        .WIDTH(REQ_W),
        .DEPTH(FIFO_DEPTH)
    ) u_queue (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_flush     (i_abort),
        .i_push_valid(push[j]),
        .o_push_ready(push_ready[j]),
        .i_push_data (word[j]),
        .o_pop_valid (fifo_valid[j]),
        .i_pop_ready (fifo_pop[j]),
        .o_pop_data  (fifo_head[j]),
        .o_count     (fifo_count[j])
    );

    // Keep a presented request until the scratchpad takes it, even through an abort
    assign fifo_pop[j] = fifo_valid[j] && (!out_valid_r[j] || i_wr_req_ready[j]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        out_valid_r[j] <= 1'b0;
      end else if (!out_valid_r[j] || i_wr_req_ready[j]) begin
        out_valid_r[j] <= fifo_valid[j] && !i_abort;
      end
    end

    always_ff @(posedge i_clk) begin
      if (fifo_pop[j]) begin
        out_r[j] <= fifo_head[j];
      end
    end
  end

  assign o_wr_req_valid = out_valid_r;
  assign o_wr_req       = out_r;
  assign o_busy         = (fifo_valid != '0) || (out_valid_r != '0);
  assign o_push         = push;

`ifndef SYNTHESIS
  for (genvar j = 0; j < LANES; j++) begin : g_assert
    a_req_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_wr_req_valid[j] && !i_wr_req_ready[j] |=> o_wr_req_valid[j] && $stable(
        o_wr_req[j]
    ));
    a_queue_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(fifo_count[j]) <= FIFO_DEPTH);
    a_push_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) push[j] |-> push_ready[j]);
    a_mask_nonzero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_req_valid[j] |-> o_wr_req[j].mask != '0);
  end
  a_group_bounds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && i_int32 |-> group_used[i_group_first] && group_used[i_group_final]
        && (i_group_first <= i_group_final));
  a_ready_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ready_r == ((needed & ~push_ready) == '0));
  a_stall_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stall_r == (i_valid && !(((needed & ~push_ready) == '0) && group_last)));
  a_first_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> i_first_used == (i_int32 ? i_word_used[LANES*i_group_first+:LANES]
                                         : i_word_used[LANES-1:0]));
  a_first_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> i_first_last == (!i_int32 || (i_group_first == i_group_final)));
  a_mid_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && mid_r |-> mid_used_r == i_word_used[LANES*group_r+:LANES]
        && mid_last_r == (group_r == i_group_final));
  a_group_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && i_int32 && !group_last |-> (group_next > group) && group_used[group_next]);
  a_lead_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> (i_int32 ? (i_lead == '0)
               : i_int4 ? ((32'(i_lead) * 2) % N == 0 && (INT4_LEADS > 1 || i_lead == '0))
               : (32'(i_lead) % N == 0 && (INT8_LEADS > 1 || i_lead == '0))));
  a_pixel_has_channels :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_mask != '0);
  for (genvar j = 0; j < LANES; j++) begin : g_assert_usage
    a_usage_matches :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> needed[j] == (word[j].mask != '0));
  end
`endif

endmodule
