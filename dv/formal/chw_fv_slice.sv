// Feeder, PE array and drain checker slice with its mode checkers

module chw_fv_slice
  import chw_pkg::*;
  import chw_fv_pkg::*;
#(
    parameter int N = 4,
    localparam int GROUPS = N / 2,
    localparam int ROW_W = (GROUPS > 1) ? $clog2(GROUPS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Layer control
    input  layer_cfg_t i_cfg,
    input  logic       i_start,
    input  logic       i_start_ctx,
    input  logic       i_abort,
    input  logic       i_flush,
    output logic       o_chain_empty,
    output logic       o_idle,

    // Tile stream, offered only while o_credit_ok is high
    input  logic              i_tile_valid,
    input  tile_cmd_t         i_tile,
    input  row_base_t [N-1:0] i_tile_rows,
    output logic              o_tile_ready,
    output logic              o_credit_ok,

    // Scratchpad lanes
    output logic      [SPAD_ACT_LANES-1:0] o_act_req_valid,
    output spad_req_t [SPAD_ACT_LANES-1:0] o_act_req,
    input  logic      [SPAD_ACT_LANES-1:0] i_act_req_ready,
    input  logic      [SPAD_ACT_LANES-1:0] i_act_rsp_valid,
    input  spad_rsp_t [SPAD_ACT_LANES-1:0] i_act_rsp,
    output logic      [SPAD_WGT_LANES-1:0] o_wgt_req_valid,
    output spad_req_t [SPAD_WGT_LANES-1:0] o_wgt_req,
    input  logic      [SPAD_WGT_LANES-1:0] i_wgt_req_ready,
    input  logic      [SPAD_WGT_LANES-1:0] i_wgt_rsp_valid,
    input  spad_rsp_t [SPAD_WGT_LANES-1:0] i_wgt_rsp,

    // Drain checker context and pixel output
    input  logic      [1:0][LAYER_ID_W-1:0] i_layer_id,
    input  logic      [1:0][   EPOCH_W-1:0] i_epoch_floor,
    output logic                            o_tag_valid,
    output tile_tag_t                       o_tag,
    output logic                            o_pix_valid,
    output pix_hdr_t                        o_pix,
    input  logic                            i_pix_ready,
    output logic                            o_retire,
    output logic                            o_rewind
);

  logic                                             feed_idle;
  logic                                             drain_idle;
  act_lane_t   [         N-1:0][CHAIN_PAR-1:0]      act;
  logic        [         N-1:0][CHAIN_PAR-1:0][7:0] wgt;
  drain_lane_t [         N-1:0][CHAIN_PAR-1:0]      drain;
  logic                                             credit_return;
  logic        [  CREDIT_W-1:0]                     credit_r;
  logic        [  CREDIT_W-1:0]                     credit_nxt;
  logic                                             credit_ok_r;
  logic                                             refill_r;
  logic                                             refill_nxt;
  logic                                             accept;
  mode_e       [2**FV_ID_W-1:0]                     issued_r;
  logic                                             tag_issued_ok;
  tile_tag_t                                        tag_short;

  // Follow the tiles through the slice
  fv_ghost_t   [         N-1:0][CHAIN_PAR-1:0]      lane_tile;
  fv_ghost_t   [         N-1:0][CHAIN_PAR-1:0]      drain_tile;
  logic        [         N-1:0][CHAIN_PAR-1:0][7:0] wgt_route;
  logic        [         N-1:0][CHAIN_PAR-1:0][7:0] lane_wgt;
  logic        [         N-1:0][CHAIN_PAR-1:0][7:0] lane_act;
  logic        [         N-1:0][        N-1:0]      hop_valid;
  logic        [         N-1:0][        N-1:0][7:0] hop_act;
  logic        [         N-1:0][        N-1:0][7:0] hop_wgt;
  logic        [         N-1:0][        N-1:0]      prod_valid;
  logic        [         N-1:0][        N-1:0]      prod_first;
  logic        [         N-1:0][        N-1:0]      prod_last;
  logic        [         N-1:0][        N-1:0]      drain_valid;
  mode_e       [HOLD_SLOTS-1:0]                     tag_mode;
  logic        [HOLD_SLOTS-1:0][  FV_ID_W-1:0]      tag_id;

  chw_feed #(
      .N(N)
  ) u_feed (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (i_cfg),
      .i_start        (i_start),
      .i_start_ctx    (i_start_ctx),
      .i_abort        (i_abort),
      .i_release      (1'b1),
      .i_flush        (i_flush),
      .o_idle         (feed_idle),
      .o_chain_empty  (o_chain_empty),
      .o_poison       (),
      .i_tile_valid   (i_tile_valid),
      .i_tile         (i_tile),
      .i_tile_rows    (i_tile_rows),
      .o_tile_ready   (o_tile_ready),
      .o_act_req_valid(o_act_req_valid),
      .o_act_req      (o_act_req),
      .i_act_req_ready(i_act_req_ready),
      .i_act_rsp_valid(i_act_rsp_valid),
      .i_act_rsp      (i_act_rsp),
      .o_wgt_req_valid(o_wgt_req_valid),
      .o_wgt_req      (o_wgt_req),
      .i_wgt_req_ready(i_wgt_req_ready),
      .i_wgt_rsp_valid(i_wgt_rsp_valid),
      .i_wgt_rsp      (i_wgt_rsp),
      .o_act          (act),
      .o_wgt          (wgt),
      .o_tag_valid    (o_tag_valid),
      .o_tag          (o_tag)
  );

  chw_array #(
      .N(N)
  ) u_array (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_test (1'b0),
      .i_act  (act),
      .i_wgt  (wgt),
      .o_drain(drain)
  );

  chw_drain #(
      .N(N)
  ) u_drain (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_abort         (i_abort),
      .i_clear         (1'b0),
      .i_layer_id      (i_layer_id),
      .i_epoch_floor   (i_epoch_floor),
      .o_idle          (drain_idle),
      .i_drain         (drain),
      .i_tag_valid     (o_tag_valid),
      .i_tag           (o_tag),
      .o_pix_valid     (o_pix_valid),
      .o_pix           (o_pix),
      .o_pix_acc       (),
      .i_pix_ready     (i_pix_ready),
      .o_credit_return (credit_return),
      .o_retire        (o_retire),
      .o_retire_ctx    (),
      .o_rewind        (o_rewind),
      .o_rewind_ctx    (),
      .o_fault_valid   (),
      .o_fault         (),
      .o_replay        (),
      .o_escalate      (),
      .o_escalate_ctx  (),
      .o_escalate_mode (),
      .o_uncorrectable (),
      .o_vote_corrected()
  );

  assign o_idle     = feed_idle && drain_idle;

  // Hand out a credit per drain checker slot
  // After an abort no tile is offered until the slice is idle and the credits are refilled, as
  // the command processor starts no layer before the compute units are idle.
  assign accept     = i_tile_valid && o_tile_ready;
  assign credit_nxt = credit_r - CREDIT_W'(accept) + CREDIT_W'(credit_return);
  assign refill_nxt = (refill_r && !o_idle) || i_abort;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r    <= CREDIT_W'(HOLD_SLOTS);
      credit_ok_r <= 1'b0;
      refill_r    <= 1'b0;
    end else begin
      credit_r    <= (refill_r && o_idle) ? CREDIT_W'(HOLD_SLOTS) : credit_nxt;
      refill_r    <= refill_nxt;
      credit_ok_r <= (credit_nxt != '0) && !refill_nxt;
    end
  end

  assign o_credit_ok = credit_ok_r;

  // Record the mode each tile was handed over in
  always_ff @(posedge i_clk) begin
    if (accept) begin
      issued_r[i_tile.tag.seq[FV_ID_W-1:0]] <= i_tile.tag.mode;
    end
  end

  assign tag_issued_ok = !o_tag_valid || (o_tag.mode == issued_r[o_tag.seq[FV_ID_W-1:0]]);

  // Name tiles by the low bits of their number alone, which tell apart every tile in flight
  always_comb begin
    tag_short     = o_tag;
    tag_short.seq = SEQ_W'(o_tag.seq[FV_ID_W-1:0]);
  end

  // Check the feeder's chain lanes and tags, observing the router stage
  chw_fv_modes #(
      .N(N)
  ) u_check_feed (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_cur_seq  (SEQ_W'(u_feed.cur_r.tag.seq[FV_ID_W-1:0])),
      .i_op_valid (u_feed.op_valid_r),
      .i_op_mode  (u_feed.op_mode_r),
      .i_act      (act),
      .i_tag_valid(o_tag_valid),
      .i_tag      (tag_short),
      .i_wgt_route(wgt_route),
      .o_lane     (lane_tile),
      .o_wgt      (lane_wgt)
  );

  // Observe the routed weight bytes and the activation bytes at the array input
  for (genvar i = 0; i < N; i++) begin : g_route
    for (genvar p = 0; p < CHAIN_PAR; p++) begin : g_par
      assign wgt_route[i][p] = u_feed.chain_wgt_in[i][p].data;
      assign lane_act[i][p]  = act[i][p].data;
    end
  end

  // Observe the flags of every PE
  for (genvar i = 0; i < N; i++) begin : g_pe_row
    for (genvar j = 0; j < N; j++) begin : g_pe_col
      assign hop_valid[i][j]   = u_array.g_row[i].g_col[j].u_pe.ctrl_r.valid;
      assign hop_act[i][j]     = u_array.g_row[i].g_col[j].u_pe.act_r;
      assign hop_wgt[i][j]     = u_array.g_row[i].g_col[j].u_pe.wgt_r;
      assign prod_valid[i][j]  = u_array.g_row[i].g_col[j].u_pe.prod_valid_r;
      assign prod_first[i][j]  = u_array.g_row[i].g_col[j].u_pe.prod_first_r;
      assign prod_last[i][j]   = u_array.g_row[i].g_col[j].u_pe.prod_last_r;
      assign drain_valid[i][j] = u_array.g_row[i].g_col[j].u_pe.drain_valid_r;
    end
  end

  chw_fv_modes_array #(
      .N(N)
  ) u_check_array (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (1'b0),
      .i_lane       (lane_tile),
      .i_act_byte   (lane_act),
      .i_wgt_byte   (lane_wgt),
      .i_hop_valid  (hop_valid),
      .i_hop_act    (hop_act),
      .i_hop_wgt    (hop_wgt),
      .i_prod_valid (prod_valid),
      .i_prod_first (prod_first),
      .i_prod_last  (prod_last),
      .i_drain_valid(drain_valid),
      .o_drain      (drain_tile)
  );

  // Observe the drain checker's fill, slot table and readout
  for (genvar s = 0; s < HOLD_SLOTS; s++) begin : g_slot
    assign tag_mode[s] = u_drain.tag_r[s].mode;
    assign tag_id[s]   = u_drain.tag_r[s].seq[FV_ID_W-1:0];
  end

  chw_fv_modes_drain #(
      .N(N)
  ) u_check_drain (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (1'b0),
      .i_lane        (drain_tile),
      .i_lane_valid  (u_drain.u_fill.lane_valid_r),
      .i_start       (u_drain.start),
      .i_fill_slot   (u_drain.fill_ptr_r),
      .i_strobe      (u_drain.u_fill.strobe),
      .i_strobe_slot (u_drain.u_fill.strobe_slot),
      .i_strobe_row  (u_drain.u_fill.strobe_row),
      .i_aligned     (u_drain.u_fill.aligned_r),
      .i_aligned_slot(u_drain.u_fill.aligned_slot_r),
      .i_aligned_row (u_drain.u_fill.aligned_row_r),
      .i_filled      (u_drain.filled),
      .i_filled_slot (u_drain.filled_slot),
      .i_tag_mode    (tag_mode),
      .i_tag_id      (tag_id),
      .i_judge_start (u_drain.judge_start),
      .i_decide_slot (u_drain.decide_ptr_r),
      .i_judge_mode  (u_drain.u_judge.i_mode),
      .i_read_issue  (u_drain.u_out.issue),
      .i_read_slot   (u_drain.u_out.i_tile_slot),
      .i_read_row    (u_drain.u_out.step[ROW_W-1:0]),
      .i_read_mode   (u_drain.u_out.i_tile_mode),
      .i_read_abort  (u_drain.u_out.i_abort),
      .i_read_advance(u_drain.u_out.advance),
      .i_dec_valid   (u_drain.u_out.dec_valid_r),
      .i_dec_mode    (u_drain.u_out.dec_mode_r),
      .i_release     (u_drain.release_slot),
      .i_release_slot(u_drain.release_ptr_r)
  );

`ifdef FORMAL
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (tag_issued_ok);
    end
  end
`else
  a_tag_issued_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_issued_ok)
  else $error("a tile tag reached the drain checker with a mode other than its issue mode");
`endif

endmodule
