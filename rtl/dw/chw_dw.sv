// Depthwise engine

module chw_dw
  import chw_pkg::*;
  import chw_dw_pkg::*;
#(
    parameter int N = ARRAY_DIM,
    parameter bit ENABLE_TRIPLE = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Layer control
    input  layer_cfg_t                  i_cfg,
    input  logic                        i_start,
    input  ctx_t                        i_start_ctx,
    input  logic                        i_abort,
    input  mode_e                       i_mode,
    input  logic                        i_issue_hold,
    input  logic                        i_flush,
    input  logic                        i_may_issue,
    input  logic                        i_release,
    input  logic                        i_restart,
    input  logic       [   EPOCH_W-1:0] i_epoch,
    output logic                        o_issue_done,
    output logic                        o_cancel,
    output logic                        o_chain_empty,
    output logic                        o_idle,
    output logic                        o_poison,
    output logic       [LAYER_CTXS-1:0] o_poison_ctx,

    // Issue credits from the shared pool
    input  logic                i_credit_ok,
    output logic                o_credit_take,
    output ctx_t                o_credit_take_ctx,
    output logic [CREDIT_W-1:0] o_credit_cancel,

    // Byte spans of the offered tile for the read-after-write check
    output logic [SPAD_BYTE_ADDR_W-1:0] o_read_lo,
    output logic [SPAD_BYTE_ADDR_W-1:0] o_read_hi,
    output logic [SPAD_BYTE_ADDR_W-1:0] o_write_lo,
    output logic [SPAD_BYTE_ADDR_W-1:0] o_write_hi,
    input  logic                        i_read_ok,

    // Scratchpad lanes
    output logic      [SPAD_DW_LANES-1:0] o_req_valid,
    output spad_req_t [SPAD_DW_LANES-1:0] o_req,
    input  logic      [SPAD_DW_LANES-1:0] i_req_ready,
    input  logic      [SPAD_DW_LANES-1:0] i_rsp_valid,
    input  spad_rsp_t [SPAD_DW_LANES-1:0] i_rsp,

    // Results in the array's drain-lane format, and tile tags
    output drain_lane_t [N-1:0][CHAIN_PAR-1:0] o_drain,
    output logic                               o_tag_valid,
    output tile_tag_t                          o_tag,

    // Retire and rewind of the engine's own tiles from the drain checker
    input logic i_retire,
    input logic i_rewind
);

  localparam int LANE_W = N * 8;
  localparam int LB_W = DW_SLOTS * LANE_W;
  localparam int DRAIN_CYCLES = N + 8;
  localparam int DRAIN_W = $clog2(DRAIN_CYCLES + 1);

  // Mode seen by the sequencer, saturated in a build without TRIPLE
  mode_e                                      seq_mode;

  // Sequencer to fetch
  logic                                       tile_valid;
  dw_tile_t                                   tile;
  logic                                       tile_ready;
  logic                                       seq_tile_ready;
  logic                                       seq_idle;
  logic                                       seq_rise;

  // Tiles dropped before they stream
  logic        [DW_QUEUE_W-1:0]               queued;
  logic                                       hold_r;
  logic                                       rise_seen;
  logic                                       cancel;
  logic                                       drop;

  // Fetch to stream
  logic                                       entry_valid;
  dw_entry_t                                  entry;
  logic                                       entry_pop;
  logic        [DW_SLOTS-1:0]                 stream_slots;
  logic        [           1:0]               stream_pass;
  logic                                       fetch_empty;
  logic                                       fetch_idle;
  logic                                       stream_busy;
  logic        [     N-1:0][71:0]             stage_wgt;

  // Line buffer ports
  logic        [           1:0]               lb_we;
  logic        [DW_LB_ADDR_W-1:0]             lb_waddr;
  logic        [ DW_SLOT_W-1:0]               lb_wslot;
  logic        [    LANE_W-1:0]               lb_wdata;
  logic        [           1:0]               lb_re;
  logic        [           1:0][DW_LB_ADDR_W-1:0] lb_raddr;
  logic        [  DW_SLOTS-1:0]               lb_slots;
  logic        [           1:0]               next_re;
  logic        [           1:0][DW_LB_ADDR_W-1:0] next_raddr;
  logic        [           1:0][  LB_W-1:0]   lb_rdata;

  // Lanes
  dw_ctl_t     [DW_CTL_COPIES-1:0]            ctl;
  logic        [     N-1:0][71:0]             lane_wgt;
  dw_pair_t    [     N-1:0][DW_TAPS-1:0]      tap;
  logic        [     N-1:0]                   fill;
  logic        [     N-1:0]                   fill_dual;
  drain_lane_t [     N-1:0][CHAIN_PAR-1:0]    drain_nxt;
  drain_lane_t [     N-1:0][CHAIN_PAR-1:0]    drain_r;
  logic        [   DRAIN_W-1:0]               drain_count_r;

  assign seq_mode = (!ENABLE_TRIPLE && i_mode == MODE_TRIPLE) ? MODE_DUAL : i_mode;

  // Cancel the tiles that wait fetched or are being fetched when a mode rise is seen, either as
  // the first cycle of the issue hold (QUIESCE) or as a rise of the tile mode. A rewind or a
  // restart drops them as well. The streaming tile always finishes.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= 1'b0;
    end else begin
      hold_r <= i_issue_hold;
    end
  end

  assign rise_seen       = (i_issue_hold && !hold_r) || seq_rise;
  assign drop            = (rise_seen || i_rewind || i_restart) && (queued != '0) && !i_abort;
  assign cancel          = drop && !i_rewind && !i_restart;
  assign o_cancel        = cancel;
  assign o_credit_cancel = drop ? CREDIT_W'(queued) : '0;

  // Refuse the offered tile in a cycle that aborts or drops, as the fetch does
  assign seq_tile_ready = tile_ready && !i_abort && !drop;

  // Tile sequencer
  chw_dw_seq #(
      .N(N)
  ) u_seq (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (i_cfg),
      .i_start        (i_start),
      .i_start_ctx    (i_start_ctx),
      .i_abort        (i_abort),
      .i_mode         (seq_mode),
      .i_issue_hold   (i_issue_hold),
      .i_may_issue    (i_may_issue),
      .i_restart      (i_restart),
      .i_epoch        (i_epoch),
      .o_idle         (seq_idle),
      .o_issue_done   (o_issue_done),
      .o_rise         (seq_rise),
      .i_credit_ok    (i_credit_ok),
      .o_credit_take  (o_credit_take),
      .o_credit_take_ctx(o_credit_take_ctx),
      .i_drop         (drop),
      .i_drop_count   (queued),
      .o_tile_valid   (tile_valid),
      .o_tile         (tile),
      .i_tile_ready   (seq_tile_ready),
      .o_read_lo      (o_read_lo),
      .o_read_hi      (o_read_hi),
      .o_write_lo     (o_write_lo),
      .o_write_hi     (o_write_hi),
      .i_read_ok      (i_read_ok),
      .i_retire       (i_retire),
      .i_rewind       (i_rewind)
  );

  // Fetch and line buffer fill
  chw_dw_fetch #(
      .N(N)
  ) u_fetch (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (i_cfg),
      .i_start       (i_start),
      .i_start_ctx   (i_start_ctx),
      .i_abort       (i_abort),
      .i_flush       (i_flush),
      .i_drop        (drop),
      .o_empty       (fetch_empty),
      .o_idle        (fetch_idle),
      .o_poison      (o_poison),
      .o_poison_ctx  (o_poison_ctx),
      .i_tile_valid  (tile_valid),
      .i_tile        (tile),
      .o_tile_ready  (tile_ready),
      .o_entry_valid (entry_valid),
      .o_entry       (entry),
      .o_queued      (queued),
      .i_entry_pop   (entry_pop),
      .i_stream_slots(stream_slots),
      .i_stream_pass (stream_pass),
      .o_lb_we       (lb_we),
      .o_lb_waddr    (lb_waddr),
      .o_lb_wslot    (lb_wslot),
      .o_lb_wdata    (lb_wdata),
      .i_next_re     (next_re),
      .i_next_raddr  (next_raddr),
      .o_wgt         (stage_wgt),
      .o_req_valid   (o_req_valid),
      .o_req         (o_req),
      .i_req_ready   (i_req_ready),
      .i_rsp_valid   (i_rsp_valid),
      .i_rsp         (i_rsp)
  );

  // Line buffer
  chw_dw_line #(
      .N(N)
  ) u_line (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_we    (lb_we),
      .i_waddr (lb_waddr),
      .i_wslot (lb_wslot),
      .i_wdata (lb_wdata),
      .i_re    (lb_re),
      .i_raddr (lb_raddr),
      .i_rslots(lb_slots),
      .o_rdata (lb_rdata)
  );

  // Window stream
  chw_dw_stream #(
      .N(N)
  ) u_stream (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (i_cfg),
      .i_start      (i_start),
      .i_start_ctx  (i_start_ctx),
      .i_abort      (i_abort),
      .i_release    (i_release),
      .i_drop       (drop),
      .o_busy       (stream_busy),
      .i_entry_valid(entry_valid),
      .i_entry      (entry),
      .o_entry_pop  (entry_pop),
      .o_slots      (stream_slots),
      .o_pass       (stream_pass),
      .o_lb_re      (lb_re),
      .o_lb_raddr   (lb_raddr),
      .o_lb_slots   (lb_slots),
      .o_next_re    (next_re),
      .o_next_raddr (next_raddr),
      .o_ctl        (ctl),
      .o_tag_valid  (o_tag_valid),
      .o_tag        (o_tag)
  );

  // Route the staged weights to the lane copies of the mode
  always_comb begin
    for (int l = 0; l < N; l++) begin
      case (ctl[dw_ctl_copy(l, N)].mode)
        MODE_PERF: lane_wgt[l] = stage_wgt[l];
        MODE_DUAL: lane_wgt[l] = stage_wgt[l%(N/2)];
        default:   lane_wgt[l] = stage_wgt[l%(N/4)];
      endcase
    end
  end

  // Channel lanes
  for (genvar l = 0; l < N; l++) begin : g_lane
    logic [DW_SLOTS-1:0][7:0] even;
    logic [DW_SLOTS-1:0][7:0] odd;

    always_comb begin
      for (int s = 0; s < DW_SLOTS; s++) begin
        even[s] = lb_rdata[0][s*LANE_W+8*l+:8];
        odd[s]  = lb_rdata[1][s*LANE_W+8*l+:8];
      end
    end

    chw_dw_lane #(
        .N   (N),
        .LANE(l)
    ) u_lane (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_flush(i_flush || i_abort),
        .i_ctl      (ctl[dw_ctl_copy(l, N)]),
        .i_even     (even),
        .i_odd      (odd),
        .i_wgt      (lane_wgt[l]),
        .o_tap      (tap[l]),
        .o_fill     (fill[l]),
        .o_fill_dual(fill_dual[l])
    );
  end

  // Place each lane copy on the drain lane of its output copy
  always_comb begin
    drain_nxt = '0;
    for (int j = 0; j < N; j++) begin
      int dual;
      dual = j / 2 + (j % 2) * (N / 2);

      // Performance and dual
      drain_nxt[j][0].valid = tap[j][MODE_PERF].v0 || tap[dual][MODE_DUAL].v0;
      drain_nxt[j][0].data  = tap[j][MODE_PERF].d0 | tap[dual][MODE_DUAL].d0;
      drain_nxt[j][1].valid = tap[j][MODE_PERF].v1 || tap[dual][MODE_DUAL].v1;
      drain_nxt[j][1].data  = tap[j][MODE_PERF].d1 | tap[dual][MODE_DUAL].d1;

      // Triple copies, and zeros on the geometry's channels that no lane computes
      if (j < N / 2) begin
        if (j % 2 == 0) begin
          drain_nxt[j][0].valid |= tap[j/2][MODE_TRIPLE].v0;
          drain_nxt[j][0].data  |= tap[j/2][MODE_TRIPLE].d0;
          drain_nxt[j][1].valid |= tap[j/2+N/2][MODE_TRIPLE].v1;
          drain_nxt[j][1].data  |= tap[j/2+N/2][MODE_TRIPLE].d1;
        end else begin
          drain_nxt[j][0].valid |= tap[j/2+N/4][MODE_TRIPLE].v0;
          drain_nxt[j][0].data  |= tap[j/2+N/4][MODE_TRIPLE].d0;
        end
      end else begin
        // Take the three copies' valid bits from lanes of three control copies. Lane j / 2 of
        // the second quarter has its DUAL tap at the drain cycle of column j.
        drain_nxt[j][0].valid |= fill[j];
        if (j % 2 == 0) begin
          drain_nxt[j][1].valid |= fill_dual[j/2];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_r <= '0;
    end else begin
      drain_r <= drain_nxt;
    end
  end

  assign o_drain = drain_r;

  // Count down the lane pipeline after the stream stops
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_count_r <= '0;
    end else if (stream_busy) begin
      drain_count_r <= DRAIN_W'(DRAIN_CYCLES);
    end else if (drain_count_r != '0) begin
      drain_count_r <= drain_count_r - 1'b1;
    end
  end

  // Report the chain empty once the last result of the streamed tiles has left the drain lanes
  assign o_chain_empty = fetch_empty && !stream_busy && (drain_count_r == '0);
  assign o_idle = seq_idle && fetch_idle && !stream_busy && (drain_count_r == '0);

`ifndef SYNTHESIS
  // Every tile keeps the three start lanes live together
  a_start_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (drain_r[0][0].valid == drain_r[1][0].valid) && (drain_r[0][0].valid == drain_r[0][1].valid));

  // Cancelled credits never exceed the tiles that wait
  a_cancel_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_credit_cancel <= CREDIT_W'(DW_QUEUE));

  // A tile is taken only with a credit and in issue order
  a_take_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_credit_take |-> i_credit_ok && i_may_issue);
`endif

endmodule
