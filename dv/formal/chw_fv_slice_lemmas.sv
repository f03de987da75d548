// Helper invariants of the proof slice

module chw_fv_slice_lemmas
  import chw_pkg::*;
  import chw_drain_pkg::*;
  import chw_fv_pkg::*;
#(
    parameter int N = 4,
    localparam int GROUPS = N / 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Credits of the slice
    input logic [CREDIT_W-1:0] i_credit,
    input logic                i_credit_ok,
    input logic                i_refill,
    input logic                i_idle
);

  // The invariants read u_feed, u_drain and u_fv_modes of the slice by upward reference.

  localparam int FLUSH_CYCLES = 3 * N + 8;
  localparam int TAG_DRAIN = (N - 1) / 2 + 5;
  localparam int STAGE_PAIRS = 6;
  localparam int TILE_QUEUE = 4;
  localparam int TAG_QUEUE = 2;
  localparam int TILE_W = $bits(tile_tag_t) + 2 * N;
  localparam int COUNT_W = $clog2(2 * HOLD_SLOTS + 1);

  typedef logic [FV_ID_W-1:0] id_t;

  logic                        accept;
  id_t                         next_id_r;
  logic      [    COUNT_W-1:0] lost_r;
  logic      [    COUNT_W-1:0] tags_held;
  logic      [    COUNT_W-1:0] in_feed;
  logic      [    COUNT_W-1:0] alive;
  logic      [    COUNT_W-1:0] pos_tag_out;
  logic      [    COUNT_W-1:0] pos_tag_queue;
  logic      [    COUNT_W-1:0] pos_cur;
  logic      [    COUNT_W-1:0] pos_tile_queue;
  tile_tag_t                   tag_queue_entry [ TAG_QUEUE];
  tile_tag_t                   tile_queue_entry[TILE_QUEUE];

  // Invariants
  logic                        seq_ok;
  logic                        fifo_ok;
  logic                        credit_ok;
  logic                        count_ok;
  logic      [ HOLD_SLOTS-1:0] ring_tag_ok;
  logic      [ HOLD_SLOTS-1:0] ring_start_ok;
  logic                        lockstep_ok;
  logic      [ HOLD_SLOTS-1:0] slot_id_ok;
  logic                        feed_id_ok;
  logic                        issued_ok;
  logic      [ HOLD_SLOTS-1:0] slot_ghost_ok;
  logic      [ HOLD_SLOTS-1:0] slot_tag_ok;
  logic      [ HOLD_SLOTS-1:0] flags_ok;
  logic                        fill_ok;
  logic      [     GROUPS-1:0] fill_strobe_ok;
  logic                        marker_ok;
  logic                        sweep_ok;
  logic                        read_ok;
  logic      [ HOLD_SLOTS-1:0] hold_ok;
  logic                        out_ok;
  logic                        rows_ok;
  logic                        stages_ok;
  logic      [STAGE_PAIRS-1:0] behind;
  logic      [ HOLD_SLOTS-1:0] order_ok;
  logic      [ HOLD_SLOTS-1:0] sweep_slot_ok;
  logic                        lemmas_ok;

  // Distance of a slot from the release pointer
  function automatic logic [SLOT_W-1:0] from_release(input logic [SLOT_W-1:0] slot);
    return slot - u_drain.release_ptr_r;
  endfunction

  // Slot held in ring order from the release pointer up to a pointer, or the whole ring when full
  function automatic logic in_ring(input logic [SLOT_W-1:0] slot, input logic [SLOT_W-1:0] ptr,
                                   input logic full);
    return full || (from_release(slot) < from_release(ptr));
  endfunction

  // Age of a tile, counted in tiles handed over after it
  function automatic id_t age(input tile_tag_t tag);
    return next_id_r - tag.seq[FV_ID_W-1:0];
  endfunction

  // Tile with its place in the order of tiles alive
  function automatic logic placed(input tile_tag_t tag, input logic [COUNT_W-1:0] pos);
    return int'(age(tag)) == int'(alive) - int'(pos) + int'(lost_r);
  endfunction

  // Mode recorded at hand-over for a tile
  function automatic logic issued(input tile_tag_t tag);
    return u_fv_modes.issued_r[tag.seq[FV_ID_W-1:0]] == tag.mode;
  endfunction

  // Number the tiles as the harness does, and count those dropped by an abort before their tag
  assign accept = u_feed.i_tile_valid && u_feed.o_tile_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_id_r <= '0;
      lost_r    <= '0;
    end else begin
      if (accept) begin
        next_id_r <= next_id_r + 1'b1;
      end
      if (i_refill && i_idle) begin
        lost_r <= '0;
      end else if (u_feed.i_abort) begin
        lost_r <= lost_r + COUNT_W'(u_feed.cur_valid_r) + COUNT_W'(u_feed.queue_count);
      end
    end
  end

  // Count the tiles alive, oldest first
  // They wait in the slots with a tag, at the tag output, in the tag queue, as the tile being fed
  // and in the tile queue.
  always_comb begin
    tags_held = '0;
    for (int s = 0; s < HOLD_SLOTS; s++) begin
      tags_held = tags_held + COUNT_W'(u_drain.has_tag_r[s]);
    end
  end

  assign pos_tag_out    = tags_held;
  assign pos_tag_queue  = pos_tag_out + COUNT_W'(u_feed.u_tag.tag_valid_r);
  assign pos_cur        = pos_tag_queue + COUNT_W'(u_feed.u_tag.u_queue.count_r);
  assign pos_tile_queue = pos_cur + COUNT_W'(u_feed.cur_valid_r);
  assign alive          = pos_tile_queue + COUNT_W'(u_feed.queue_count);
  assign in_feed        = alive - tags_held;

  // Read the queue entries oldest first
  for (genvar k = 0; k < TAG_QUEUE; k++) begin : g_tag_queue
    int index;

    assign index = (int'(u_feed.u_tag.u_queue.rd_ptr_r) + k) % TAG_QUEUE;
    assign tag_queue_entry[k] = u_feed.u_tag.u_queue.mem_r[index];
  end

  for (genvar k = 0; k < TILE_QUEUE; k++) begin : g_tile_queue
    int index;
    logic [TILE_W-1:0] word;

    assign index = (int'(u_feed.u_tile_queue.rd_ptr_r) + k) % TILE_QUEUE;
    assign word = u_feed.u_tile_queue.mem_r[index];
    assign tile_queue_entry[k] = tile_tag_t'(word[TILE_W-1-:$bits(tile_tag_t)]);
  end

  // Hand tiles over with tile numbers that count up by one
  assign seq_ok = !accept || (u_feed.i_tile.tag.seq[FV_ID_W-1:0] == next_id_r);

  // Keep both queues' pointers in step with their counts
  assign fifo_ok = (int'(u_feed.u_tag.u_queue.count_r) <= 1)
                && (u_feed.u_tag.u_queue.wr_ptr_r
                    == u_feed.u_tag.u_queue.rd_ptr_r + u_feed.u_tag.u_queue.count_r[0])
                && (int'(u_feed.u_tile_queue.count_r) <= TILE_QUEUE)
                && (u_feed.u_tile_queue.wr_ptr_r
                    == u_feed.u_tile_queue.rd_ptr_r + u_feed.u_tile_queue.count_r[1:0]);

  // Offer a credit only while one is free and no refill is due
  assign credit_ok = !i_credit_ok || ((i_credit != '0) && !i_refill);

  // Count every tile handed over and not yet released, or dropped by an abort, against the credits
  assign count_ok = (int'(i_credit) + int'(u_drain.credit_r) + int'(alive) + int'(lost_r)
                     == HOLD_SLOTS) && (i_refill || (lost_r == '0));

  // Hold tags and starts in ring order from the release pointer, a start one cycle behind its tag
  for (genvar s = 0; s < HOLD_SLOTS; s++) begin : g_ring
    assign ring_tag_ok[s] = u_drain.has_tag_r[s] == in_ring(
        s, u_drain.tag_ptr_r, int'(tags_held) == HOLD_SLOTS
    );
    assign ring_start_ok[s] = u_drain.started_r[s] == in_ring(
        s, u_drain.fill_ptr_r, u_drain.started_r == '1
    );
  end

  assign lockstep_ok = ((int'(tags_held) != HOLD_SLOTS)
                       || (u_drain.tag_ptr_r == u_drain.release_ptr_r))
                    && ((u_drain.started_r != '1) || (u_drain.fill_ptr_r == u_drain.release_ptr_r))
                    && ((u_drain.fill_ptr_r == u_drain.tag_ptr_r)
                         ? (u_drain.started_r == u_drain.has_tag_r)
                         : ((u_drain.fill_ptr_r + 1'b1 == u_drain.tag_ptr_r) && u_drain.start
                            && !u_drain.started_r[u_drain.fill_ptr_r]
                            && u_drain.has_tag_r[u_drain.fill_ptr_r]));

  // Number the tiles alive consecutively up to the last one handed over
  for (genvar s = 0; s < HOLD_SLOTS; s++) begin : g_slot_id
    assign slot_id_ok[s] = !u_drain.has_tag_r[s] || placed(
        u_drain.tag_r[s], COUNT_W'(from_release(s))
    );
  end

  always_comb begin
    feed_id_ok = 1'b1;
    issued_ok  = 1'b1;
    if (u_feed.u_tag.tag_valid_r) begin
      feed_id_ok = feed_id_ok && placed(u_feed.u_tag.tag_r, pos_tag_out);
      issued_ok  = issued_ok && issued(u_feed.u_tag.tag_r);
    end
    for (int k = 0; k < TAG_QUEUE; k++) begin
      if (k < int'(u_feed.u_tag.u_queue.count_r)) begin
        feed_id_ok = feed_id_ok && placed(tag_queue_entry[k], pos_tag_queue + COUNT_W'(k));
        issued_ok  = issued_ok && issued(tag_queue_entry[k]);
      end
    end
    if (u_feed.cur_valid_r) begin
      feed_id_ok = feed_id_ok && placed(u_feed.cur_r.tag, pos_cur);
      issued_ok  = issued_ok && issued(u_feed.cur_r.tag);
    end
    for (int k = 0; k < TILE_QUEUE; k++) begin
      if (k < int'(u_feed.queue_count)) begin
        feed_id_ok = feed_id_ok && placed(tile_queue_entry[k], pos_tile_queue + COUNT_W'(k));
        issued_ok  = issued_ok && issued(tile_queue_entry[k]);
      end
    end
  end

  // Slot that a fill stage works on
  function automatic logic in_fill(input logic [SLOT_W-1:0] slot);
    logic found;
    found = (u_drain.u_fill.busy_r && (u_drain.u_fill.slot_r == slot))
         || (u_drain.u_fill.aligned_r && (u_drain.u_fill.aligned_slot_r == slot))
         || (u_drain.u_fill.filled_r && (u_drain.u_fill.filled_slot_r == slot));
    for (int g = 1; g < GROUPS; g++) begin
      found = found || (u_drain.u_fill.strobe_r[g] && (u_drain.u_fill.strobe_slot_r[g] == slot));
    end
    return found;
  endfunction

  // Match the tile the checker follows in a slot with the slot's start and its tag
  for (genvar s = 0; s < HOLD_SLOTS; s++) begin : g_slot
    fv_ghost_t ghost;

    assign ghost = u_fv_modes.u_check_drain.slot_r[s];
    assign slot_ghost_ok[s] = (ghost.valid == u_drain.started_r[s]);
    assign slot_tag_ok[s] = !u_drain.started_r[s]
                         || ((ghost.mode == u_drain.tag_r[s].mode)
                             && (ghost.id == u_drain.tag_r[s].seq[FV_ID_W-1:0]));
    assign flags_ok[s] = (!u_drain.filled_r[s] || u_drain.started_r[s])
                      && (!u_drain.started_r[s] || u_drain.filled_r[s] || in_fill(
        SLOT_W'(s)
    )) && (!u_drain.sent_r[s] || u_drain.read_done_r[s]) &&
        (u_drain.state_r[s] inside {SLOT_OPEN, SLOT_COMMIT, SLOT_DROP});
  end

  // Keep the slot of every fill stage open until its tile is filled
  function automatic logic filling(input logic [SLOT_W-1:0] slot);
    return u_drain.started_r[slot] && !u_drain.filled_r[slot];
  endfunction

  assign fill_strobe_ok[0] = !u_drain.u_fill.busy_r || filling(u_drain.u_fill.slot_r);

  for (genvar g = 1; g < GROUPS; g++) begin : g_strobe
    assign fill_strobe_ok[g] = !u_drain.u_fill.strobe_r[g] || filling(
        u_drain.u_fill.strobe_slot_r[g]
    );
  end

  assign fill_ok = (&fill_strobe_ok) && (!u_drain.u_fill.aligned_r || filling(
      u_drain.u_fill.aligned_slot_r
  )) && (!u_drain.u_fill.filled_r || filling(
      u_drain.u_fill.filled_slot_r
  ));

  // Keep one tag queue entry for each last operand between the router and the tag output
  assign marker_ok = int'(u_feed.u_tag.u_queue.count_r)
                  == int'(u_feed.op_valid_r && u_feed.op_last_r) + $countones(
      u_feed.u_tag.marker_r
  );

  // Sweep only once the fill and the tag path are empty
  assign sweep_ok = (int'(u_drain.flush_r) <= FLUSH_CYCLES)
                 && (i_refill || ((u_drain.flush_r == '0) && !u_drain.sweep_r))
                 && ((u_drain.flush_r == '0) || (!u_feed.cur_valid_r && (u_feed.queue_count == '0)
                                                 && !u_feed.op_valid_r))
                 && ((u_drain.flush_r == '0) || (int'(u_drain.flush_r) > FLUSH_CYCLES - TAG_DRAIN)
                     || ((in_feed == '0) && (u_feed.u_tag.marker_r == '0)))
                 && (!u_drain.sweep_r || (!u_drain.u_fill.busy_r && (u_drain.u_fill.strobe_r == '0)
                                          && !u_drain.u_fill.aligned_r
                                          && !u_drain.u_fill.filled_r && (in_feed == '0)));

  // Read only committed slots whose rows are written
  assign read_ok = !u_drain.read_tile_valid || (u_drain.has_tag_r[u_drain.read_ptr_r]
                                                && u_drain.started_r[u_drain.read_ptr_r]);

  // Follow every written row step of a started slot with its tile
  for (genvar s = 0; s < HOLD_SLOTS; s++) begin : g_hold
    logic [GROUPS-1:0][GROUPS-1:0] row_ok;

    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      for (genvar r = 0; r < GROUPS; r++) begin : g_row
        logic written;

        assign written = u_drain.filled_r[s]
                      || (u_drain.started_r[s] && (u_drain.rows_slot_r == SLOT_W'(s))
                          && (int'(u_drain.rows_count_r) > r));
        assign row_ok[g][r] = !written || (u_fv_modes.u_check_drain.g_step[g].hold_r[s][r]
                                           == u_fv_modes.u_check_drain.slot_r[s]);
      end
    end

    assign hold_ok[s] = &row_ok;
  end

  // Keep the row count with one of the two tiles started last
  assign rows_ok = (u_drain.rows_count_r == '0)
                || (SLOT_W'(u_drain.fill_ptr_r - u_drain.rows_slot_r) == SLOT_W'(1))
                || ((SLOT_W'(u_drain.fill_ptr_r - u_drain.rows_slot_r) == SLOT_W'(2))
                    && in_fill(
      u_drain.fill_ptr_r - 1'b1
  ));

  // Follow the readout stages with their modes
  assign out_ok = (u_fv_modes.u_check_drain.req_r.valid == u_drain.u_out.req_valid_r)
               && (u_fv_modes.u_check_drain.fetch_r.valid == u_drain.u_out.read_valid_r)
               && (u_fv_modes.u_check_drain.dec_r.valid == u_drain.u_out.dec_valid_r)
               && (!u_drain.u_out.req_valid_r
                   || (u_fv_modes.u_check_drain.req_r.mode == u_drain.u_out.req_mode_r))
               && (!u_drain.u_out.read_valid_r
                   || (u_fv_modes.u_check_drain.fetch_r.mode == u_drain.u_out.read_mode_r));

  // Read pixels only of committed slots not yet sent, the last one after the slot's read is done
  function automatic logic stage_ok(input logic valid, input logic [SLOT_W-1:0] slot,
                                    input logic last);
    return !valid || (u_drain.has_tag_r[slot] && (u_drain.state_r[slot] == SLOT_COMMIT)
                      && !u_drain.sent_r[slot] && (!last || u_drain.read_done_r[slot]));
  endfunction

  // Hold no pixel of a slot behind the last pixel of that slot
  // Each pair takes an older readout stage and a younger one.
  function automatic logic behind_ok(input logic valid, input logic [SLOT_W-1:0] slot,
                                     input logic last, input logic valid_young,
                                     input logic [SLOT_W-1:0] slot_young);
    return !(valid && last && valid_young && (slot == slot_young));
  endfunction

  assign behind[0] = behind_ok(
      u_drain.u_out.out_valid_r,
      u_drain.u_out.out_slot_r,
      u_drain.u_out.out_hdr_r.tile_last,
      u_drain.u_out.dec_valid_r,
      u_drain.u_out.dec_slot_r
  );
  assign behind[1] = behind_ok(
      u_drain.u_out.out_valid_r,
      u_drain.u_out.out_slot_r,
      u_drain.u_out.out_hdr_r.tile_last,
      u_drain.u_out.read_valid_r,
      u_drain.u_out.read_slot_r
  );
  assign behind[2] = behind_ok(
      u_drain.u_out.out_valid_r,
      u_drain.u_out.out_slot_r,
      u_drain.u_out.out_hdr_r.tile_last,
      u_drain.u_out.req_valid_r,
      u_drain.u_out.req_slot_r
  );
  assign behind[3] = behind_ok(
      u_drain.u_out.dec_valid_r,
      u_drain.u_out.dec_slot_r,
      u_drain.u_out.dec_last_r,
      u_drain.u_out.read_valid_r,
      u_drain.u_out.read_slot_r
  );
  assign behind[4] = behind_ok(
      u_drain.u_out.dec_valid_r,
      u_drain.u_out.dec_slot_r,
      u_drain.u_out.dec_last_r,
      u_drain.u_out.req_valid_r,
      u_drain.u_out.req_slot_r
  );
  assign behind[5] = behind_ok(
      u_drain.u_out.read_valid_r,
      u_drain.u_out.read_slot_r,
      u_drain.u_out.read_last_r,
      u_drain.u_out.req_valid_r,
      u_drain.u_out.req_slot_r
  );

  assign stages_ok = (&behind) && stage_ok(
      u_drain.u_out.req_valid_r, u_drain.u_out.req_slot_r, u_drain.u_out.req_last_r
  ) && stage_ok(
      u_drain.u_out.read_valid_r, u_drain.u_out.read_slot_r, u_drain.u_out.read_last_r
  ) && stage_ok(
      u_drain.u_out.dec_valid_r, u_drain.u_out.dec_slot_r, u_drain.u_out.dec_last_r
  ) && stage_ok(
      u_drain.u_out.out_valid_r, u_drain.u_out.out_slot_r, u_drain.u_out.out_hdr_r.tile_last
  );

  // Decide slots in ring order from the release pointer, apart from the sweep
  for (genvar s = 0; s < HOLD_SLOTS; s++) begin : g_order
    logic decided;

    assign decided = (u_drain.state_r[s] != SLOT_OPEN);
    assign order_ok[s] = (!decided || (u_drain.has_tag_r[s] && u_drain.started_r[s]))
                      && (!u_drain.read_done_r[s] || (u_drain.has_tag_r[s] && decided))
                      && (!u_drain.discard_r[s] || u_drain.occupied[s])
                      && (u_drain.sweep_r || (decided == in_ring(
        s,
        u_drain.decide_ptr_r,
        (u_drain.state_r[u_drain.release_ptr_r] != SLOT_OPEN)
            && (u_drain.decide_ptr_r == u_drain.release_ptr_r)
    )));
    assign sweep_slot_ok[s] = !u_drain.sweep_r
                           || ((!u_drain.occupied[s] || u_drain.discard_r[s])
                               && ((u_drain.state_r[s] != SLOT_COMMIT) || u_drain.sent_r[s]));
  end

  assign lemmas_ok = seq_ok && fifo_ok && credit_ok && count_ok && (&ring_tag_ok)
                  && (&ring_start_ok) && lockstep_ok && (&slot_id_ok) && feed_id_ok && issued_ok
                  && (&slot_ghost_ok) && (&slot_tag_ok) && (&flags_ok) && fill_ok && marker_ok
                  && sweep_ok && read_ok && (&hold_ok) && rows_ok && out_ok && stages_ok
                  && (&order_ok) && (&sweep_slot_ok);

`ifdef FORMAL
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (seq_ok);
      assert (fifo_ok);
      assert (credit_ok);
      assert (count_ok);
      assert (&ring_tag_ok);
      assert (&ring_start_ok);
      assert (lockstep_ok);
      assert (&slot_id_ok);
      assert (feed_id_ok);
      assert (issued_ok);
      assert (&slot_ghost_ok);
      assert (&slot_tag_ok);
      assert (&flags_ok);
      assert (fill_ok);
      assert (marker_ok);
      assert (sweep_ok);
      assert (read_ok);
      assert (&hold_ok);
      assert (rows_ok);
      assert (out_ok);
      assert (stages_ok);
      assert (&order_ok);
      assert (&sweep_slot_ok);
    end
  end
`else
  a_lemma_slice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lemmas_ok)
  else $error("a helper invariant of the slice proof failed");
`endif

endmodule
