// Activation fetch lane

module chw_feed_act_lane
  import chw_pkg::*;
  import chw_feed_pkg::*;
#(
    parameter  int DEPTH  = FETCH_DEPTH,
    localparam int SLOT_W = $clog2(DEPTH)
) (
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic                         i_clear,
    // The reduction length and byte counts belong to the feed control
    /* verilator lint_off UNUSEDSIGNAL */
    input feed_layer_t [LAYER_CTXS-1:0] i_layer,
    /* verilator lint_on UNUSEDSIGNAL */

    // Next tile
    input  logic      i_load,
    input  ctx_t      i_load_ctx,
    input  logic      i_load_active,
    input  row_base_t i_load_base,
    output logic      o_next_free,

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
    input  pbyte_t       i_pad,
    input  logic         i_pop,
    output logic         o_has,
    output pbyte_t       o_byte,
    output logic         o_idle
);

  localparam int REQ_QUEUE = 2;
  localparam int REQ_COUNT_W = $clog2(REQ_QUEUE + 1);

  // Read request waiting for its read lane
  typedef struct packed {
    logic [SPAD_WORD_ADDR_W-1:0] addr;
    logic [SLOT_W-1:0]           slot;
    ctx_t                        ctx;
  } request_t;

  // Next tile register
  logic                               next_valid_r;
  logic                               next_active_r;
  ctx_t                               next_ctx_r;
  ctx_t                               walk_ctx_r;
  // The lane reads only the walk counts, the image size and the pitches
  /* verilator lint_off UNUSEDSIGNAL */
  feed_layer_t                        walk_layer;
  feed_layer_t                        next_layer;
  /* verilator lint_on UNUSEDSIGNAL */
  row_base_t                          next_base_r;

  // Walk state of the current tile
  logic        [SPAD_WORD_ADDR_W-1:0] pitch_r;
  logic        [SPAD_WORD_ADDR_W-1:0] row_pitch_r;
  logic                               busy_r;
  logic        [SPAD_WORD_ADDR_W-1:0] row_addr_r;
  logic        [SPAD_WORD_ADDR_W-1:0] pos_addr_r;
  logic        [SPAD_WORD_ADDR_W-1:0] word_addr_r;
  logic        [          KDIM_W-1:0] kh_r;
  logic        [          KDIM_W-1:0] kw_r;
  logic        [           WPP_W-1:0] word_r;
  logic signed [           POS_W-1:0] y_r;
  logic signed [           POS_W-1:0] x_r;
  logic signed [           POS_W-1:0] x0_r;
  logic                               y_in_r;
  logic                               in_image_r;
  logic                               x0_in_r;

  logic                               pad_pos;
  logic                               space;
  logic                               step;
  logic                               last_word_r;
  logic                               last_kw_r;
  logic                               last_kh_r;
  logic                               word_wrap;
  logic                               kw_wrap;
  logic                               kh_wrap;
  logic                               walk_word_wrap;
  logic                               walk_kw_wrap;
  logic                               tile_done;
  logic                               take_next;
  logic                               walk_load;
  logic                               walk_en;
  logic signed [           POS_W-1:0] x_inc;
  logic signed [           POS_W-1:0] y_inc;
  logic        [SPAD_WORD_ADDR_W-1:0] pos_step;
  logic        [SPAD_WORD_ADDR_W-1:0] row_step;
  logic        [SPAD_WORD_ADDR_W-1:0] row_addr_step;
  logic        [SPAD_WORD_ADDR_W-1:0] pos_addr_step;
  logic        [SPAD_WORD_ADDR_W-1:0] word_addr_step;
  logic        [          KDIM_W-1:0] kh_step;
  logic        [          KDIM_W-1:0] kw_step;
  logic        [           WPP_W-1:0] word_step;
  logic                               last_word_step;
  logic                               last_kw_step;
  logic                               last_kh_step;
  logic signed [           POS_W-1:0] y_step;
  logic signed [           POS_W-1:0] x_step;
  logic                               y_in_step;
  logic                               in_image_step;
  logic                               buf_empty;
  logic                               req_room_r;
  logic                               req_room_nxt;
  logic                               busy_nxt;
  logic                               step_r;
  logic                               step_nxt;
  logic                               space_next;
  logic                               in_image_nxt;
  logic                               in_image_load;
  logic                               queue_ready;
  logic                               req_push;
  logic                               req_pop;
  logic        [          SLOT_W-1:0] alloc_slot;
  request_t                           push_request;
  request_t                           head_request;
  logic        [     REQ_COUNT_W-1:0] req_count;

  // Test a coordinate against [0, limit)
  function automatic logic inside_image(input logic signed [POS_W-1:0] v,
                                        input logic [DIM_W-1:0] limit);
    return !v[POS_W-1] && (v < $signed({2'b00, limit}));
  endfunction

  // Step through words, then kw, then kh. The last-index flags are registered so that no
  // compare sits between a step and the walk registers.
  assign walk_layer  = i_layer[walk_ctx_r];
  assign next_layer  = i_layer[next_ctx_r];
  assign word_wrap   = (next_layer.wpp_m1 == '0);
  assign kw_wrap     = (next_layer.kw_m1 == '0);
  assign kh_wrap     = (next_layer.kh_m1 == '0);
  assign pad_pos     = !in_image_r;
  assign step        = step_r;
  assign tile_done   = step && last_word_r && last_kw_r && last_kh_r;
  assign take_next   = next_valid_r && (!busy_r || tile_done);
  assign x_inc       = x_r + 1'b1;
  assign y_inc       = y_r + 1'b1;
  assign pos_step    = pos_addr_r + pitch_r;
  assign row_step    = row_addr_r + row_pitch_r;
  assign o_next_free = !next_valid_r;

  // Copy the pitches of the walked layer per lane to keep their fan-out off the address adders.
  // The layer constants settle several cycles before the layer's first tile is accepted.
  always_ff @(posedge i_clk) begin
    if (walk_en && walk_load) begin
      pitch_r     <= next_layer.pitch_w;
      row_pitch_r <= next_layer.row_pitch_w;
      walk_ctx_r  <= next_ctx_r;
    end else begin
      pitch_r     <= walk_layer.pitch_w;
      row_pitch_r <= walk_layer.row_pitch_w;
    end
  end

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
      next_ctx_r    <= i_load_ctx;
      next_base_r   <= i_load_base;
    end
  end

  // Walk control
  always_comb begin
    busy_nxt = busy_r;
    if (take_next) begin
      busy_nxt = next_active_r;
    end else if (tile_done) begin
      busy_nxt = 1'b0;
    end
    if (!i_rst_n || i_clear) begin
      busy_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    busy_r <= busy_nxt;
  end

  // Decide the step a cycle ahead from the next state, because the step enables every walk
  // register and its fan-out leaves no time for the decision in the same cycle.
  assign step_nxt = busy_nxt && space_next && (!in_image_nxt || req_room_nxt);

  always_ff @(posedge i_clk) begin
    step_r <= step_nxt;
  end

  // Take the wrap flags of a step inside the tile from the walked layer. The next tile is often
  // loaded while this one is walked, and where it belongs to the other layer context, its word
  // and kernel counts differ.
  assign walk_word_wrap = (walk_layer.wpp_m1 == '0);
  assign walk_kw_wrap   = (walk_layer.kw_m1 == '0);

  // Values after one step, from registers alone
  always_comb begin
    row_addr_step  = row_addr_r;
    pos_addr_step  = pos_addr_r;
    word_addr_step = word_addr_r + 1'b1;
    kh_step        = kh_r;
    kw_step        = kw_r;
    word_step      = word_r + 1'b1;
    last_word_step = (word_r + 1'b1 == walk_layer.wpp_m1);
    last_kw_step   = last_kw_r;
    last_kh_step   = last_kh_r;
    y_step         = y_r;
    x_step         = x_r;
    y_in_step      = y_in_r;
    in_image_step  = in_image_r;
    if (last_word_r && !last_kw_r) begin
      word_step      = '0;
      last_word_step = walk_word_wrap;
      kw_step        = kw_r + 1'b1;
      last_kw_step   = (kw_r + 1'b1 == walk_layer.kw_m1);
      x_step         = x_inc;
      in_image_step  = y_in_r && inside_image(x_inc, walk_layer.in_w);
      pos_addr_step  = pos_step;
      word_addr_step = pos_step;
    end else if (last_word_r) begin
      word_step      = '0;
      last_word_step = walk_word_wrap;
      kw_step        = '0;
      last_kw_step   = walk_kw_wrap;
      kh_step        = kh_r + 1'b1;
      last_kh_step   = (kh_r + 1'b1 == walk_layer.kh_m1);
      x_step         = x0_r;
      in_image_step  = x0_in_r && inside_image(y_inc, walk_layer.in_h);
      y_step         = y_inc;
      y_in_step      = inside_image(y_inc, walk_layer.in_h);
      row_addr_step  = row_step;
      pos_addr_step  = row_step;
      word_addr_step = row_step;
    end
  end

  // Load a new tile or take a step
  // The walk registers are unused while the lane is idle, so the last step of a tile loads
  // the next tile's start whether or not one is waiting. The select then comes from registers
  // alone, and the late step decision drives only the enable.
  assign walk_load = !busy_r || (last_word_r && last_kw_r && last_kh_r);
  assign walk_en = busy_r ? step : next_valid_r;
  assign in_image_load = inside_image(
      next_base_r.y, next_layer.in_h
  ) && inside_image(
      next_base_r.x, next_layer.in_w
  );

  always_comb begin
    in_image_nxt = in_image_r;
    if (walk_en) begin
      in_image_nxt = walk_load ? in_image_load : in_image_step;
    end
  end

  always_ff @(posedge i_clk) begin
    if (walk_en) begin
      if (walk_load) begin
        row_addr_r <= next_base_r.addr[SPAD_BYTE_ADDR_W-1:3];
        pos_addr_r <= next_base_r.addr[SPAD_BYTE_ADDR_W-1:3];
        word_addr_r <= next_base_r.addr[SPAD_BYTE_ADDR_W-1:3];
        kh_r <= '0;
        kw_r <= '0;
        word_r <= '0;
        last_word_r <= word_wrap;
        last_kw_r <= kw_wrap;
        last_kh_r <= kh_wrap;
        y_r <= next_base_r.y;
        x_r <= next_base_r.x;
        x0_r <= next_base_r.x;
        y_in_r <= inside_image(next_base_r.y, next_layer.in_h);
        x0_in_r <= inside_image(next_base_r.x, next_layer.in_w);
        in_image_r <= in_image_load;
      end else begin
        row_addr_r  <= row_addr_step;
        pos_addr_r  <= pos_addr_step;
        word_addr_r <= word_addr_step;
        kh_r        <= kh_step;
        kw_r        <= kw_step;
        word_r      <= word_step;
        last_word_r <= last_word_step;
        last_kw_r   <= last_kw_step;
        last_kh_r   <= last_kh_step;
        y_r         <= y_step;
        x_r         <= x_step;
        y_in_r      <= y_in_step;
        in_image_r  <= in_image_step;
      end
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
      .i_alloc_pad  (pad_pos),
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
      .i_pad        (i_pad),
      .i_pop        (i_pop),
      .o_has        (o_has),
      .o_byte       (o_byte),
      .o_empty      (buf_empty)
  );

  // Track the free queue entry in a register of its own, because it gates the address walk.
  assign req_push = step && !pad_pos;
  assign req_pop  = o_req_valid && i_grant;

  always_comb begin
    case ({
      req_push, req_pop
    })
      2'b10:   req_room_nxt = (req_count != REQ_COUNT_W'(REQ_QUEUE - 1));
      2'b01:   req_room_nxt = 1'b1;
      default: req_room_nxt = req_room_r;
    endcase
    if (!i_rst_n || i_clear) begin
      req_room_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    req_room_r <= req_room_nxt;
  end

  // Queue requests so that a grant never steers the address walk
  chw_fifo #(
      .WIDTH($bits(request_t)),
      .DEPTH(REQ_QUEUE)
  ) u_req_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_clear),
      .i_push_valid(req_push),
      .o_push_ready(queue_ready),
      .i_push_data (push_request),
      .o_pop_valid (o_req_valid),
      .i_pop_ready (i_grant),
      .o_pop_data  (head_request),
      .o_count     (req_count)
  );

  always_comb begin
    push_request.addr = word_addr_r;
    push_request.slot = alloc_slot;
    push_request.ctx  = walk_ctx_r;
  end

  assign o_req_addr = head_request.addr;
  assign o_req_slot = head_request.slot;
  assign o_req_ctx = head_request.ctx;

  assign o_idle = !busy_r && !next_valid_r && buf_empty && (req_count == '0);

`ifndef SYNTHESIS
  a_load_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_load |-> !next_valid_r);
  a_step_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    step_r == (busy_r && space && (pad_pos || req_room_r)));
  a_room_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) req_room_r == queue_ready);
  a_grant_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_grant |-> o_req_valid);
  // Check the last-index flags against the walked layer's counts
  a_walk_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) busy_r |->
    (last_word_r == (word_r == walk_layer.wpp_m1)) && (last_kw_r == (kw_r == walk_layer.kw_m1))
      && (last_kh_r == (kh_r == walk_layer.kh_m1)));
`endif

endmodule
