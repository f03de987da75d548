// Descriptor fetch

module chw_cmd_fetch
  import chw_pkg::*;
#(
    parameter bit ENABLE_TRIPLE = 1'b1,
    parameter bit ENABLE_INT4 = 1'b1,
    parameter bit ENABLE_DEPTHWISE = 1'b1,
    parameter int DESC_SLOTS = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Job to read, whose descriptor address is aligned to a descriptor
    input logic                    i_job_load,
    input logic [  AXI_ADDR_W-1:0] i_job_addr,
    input logic [DESC_COUNT_W-1:0] i_job_count,
    input logic                    i_run,
    input logic                    i_stop,
    input logic                    i_abort,

    // Descriptor reads through the DMA
    output logic                        o_fetch_valid,
    output fetch_req_t                  o_fetch,
    input  logic                        i_fetch_ready,
    input  logic                        i_fetch_beat_valid,
    input  logic       [AXI_DATA_W-1:0] i_fetch_beat,
    input  logic                        i_fetch_beat_last,
    output logic                        o_fetch_take,
    output logic                        o_first_fetch,
    output logic                        o_fetch_started,
    output logic                        o_fetch_idle,
    output logic                        o_beats_idle,

    // Oldest decoded descriptor
    output logic                          o_head_valid,
    output logic                          o_head_is_layer,
    output logic                          o_head_wait,
    output logic                          o_head_error,
    output xfer_t                         o_head_xfer,
    output layer_cfg_t                    o_head_layer,
    output logic       [DESC_COUNT_W-1:0] o_head_idx,
    output logic       [  AXI_ADDR_W-1:0] o_head_addr,
    input  logic                          i_head_take,

    // Position of the beat in flight, for a read error
    output logic [DESC_COUNT_W-1:0] o_fill_idx,
    output logic [  AXI_ADDR_W-1:0] o_fill_addr
);

  localparam int SLOT_W = (DESC_SLOTS > 1) ? $clog2(DESC_SLOTS) : 1;
  localparam int SLOT_CNT_W = $clog2(DESC_SLOTS + 1);
  localparam int BEAT_CNT_W = $clog2(2 * DESC_SLOTS + 1);
  localparam int BEAT_BYTES = AXI_DATA_W / 8;
  localparam int BEATS_PER_DESC = DESC_BYTES / BEAT_BYTES;
  localparam int DESC_SHIFT = $clog2(DESC_BYTES);
  localparam int PAGE_DESCS = 4096 / DESC_BYTES;
  localparam int PAGE_W = $clog2(PAGE_DESCS + 1);
  localparam int DESC_BITS = DESC_BYTES * 8;

  // Fetch
  logic                          fetch_valid_r;
  fetch_req_t                    fetch_req_r;
  logic       [  AXI_ADDR_W-1:0] fetch_addr_r;
  logic       [DESC_COUNT_W-1:0] fetch_left_r;
  logic                          fetch_started_r;
  logic       [  SLOT_CNT_W-1:0] slots_used_r;
  logic       [  BEAT_CNT_W-1:0] beats_out_r;
  logic       [      SLOT_W-1:0] fill_slot_r;
  logic                          fill_half_r;
  logic       [DESC_COUNT_W-1:0] fill_idx_r;
  logic       [  DESC_SLOTS-1:0] slot_full_r;
  logic       [   DESC_BITS-1:0] slot_r          [DESC_SLOTS];
  logic       [      SLOT_W-1:0] rd_slot_r;

  // Decoded head descriptor
  logic                          dec_valid_r;
  logic                          dec_is_layer_r;
  logic                          dec_wait_r;
  logic                          dec_error_r;
  xfer_t                         dec_xfer_r;
  layer_cfg_t                    dec_layer_r;
  logic       [DESC_COUNT_W-1:0] dec_idx_r;
  logic       [  AXI_ADDR_W-1:0] dec_addr_r;
  logic       [DESC_COUNT_W-1:0] next_idx_r;
  logic       [  AXI_ADDR_W-1:0] next_addr_r;

  // Decode outputs
  logic                          dec_is_layer;
  logic                          dec_wait;
  logic                          dec_error;
  xfer_t                         dec_xfer;
  layer_cfg_t                    dec_layer;

  // Per-cycle decisions
  logic                          fetch_take;
  // The top bit is needed only with eight descriptor slots
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [             4:0] fetch_beats;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          fetch_load;
  logic       [  SLOT_CNT_W-1:0] slots_free;
  logic       [      PAGE_W-1:0] page_left;
  logic       [  SLOT_CNT_W-1:0] fetch_descs;
  logic                          beat_take;
  logic                          beat_desc_done;
  logic                          dec_load;

  // Request queue flags read by the assertions only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                          req_addr_valid;
  logic                          req_push_ready;
  logic       [  SLOT_CNT_W-1:0] req_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Size the next fetch by free slots, descriptors left and the 4 KiB page
  assign slots_free = SLOT_CNT_W'(DESC_SLOTS) - slots_used_r;
  assign page_left  = PAGE_W'(PAGE_DESCS) - PAGE_W'(fetch_addr_r[11:DESC_SHIFT]);

  always_comb begin
    fetch_descs = slots_free;
    if (fetch_left_r < DESC_COUNT_W'(fetch_descs)) begin
      fetch_descs = SLOT_CNT_W'(fetch_left_r);
    end
    if (page_left < PAGE_W'(fetch_descs)) begin
      fetch_descs = SLOT_CNT_W'(page_left);
    end
  end

  assign fetch_load = i_run && !i_abort && !i_stop && !fetch_valid_r && (fetch_left_r != '0)
                      && (slots_free != '0);
  assign fetch_take = fetch_valid_r && i_fetch_ready;
  assign fetch_beats = {1'b0, fetch_req_r.beats_m1} + 5'd1;

  // Fetch request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_valid_r   <= 1'b0;
      fetch_req_r     <= '0;
      fetch_addr_r    <= '0;
      fetch_left_r    <= '0;
      fetch_started_r <= 1'b0;
      beats_out_r     <= '0;
    end else begin
      if (i_job_load) begin
        fetch_addr_r    <= i_job_addr;
        fetch_left_r    <= i_job_count;
        fetch_started_r <= 1'b0;
      end else if (fetch_load) begin
        fetch_valid_r        <= 1'b1;
        fetch_req_r.addr     <= fetch_addr_r;
        fetch_req_r.beats_m1 <= 4'(BEATS_PER_DESC * fetch_descs - 1);
        fetch_addr_r         <= fetch_addr_r + (AXI_ADDR_W'(fetch_descs) << DESC_SHIFT);
        fetch_left_r         <= fetch_left_r - DESC_COUNT_W'(fetch_descs);
      end else if (fetch_take) begin
        fetch_valid_r   <= 1'b0;
        fetch_started_r <= 1'b1;
      end
      beats_out_r <= beats_out_r + (fetch_take ? BEAT_CNT_W'(fetch_beats) : '0)
          - BEAT_CNT_W'(i_fetch_beat_valid);
    end
  end

  // Keep each accepted request's address for the error report
  chw_fifo #(
      .WIDTH(AXI_ADDR_W),
      .DEPTH(DESC_SLOTS)
  ) u_req_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(fetch_take),
      .o_push_ready(req_push_ready),
      .i_push_data (fetch_req_r.addr),
      .o_pop_valid (req_addr_valid),
      .i_pop_ready (i_fetch_beat_valid && i_fetch_beat_last),
      .o_pop_data  (o_fill_addr),
      .o_count     (req_count)
  );

  // Fill descriptor slots beat by beat, in request order
  assign beat_take      = i_fetch_beat_valid;
  assign beat_desc_done = beat_take && fill_half_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_slot_r <= '0;
      fill_half_r <= 1'b0;
      fill_idx_r  <= '0;
    end else if (i_job_load) begin
      fill_slot_r <= '0;
      fill_half_r <= 1'b0;
      fill_idx_r  <= '0;
    end else if (beat_take) begin
      fill_half_r <= !fill_half_r;
      if (beat_desc_done) begin
        fill_slot_r <= (fill_slot_r == SLOT_W'(DESC_SLOTS - 1)) ? '0 : fill_slot_r + 1'b1;
        fill_idx_r  <= fill_idx_r + 1'b1;
      end
    end
  end

  // Slot contents need no reset
  always_ff @(posedge i_clk) begin
    if (beat_take) begin
      slot_r[fill_slot_r][AXI_DATA_W*fill_half_r+:AXI_DATA_W] <= i_fetch_beat;
    end
  end

  // Decode the oldest filled slot
  chw_cmd_decode #(
      .ENABLE_TRIPLE   (ENABLE_TRIPLE),
      .ENABLE_INT4     (ENABLE_INT4),
      .ENABLE_DEPTHWISE(ENABLE_DEPTHWISE)
  ) u_decode (
      .i_desc    (slot_r[rd_slot_r]),
      .o_is_layer(dec_is_layer),
      .o_wait    (dec_wait),
      .o_xfer    (dec_xfer),
      .o_layer   (dec_layer),
      .o_error   (dec_error)
  );

  assign dec_load = i_run && slot_full_r[rd_slot_r] && (!dec_valid_r || i_head_take);

  // Slot occupancy and the decoded head register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slots_used_r <= '0;
      slot_full_r  <= '0;
      rd_slot_r    <= '0;
      dec_valid_r  <= 1'b0;
      next_idx_r   <= '0;
      next_addr_r  <= '0;
    end else if (i_job_load) begin
      slots_used_r <= '0;
      slot_full_r  <= '0;
      rd_slot_r    <= '0;
      dec_valid_r  <= 1'b0;
      next_idx_r   <= '0;
      next_addr_r  <= i_job_addr;
    end else begin
      slots_used_r <= slots_used_r + (fetch_load ? fetch_descs : '0) - SLOT_CNT_W'(dec_load);
      for (int s = 0; s < DESC_SLOTS; s++) begin
        if (beat_desc_done && (fill_slot_r == SLOT_W'(s))) begin
          slot_full_r[s] <= 1'b1;
        end else if (dec_load && (rd_slot_r == SLOT_W'(s))) begin
          slot_full_r[s] <= 1'b0;
        end
      end
      if (dec_load) begin
        rd_slot_r   <= (rd_slot_r == SLOT_W'(DESC_SLOTS - 1)) ? '0 : rd_slot_r + 1'b1;
        dec_valid_r <= 1'b1;
        next_idx_r  <= next_idx_r + 1'b1;
        next_addr_r <= next_addr_r + AXI_ADDR_W'(DESC_BYTES);
      end else if (i_head_take) begin
        dec_valid_r <= 1'b0;
      end
    end
  end

  // Decoded fields need no reset
  always_ff @(posedge i_clk) begin
    if (dec_load) begin
      dec_is_layer_r <= dec_is_layer;
      dec_wait_r     <= dec_wait;
      dec_error_r    <= dec_error;
      dec_xfer_r     <= dec_xfer;
      dec_layer_r    <= dec_layer;
      dec_idx_r      <= next_idx_r;
      dec_addr_r     <= next_addr_r;
    end
  end

  // Outputs
  assign o_fetch_valid   = fetch_valid_r;
  assign o_fetch         = fetch_req_r;
  assign o_fetch_take    = fetch_take;
  assign o_first_fetch   = fetch_take && !fetch_started_r;
  assign o_fetch_started = fetch_started_r;
  assign o_fetch_idle    = (beats_out_r == '0) && !fetch_valid_r;
  assign o_beats_idle    = (beats_out_r == '0);
  assign o_head_valid    = dec_valid_r;
  assign o_head_is_layer = dec_is_layer_r;
  assign o_head_wait     = dec_wait_r;
  assign o_head_error    = dec_error_r;
  assign o_head_xfer     = dec_xfer_r;
  assign o_head_layer    = dec_layer_r;
  assign o_head_idx      = dec_idx_r;
  assign o_head_addr     = dec_addr_r;
  assign o_fill_idx      = fill_idx_r;

`ifndef SYNTHESIS
  localparam int MAX_FETCH_DESCS = 16 / BEATS_PER_DESC;

  initial begin
    assert (DESC_SLOTS >= 2 && DESC_SLOTS <= MAX_FETCH_DESCS)
    else $error("DESC_SLOTS must be 2 to %0d", MAX_FETCH_DESCS);
  end

  // Fetch requests
  a_fetch_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_fetch_valid && !i_fetch_ready |=> o_fetch_valid && $stable(
      o_fetch
  ));
  a_fetch_whole_descs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fetch_valid |-> (o_fetch.beats_m1[0] == 1'b1) && (o_fetch.addr[DESC_SHIFT-1:0] == '0));
  a_fetch_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fetch_valid |-> (13'(o_fetch.addr[11:0]) + 13'(BEAT_BYTES) * (13'(o_fetch.beats_m1) + 13'd1)) <= 13'd4096);
  a_fetch_not_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(o_fetch_valid) |-> !$past(i_stop));
  a_beat_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fetch_beat_valid |-> (beats_out_r != '0) && req_addr_valid);
  a_req_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fetch_take |-> req_push_ready);
  a_req_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_count <= slots_used_r);
  a_slots_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slots_used_r <= SLOT_CNT_W'(DESC_SLOTS));
  a_beats_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(beats_out_r) <= BEATS_PER_DESC * 32'(slots_used_r));
  a_head_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_head_take |-> dec_valid_r);
`endif

endmodule
