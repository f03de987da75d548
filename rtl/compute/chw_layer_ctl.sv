// Layer control for two layers in flight

module chw_layer_ctl
  import chw_pkg::*;
#(
    parameter int N = ARRAY_DIM
) (
    input logic i_clk,
    input logic i_rst_n,

    // Command processor
    input  logic                                        i_job_start,
    input  logic                                        i_layer_start,
    input  ctx_t                                        i_layer_ctx,
    input  layer_cfg_t                                  i_layer_cfg,
    input  logic                                        i_layer_abort,
    input  logic                                        i_layer_restart,
    input  ctx_t                                        i_restart_ctx,
    input  logic                                        i_compute_idle,
    output logic                                        o_issue_done,
    output logic       [LAYER_CTXS-1:0][LAYER_ID_W-1:0] o_layer_id,

    // Tile sequencer and feeder
    output logic                        o_seq_credit_ok,
    output logic                        o_seq_may_issue,
    input  logic                        i_seq_credit_take,
    input  ctx_t                        i_seq_take_ctx,
    input  logic [SPAD_BYTE_ADDR_W-1:0] i_seq_write_lo,
    input  logic [SPAD_BYTE_ADDR_W-1:0] i_seq_write_hi,
    input  logic [      LAYER_CTXS-1:0] i_seq_issue_done,
    input  ctx_t                        i_seq_read_ctx,
    input  logic [SPAD_BYTE_ADDR_W-1:0] i_seq_read_lo,
    input  logic [SPAD_BYTE_ADDR_W-1:0] i_seq_read_hi,
    output logic                        o_seq_read_ok,
    output logic                        o_seq_retire,
    output logic                        o_seq_rewind,
    output logic                        o_seq_restart,
    output ctx_t                        o_seq_restart_ctx,
    input  logic                        i_feed_quiet,
    output logic                        o_feed_release,

    // Depthwise engine
    output logic                        o_dw_credit_ok,
    output logic                        o_dw_may_issue,
    input  logic                        i_dw_credit_take,
    input  ctx_t                        i_dw_take_ctx,
    input  logic [        CREDIT_W-1:0] i_dw_credit_cancel,
    input  logic [SPAD_BYTE_ADDR_W-1:0] i_dw_write_lo,
    input  logic [SPAD_BYTE_ADDR_W-1:0] i_dw_write_hi,
    input  logic [SPAD_BYTE_ADDR_W-1:0] i_dw_read_lo,
    input  logic [SPAD_BYTE_ADDR_W-1:0] i_dw_read_hi,
    output logic                        o_dw_read_ok,
    input  logic                        i_dw_cancel,
    input  logic                        i_dw_issue_done,
    output logic                        o_dw_retire,
    output logic                        o_dw_rewind,
    output logic                        o_dw_restart,
    input  logic                        i_dw_quiet,
    output logic                        o_dw_release,

    // Drain checker
    input  logic                                    i_credit_return,
    input  logic                                    i_retire,
    input  ctx_t                                    i_retire_ctx,
    input  logic                                    i_rewind,
    input  ctx_t                                    i_rewind_ctx,
    input  logic                                    i_check_tag_valid,
    // Only the tile's ctx, epoch and last flag are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  tile_tag_t                               i_check_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      [   EPOCH_W-1:0]              o_epoch,
    output logic      [LAYER_CTXS-1:0][EPOCH_W-1:0] o_epoch_floor,
    output logic                                    o_check_dw,
    output logic                                    o_issuing_dw,

    // Post-processing
    input logic                                        i_tile_written,
    input ctx_t                                        i_tile_written_ctx,
    input logic                                        i_layer_done,
    input ctx_t                                        i_layer_done_ctx,
    input logic [LAYER_CTXS-1:0]                       i_pool_pending_valid,
    input logic [LAYER_CTXS-1:0][SPAD_BYTE_ADDR_W-1:0] i_pool_pending_lo
);

  localparam int ADDR_W = SPAD_BYTE_ADDR_W;
  localparam int RECORDS = 2 * HOLD_SLOTS;
  localparam int REC_W = $clog2(RECORDS);
  localparam int PTR_W = REC_W + 1;
  localparam int ARRAY_GAP = 2 * N + 8;
  localparam int DW_GAP = 1;
  localparam int GAP_W = $clog2(ARRAY_GAP + 1);
  localparam int PICK_W = $clog2(LAYER_CTXS + 1);

  // Pending write of one issued tile
  typedef struct packed {
    ctx_t              ctx;
    logic [ADDR_W-1:0] lo;
    logic [ADDR_W-1:0] hi;
  } record_t;

  // Record pointers after the events of one cycle
  typedef struct packed {
    logic [PTR_W-1:0]                 wr;
    logic [LAYER_CTXS-1:0][PTR_W-1:0] unret;
  } pointers_t;

  // Layers in flight
  logic      [LAYER_CTXS-1:0]                 active_r;
  logic      [LAYER_CTXS-1:0]                 active_nxt;
  logic      [LAYER_CTXS-1:0]                 depthwise_r;
  logic      [LAYER_CTXS-1:0]                 pooled_r;
  logic      [LAYER_CTXS-1:0]                 residual_r;
  ctx_t                                       newest_r;
  logic                                       start_seen_r;
  logic      [LAYER_CTXS-1:0][LAYER_ID_W-1:0] layer_id_r;
  logic                                       both;
  logic                                       split;
  ctx_t                                       young;
  ctx_t                                       old;
  logic      [LAYER_CTXS-1:0]                 issue_done;
  ctx_t                                       issuing;

  // Spans and start check
  logic      [LAYER_CTXS-1:0]                 span_done;
  logic      [LAYER_CTXS-1:0][    ADDR_W-1:0] out_lo;
  logic      [LAYER_CTXS-1:0][    ADDR_W-1:0] out_hi;
  logic      [LAYER_CTXS-1:0][    ADDR_W-1:0] wgt_lo;
  logic      [LAYER_CTXS-1:0][    ADDR_W-1:0] wgt_hi;
  logic      [LAYER_CTXS-1:0][    ADDR_W-1:0] param_lo;
  logic      [LAYER_CTXS-1:0][    ADDR_W-1:0] param_hi;
  logic      [LAYER_CTXS-1:0]                 start_meet_r;
  logic                                       spans_ready_r;

  // Write records
  record_t                                    rec_r            [     RECORDS];
  logic      [     PTR_W-1:0]                 rd_r;
  logic      [     PTR_W-1:0]                 rd_nxt;
  logic      [     PTR_W-1:0]                 ret_r;
  logic      [     PTR_W-1:0]                 ret_nxt;
  logic      [     PTR_W-1:0]                 wr_r;
  logic      [     PTR_W-1:0]                 wr_nxt;
  logic      [LAYER_CTXS-1:0][     PTR_W-1:0] unret_r;
  logic      [LAYER_CTXS-1:0][     PTR_W-1:0] unret_nxt;
  pointers_t                                  outcome          [LAYER_CTXS+1];
  logic      [  LAYER_CTXS:0]                 outcome_room;
  logic      [    PICK_W-1:0]                 pick;
  logic                                       push;
  record_t                                    push_record;
  logic      [     PTR_W-1:0]                 rec_count;
  logic      [   RECORDS-1:0]                 rec_meet;
  logic      [   RECORDS-1:0]                 dw_rec_meet;
  logic                                       pool_meet;
  logic                                       dw_pool_meet;
  logic      [    ADDR_W-1:0]                 pend_lo;
  logic                                       read_ok_r;
  logic                                       dw_read_ok_r;

  // Credits
  logic      [  CREDIT_W-1:0]                 credit_r;
  logic      [  CREDIT_W-1:0]                 credit_base;
  logic      [  CREDIT_W-1:0]                 credit_nxt;
  logic                                       credit_ok_r;
  logic                                       refill_r;

  // Epochs
  logic      [   EPOCH_W-1:0]                 epoch_r;
  logic      [   EPOCH_W-1:0]                 epoch_nxt;
  logic      [LAYER_CTXS-1:0][   EPOCH_W-1:0] floor_r;
  logic      [LAYER_CTXS-1:0]                 floor_raise;
  logic                                       rewind_old_cross;
  logic                                       cancel_old_cross;

  // Checker input
  logic      [LAYER_CTXS-1:0]                 entered_r;
  logic                                       sel_dw_r;
  logic                                       want_dw;
  logic      [     GAP_W-1:0]                 quiet_r;
  logic                                       quiet;
  logic                                       quiet_done;

  // Test two byte spans for a common byte
  function automatic logic meets(input logic [ADDR_W-1:0] a_lo, input logic [ADDR_W-1:0] a_hi,
                                 input logic [ADDR_W-1:0] b_lo, input logic [ADDR_W-1:0] b_hi);
    return (a_lo <= b_hi) && (b_lo <= a_hi);
  endfunction

  // Tell whether an epoch is older than a floor, modulo the counter width
  // The rule is the drain checker's, which drops a tile half the range behind its floor too, so
  // that a tile dropped there is never taken as its layer's last tile entered.
  function automatic logic older_than(input logic [EPOCH_W-1:0] epoch,
                                      input logic [EPOCH_W-1:0] floor);
    logic [EPOCH_W-1:0] diff;
    diff = epoch - floor;
    return diff[EPOCH_W-1];
  endfunction

  // Order the two contexts
  assign both  = &active_r;
  assign split = both && (depthwise_r[0] != depthwise_r[1]);
  assign young = newest_r;
  assign old   = both ? !newest_r : (active_r[newest_r] ? newest_r : !newest_r);

  for (genvar c = 0; c < LAYER_CTXS; c++) begin : g_ctx
    assign issue_done[c] = depthwise_r[c] ? i_dw_issue_done : i_seq_issue_done[c];

    // Whole-layer spans
    chw_layer_span u_span (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_start   (i_layer_start && (i_layer_ctx == ctx_t'(c))),
        .i_cfg     (i_layer_cfg),
        .o_done    (span_done[c]),
        .o_out_lo  (out_lo[c]),
        .o_out_hi  (out_hi[c]),
        .o_wgt_lo  (wgt_lo[c]),
        .o_wgt_hi  (wgt_hi[c]),
        .o_param_lo(param_lo[c]),
        .o_param_hi(param_hi[c])
    );

    // Compare the layer's whole-layer reads with the other layer's output
    always_ff @(posedge i_clk) begin
      start_meet_r[c] <= residual_r[c] || meets(wgt_lo[c], wgt_hi[c], out_lo[1-c], out_hi[1-c]) ||
          meets(param_lo[c], param_hi[c], out_lo[1-c], out_hi[1-c]);
    end
  end

  // Track the layers in flight
  always_comb begin
    active_nxt = active_r;
    if (i_layer_done) begin
      active_nxt[i_layer_done_ctx] = 1'b0;
    end
    if (i_layer_start) begin
      active_nxt[i_layer_ctx] = 1'b1;
    end
    if (i_layer_abort) begin
      active_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r     <= '0;
      depthwise_r  <= '0;
      layer_id_r   <= '0;
      pooled_r     <= '0;
      residual_r   <= '0;
      newest_r     <= '0;
      start_seen_r <= 1'b0;
    end else begin
      active_r     <= active_nxt;
      start_seen_r <= i_layer_start;
      if (i_layer_start) begin
        layer_id_r[i_layer_ctx]  <= i_layer_cfg.layer_id;
        depthwise_r[i_layer_ctx] <= i_layer_cfg.depthwise;
        pooled_r[i_layer_ctx]    <= (i_layer_cfg.pool != POOL_NONE);
        residual_r[i_layer_ctx]  <= i_layer_cfg.res_en;
        newest_r                 <= i_layer_ctx;
      end
    end
  end

  // Spans are ready once every layer in flight has its own
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spans_ready_r <= 1'b0;
    end else begin
      spans_ready_r <= (!active_r[0] || span_done[0]) && (!active_r[1] || span_done[1])
                       && !i_layer_start;
    end
  end

  // Give issue to the older layer's engine until it has issued its last tile
  assign issuing = issue_done[old] ? young : old;

  // Behind a depthwise layer the array takes no tile until the checker input has left the engine.
  // A tile taken earlier would wait in the feeder for its release, and a mode change would then
  // wait in DRAIN for a feeder that cannot drain while the depthwise tiles it cancelled are held.
  assign o_seq_may_issue = !(split && depthwise_r[old] && (!i_dw_issue_done || sel_dw_r));
  assign o_dw_may_issue = !(split && !depthwise_r[old] && !i_seq_issue_done[old]);
  assign o_seq_credit_ok = credit_ok_r && o_seq_may_issue && !(split && depthwise_r[issuing]);
  assign o_dw_credit_ok = credit_ok_r && o_dw_may_issue && !(split && !depthwise_r[issuing]);
  assign o_issue_done = issue_done[newest_r] && !start_seen_r;

  // Route retire, rewind and restart to the engine of each layer
  assign rewind_old_cross = i_rewind && split && (i_rewind_ctx == old);
  assign cancel_old_cross = i_dw_cancel && both && depthwise_r[old] && !depthwise_r[young];

  assign o_seq_retire = i_retire && !depthwise_r[i_retire_ctx];
  assign o_dw_retire = i_retire && depthwise_r[i_retire_ctx];
  assign o_seq_rewind = i_rewind && !depthwise_r[i_rewind_ctx];
  assign o_dw_rewind = i_rewind && depthwise_r[i_rewind_ctx];
  assign o_seq_restart = (i_layer_restart && !depthwise_r[i_restart_ctx])
      || (rewind_old_cross && !depthwise_r[young]) || cancel_old_cross;
  assign o_seq_restart_ctx = i_layer_restart ? i_restart_ctx : young;
  assign o_dw_restart = (i_layer_restart && depthwise_r[i_restart_ctx])
      || (rewind_old_cross && depthwise_r[young]);

  // Bump the epoch on every rewind, restart and depthwise cancel
  assign epoch_nxt = epoch_r + EPOCH_W'(i_rewind || i_layer_restart || i_dw_cancel);

  always_comb begin
    floor_raise = '0;
    if (i_rewind) begin
      floor_raise = '1;
    end
    if (i_layer_restart) begin
      floor_raise[i_restart_ctx] = 1'b1;
    end
    if (cancel_old_cross) begin
      floor_raise[young] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r <= '0;
      floor_r <= '0;
    end else begin
      epoch_r <= epoch_nxt;
      for (int c = 0; c < LAYER_CTXS; c++) begin
        if (floor_raise[c] || (i_layer_start && (i_layer_ctx == ctx_t'(c)))) begin
          floor_r[c] <= epoch_nxt;
        end
      end
    end
  end

  assign o_layer_id    = layer_id_r;
  assign o_epoch       = epoch_r;
  assign o_epoch_floor = floor_r;

  // Keep the write record of every issued tile until post-processing has written it
  assign push          = i_seq_credit_take || i_dw_credit_take;

  always_comb begin
    push_record.ctx = i_seq_credit_take ? i_seq_take_ctx : i_dw_take_ctx;
    if (i_seq_credit_take) begin
      push_record.lo = i_seq_write_lo;
      push_record.hi = i_seq_write_hi;
    end else begin
      push_record.lo = i_dw_write_lo;
      push_record.hi = i_dw_write_hi;
    end
    // Pooled outputs are covered by the pending pooled span instead
    if (pooled_r[push_record.ctx]) begin
      push_record.lo = '1;
      push_record.hi = '0;
    end
  end

  // Form the pointers for no push (outcome 0) and for a push into each context (outcome c + 1).
  // The credit take reaches layer control late, through the engines' issue logic, so it only
  // selects one of them.
  always_comb begin
    rd_nxt  = rd_r + PTR_W'(i_tile_written);
    ret_nxt = ret_r + PTR_W'(i_retire);
    if (i_layer_abort) begin
      rd_nxt  = '0;
      ret_nxt = '0;
    end

    for (int k = 0; k <= LAYER_CTXS; k++) begin
      logic [PTR_W-1:0] drop;
      logic [PTR_W-1:0] drop_young;
      outcome[k].wr    = wr_r + PTR_W'(k != 0);
      outcome[k].unret = unret_r;
      if (i_retire) begin
        outcome[k].unret[i_retire_ctx] = outcome[k].unret[i_retire_ctx] - 1'b1;
      end
      for (int c = 0; c < LAYER_CTXS; c++) begin
        if (k == c + 1) begin
          outcome[k].unret[c] = outcome[k].unret[c] + 1'b1;
        end
      end

      // Trim the unretired records of a restart or cancel, youngest layer first
      drop = '0;
      if (i_layer_restart || o_seq_restart || o_dw_restart) begin
        drop = outcome[k].unret[young];
      end
      if (i_dw_cancel) begin
        drop = PTR_W'(i_dw_credit_cancel) + (cancel_old_cross ? outcome[k].unret[young] : '0);
      end
      drop_young = (drop > outcome[k].unret[young]) ? outcome[k].unret[young] : drop;
      outcome[k].wr = outcome[k].wr - drop;
      outcome[k].unret[young] = outcome[k].unret[young] - drop_young;
      outcome[k].unret[!young] = outcome[k].unret[!young] - (drop - drop_young);

      if (i_rewind) begin
        outcome[k].wr    = ret_nxt;
        outcome[k].unret = '0;
      end
      if (i_layer_abort) begin
        outcome[k].wr    = '0;
        outcome[k].unret = '0;
      end

      // Check for a credit and record room after this outcome
      outcome_room[k] = (credit_base - CREDIT_W'(k != 0) != '0)
          && (outcome[k].wr - rd_nxt < PTR_W'(RECORDS));
    end

    // Select the outcome of this cycle's take
    pick      = push ? PICK_W'(push_record.ctx) + 1'b1 : '0;
    wr_nxt    = outcome[pick].wr;
    unret_nxt = outcome[pick].unret;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_r    <= '0;
      ret_r   <= '0;
      wr_r    <= '0;
      unret_r <= '0;
    end else begin
      rd_r    <= rd_nxt;
      ret_r   <= ret_nxt;
      wr_r    <= wr_nxt;
      unret_r <= unret_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      rec_r[wr_r[REC_W-1:0]] <= push_record;
    end
  end

  assign rec_count = wr_r - rd_r;

  // Compare the next tile of each engine with the retiring layer's pending writes
  always_comb begin
    for (int i = 0; i < RECORDS; i++) begin
      logic [REC_W-1:0] offset;
      logic             pending;
      offset = REC_W'(i) - rd_r[REC_W-1:0];
      pending = (PTR_W'(offset) < rec_count) && (rec_r[i].ctx == old);
      rec_meet[i] = pending && meets(i_seq_read_lo, i_seq_read_hi, rec_r[i].lo, rec_r[i].hi);
      dw_rec_meet[i] = pending && meets(i_dw_read_lo, i_dw_read_hi, rec_r[i].lo, rec_r[i].hi);
    end
  end

  assign pend_lo = i_pool_pending_valid[old] ? i_pool_pending_lo[old] : out_lo[old];
  assign pool_meet = pooled_r[old] && meets(i_seq_read_lo, i_seq_read_hi, pend_lo, out_hi[old]);
  assign dw_pool_meet = pooled_r[old] && meets(i_dw_read_lo, i_dw_read_hi, pend_lo, out_hi[old]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_ok_r    <= 1'b0;
      dw_read_ok_r <= 1'b0;
    end else begin
      read_ok_r <= !(both && (i_seq_read_ctx == young)
                     && (!spans_ready_r || start_meet_r[young] || (|rec_meet) || pool_meet));
      dw_read_ok_r <= !(both && (i_dw_take_ctx == young)
                        && (!spans_ready_r || start_meet_r[young] || (|dw_rec_meet) || dw_pool_meet));
    end
  end

  assign o_seq_read_ok = read_ok_r;
  assign o_dw_read_ok = dw_read_ok_r;

  // Count the shared credits, refilled only while the compute units are idle
  assign credit_base = credit_r + CREDIT_W'(i_credit_return) + i_dw_credit_cancel;
  assign credit_nxt = credit_base - CREDIT_W'(i_seq_credit_take) - CREDIT_W'(i_dw_credit_take);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r    <= CREDIT_W'(HOLD_SLOTS);
      credit_ok_r <= 1'b0;
      refill_r    <= 1'b0;
    end else begin
      if (refill_r && i_compute_idle) begin
        credit_r <= CREDIT_W'(HOLD_SLOTS);
        refill_r <= 1'b0;
      end else begin
        credit_r <= credit_nxt;
        refill_r <= refill_r || i_layer_abort || i_job_start;
      end
      credit_ok_r <= outcome_room[pick] && !i_layer_abort;
    end
  end

  // Note the last tile of each layer entering the checker
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entered_r <= '0;
    end else begin
      for (int c = 0; c < LAYER_CTXS; c++) begin
        if ((i_layer_start && (i_layer_ctx == ctx_t'(c))) || floor_raise[c] || i_layer_abort) begin
          entered_r[c] <= 1'b0;
        end else if (i_check_tag_valid && i_check_tag.layer_last && (i_check_tag.ctx == ctx_t'(c))
                     && !older_than(
                i_check_tag.epoch, floor_r[c]
            )) begin
          entered_r[c] <= 1'b1;
        end
      end
    end
  end

  // Switch the checker input to the oldest layer not yet in it, once the engine it leaves is quiet
  always_comb begin
    want_dw = sel_dw_r;
    if (active_r[young] && !entered_r[young]) begin
      want_dw = depthwise_r[young];
    end
    if (active_r[old] && !entered_r[old]) begin
      want_dw = depthwise_r[old];
    end
  end

  // The depthwise engine reports empty only once its last result has left its drain lanes, and
  // the array's first result then comes at least max(K, 32) + 3 cycles after its release, which
  // keeps the checker's spacing of N cycles. The feeder reports empty while its last results are
  // still in the array, so leaving the array waits for them to drain and for that spacing.
  assign quiet = sel_dw_r ? i_dw_quiet : i_feed_quiet;
  assign quiet_done = sel_dw_r ? (quiet_r >= GAP_W'(DW_GAP)) : (quiet_r == GAP_W'(ARRAY_GAP));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sel_dw_r <= 1'b0;
      quiet_r  <= '0;
    end else if ((want_dw != sel_dw_r) && quiet_done) begin
      sel_dw_r <= want_dw;
      quiet_r  <= '0;
    end else if (!quiet) begin
      quiet_r <= '0;
    end else if (quiet_r != GAP_W'(ARRAY_GAP)) begin
      quiet_r <= quiet_r + 1'b1;
    end
  end

  assign o_check_dw     = sel_dw_r;
  assign o_issuing_dw   = depthwise_r[newest_r];
  assign o_feed_release = !sel_dw_r;
  assign o_dw_release   = sel_dw_r;

`ifndef SYNTHESIS
  // Tiles in flight never exceed the hold buffer slots
  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_r <= CREDIT_W'(HOLD_SLOTS));
  a_take_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_seq_credit_take || i_dw_credit_take) |-> credit_r != '0);
  a_one_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_seq_credit_take && i_dw_credit_take));
  a_return_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_credit_return |-> (credit_r != CREDIT_W'(HOLD_SLOTS)) || push);
  a_refill_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    refill_r && i_compute_idle |-> !push && !i_credit_return);

  // The selected credit check is the check of this cycle's credits and pointers
  a_credit_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    outcome_room[pick] == ((credit_nxt != '0) && (wr_nxt - rd_nxt < PTR_W'(RECORDS))));

  // Records stay in order and within their depth
  a_record_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rec_count <= PTR_W'(RECORDS));
  a_retire_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_layer_abort)
    i_retire |-> (ret_r != wr_r) && (rec_r[ret_r[REC_W-1:0]].ctx == i_retire_ctx));
  a_written_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_layer_abort)
    i_tile_written |-> (rd_r != ret_r) && (rec_r[rd_r[REC_W-1:0]].ctx == i_tile_written_ctx));
  a_no_retire_rewind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_retire && i_rewind));

  // A tile of the issuing layer never reads a byte of a pending write record of the retiring
  // layer. The pooled span is left out, because it widens again to the whole output tensor when
  // post-processing closes the layer, before its last write is granted.
  a_seq_read_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_layer_abort)
    i_seq_credit_take && both && (i_seq_take_ctx == young) |-> !(|rec_meet));
  a_dw_read_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_layer_abort)
    i_dw_credit_take && both && (i_dw_take_ctx == young) |-> !(|dw_rec_meet));

  // The feeder holds no tile while the checker input is on the depthwise engine behind it
  a_feed_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_seq_credit_take && split && depthwise_r[old] |-> !sel_dw_r);

  // Layers start only into a free context, and at most two are in flight
  a_start_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_layer_start |-> !active_r[i_layer_ctx]);
  a_rewind_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rewind |-> active_r[i_rewind_ctx]);
`endif

endmodule
