// Feeder, PE array and drain checker slice with its mode checkers

module chw_fv_slice
  import chw_pkg::*;
#(
    parameter int N = 4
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

  logic                                           feed_idle;
  logic                                           drain_idle;
  act_lane_t   [       N-1:0][CHAIN_PAR-1:0]      act;
  logic        [       N-1:0][CHAIN_PAR-1:0][7:0] wgt;
  drain_lane_t [       N-1:0][CHAIN_PAR-1:0]      drain;
  logic                                           credit_return;
  logic        [CREDIT_W-1:0]                     credit_r;
  logic        [CREDIT_W-1:0]                     credit_nxt;
  logic                                           credit_ok_r;
  logic                                           refill_r;
  logic                                           refill_nxt;
  logic                                           accept;

  chw_feed #(
      .N(N)
  ) u_feed (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_map_corrected(1'b0),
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
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_map_apply(1'b0),
      .i_map_grant(1'b0),
      .i_map_new('0),
      .i_judged_live  (1'b0),
      .o_map(),
      .o_map_corrected(),
      .o_map_event    (),
      .o_map_error(),
      .i_st_active(1'b0),
      .i_st_grant (1'b0),
      .i_clear    (1'b0),
      .i_test     (1'b0),
      .i_act      (act),
      .i_wgt      (wgt),
      .o_drain    (drain)
  );

  chw_drain #(
      .N(N)
  ) u_drain (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_map_corrected(1'b0),
      .o_judged_live  (),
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

  // Follow the tiles through the slice
  chw_fv_modes_path #(
      .N        (N),
      .SHORT_IDS(1'b1)
  ) u_fv_modes (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_disturbed(1'b0),
      .i_st_active(1'b0),
      .i_check_dw (1'b0)
  );

  // Hold the helper invariants of the unbounded drain proof
  // They are written for N = 4, where a tile's tag reaches the drain checker one cycle ahead of
  // its first results. At other sizes the tag can come later.
  if (N == 4) begin : g_lemmas
    chw_fv_slice_lemmas #(
        .N(N)
    ) u_fv_lemmas (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_credit   (credit_r),
        .i_credit_ok(credit_ok_r),
        .i_refill   (refill_r),
        .i_idle     (o_idle)
    );
  end

endmodule
