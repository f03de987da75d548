// Scratchpad read lane shared by fetch lanes

module chw_feed_port
  import chw_pkg::*;
#(
    parameter  int LANES  = 4,
    parameter  int SLOT_W = 3,
    localparam int LANE_W = (LANES > 1) ? $clog2(LANES) : 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // Requests from the fetch lanes
    input  logic [LANES-1:0]                       i_lane_valid,
    input  logic [LANES-1:0][SPAD_WORD_ADDR_W-1:0] i_lane_addr,
    input  logic [LANES-1:0][          SLOT_W-1:0] i_lane_slot,
    input  ctx_t [LANES-1:0]                       i_lane_ctx,
    output logic [LANES-1:0]                       o_grant,

    // Scratchpad lane
    output logic      o_req_valid,
    output spad_req_t o_req,
    input  logic      i_req_ready,
    input  logic      i_rsp_valid,
    input  spad_rsp_t i_rsp,

    // Read data back to the fetch lanes
    output logic [      LANES-1:0] o_fill,
    output logic [     SLOT_W-1:0] o_fill_slot,
    output logic [SPAD_DATA_W-1:0] o_fill_data,
    output logic [            7:0] o_fill_parity,
    output logic                   o_poison,
    output ctx_t                   o_poison_ctx,
    output logic                   o_idle
);

  localparam int QUEUE = 2;
  localparam int TRACK = SPAD_RD_LATENCY + 1;
  localparam int COUNT_W = $clog2(QUEUE + 1);
  localparam int TRACK_COUNT_W = $clog2(TRACK + 1);
  localparam int DROP_W = $clog2(QUEUE + TRACK + 1);

  // Request waiting for the scratchpad
  typedef struct packed {
    logic [SPAD_WORD_ADDR_W-1:0] addr;
    logic [LANE_W-1:0]           lane;
    logic [SLOT_W-1:0]           slot;
    ctx_t                        ctx;
  } request_t;

  // Destination of a read until its response returns
  typedef struct packed {
    logic [LANE_W-1:0] lane;
    logic [SLOT_W-1:0] slot;
    ctx_t              ctx;
  } flight_t;

  logic     [        LANES-1:0] mask_r;
  logic     [        LANES-1:0] masked;
  logic     [        LANES-1:0] pick;
  logic     [       DROP_W-1:0] drop_r;
  logic                         push;
  logic                         queue_ready;
  request_t                     push_request;
  logic                         queue_valid;
  request_t                     head;
  logic     [      COUNT_W-1:0] queue_count;
  logic                         handshake;
  logic                         found;
  flight_t                      flight_in;
  logic                         track_room;
  logic                         track_valid;
  flight_t                      retire;
  logic     [TRACK_COUNT_W-1:0] track_count;
  logic                         live;

  // Pick the lowest requesting lane above the last winner, else the lowest
  assign masked = i_lane_valid & mask_r;
  assign found = |i_lane_valid;
  assign pick   = (masked != '0) ? (masked & (~masked + 1'b1)) : (i_lane_valid & (~i_lane_valid + 1'b1));

  // Grant from the queue's registered room, so that ready never reaches the fetch lanes
  assign push = found && queue_ready;
  assign o_grant = push ? pick : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '1;
    end else if (push) begin
      mask_r <= ~(pick | (pick - 1'b1));
    end
  end

  always_comb begin
    push_request = '0;
    for (int k = 0; k < LANES; k++) begin
      if (pick[k]) begin
        push_request.addr = push_request.addr | i_lane_addr[k];
        push_request.lane = push_request.lane | LANE_W'(k);
        push_request.slot = push_request.slot | i_lane_slot[k];
        push_request.ctx  = push_request.ctx | i_lane_ctx[k];
      end
    end
  end

  chw_fifo #(
      .WIDTH($bits(request_t)),
      .DEPTH(QUEUE)
  ) u_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(push),
      .o_push_ready(queue_ready),
      .i_push_data (push_request),
      .o_pop_valid (queue_valid),
      .i_pop_ready (i_req_ready && track_room),
      .o_pop_data  (head),
      .o_count     (queue_count)
  );

  // Offer a request only with room to track its response
  // The room comes from a register and falls only after a handshake, so a request once
  // offered stays valid until it is taken.
  assign handshake   = o_req_valid && i_req_ready;
  assign o_req_valid = queue_valid && track_room;

  always_comb begin
    o_req       = '0;
    o_req.write = 1'b0;
    o_req.addr  = head.addr;
  end

  // Track each accepted read until its response, which returns in request order
  assign flight_in.lane = head.lane;
  assign flight_in.slot = head.slot;
  assign flight_in.ctx  = head.ctx;

  chw_fifo #(
      .WIDTH($bits(flight_t)),
      .DEPTH(TRACK)
  ) u_track (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(handshake),
      .o_push_ready(track_room),
      .i_push_data (flight_in),
      .o_pop_valid (track_valid),
      .i_pop_ready (i_rsp_valid),
      .o_pop_data  (retire),
      .o_count     (track_count)
  );

  // Drop the data of every read queued or in flight at a clear
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_r <= '0;
    end else if (i_clear) begin
      drop_r <= DROP_W'(32'(queue_count) + 32'(track_count) + 32'(push) - 32'(i_rsp_valid));
    end else if (i_rsp_valid && drop_r != '0) begin
      drop_r <= drop_r - 1'b1;
    end
  end

  // Return data to its lane and slot
  assign live          = i_rsp_valid && (drop_r == '0) && !i_clear;
  assign o_fill_slot   = retire.slot;
  assign o_fill_data   = i_rsp.rdata;
  assign o_fill_parity = i_rsp.parity;
  assign o_poison      = live && i_rsp.poison;
  assign o_poison_ctx  = retire.ctx;

  always_comb begin
    o_fill = '0;
    if (live) begin
      o_fill[retire.lane] = 1'b1;
    end
  end

  assign o_idle = !queue_valid && !track_valid;

`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_req_valid && !i_req_ready |=> (o_req_valid && $stable(
      o_req
  )));
  a_drop_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(drop_r) <= 32'(queue_count) + 32'(track_count));
  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rsp_valid |-> track_valid);
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));
`endif

endmodule
