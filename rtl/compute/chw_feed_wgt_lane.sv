// Weight fetch lane

module chw_feed_wgt_lane
  import chw_pkg::*;
  import chw_feed_pkg::*;
#(
    parameter  int DEPTH  = FETCH_DEPTH,
    localparam int SLOT_W = $clog2(DEPTH)
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input logic                i_clear,
    input logic [KWORDS_W-1:0] i_kwords_m1,

    // Next tile
    input  logic                        i_load,
    input  logic                        i_load_active,
    input  logic [SPAD_WORD_ADDR_W-1:0] i_next_base,
    input  logic [SPAD_WORD_ADDR_W-1:0] i_offset,
    input  ctx_t                        i_next_ctx,
    output logic                        o_next_free,

    // Read request to the arbiter
    output logic                        o_req_valid,
    output logic [SPAD_WORD_ADDR_W-1:0] o_req_addr,
    output logic [          SLOT_W-1:0] o_req_slot,
    output ctx_t                        o_req_ctx,
    input  logic                        i_grant,

    // Read data
    input logic                   i_fill,
    input logic [     SLOT_W-1:0] i_fill_slot,
    input logic [SPAD_DATA_W-1:0] i_fill_data,
    input logic [            7:0] i_fill_parity,

    // Operand byte
    input  logic         i_active,
    input  logic   [2:0] i_byte_sel,
    input  logic         i_mask_high,
    input  logic         i_pop,
    output logic         o_has,
    output pbyte_t       o_byte,
    output logic         o_idle
);

  localparam int REQ_QUEUE = 2;

  // Read request waiting for its read lane
  typedef struct packed {
    logic [SPAD_WORD_ADDR_W-1:0] addr;
    logic [SLOT_W-1:0]           slot;
    ctx_t                        ctx;
  } request_t;

  logic                               next_valid_r;
  logic                               next_active_r;
  logic                               busy_r;
  logic     [   SPAD_WORD_ADDR_W-1:0] addr_r;
  logic     [           KWORDS_W-1:0] left_r;
  ctx_t                               ctx_r;
  logic                               space;
  // The next free-slot flag serves the activation lanes' early step decision
  /* verilator lint_off UNUSEDSIGNAL */
  logic                               space_next;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                               step;
  logic                               tile_done;
  logic                               take_next;
  logic                               buf_empty;
  logic                               req_room;
  logic     [             SLOT_W-1:0] alloc_slot;
  request_t                           push_request;
  request_t                           head_request;
  logic     [$clog2(REQ_QUEUE+1)-1:0] req_count;

  // Walk the contiguous weight string one word per step
  assign step        = busy_r && space && req_room;
  assign tile_done   = step && (left_r == '0);
  assign take_next   = next_valid_r && (!busy_r || tile_done);
  assign o_next_free = !next_valid_r;

  // Next tile handover
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      next_valid_r <= 1'b0;
    end else if (i_load) begin
      next_valid_r <= 1'b1;
    end else if (take_next) begin
      next_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      next_active_r <= i_load_active;
    end
  end

  // Walk control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      busy_r <= 1'b0;
    end else if (take_next) begin
      busy_r <= next_active_r;
    end else if (tile_done) begin
      busy_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_next) begin
      addr_r <= i_next_base + i_offset;
      left_r <= i_kwords_m1;
      ctx_r  <= i_next_ctx;
    end else if (step) begin
      addr_r <= addr_r + 1'b1;
      left_r <= left_r - 1'b1;
    end
  end

  // Word buffer
  chw_feed_buf #(
      .DEPTH(DEPTH)
  ) u_buf (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (i_clear),
      .i_alloc      (step),
      .i_alloc_pad  (1'b0),
      .o_alloc_slot (alloc_slot),
      .o_space      (space),
      .o_space_next (space_next),
      .i_fill       (i_fill),
      .i_fill_slot  (i_fill_slot),
      .i_fill_data  (i_fill_data),
      .i_fill_parity(i_fill_parity),
      .i_active     (i_active),
      .i_byte_sel   (i_byte_sel),
      .i_mask_high  (i_mask_high),
      .i_pad        ('0),
      .i_pop        (i_pop),
      .o_has        (o_has),
      .o_byte       (o_byte),
      .o_empty      (buf_empty)
  );

  // Queue requests so that a grant never steers the address walk
  chw_fifo #(
      .WIDTH($bits(request_t)),
      .DEPTH(REQ_QUEUE)
  ) u_req_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_clear),
      .i_push_valid(step),
      .o_push_ready(req_room),
      .i_push_data (push_request),
      .o_pop_valid (o_req_valid),
      .i_pop_ready (i_grant),
      .o_pop_data  (head_request),
      .o_count     (req_count)
  );

  always_comb begin
    push_request.addr = addr_r;
    push_request.slot = alloc_slot;
    push_request.ctx  = ctx_r;
  end

  assign o_req_addr = head_request.addr;
  assign o_req_slot = head_request.slot;
  assign o_req_ctx = head_request.ctx;

  assign o_idle = !busy_r && !next_valid_r && buf_empty && (req_count == '0);

`ifndef SYNTHESIS
  a_load_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_load |-> !next_valid_r);
  a_grant_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_grant |-> o_req_valid);
`endif

endmodule
