// Drain checker

module chw_drain
  import chw_pkg::*;
  import chw_drain_pkg::*;
#(
    parameter int N = ARRAY_DIM,
    parameter bit ENABLE_TRIPLE = 1'b1
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_abort,
    input  logic                                  i_clear,
    input  logic [LAYER_CTXS-1:0][LAYER_ID_W-1:0] i_layer_id,
    input  logic [LAYER_CTXS-1:0][   EPOCH_W-1:0] i_epoch_floor,
    output logic                                  o_idle,

    // Drain lanes from the array
    input drain_lane_t [N-1:0][CHAIN_PAR-1:0] i_drain,

    // Tags of fed tiles
    input logic      i_tag_valid,
    input tile_tag_t i_tag,

    // Map copy disagreement in the array, which fails every tile not yet judged
    input  logic i_map_corrected,
    output logic o_judged_live,

    // Checked pixels to post-processing
    output logic                        o_pix_valid,
    output pix_hdr_t                    o_pix,
    output logic     [N-1:0][ACC_W-1:0] o_pix_acc,
    input  logic                        i_pix_ready,

    // Credit, retire and rewind to the sequencer
    output logic o_credit_return,
    output logic o_retire,
    output ctx_t o_retire_ctx,
    output logic o_rewind,
    output ctx_t o_rewind_ctx,

    // Mismatch events
    output logic         o_fault_valid,
    output fault_event_t o_fault,

    // Recovery actions and counts
    output logic                     o_replay,
    output logic                     o_escalate,
    output ctx_t                     o_escalate_ctx,
    output mode_e                    o_escalate_mode,
    output logic                     o_uncorrectable,
    output logic  [VOTE_COUNT_W-1:0] o_vote_corrected
);

  localparam int GROUPS = N / 2;
  localparam int ROW_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int ADDR_W = SLOT_W + ROW_W;
  localparam int ATTEMPT_W = 2;
  localparam int HALF = N / 2;
  localparam int ECC_COUNT_W = 16;
  localparam int FLUSH_CYCLES = 3 * N + 8;
  localparam int FLUSH_W = $clog2(FLUSH_CYCLES + 1);

  // Slot table
  logic         [  HOLD_SLOTS-1:0]                           has_tag_r;
  tile_tag_t    [  HOLD_SLOTS-1:0]                           tag_r;
  logic         [  HOLD_SLOTS-1:0]                           started_r;
  logic         [  HOLD_SLOTS-1:0]                           filled_r;
  tile_flags_t  [  HOLD_SLOTS-1:0]                           flags_r;
  slot_state_e  [  HOLD_SLOTS-1:0]                           state_r;
  logic         [  HOLD_SLOTS-1:0]                           discard_r;
  logic         [  HOLD_SLOTS-1:0]                           read_done_r;
  logic         [  HOLD_SLOTS-1:0]                           sent_r;
  logic         [  HOLD_SLOTS-1:0]                           map_hit_r;
  logic         [  HOLD_SLOTS-1:0]                           occupied;

  // Ring pointers in tile order
  logic         [      SLOT_W-1:0]                           tag_ptr_r;
  logic         [      SLOT_W-1:0]                           fill_ptr_r;
  logic         [      SLOT_W-1:0]                           decide_ptr_r;
  logic         [      SLOT_W-1:0]                           read_ptr_r;
  logic         [      SLOT_W-1:0]                           release_ptr_r;

  // Fill side
  logic                                                      start;
  logic         [      GROUPS-1:0]                           wr_en;
  logic         [      GROUPS-1:0][   ADDR_W-1:0]            wr_addr;
  logic         [           N-1:0][CHAIN_PAR-1:0][ACC_W-1:0] wr_data;
  logic                                                      rows_valid;
  logic         [      SLOT_W-1:0]                           rows_slot;
  logic         [         ROW_W:0]                           rows_count;
  logic         [      SLOT_W-1:0]                           rows_slot_r;
  logic         [         ROW_W:0]                           rows_count_r;
  logic                                                      filled;
  logic                                                      fill_busy;
  logic         [      SLOT_W-1:0]                           filled_slot;
  tile_flags_t                                               filled_flags;

  // Read side
  logic         [         N/4-1:0]                           rd_en;
  logic         [         N/4-1:0][   ADDR_W-1:0]            rd_addr;
  logic         [           N-1:0][CHAIN_PAR-1:0][ACC_W-1:0] rd_data;
  logic         [           N-1:0]                           rd_corrected;
  logic         [           N-1:0]                           rd_uncorrectable;
  logic                                                      read_tile_valid;
  logic                                                      read_skip;
  logic         [         ROW_W:0]                           read_rows;
  logic                                                      read_tile_done;
  logic                                                      out_empty;
  logic                                                      sent;
  logic         [      SLOT_W-1:0]                           sent_slot;
  logic                                                      ecc_corrected;
  logic                                                      ecc_uncorrectable;

  // Verdict
  logic         [     EPOCH_W-1:0]                           head_epoch;
  mode_e                                                     head_mode;
  logic         [       SEQ_W-1:0]                           head_seq;
  logic         [             5:0]                           head_pixels;
  logic                                                      head_parity;
  logic                                                      judge_start;
  logic                                                      judge_clear;
  logic                                                      judge_busy;
  logic                                                      judged;
  logic         [ CORRECTED_W-1:0]                           head_corrected;
  logic                                                      head_ready;
  logic                                                      head_older;
  ctx_t                                                      head_ctx;
  logic         [     EPOCH_W-1:0]                           head_floor;
  logic                                                      head_below_floor;
  logic                                                      head_stale;
  logic                                                      head_redundant;
  miss_t                                                     head_miss;
  logic                                                      decide;
  logic                                                      commit;
  logic                                                      drop;
  logic                                                      mismatch;
  logic                                                      release_slot;
  logic         [     EPOCH_W-1:0]                           epoch_r;
  logic                                                      rewound_r;
  logic         [   ATTEMPT_W-1:0]                           attempt_r;
  logic         [   ATTEMPT_W-1:0]                           attempt_nxt;
  logic                                                      track_r;
  logic         [       PIX_W-1:0]                           track_pixel_r;
  logic         [       PIX_W-1:0]                           track_pixel_hi_r;
  logic         [        CH_W-1:0]                           track_band_r;
  logic         [        CH_W-1:0]                           track_band_hi_r;
  logic         [             3:0]                           track_left_r;
  logic         [             3:0]                           track_cover;
  logic         [             1:0]                           head_pixel_cover;
  logic         [             1:0]                           head_band_cover;
  logic                                                      head_in_track;
  logic                                                      replay;
  logic                                                      escalate;
  logic                                                      uncorrectable;
  mode_e                                                     escalate_mode;
  logic         [ ECC_COUNT_W-1:0]                           votes_corrected_r;
  logic         [ ECC_COUNT_W-1:0]                           hold_corrected_r;
  logic         [ ECC_COUNT_W-1:0]                           hold_uncorrectable_r;

  // Abort flush and sweep
  logic         [     FLUSH_W-1:0]                           flush_r;
  logic                                                      aborting;
  logic                                                      sweep_r;
  logic                                                      sweep_slot;

  // Registered outputs
  logic                                                      credit_r;
  logic                                                      retire_r;
  logic                                                      rewind_r;
  logic                                                      escalate_r;
  ctx_t                                                      verdict_ctx_r;
  mode_e                                                     escalate_mode_r;
  logic                                                      uncorrectable_r;
  logic         [VOTE_COUNT_W-1:0]                           vote_corrected_r;
  logic                                                      fault_valid_r;
  fault_event_t                                              fault_nxt;
  logic                                                      idle_r;

  // Advance a slot pointer around the ring
  function automatic logic [SLOT_W-1:0] next_slot(input logic [SLOT_W-1:0] slot);
    return (slot == SLOT_W'(HOLD_SLOTS - 1)) ? '0 : slot + 1'b1;
  endfunction

  // Saturating event counter step
  function automatic logic [ECC_COUNT_W-1:0] count_up(input logic [ECC_COUNT_W-1:0] count,
                                                      input logic [ECC_COUNT_W-1:0] step);
    logic [ECC_COUNT_W:0] total;
    total = {1'b0, count} + {1'b0, step};
    return total[ECC_COUNT_W] ? '1 : total[ECC_COUNT_W-1:0];
  endfunction

  // Capture, compare and summarize drained rows
  chw_drain_fill #(
      .N            (N),
      .ENABLE_TRIPLE(ENABLE_TRIPLE)
  ) u_fill (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (i_clear),
      .i_drain      (i_drain),
      .i_fill_slot  (fill_ptr_r),
      .o_start      (start),
      .o_busy       (fill_busy),
      .o_wr_en      (wr_en),
      .o_wr_addr    (wr_addr),
      .o_wr_data    (wr_data),
      .o_rows_valid (rows_valid),
      .o_rows_slot  (rows_slot),
      .o_rows_count (rows_count),
      .o_filled     (filled),
      .o_filled_slot(filled_slot),
      .o_flags      (filled_flags)
  );

  // Hold buffer
  chw_drain_hold #(
      .N(N)
  ) u_hold (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_wr_en           (wr_en),
      .i_wr_addr         (wr_addr),
      .i_wr_data         (wr_data),
      .i_rd_en           (rd_en),
      .i_rd_addr         (rd_addr),
      .o_rd_data         (rd_data),
      .o_rd_corrected    (rd_corrected),
      .o_rd_uncorrectable(rd_uncorrectable)
  );

  // Pixel readout
  chw_drain_out #(
      .N            (N),
      .ENABLE_TRIPLE(ENABLE_TRIPLE)
  ) u_out (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_abort            (aborting || i_clear),
      .o_empty            (out_empty),
      .i_tile_valid       (read_tile_valid),
      .i_tile_slot        (read_ptr_r),
      .i_tile_mode        (tag_r[read_ptr_r].mode),
      .i_tile_pixels      (tag_r[read_ptr_r].pixels),
      .i_tile_rows        (read_rows),
      .o_tile_done        (read_tile_done),
      .i_slot_tag         (tag_r),
      .o_rd_en            (rd_en),
      .o_rd_addr          (rd_addr),
      .i_rd_data          (rd_data),
      .i_rd_corrected     (rd_corrected),
      .i_rd_uncorrectable (rd_uncorrectable),
      .o_ecc_corrected    (ecc_corrected),
      .o_ecc_uncorrectable(ecc_uncorrectable),
      .o_pix_valid        (o_pix_valid),
      .o_pix              (o_pix),
      .o_pix_acc          (o_pix_acc),
      .i_pix_ready        (i_pix_ready),
      .o_sent             (sent),
      .o_sent_slot        (sent_slot)
  );

  // Track the row steps written of the tile in flight
  // A clear lines every pointer up at slot 0, so the count of the cut tile must not stay with it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      rows_slot_r  <= '0;
      rows_count_r <= '0;
    end else if (rows_valid) begin
      rows_slot_r  <= rows_slot;
      rows_count_r <= rows_count;
    end
  end

  assign occupied = has_tag_r | started_r;

  // Flag a judged tile whose results still cross the array or the drain lanes
  // Only a PERF tile is judged before it is filled. A map correction in this state can no
  // longer hold its results back, so the array reports it as a map error. A started tile counts
  // only while the fill still takes lanes, as one tile fills at a time.
  always_comb begin
    o_judged_live = 1'b0;
    for (int s = 0; s < HOLD_SLOTS; s++) begin
      o_judged_live |= occupied[s] && state_r[s] == SLOT_COMMIT && !filled_r[s] && !discard_r[s]
                    && (!started_r[s] || fill_busy);
    end
  end

  // Judge the oldest undecided tile
  // A tile of an epoch older than the one expected after a rewind was issued behind the failing
  // tile and is dropped. Any other epoch is adopted, which follows a layer replay on its own.
  // A tile older than the floor of its layer context is dropped as well, which is how a restart
  // of one layer drops only that layer's tiles.
  assign head_epoch = tag_r[decide_ptr_r].epoch;
  assign head_mode = tag_r[decide_ptr_r].mode;
  assign head_seq = tag_r[decide_ptr_r].seq;
  assign head_pixels = tag_r[decide_ptr_r].pixels;
  assign head_parity = tag_r[decide_ptr_r].parity_error || map_hit_r[decide_ptr_r]
                    || i_map_corrected;
  assign head_ready = has_tag_r[decide_ptr_r] && (state_r[decide_ptr_r] == SLOT_OPEN);
  assign head_older     = rewound_r && head_epoch != epoch_r
                       && (head_epoch - epoch_r) >= EPOCH_W'(1 << (EPOCH_W - 1));
  assign head_redundant = (head_mode != MODE_PERF);
  assign head_ctx = tag_r[decide_ptr_r].ctx;
  assign head_floor = i_epoch_floor[head_ctx];
  assign head_below_floor = (head_epoch - head_floor) >= EPOCH_W'(1 << (EPOCH_W - 1));
  assign head_stale = head_older || head_below_floor;

  // Judge the used outputs of a redundant head tile once its tag and all its flags are in
  // Outputs at or beyond the tag's pixel and channel counts take no part, so an upset there
  // causes no replay and no count. The tag can arrive after the results, so the mask is applied
  // here and not while the rows drain.
  assign judge_start = head_ready && head_redundant && filled_r[decide_ptr_r] && !head_parity
                    && !aborting && !i_clear && !discard_r[decide_ptr_r] && !head_stale
                    && !judge_busy && !judged;
  assign judge_clear = decide || aborting || sweep_r || i_clear;

  chw_drain_judge #(
      .ENABLE_TRIPLE(ENABLE_TRIPLE)
  ) u_judge (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (judge_start),
      .i_clear    (judge_clear),
      .i_mode     (head_mode),
      .i_pixels   (head_pixels),
      .i_channels (tag_r[decide_ptr_r].channels),
      .i_flags    (flags_r[decide_ptr_r]),
      .o_busy     (judge_busy),
      .o_valid    (judged),
      .o_miss     (head_miss),
      .o_corrected(head_corrected)
  );

  always_comb begin
    decide   = 1'b0;
    commit   = 1'b0;
    drop     = 1'b0;
    mismatch = 1'b0;
    if (head_ready && !i_clear) begin
      if (aborting || discard_r[decide_ptr_r] || head_stale) begin
        decide = 1'b1;
        drop   = 1'b1;
      end else if (head_parity) begin
        decide   = 1'b1;
        mismatch = 1'b1;
      end else if (!head_redundant) begin
        decide = 1'b1;
        commit = 1'b1;
      end else if (judged) begin
        decide   = 1'b1;
        mismatch = head_miss.found;
        commit   = !head_miss.found;
      end
    end
  end

  // Find which quarters of the tracked position the head tile covers
  // Replays start at the failing tile and step by half an array in a narrower mode, so a quarter
  // is covered by a tile that starts on it or by a wider tile that starts on the lower quarter.
  always_comb begin
    head_pixel_cover[0] = (tag_r[decide_ptr_r].pixel_base == track_pixel_r) && (head_pixels != '0);
    head_pixel_cover[1] = (tag_r[decide_ptr_r].pixel_base == track_pixel_hi_r)
                       || (head_pixel_cover[0] && head_pixels > 6'(HALF));
    head_band_cover[0] = (tag_r[decide_ptr_r].band_base == track_band_r);
    head_band_cover[1]  = (tag_r[decide_ptr_r].band_base == track_band_hi_r)
                       || (head_band_cover[0] && tag_r[decide_ptr_r].band_width > 6'(HALF));
    for (int q = 0; q < 4; q++) begin
      track_cover[q] = head_pixel_cover[q/2] && head_band_cover[q%2];
    end
  end

  assign head_in_track = track_r && (|track_cover);

  // Choose the recovery action from the attempts at the failing position
  // The first failure replays the tile, the second escalates one level and replays, and the
  // third is uncorrectable. A PERF tile fails only by parity and escalates to DUAL.
  assign attempt_nxt   = head_in_track ? ((attempt_r == '1) ? attempt_r : attempt_r + 1'b1)
                                       : ATTEMPT_W'(1);
  assign replay = mismatch && (attempt_nxt != ATTEMPT_W'(3));
  assign escalate = mismatch && (attempt_nxt == ATTEMPT_W'(2)) && (head_mode != escalate_mode);
  assign uncorrectable = mismatch && (attempt_nxt == ATTEMPT_W'(3));
  assign escalate_mode = (head_mode == MODE_PERF) ? MODE_DUAL
                       : ENABLE_TRIPLE ? MODE_TRIPLE : MODE_DUAL;

  // Follow the sequencer's epoch
  // An uncorrectable tile moves the expected epoch on without a rewind, so that every later tile
  // of the layer is dropped until the abort.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r   <= '0;
      rewound_r <= 1'b0;
    end else if (i_abort || i_clear) begin
      rewound_r <= 1'b0;
    end else if (commit) begin
      epoch_r   <= head_epoch;
      rewound_r <= 1'b0;
    end else if (mismatch) begin
      epoch_r   <= head_epoch + 1'b1;
      rewound_r <= 1'b1;
    end
  end

  // Count attempts at the failing position until all of its pixels and channels have retired
  // The position is the pixel and channel range of the failing tile, split in quarters. A
  // failure outside the tracked position starts a new one.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_r      <= 1'b0;
      track_left_r <= '0;
      attempt_r    <= '0;
    end else if (i_abort || i_clear) begin
      track_r      <= 1'b0;
      track_left_r <= '0;
      attempt_r    <= '0;
    end else if (mismatch) begin
      track_r   <= 1'b1;
      attempt_r <= attempt_nxt;
      if (!head_in_track) begin
        track_left_r <= {
          (head_pixels > 6'(HALF)) && (tag_r[decide_ptr_r].channels > 6'(HALF)),
          head_pixels > 6'(HALF),
          tag_r[decide_ptr_r].channels > 6'(HALF),
          1'b1
        };
      end
    end else if (commit && track_r) begin
      track_left_r <= track_left_r & ~track_cover;
      if ((track_left_r & ~track_cover) == '0) begin
        track_r   <= 1'b0;
        attempt_r <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (mismatch && !head_in_track) begin
      track_pixel_r    <= tag_r[decide_ptr_r].pixel_base;
      track_pixel_hi_r <= tag_r[decide_ptr_r].pixel_base + PIX_W'(HALF);
      track_band_r     <= tag_r[decide_ptr_r].band_base;
      track_band_hi_r  <= tag_r[decide_ptr_r].band_base + CH_W'(HALF);
    end
  end

  // Read committed tiles in order and skip dropped ones
  assign read_tile_valid = (state_r[read_ptr_r] == SLOT_COMMIT) && !read_done_r[read_ptr_r];
  assign read_skip = (state_r[read_ptr_r] == SLOT_DROP) && !read_done_r[read_ptr_r];
  assign read_rows       = filled_r[read_ptr_r] ? (ROW_W + 1)'(GROUPS)
                         : (started_r[read_ptr_r] && rows_slot_r == read_ptr_r) ? rows_count_r : '0;

  // Drop what is in flight for a fixed time after an abort, then free every slot left
  // The feeder flushes on abort, so a tile can have results without a tag or a tag without
  // results. Once the array has drained, the sweep frees such slots in ring order and lines up
  // the pointers again.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      flush_r <= '0;
      sweep_r <= 1'b0;
    end else if (i_abort) begin
      flush_r <= FLUSH_W'(FLUSH_CYCLES);
      sweep_r <= 1'b0;
    end else if (flush_r != '0) begin
      flush_r <= flush_r - 1'b1;
      sweep_r <= (flush_r == FLUSH_W'(1));
    end else if (!(|occupied)) begin
      sweep_r <= 1'b0;
    end
  end

  assign aborting = i_abort || (flush_r != '0);
  assign sweep_slot = sweep_r && occupied[release_ptr_r];

  // Free the oldest slot once its results are all in and it is sent or dropped
  assign release_slot = !i_clear && (sweep_slot || has_tag_r[release_ptr_r] && filled_r[release_ptr_r] && read_done_r[release_ptr_r]
                     && ((state_r[release_ptr_r] == SLOT_DROP)
                      || (state_r[release_ptr_r] == SLOT_COMMIT && sent_r[release_ptr_r])));

  // Update the slot table
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      has_tag_r   <= '0;
      started_r   <= '0;
      filled_r    <= '0;
      discard_r   <= '0;
      read_done_r <= '0;
      sent_r      <= '0;
      map_hit_r   <= '0;
      for (int s = 0; s < HOLD_SLOTS; s++) begin
        state_r[s] <= SLOT_OPEN;
      end
    end else begin
      if (i_tag_valid) begin
        has_tag_r[tag_ptr_r] <= 1'b1;
      end
      if (start) begin
        started_r[fill_ptr_r] <= 1'b1;
      end
      if (filled) begin
        filled_r[filled_slot] <= 1'b1;
      end
      if (decide) begin
        state_r[decide_ptr_r] <= commit ? SLOT_COMMIT : SLOT_DROP;
        if (commit && head_pixels == '0) begin
          read_done_r[decide_ptr_r] <= 1'b1;
          sent_r[decide_ptr_r]      <= 1'b1;
        end
      end
      if (read_skip || read_tile_done) begin
        read_done_r[read_ptr_r] <= 1'b1;
      end
      if (sent) begin
        sent_r[sent_slot] <= 1'b1;
      end

      // Fail every tile not yet judged, and the tile whose tag or results arrive now
      if (i_map_corrected) begin
        for (int s = 0; s < HOLD_SLOTS; s++) begin
          if (occupied[s] && state_r[s] == SLOT_OPEN) begin
            map_hit_r[s] <= 1'b1;
          end
        end
        if (i_tag_valid) begin
          map_hit_r[tag_ptr_r] <= 1'b1;
        end
        if (start) begin
          map_hit_r[fill_ptr_r] <= 1'b1;
        end
      end

      // Mark everything held or arriving during an abort for discard
      if (aborting) begin
        for (int s = 0; s < HOLD_SLOTS; s++) begin
          if (occupied[s]) begin
            discard_r[s] <= 1'b1;
            if (state_r[s] == SLOT_COMMIT && !sent_r[s]) begin
              state_r[s] <= SLOT_DROP;
            end
          end
        end
        if (i_tag_valid) begin
          discard_r[tag_ptr_r] <= 1'b1;
        end
        if (start) begin
          discard_r[fill_ptr_r] <= 1'b1;
        end
      end

      if (release_slot) begin
        has_tag_r[release_ptr_r]   <= 1'b0;
        started_r[release_ptr_r]   <= 1'b0;
        filled_r[release_ptr_r]    <= 1'b0;
        discard_r[release_ptr_r]   <= 1'b0;
        read_done_r[release_ptr_r] <= 1'b0;
        sent_r[release_ptr_r]      <= 1'b0;
        map_hit_r[release_ptr_r]   <= 1'b0;
        state_r[release_ptr_r]     <= SLOT_OPEN;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_tag_valid) begin
      tag_r[tag_ptr_r] <= i_tag;
    end
    if (filled) begin
      flags_r[filled_slot] <= filled_flags;
    end
  end

  // Step the ring pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      tag_ptr_r     <= '0;
      fill_ptr_r    <= '0;
      decide_ptr_r  <= '0;
      read_ptr_r    <= '0;
      release_ptr_r <= '0;
    end else begin
      if (i_tag_valid) begin
        tag_ptr_r <= next_slot(tag_ptr_r);
      end
      if (start) begin
        fill_ptr_r <= next_slot(fill_ptr_r);
      end
      if (decide) begin
        decide_ptr_r <= next_slot(decide_ptr_r);
      end
      if (read_skip || read_tile_done) begin
        read_ptr_r <= next_slot(read_ptr_r);
      end
      if (release_slot) begin
        release_ptr_r <= next_slot(release_ptr_r);
      end
      if (sweep_r && !(|occupied)) begin
        tag_ptr_r    <= release_ptr_r;
        fill_ptr_r   <= release_ptr_r;
        decide_ptr_r <= release_ptr_r;
        read_ptr_r   <= release_ptr_r;
      end
    end
  end

  // Report verdicts, credits and faults
  // A parity error has no mismatching output and reports row and column zero.
  always_comb begin
    fault_nxt.mode     = head_mode;
    fault_nxt.layer_id = i_layer_id[head_ctx];
    fault_nxt.seq      = head_seq;
    fault_nxt.row      = head_parity ? '0 : head_miss.row;
    fault_nxt.col      = head_parity ? '0 : head_miss.col;
    fault_nxt.extra    = head_parity ? '0 : head_miss.extra;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      credit_r         <= 1'b0;
      retire_r         <= 1'b0;
      rewind_r         <= 1'b0;
      escalate_r       <= 1'b0;
      verdict_ctx_r    <= '0;
      escalate_mode_r  <= MODE_PERF;
      uncorrectable_r  <= 1'b0;
      vote_corrected_r <= '0;
      fault_valid_r    <= 1'b0;
      idle_r           <= 1'b0;
    end else begin
      credit_r <= release_slot;
      retire_r <= commit;
      rewind_r <= replay;
      escalate_r <= escalate;
      verdict_ctx_r <= head_ctx;
      escalate_mode_r <= escalate_mode;
      uncorrectable_r <= uncorrectable;
      vote_corrected_r <= (commit && ENABLE_TRIPLE && head_mode == MODE_TRIPLE)
                          ? head_corrected : '0;
      fault_valid_r <= mismatch;
      idle_r <= !(|occupied) && out_empty && !start && !aborting && !sweep_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_fault <= fault_nxt;
  end

  assign o_credit_return  = credit_r;
  assign o_retire         = retire_r;
  assign o_retire_ctx     = verdict_ctx_r;
  assign o_rewind         = rewind_r;
  assign o_rewind_ctx     = verdict_ctx_r;
  assign o_escalate_ctx   = verdict_ctx_r;
  assign o_replay         = rewind_r;
  assign o_escalate       = escalate_r;
  assign o_escalate_mode  = escalate_mode_r;
  assign o_uncorrectable  = uncorrectable_r;
  assign o_vote_corrected = vote_corrected_r;
  assign o_fault_valid    = fault_valid_r;
  assign o_idle           = idle_r;

  // Count votes that corrected a copy and hold buffer errors
  // The hold buffer counts have no port yet. The testbench reads them and the vote count.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      votes_corrected_r    <= '0;
      hold_corrected_r     <= '0;
      hold_uncorrectable_r <= '0;
    end else begin
      if (commit && ENABLE_TRIPLE && head_mode == MODE_TRIPLE) begin
        votes_corrected_r <= count_up(votes_corrected_r, ECC_COUNT_W'(head_corrected));
      end
      if (ecc_corrected) begin
        hold_corrected_r <= count_up(hold_corrected_r, ECC_COUNT_W'(1));
      end
      if (ecc_uncorrectable) begin
        hold_uncorrectable_r <= count_up(hold_uncorrectable_r, ECC_COUNT_W'(1));
      end
    end
  end

`ifndef SYNTHESIS
  // Count tiles as they take a slot, by their tag or by their first results
  int unsigned tiles_seen;
  int unsigned credits_sent;
  logic        tile_by_tag;
  logic        tile_by_start;

  assign tile_by_tag = i_tag_valid && !occupied[tag_ptr_r];
  assign tile_by_start = start && !occupied[fill_ptr_r] && !(tile_by_tag && tag_ptr_r == fill_ptr_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tiles_seen   <= 0;
      credits_sent <= 0;
    end else begin
      tiles_seen   <= tiles_seen + 32'(tile_by_tag) + 32'(tile_by_start);
      credits_sent <= credits_sent + 32'(o_credit_return);
    end
  end

  a_credits_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credits_sent <= tiles_seen)
  else $error("more credits returned than tiles received");
  a_tag_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tag_valid |-> !has_tag_r[tag_ptr_r])
  else $error("tag arrived with no free slot");
  a_start_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> !started_r[fill_ptr_r])
  else $error("tile results arrived with no free slot");
  a_triple_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tag_valid |-> (ENABLE_TRIPLE || i_tag.mode != MODE_TRIPLE));
  a_verdict_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({commit, drop, mismatch}));
  a_events_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({o_retire, o_rewind}));
  a_escalate_with_rewind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_escalate |-> o_rewind);
  a_uncorrectable_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_uncorrectable |-> !o_rewind && o_fault_valid);
  a_escalate_rises :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) escalate |-> escalate_mode > head_mode);
`endif

endmodule
