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
    output logic                   o_idle
);

  localparam int QUEUE = 2;
  localparam int COUNT_W = $clog2(QUEUE + 1);

  // Request waiting for the scratchpad
  typedef struct packed {
    logic [SPAD_WORD_ADDR_W-1:0] addr;
    logic [LANE_W-1:0]           lane;
    logic [SLOT_W-1:0]           slot;
  } request_t;

  // Request tracking until its response returns
  typedef struct packed {
    logic              valid;
    logic              live;
    logic [LANE_W-1:0] lane;
    logic [SLOT_W-1:0] slot;
  } flight_t;

  logic     [  LANES-1:0] mask_r;
  logic     [  LANES-1:0] masked;
  logic     [  LANES-1:0] pick;
  logic     [COUNT_W-1:0] dead_r;
  flight_t                flight_r     [SPAD_RD_LATENCY];
  logic                   push;
  logic                   queue_ready;
  request_t               push_request;
  logic                   queue_valid;
  request_t               head;
  logic     [COUNT_W-1:0] queue_count;
  logic                   handshake;
  logic                   found;
  flight_t                retire;
  logic                   flight_busy;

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
      .i_pop_ready (i_req_ready),
      .o_pop_data  (head),
      .o_count     (queue_count)
  );

  assign handshake   = queue_valid && i_req_ready;
  assign o_req_valid = queue_valid;

  always_comb begin
    o_req       = '0;
    o_req.write = 1'b0;
    o_req.addr  = head.addr;
  end

  // Requests queued before a clear still go out, and their data is dropped
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dead_r <= '0;
    end else if (i_clear) begin
      dead_r <= queue_count + COUNT_W'(push) - COUNT_W'(handshake);
    end else if (handshake && dead_r != '0) begin
      dead_r <= dead_r - 1'b1;
    end
  end

  // Track each accepted request for the fixed read latency
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < SPAD_RD_LATENCY; s++) begin
        flight_r[s] <= '0;
      end
    end else begin
      flight_r[0].valid <= handshake;
      flight_r[0].live  <= handshake && (dead_r == '0) && !i_clear;
      flight_r[0].lane  <= head.lane;
      flight_r[0].slot  <= head.slot;
      for (int s = 1; s < SPAD_RD_LATENCY; s++) begin
        flight_r[s]      <= flight_r[s-1];
        flight_r[s].live <= flight_r[s-1].live && !i_clear;
      end
    end
  end

  // Return data to its lane and slot
  assign retire        = flight_r[SPAD_RD_LATENCY-1];
  assign o_fill_slot   = retire.slot;
  assign o_fill_data   = i_rsp.rdata;
  assign o_fill_parity = i_rsp.parity;
  assign o_poison      = retire.live && !i_clear && i_rsp_valid && i_rsp.poison;

  always_comb begin
    o_fill = '0;
    if (retire.live && !i_clear) begin
      o_fill[retire.lane] = 1'b1;
    end
  end

  always_comb begin
    flight_busy = 1'b0;
    for (int s = 0; s < SPAD_RD_LATENCY; s++) begin
      flight_busy = flight_busy || flight_r[s].valid;
    end
  end

  assign o_idle = !queue_valid && !flight_busy;

`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_req_valid && !i_req_ready) |=> (o_req_valid && $stable(
      o_req
  )));
  a_dead_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dead_r <= queue_count);
  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rsp_valid == retire.valid);
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));
`endif

endmodule
