// One mode per tile checkers from the router to the drain checker's readout

module chw_fv_modes_path
  import chw_pkg::*;
  import chw_fv_pkg::*;
#(
    parameter int N = 4,
    // Name tiles by the low FV_ID_W bits of their number alone, which keeps the proofs small
    parameter bit SHORT_IDS = 1'b0,
    // Stop checking after a deposited register upset until the next reset
    parameter bit UPSETS = 1'b0,
    localparam int GROUPS = N / 2,
    localparam int ROW_W = (GROUPS > 1) ? $clog2(GROUPS) : 1,
    localparam int ID_W = SHORT_IDS ? FV_ID_W : SEQ_W,
    localparam int KEY_W = SHORT_IDS ? FV_ID_W : 1 + EPOCH_W + FV_ID_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Bit flips deposited by the testbench into PE or chain lane registers
    input logic i_disturbed,

    // Self-test operands at the array input and depthwise results at the drain checker input
    input logic i_st_active,
    input logic i_check_dw
);

  // The checkers read u_feed, u_array and u_drain of the module that holds this one, by upward
  // hierarchical reference, so that the proof slice and the top level share them.

  fv_ghost_t [         N-1:0][CHAIN_PAR-1:0]      feed_tile;
  fv_ghost_t [         N-1:0][CHAIN_PAR-1:0]      lane_tile;
  fv_ghost_t [         N-1:0][CHAIN_PAR-1:0]      array_tile;
  fv_ghost_t [         N-1:0][CHAIN_PAR-1:0]      drain_tile;
  logic      [         N-1:0][CHAIN_PAR-1:0][7:0] wgt_route;
  logic      [         N-1:0][CHAIN_PAR-1:0][7:0] lane_wgt;
  logic      [         N-1:0][CHAIN_PAR-1:0][7:0] lane_act;
  logic      [         N-1:0][        N-1:0]      hop_valid;
  logic      [         N-1:0][        N-1:0][7:0] hop_act;
  logic      [         N-1:0][        N-1:0][7:0] hop_wgt;
  logic      [         N-1:0][        N-1:0]      prod_valid;
  logic      [         N-1:0][        N-1:0]      prod_first;
  logic      [         N-1:0][        N-1:0]      prod_last;
  logic      [         N-1:0][        N-1:0]      drain_valid;
  mode_e     [HOLD_SLOTS-1:0]                     tag_mode;
  logic      [HOLD_SLOTS-1:0][  FV_ID_W-1:0]      tag_id;
  tile_tag_t                                      tag_short;
  logic                                           accept;
  mode_e     [  2**KEY_W-1:0]                     issued_r;
  logic                                           tag_issued_ok;
  logic                                           check_rst_n;

  if (UPSETS) begin : g_upsets
    logic disturbed_r;

    // Stop following tiles until the next reset once the testbench has flipped a register bit
    // A deposited flip changes operand bytes or flags on purpose, which the checkers would report.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        disturbed_r <= 1'b0;
      end else if (i_disturbed) begin
        disturbed_r <= 1'b1;
      end
    end

    assign check_rst_n = i_rst_n && !disturbed_r && !i_disturbed;
  end else begin : g_steady
    assign check_rst_n = i_rst_n;
  end

  // Name a tile by its context, epoch and tile number, or by the low bits that KEY_W keeps
  function automatic logic [KEY_W-1:0] key_of(input tile_tag_t tag);
    return KEY_W'({tag.ctx, tag.epoch, tag.seq[FV_ID_W-1:0]});
  endfunction

  // Shorten the tile numbers that the feeder's checker follows
  always_comb begin
    tag_short     = u_feed.o_tag;
    tag_short.seq = SEQ_W'(u_feed.o_tag.seq[ID_W-1:0]);
  end

  // Check the feeder's chain lanes and tags, observing the router stage
  chw_fv_modes #(
      .N(N)
  ) u_check_feed (
      .i_clk      (i_clk),
      .i_rst_n    (check_rst_n),
      .i_flush    (u_feed.i_flush),
      .i_cur_seq  (SEQ_W'(u_feed.cur_r.tag.seq[ID_W-1:0])),
      .i_op_valid (u_feed.op_valid_r),
      .i_op_mode  (u_feed.op_mode_r),
      .i_act      (u_feed.o_act),
      .i_tag_valid(u_feed.o_tag_valid),
      .i_tag      (tag_short),
      .i_wgt_route(wgt_route),
      .o_lane     (feed_tile),
      .o_wgt      (lane_wgt)
  );

  // Mark the self-test's operands and the depthwise engine's results as from outside the slice
  for (genvar i = 0; i < N; i++) begin : g_lane
    for (genvar p = 0; p < CHAIN_PAR; p++) begin : g_par
      assign lane_tile[i][p] = i_st_active ?
          '{valid: u_array.i_act[i][p].ctrl.valid, mode: FV_FOREIGN, id: '0}
          : feed_tile[i][p];
      assign drain_tile[i][p] = (i_check_dw && !i_st_active) ?
          '{valid: u_drain.i_drain[i][p].valid, mode: FV_FOREIGN, id: '0}
          : array_tile[i][p];
    end
  end

  // Observe the routed weight bytes and the activation bytes at the array input
  for (genvar i = 0; i < N; i++) begin : g_route
    for (genvar p = 0; p < CHAIN_PAR; p++) begin : g_par
      assign wgt_route[i][p] = u_feed.chain_wgt_in[i][p].data;
      assign lane_act[i][p]  = u_array.i_act[i][p].data;
    end
  end

  // Observe the flags of every physical PE, spare pair included
  localparam int COLS = N + CHAIN_PAR * SPARE_PAIRS;

  logic [N-1:0][COLS-1:0]      phys_hop_valid;
  logic [N-1:0][COLS-1:0][7:0] phys_hop_act;
  logic [N-1:0][COLS-1:0][7:0] phys_hop_wgt;
  logic [N-1:0][COLS-1:0]      phys_prod_valid;
  logic [N-1:0][COLS-1:0]      phys_prod_first;
  logic [N-1:0][COLS-1:0]      phys_prod_last;
  logic [N-1:0][COLS-1:0]      phys_drain_valid;

  for (genvar i = 0; i < N; i++) begin : g_phys_row
    for (genvar j = 0; j < COLS; j++) begin : g_phys_col
      assign phys_hop_valid[i][j]   = u_array.g_row[i].g_col[j].u_pe.ctrl_r.valid;
      assign phys_hop_act[i][j]     = u_array.g_row[i].g_col[j].u_pe.act_r;
      assign phys_hop_wgt[i][j]     = u_array.g_row[i].g_col[j].u_pe.wgt_r;
      assign phys_prod_valid[i][j]  = u_array.g_row[i].g_col[j].u_pe.prod_valid_r;
      assign phys_prod_first[i][j]  = u_array.g_row[i].g_col[j].u_pe.prod_first_r;
      assign phys_prod_last[i][j]   = u_array.g_row[i].g_col[j].u_pe.prod_last_r;
      assign phys_drain_valid[i][j] = u_array.g_row[i].g_col[j].u_pe.drain_valid_r;
    end
  end

  // Take logical PE (i, j) from the physical column that its class's map copy gives it
  // The checker then follows the logical chains, which the repair multiplexers keep intact.
  for (genvar i = 0; i < N; i++) begin : g_pe_row
    for (genvar j = 0; j < N; j++) begin : g_pe_col
      logic below;
      assign below = u_array.pair_below[i%CHAIN_PAR][j%CHAIN_PAR][j/CHAIN_PAR];
      assign hop_valid[i][j] = below ? phys_hop_valid[i][j] : phys_hop_valid[i][j+CHAIN_PAR];
      assign hop_act[i][j] = below ? phys_hop_act[i][j] : phys_hop_act[i][j+CHAIN_PAR];
      assign hop_wgt[i][j] = below ? phys_hop_wgt[i][j] : phys_hop_wgt[i][j+CHAIN_PAR];
      assign prod_valid[i][j] = below ? phys_prod_valid[i][j] : phys_prod_valid[i][j+CHAIN_PAR];
      assign prod_first[i][j] = below ? phys_prod_first[i][j] : phys_prod_first[i][j+CHAIN_PAR];
      assign prod_last[i][j] = below ? phys_prod_last[i][j] : phys_prod_last[i][j+CHAIN_PAR];
      assign drain_valid[i][j] = below ? phys_drain_valid[i][j] : phys_drain_valid[i][j+CHAIN_PAR];
    end
  end

  chw_fv_modes_array #(
      .N(N)
  ) u_check_array (
      .i_clk        (i_clk),
      .i_rst_n      (check_rst_n),
      .i_clear      (u_array.clear_r[0][0]),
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
      .o_drain      (array_tile)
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
      .i_rst_n       (check_rst_n),
      .i_clear       (u_drain.i_clear),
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

  // Record the mode each tile was handed to the feeder in
  assign accept = u_feed.i_tile_valid && u_feed.o_tile_ready;

  always_ff @(posedge i_clk) begin
    if (accept) begin
      issued_r[key_of(u_feed.i_tile.tag)] <= u_feed.i_tile.tag.mode;
    end
  end

  assign tag_issued_ok = !u_feed.o_tag_valid || (u_feed.o_tag.mode == issued_r[key_of(
      u_feed.o_tag
  )]);

`ifdef FORMAL
  always @(posedge i_clk) begin
    if (check_rst_n) begin
      assert (tag_issued_ok);
    end
  end
`else
  a_tag_issued_mode :
  assert property (@(posedge i_clk) disable iff (!check_rst_n) tag_issued_ok)
  else $error("a tile tag left the feeder with a mode other than its issue mode");
`endif

endmodule
