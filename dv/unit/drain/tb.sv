// Drain checker testbench

`ifndef TB_N
`define TB_N 8
`endif

module tb;
  import chw_pkg::*;

  localparam int N = `TB_N;
  localparam int P = CHAIN_PAR;
  localparam int G = N / 2;
  localparam int WATCHDOG = 300000;

  typedef drain_lane_t [N-1:0][P-1:0] drain_vec_t;

  typedef enum int {
    OUT_COMMIT,
    OUT_MISMATCH,
    OUT_DROP
  } outcome_e;

  // One tile position of a layer, the same on every replay
  typedef struct {
    mode_e            mode;
    int               pixels;
    int               channels;
    int               pixel_base;
    int               band_base;
    int               band_width;
    int               force_parity;
    int               force_copy;
    int               force_vote;
    int               issues;
    bit               ctx;
    logic [ACC_W-1:0] value[N][N];
  } position_t;

  // One issue of a position, judged when the checker must take its verdict
  typedef struct {
    int        pos;
    position_t position;
    int        issue;
    tile_tag_t tag;
    longint    drain_at;
    longint    done_at;
    longint    tag_at;
    bit        judged;
    outcome_e  outcome;
    bit        miss;
    int        miss_row;
    int        miss_col;
    int        miss_extra;
    int        corrected;
  } attempt_t;

  // Expected retire or rewind
  typedef struct {
    bit           rewind;
    bit           uncorrectable;
    bit           escalate;
    mode_e        escalate_mode;
    bit           ctx;
    int           attempt;
    fault_event_t fault;
  } event_t;

  // Expected pixel
  typedef struct {
    int attempt;
    int index;
  } pixel_t;

  logic                                            clk;
  logic                                            rst_n;
  logic                                            abort;
  logic                                            clear;
  logic         [             1:0][LAYER_ID_W-1:0] layer_id;
  logic         [             1:0][   EPOCH_W-1:0] epoch_floor;
  logic                                            idle;
  drain_vec_t                                      drain;
  logic                                            tag_valid;
  tile_tag_t                                       tag;
  logic                                            pix_valid;
  pix_hdr_t                                        pix;
  logic         [           N-1:0][     ACC_W-1:0] pix_acc;
  logic                                            pix_ready;
  logic                                            credit_return;
  logic                                            retire;
  logic                                            retire_ctx;
  logic                                            rewind;
  logic                                            rewind_ctx;
  logic                                            fault_valid;
  logic                                            replay;
  logic                                            escalate;
  logic                                            escalate_ctx;
  mode_e                                           escalate_mode;
  logic                                            uncorrectable;
  logic         [VOTE_COUNT_W-1:0]                 vote_corrected;
  fault_event_t                                    fault;

  chw_drain #(
      .N            (N),
      .ENABLE_TRIPLE(1'b1)
  ) dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_map_corrected(1'b0),
      .o_judged_live  (),
      .i_abort         (abort),
      .i_clear         (clear),
      .i_layer_id      (layer_id),
      .i_epoch_floor   (epoch_floor),
      .o_idle          (idle),
      .i_drain         (drain),
      .i_tag_valid     (tag_valid),
      .i_tag           (tag),
      .o_pix_valid     (pix_valid),
      .o_pix           (pix),
      .o_pix_acc       (pix_acc),
      .i_pix_ready     (pix_ready),
      .o_credit_return (credit_return),
      .o_retire        (retire),
      .o_retire_ctx    (retire_ctx),
      .o_rewind        (rewind),
      .o_rewind_ctx    (rewind_ctx),
      .o_fault_valid   (fault_valid),
      .o_fault         (fault),
      .o_replay        (replay),
      .o_escalate      (escalate),
      .o_escalate_ctx  (escalate_ctx),
      .o_escalate_mode (escalate_mode),
      .o_uncorrectable (uncorrectable),
      .o_vote_corrected(vote_corrected)
  );

  // Array model output and tag schedule, keyed by cycle
  drain_vec_t                drain_plan           [longint];
  tile_tag_t                 tag_plan             [longint];

  // Layer, sequencer and checker model state
  position_t                 positions            [$];
  attempt_t                  attempts             [$];
  int                        unjudged             [$];
  event_t                    events               [$];
  pixel_t                    pixels               [$];
  int                        issue_pos;
  int                        retire_pos;
  int                        credits;
  logic        [EPOCH_W-1:0] seq_epoch;
  logic        [EPOCH_W-1:0] model_epoch;
  bit                        model_window;
  longint                    last_drain_at;
  longint                    last_tag_at;
  longint                    last_plan_at;
  int unsigned               issued_total;
  int unsigned               credited_total;
  int unsigned               corrected_expect;
  int unsigned               corrected_base;
  int unsigned               vote_port_total;
  int unsigned               vote_port_base;

  // Attempt model: the failing position's range, its quarters still to retire, and the count
  bit                        trk_valid;
  int                        trk_pixel;
  int                        trk_band;
  int                        trk_pixels;
  int                        trk_width;
  bit                        trk_left             [4];
  int                        trk_count;
  bit                        allow_uncorrectable;
  bit                        unused_only;
  int                        unused_hits;
  int                        expect_replays;
  int                        expect_escalations;
  int                        expect_uncorrectable;
  int                        seen_replays;
  int                        seen_escalations;
  int                        seen_uncorrectable;

  // Narrower tiles that replace the rest of the layer at the next rewinds, as a re-tiling does
  position_t                 retile_first         [$];
  position_t                 retile_second        [$];
  int                        retile_stage;

  // Knobs of the running phase
  bit                        issue_enable;
  int                        fault_rate;
  int                        parity_rate;
  int                        bump_rate;
  int                        glitch_rate;
  int                        ready_mode;
  int                        spacing_extra;
  bit                        latency_check;
  int                        stall_left;
  int                        rewinds_due;
  bit                        tag_first;
  bit                        split_ctx;
  bit                        floor_auto;
  bit                        array_quiet;
  int                        restart_at;
  int                        restart_from;
  int                        restart_ctx0_pending;
  bit                        older_ctx;
  bit                        floor_follow;
  bit                        tags_early;
  int                        late_pos;
  int                        late_issue;

  // Floor raise aimed at one issue of one position, and what it met
  int                        raise_pos;
  int                        raise_issue;
  int                        raise_phase;
  bit                        raise_ctx;
  longint                    raise_at;
  int                        raise_attempt;
  int                        raise_other_waiting;
  int                        raise_own_waiting;
  bit                        raise_met_wait;
  bit                        raise_tag_present;

  // Floors as the checker saw them, and the last change of each
  logic        [EPOCH_W-1:0] floor_last           [2];
  logic        [EPOCH_W-1:0] floor_before         [2];
  longint                    floor_changed_at     [2];
  int                        floor_close_calls;

  int                        floor_rounds;
  longint                    cycle;
  int                        passed;
  int                        failed;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Record a check result
  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("check failed at cycle %0d: %s", cycle, what);
    end
  endfunction

  // Flip a stored bit of lane (0, 0) or of lane (N - 1, 1)
  // Lane (0, 0) is the lowest word of the first hold buffer RAM and lane (N - 1, 1) the highest
  // word of the last one. In the macro build at N=32 they sit in the first and the fifth macro.
  localparam int CODE_W = 39;
  localparam int LAST_WORD = 7;
  localparam int MACRO_W = 64;
  localparam int LAST_MACRO = LAST_WORD * CODE_W / MACRO_W;

  task automatic flip_hold_bit(input int addr, input bit last_lane, input int bit_index);
`ifdef CHW_ASAP7_MACROS
    if (N != 32) begin
      $fatal(1, "the macro build of this testbench flips hold buffer bits only at N=32");
    end
    if (last_lane) begin
      dut.u_hold.g_bank[N/4-1].u_ram.g_macro.g_row[0].g_col[LAST_MACRO].g_64x64.u_macro.u_model.mem_r[addr][
        LAST_WORD*CODE_W-LAST_MACRO*MACRO_W+bit_index] ^= 1'b1;
    end else begin
      dut.u_hold.g_bank[0].u_ram.g_macro.g_row[0].g_col[0].g_64x64.u_macro.u_model.mem_r[addr][bit_index] ^= 1'b1;
    end
`else
    if (last_lane) begin
      dut.u_hold.g_bank[N/4-1].u_ram.g_behavioural.mem_r[addr][LAST_WORD*CODE_W+bit_index] ^= 1'b1;
    end else begin
      dut.u_hold.g_bank[0].u_ram.g_behavioural.mem_r[addr][bit_index] ^= 1'b1;
    end
`endif
  endtask

  // Random nonzero 32-bit mask
  function automatic logic [ACC_W-1:0] flip_mask();
    logic [ACC_W-1:0] m;
    m = ACC_W'($urandom);
    return (m == '0) ? ACC_W'(1) : m;
  endfunction

  // Make a random tile position
  function automatic position_t make_position(input mode_e mode, input bit full);
    position_t p;
    int        rows;
    int        cols;
    rows           = (mode == MODE_TRIPLE) ? G : N;
    cols           = (mode == MODE_PERF) ? N : G;
    p.mode         = mode;
    p.pixels       = full ? rows : $urandom_range(1, rows);
    p.channels     = full ? cols : $urandom_range(1, cols);
    p.pixel_base   = 4 * N * positions.size();
    p.band_base    = $urandom_range(0, (1 << CH_W) - 4 * N);
    p.band_width   = cols;
    p.force_parity = 0;
    p.force_copy   = 0;
    p.force_vote   = 0;
    p.issues       = 0;
    p.ctx          = 1'b0;
    for (int r = 0; r < N; r++) begin
      for (int c = 0; c < N; c++) begin
        p.value[r][c] = ACC_W'($urandom);
      end
    end
    return p;
  endfunction

  // Add a layer of positions in random or fixed modes
  // With split_ctx the second half of the positions belongs to the next layer, in context 1
  task automatic add_layer(input int count, input int mode_pick);
    for (int n = 0; n < count; n++) begin
      mode_e     m;
      position_t p;
      m = (mode_pick >= 0) ? mode_e'(mode_pick) : mode_e'($urandom_range(0, 2));
      p = make_position(m, $urandom_range(0, 3) == 0);
      p.ctx = split_ctx ? ((n >= count / 2) ^ older_ctx) : 1'b0;
      positions.push_back(p);
    end
  endtask

  // Merge one drained PE result into the plan
  task automatic plan_pe(input longint at, input int i, input int j, input bit valid,
                         input logic [ACC_W-1:0] data);
    drain_vec_t v;
    if (drain_plan.exists(at)) begin
      v = drain_plan[at];
    end else begin
      v = '0;
    end
    v[j][i%2].valid = valid;
    v[j][i%2].data  = data;
    drain_plan[at]  = v;
    if (at > last_plan_at) begin
      last_plan_at = at;
    end
  endtask

  // Whether a tile overlaps the tracked failing position
  function automatic bit in_track(input tile_tag_t t);
    return int'(t.pixel_base) < trk_pixel + trk_pixels && trk_pixel < int'(t.pixel_base) + int'(t.pixels)
        && int'(t.band_base) < trk_band + trk_width && trk_band < int'(t.band_base) + int'(t.band_width)
        && t.pixels != 0;
  endfunction

  // Issue the next position: tag, drained results with faults, and the checker model's verdict
  task automatic issue();
    attempt_t              a;
    position_t             p;
    logic      [ACC_W-1:0] pe_val             [N][N];
    bit                    pe_valid           [N][N];
    bit                    rows_off;
    bit                    dual_bad           [N][N];
    bit                    triple_bad         [N][N];
    bit                    triple_fix         [N][N];
    bit                    valid_dropped;
    int                    offset;
    longint                last_tag_at_before;
    bit                    suppress;

    positions[issue_pos].issues++;
    p = positions[issue_pos];
    suppress = 1'b0;
    a.pos = issue_pos;
    a.issue = p.issues;
    a.judged = 1'b0;
    a.outcome = OUT_DROP;
    a.tag = '0;
    a.tag.epoch = seq_epoch;
    a.tag.seq = SEQ_W'(issue_pos);
    a.tag.mode = p.mode;
    a.tag.band_base = CH_W'(p.band_base);
    a.tag.band_width = 6'(p.band_width);
    a.tag.pixel_base = PIX_W'(p.pixel_base);
    a.tag.pixels = 6'(p.pixels);
    a.tag.channels = 6'(p.channels);
    a.tag.ctx = p.ctx;
    a.tag.layer_last = (issue_pos == positions.size() - 1) || (positions[issue_pos+1].ctx != p.ctx);
    a.tag.parity_error = ($urandom_range(0, 99) < parity_rate);
    if (p.force_parity > 0) begin
      a.tag.parity_error = 1'b1;
      positions[issue_pos].force_parity--;
    end

    // Keep random faults off a third attempt unless the test wants it uncorrectable
    if (!allow_uncorrectable && third_attempt(a.tag)) begin
      a.tag.parity_error = 1'b0;
      suppress = 1'b1;
    end
    a.tag.pos.ox       = DIM_W'($urandom);
    a.tag.pos.oy       = DIM_W'($urandom);
    a.tag.pos.out_addr = SPAD_BYTE_ADDR_W'($urandom);
    a.corrected        = 0;
    a.miss_row         = 0;
    a.miss_col         = 0;
    a.miss_extra       = 0;

    // Lay the outputs onto PEs by mode
    rows_off           = !unused_only && ($urandom_range(0, 1) == 0);
    for (int i = 0; i < N; i++) begin
      for (int j = 0; j < N; j++) begin
        int r;
        int c;
        bit idle_pe;
        r                = (p.mode == MODE_TRIPLE) ? i / 2 : i;
        c                = (p.mode == MODE_PERF) ? j : j / 2;
        idle_pe          = (p.mode == MODE_TRIPLE) && (i % 2 == 1) && (j % 2 == 1);
        pe_val[i][j]     = idle_pe ? ACC_W'($urandom) : p.value[r][c];
        pe_valid[i][j]   = idle_pe ? 1'($urandom) : !(rows_off && r >= p.pixels);
        dual_bad[i][j]   = 1'b0;
        triple_bad[i][j] = 1'b0;
        triple_fix[i][j] = 1'b0;
      end
    end

    // Corrupt single copies, or two copies of one TRIPLE output differently
    valid_dropped = 1'b0;
    if (p.mode != MODE_PERF && !suppress && $urandom_range(0, 99) < fault_rate) begin
      int hits;
      hits = $urandom_range(1, 4);
      for (int h = 0; h < hits; h++) begin
        int r;
        int c;
        int copy;
        int pe_i[3];
        int pe_j[3];
        bit drop_valid;
        r = $urandom_range(0, ((p.mode == MODE_TRIPLE) ? G : N) - 1);
        c = $urandom_range(0, G - 1);
        if (unused_only) begin
          // Move the fault onto an output beyond the pixel or channel count
          if (p.pixels < ((p.mode == MODE_TRIPLE) ? G : N) && (p.channels == G || $urandom_range(
                  0, 1
              ) == 0)) begin
            r = $urandom_range(p.pixels, ((p.mode == MODE_TRIPLE) ? G : N) - 1);
          end else if (p.channels < G) begin
            c = $urandom_range(p.channels, G - 1);
          end else begin
            continue;
          end
          unused_hits++;
        end else if (rows_off && r >= p.pixels) begin
          r = $urandom_range(0, p.pixels - 1);
        end
        if (p.mode == MODE_DUAL) begin
          pe_i = '{r, r, 0};
          pe_j = '{2 * c, 2 * c + 1, 0};
        end else begin
          pe_i = '{2 * r, 2 * r, 2 * r + 1};
          pe_j = '{2 * c, 2 * c + 1, 2 * c};
        end
        if (dual_bad[r][c] || triple_bad[r][c] || triple_fix[r][c]) begin
          continue;
        end

        // Drop one valid at most, so that the start vote keeps two live lanes
        drop_valid = !valid_dropped && ($urandom_range(0, 3) == 0) && !(rows_off && p.pixels < 2);
        copy = $urandom_range(0, (p.mode == MODE_DUAL) ? 1 : 2);
        if (p.mode == MODE_TRIPLE && $urandom_range(0, 2) == 0) begin
          logic [ACC_W-1:0] m0;
          logic [ACC_W-1:0] m1;
          m0 = flip_mask();
          m1 = flip_mask();
          if (m1 == m0) begin
            m1 = ~m0;
          end
          pe_val[pe_i[0]][pe_j[0]] ^= m0;
          pe_val[pe_i[1]][pe_j[1]] ^= m1;
          triple_bad[r][c] = 1'b1;
        end else begin
          if (drop_valid) begin
            pe_valid[pe_i[copy]][pe_j[copy]] = 1'b0;
            valid_dropped = 1'b1;
          end else begin
            pe_val[pe_i[copy]][pe_j[copy]] ^= flip_mask();
          end
          if (p.mode == MODE_DUAL) begin
            dual_bad[r][c] = 1'b1;
          end else begin
            triple_fix[r][c] = 1'b1;
          end
        end
      end
    end

    // Plant single-copy differences on two used outputs where the position asks for them
    if (p.force_copy > 0 && p.mode != MODE_PERF && !suppress) begin
      positions[issue_pos].force_copy--;
      for (int h = 0; h < 2; h++) begin
        int r;
        int c;
        int copy;
        r = (h == 0) ? 0 : p.pixels - 1;
        c = (h == 0) ? p.channels - 1 : 0;
        if (h == 1 && r == 0 && c == p.channels - 1) begin
          continue;
        end
        copy = $urandom_range(0, (p.mode == MODE_DUAL) ? 1 : 2);
        if (p.mode == MODE_DUAL) begin
          pe_val[r][2*c+copy] ^= flip_mask();
          dual_bad[r][c] = 1'b1;
        end else begin
          pe_val[2*r+copy/2][2*c+copy%2] ^= flip_mask();
          triple_fix[r][c] = 1'b1;
        end
      end
    end

    // Make the three copies of one used TRIPLE output all differ where the position asks for it
    if (p.force_vote > 0 && p.mode == MODE_TRIPLE && !suppress) begin
      logic [ACC_W-1:0] m0;
      logic [ACC_W-1:0] m1;
      int               r;
      int               c;
      positions[issue_pos].force_vote--;
      r  = p.pixels - 1;
      c  = p.channels - 1;
      m0 = flip_mask();
      m1 = flip_mask();
      if (m1 == m0) begin
        m1 = ~m0;
      end
      pe_val[2*r][2*c] ^= m0;
      pe_val[2*r][2*c+1] ^= m1;
      triple_bad[r][c] = 1'b1;
    end

    // Schedule the drained results and the tag
    a.drain_at = cycle + 4 + $urandom_range(0, 8);
    if (a.drain_at < last_drain_at + N + spacing_extra) begin
      a.drain_at = last_drain_at + N + spacing_extra;
    end
    if ($urandom_range(0, 3) == 0) begin
      a.drain_at = (a.drain_at < last_drain_at + N) ? last_drain_at + N : a.drain_at;
    end
    if ($urandom_range(
            0, 99
        ) < glitch_rate && a.drain_at - 3 > last_drain_at + N && a.drain_at - 3 > cycle + 1) begin
      plan_pe(a.drain_at - 3, 0, 0, 1'b1, ACC_W'($urandom));
    end
    last_drain_at = a.drain_at;
    for (int i = 0; i < N; i++) begin
      for (int j = 0; j < N; j++) begin
        plan_pe(a.drain_at + j / 2 + 2 * (i / 2), i, j, pe_valid[i][j], pe_val[i][j]);
      end
    end
    a.done_at = a.drain_at + G - 1 + 2 * (G - 1);
    last_tag_at_before = last_tag_at;
    offset = $urandom_range(0, 3 * N) - N;
    if (a.drain_at + offset <= last_tag_at) begin
      last_tag_at = last_tag_at + 1;
    end else begin
      last_tag_at = a.drain_at + offset;
    end
    // Send the tag as early as order allows, or long after the results where the case asks for it
    if (tags_early) begin
      last_tag_at = (last_tag_at_before < cycle + 1) ? cycle + 2 : last_tag_at_before + 1;
    end
    if (issue_pos == late_pos && p.issues == late_issue) begin
      last_tag_at = a.done_at + 4 * N;
    end
    // Plan nothing for the next cycle, whose inputs may already be driven
    if (last_tag_at <= cycle + 1 || tag_first) begin
      last_tag_at = cycle + 2;
    end
    tag_first = 1'b0;
    a.tag_at = last_tag_at;
    tag_plan[last_tag_at] = a.tag;

    // Keep the intrinsic verdict for the judgement at verdict time
    // Only outputs below the tile's pixel and channel counts are compared
    a.miss = 1'b0;
    for (int r = 0; r < p.pixels && !a.miss; r++) begin
      int count;
      count = 0;
      for (int c = 0; c < p.channels; c++) begin
        bit bad;
        bad = (p.mode == MODE_DUAL) ? dual_bad[r][c] : (p.mode == MODE_TRIPLE) ? triple_bad[r][c] : 1'b0;
        if (bad) begin
          if (count == 0) begin
            a.miss_row = r;
            a.miss_col = c;
          end
          count++;
        end
      end
      if (count > 0) begin
        a.miss       = 1'b1;
        a.miss_extra = (count - 1 > 63) ? 63 : count - 1;
      end
    end
    if (a.tag.parity_error) begin
      a.miss       = 1'b1;
      a.miss_row   = 0;
      a.miss_col   = 0;
      a.miss_extra = 0;
    end
    if (p.mode == MODE_TRIPLE) begin
      for (int r = 0; r < p.pixels; r++) begin
        for (int c = 0; c < p.channels; c++) begin
          a.corrected += triple_fix[r][c];
        end
      end
    end
    a.position = p;
    attempts.push_back(a);
    unjudged.push_back(attempts.size() - 1);
    issue_pos++;
    credits--;
    issued_total++;
  endtask

  // Whether an epoch is older than a floor, modulo the epoch range
  function automatic bit older(input logic [EPOCH_W-1:0] epoch, input logic [EPOCH_W-1:0] floor);
    return EPOCH_W'(epoch - floor) >= EPOCH_W'(1 << (EPOCH_W - 1));
  endfunction

  // Cycles around a floor change in which a verdict may have seen either floor
  localparam int FLOOR_MARGIN = 4;

  // Take one tile through the verdict rules: the floor, the expected epoch and the attempt count
  function automatic outcome_e advance(input attempt_t a);
    outcome_e outcome;
    if (older(a.tag.epoch, epoch_floor[a.position.ctx])) begin
      return OUT_DROP;
    end
    if (model_window && a.tag.epoch != model_epoch && older(a.tag.epoch, model_epoch)) begin
      return OUT_DROP;
    end
    model_epoch  = a.tag.epoch;
    model_window = 1'b0;
    outcome      = a.miss ? OUT_MISMATCH : OUT_COMMIT;
    if (outcome == OUT_MISMATCH) begin
      model_epoch  = a.tag.epoch + 1'b1;
      model_window = 1'b1;
      if (trk_valid && in_track(a.tag)) begin
        trk_count = (trk_count < 3) ? trk_count + 1 : 3;
      end else begin
        trk_valid  = 1'b1;
        trk_count  = 1;
        trk_pixel  = int'(a.tag.pixel_base);
        trk_band   = int'(a.tag.band_base);
        trk_pixels = a.position.pixels;
        trk_width  = a.position.channels;
        for (int q = 0; q < 4; q++) begin
          trk_left[q] = (q / 2) * G < a.position.pixels && (q % 2) * G < a.position.channels;
        end
      end
    end else if (trk_valid) begin
      bit any_left;
      any_left = 1'b0;
      for (int q = 0; q < 4; q++) begin
        int qp;
        int qc;
        qp = trk_pixel + (q / 2) * G;
        qc = trk_band + (q % 2) * G;
        if (qp >= int'(a.tag.pixel_base) && qp < int'(a.tag.pixel_base) + a.position.pixels
            && qc >= int'(a.tag.band_base) && qc < int'(a.tag.band_base) + a.position.band_width) begin
          trk_left[q] = 1'b0;
        end
        any_left |= trk_left[q];
      end
      if (!any_left) begin
        trk_valid = 1'b0;
        trk_count = 0;
      end
    end
    return outcome;
  endfunction

  // Whether a tile would be the third failed attempt at the tracked position, once every tile
  // ahead of it has been judged against the floors of this cycle
  function automatic bit third_attempt(input tile_tag_t t);
    logic [EPOCH_W-1:0] saved_epoch;
    bit                 saved_window;
    bit                 saved_valid;
    int                 saved_count;
    int                 saved_pixel;
    int                 saved_band;
    int                 saved_pixels;
    int                 saved_width;
    bit                 saved_left   [4];
    bit                 third;
    saved_epoch  = model_epoch;
    saved_window = model_window;
    saved_valid  = trk_valid;
    saved_count  = trk_count;
    saved_pixel  = trk_pixel;
    saved_band   = trk_band;
    saved_pixels = trk_pixels;
    saved_width  = trk_width;
    saved_left   = trk_left;
    foreach (unjudged[k]) begin
      void'(advance(attempts[unjudged[k]]));
    end
    third        = trk_valid && trk_count >= 2 && in_track(t);
    model_epoch  = saved_epoch;
    model_window = saved_window;
    trk_valid    = saved_valid;
    trk_count    = saved_count;
    trk_pixel    = saved_pixel;
    trk_band     = saved_band;
    trk_pixels   = saved_pixels;
    trk_width    = saved_width;
    trk_left     = saved_left;
    return third;
  endfunction

  // Judge the oldest unjudged tile as the checker must at its verdict
  // The model judges a tile when the checker reports a verdict or a pixel with none expected, so
  // a tile that the checker keeps gets the floor of its verdict cycle. A tile that the checker
  // drops reports nothing and is judged at a later verdict, which gives the same result because
  // floors only rise. A judgement that a floor change within FLOOR_MARGIN cycles decides is
  // counted, since the checker may have compared the epoch on either side of the change.
  function automatic void judge_next();
    int        n;
    attempt_t  a;
    position_t p;
    bit        floor_drop;
    bit        recent;
    n          = unjudged.pop_front();
    a          = attempts[n];
    p          = a.position;
    floor_drop = older(a.tag.epoch, epoch_floor[p.ctx]);
    recent     = cycle - floor_changed_at[p.ctx] <= FLOOR_MARGIN;
    if (recent && older(a.tag.epoch, floor_before[p.ctx]) != floor_drop) begin
      floor_close_calls++;
    end
    a.outcome = advance(a);
    if (a.outcome == OUT_MISMATCH) begin
      if (trk_count < 3) begin
        rewinds_due++;
        expect_replays++;
      end else begin
        expect_uncorrectable++;
      end
    end
    if (a.outcome != OUT_COMMIT) begin
      a.corrected = 0;
    end
    corrected_expect += a.corrected;
    a.judged    = 1'b1;
    attempts[n] = a;

    // Expect the checker's events and pixels
    if (a.outcome != OUT_DROP) begin
      event_t e;
      e.rewind        = (a.outcome == OUT_MISMATCH) && (trk_count < 3);
      e.uncorrectable = (a.outcome == OUT_MISMATCH) && (trk_count == 3);
      e.escalate      = (a.outcome == OUT_MISMATCH) && (trk_count == 2) && (p.mode != MODE_TRIPLE);
      e.escalate_mode = (p.mode == MODE_PERF) ? MODE_DUAL : MODE_TRIPLE;
      if (e.escalate) begin
        expect_escalations++;
      end
      e.attempt        = n;
      e.ctx            = p.ctx;
      e.fault.mode     = p.mode;
      e.fault.layer_id = layer_id[p.ctx];
      e.fault.seq      = a.tag.seq;
      e.fault.row      = 5'(a.miss_row);
      e.fault.col      = 5'(a.miss_col);
      e.fault.extra    = 6'(a.miss_extra);
      events.push_back(e);
    end
    if (a.outcome == OUT_COMMIT) begin
      for (int r = 0; r < p.pixels; r++) begin
        pixel_t x;
        x.attempt = n;
        x.index   = r;
        pixels.push_back(x);
      end
    end
  endfunction

  // Judge tiles in order until one expects a verdict event, or a pixel
  function automatic void judge_until(input bit want_pixel);
    while (unjudged.size() > 0 && (want_pixel ? pixels.size() == 0 : events.size() == 0)) begin
      judge_next();
    end
  endfunction

  // Judge every tile left, once the checker is idle
  function automatic void judge_all();
    while (unjudged.size() > 0) begin
      judge_next();
    end
  endfunction

  // Whether a tile whose copies or parity fail may still be on its way to a verdict
  function automatic bit miss_in_flight();
    foreach (unjudged[k]) begin
      if (attempts[unjudged[k]].miss) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Drive the array model, the tags and post-processing ready
  always @(posedge clk) begin
    longint next;
    next = cycle + 1;
    cycle <= next;
    if (drain_plan.exists(next) && !array_quiet) begin
      drain <= drain_plan[next];
      drain_plan.delete(next);
    end else begin
      drain_vec_t idle_lanes;
      for (int j = 0; j < N; j++) begin
        for (int p = 0; p < P; p++) begin
          idle_lanes[j][p].valid = 1'b0;
          idle_lanes[j][p].data  = ACC_W'($urandom);
        end
      end
      drain <= idle_lanes;
    end
    if (tag_plan.exists(next) && !array_quiet) begin
      tag_valid <= 1'b1;
      tag       <= tag_plan[next];
      tag_plan.delete(next);
    end else begin
      tag_valid <= 1'b0;
      tag       <= tile_tag_t'({$urandom, $urandom, $urandom, $urandom});
    end
    case (ready_mode)
      0: pix_ready <= 1'b1;
      1: pix_ready <= ($urandom_range(0, 1) == 0);
      2: pix_ready <= ($urandom_range(0, 9) == 0);
      4: pix_ready <= 1'b0;
      default: begin
        if (stall_left > 0) begin
          stall_left--;
          pix_ready <= 1'b0;
        end else begin
          pix_ready <= 1'b1;
          if ($urandom_range(0, 63) == 0) begin
            stall_left = $urandom_range(50, 400);
          end
        end
      end
    endcase
    if (abort) begin
      pix_ready <= 1'b0;
    end
  end

  // Issue tiles while credits last
  always @(posedge clk) begin
    if (raise_at >= 0 && cycle == raise_at) begin
      raise_floor();
    end
    if (rst_n && issue_enable && !abort && credits > 0 && issue_pos < positions.size()
        && $urandom_range(
            0, 3
        ) != 0) begin
      // Bump the epoch as a layer replay does, never across a rewind still on its way
      if ($urandom_range(0, 99) < bump_rate && rewinds_due == 0 && !miss_in_flight()) begin
        seq_epoch++;
      end
      issue();
      if (issue_pos == restart_at) begin
        restart_layer(1'b1);
      end
      if (raise_pos >= 0 && issue_pos == raise_pos + 1 && positions[raise_pos].issues == raise_issue
          && raise_attempt < 0) begin
        raise_attempt = attempts.size() - 1;
        raise_at = (raise_phase == 0) ? attempts[$].drain_at + 2 : attempts[$].done_at + 2;
      end
    end
  end

  // Keep the floors nearly half the epoch range behind the sequencer, where they drop nothing
  always @(posedge clk) begin
    if (floor_auto) begin
      epoch_floor <= {2{seq_epoch - EPOCH_W'((1 << (EPOCH_W - 1)) - 2)}};
    end
  end

  // Restart the layer of a context from its first tile, as a layer replay does
  // The floor of that context rises to the new epoch, and the model judges the tiles of that
  // context still on their way to a verdict against it.
  function automatic void restart_layer(input bit ctx);
    restart_ctx0_pending = 0;
    foreach (unjudged[k]) begin
      restart_ctx0_pending += (attempts[unjudged[k]].position.ctx != ctx)
          && (attempts[unjudged[k]].tag.epoch == seq_epoch);
    end
    seq_epoch++;
    epoch_floor[ctx] <= seq_epoch;
    issue_pos = restart_from;
    if (retire_pos > restart_from) begin
      retire_pos = restart_from;
    end
    restart_at = -1;
  endfunction

  // Raise the floor of the aimed context while the aimed tile waits for its verdict
  function automatic void raise_floor();
    attempt_t a;
    a = attempts[raise_attempt];
    raise_other_waiting = 0;
    raise_own_waiting = 0;
    foreach (unjudged[k]) begin
      if (attempts[unjudged[k]].position.ctx == raise_ctx) begin
        raise_own_waiting++;
      end else begin
        raise_other_waiting++;
      end
    end
    // The tile waits for its compare, or for its tag after its last result
    raise_met_wait = !a.judged && ((raise_phase == 0) ? (cycle < a.drain_at + 3 * G + 3)
                                                     : (a.tag_at > cycle + 2 * N && a.done_at < cycle));
    raise_tag_present = a.tag_at <= cycle;
    raise_at = -1;
    restart_layer(raise_ctx);
    $display(
        "  floor of context %0d raised to epoch %0d at cycle %0d: aimed tile seq %0d issue %0d %s, results from cycle %0d, tag at %0d, %0d tiles of context %0d and %0d of the other unjudged",
        raise_ctx, seq_epoch, cycle, a.tag.seq, a.issue, a.judged ? "judged" : "unjudged",
        a.drain_at, a.tag_at, raise_own_waiting, raise_ctx, raise_other_waiting);
  endfunction

  // Replace the positions from the retire point with the planned narrower tiles
  function automatic void apply_retile();
    if (retile_stage == 1 || retile_stage == 2) begin
      while (positions.size() > retire_pos) begin
        void'(positions.pop_back());
      end
      if (retile_stage == 1) begin
        foreach (retile_first[n]) positions.push_back(retile_first[n]);
      end else begin
        foreach (retile_second[n]) positions.push_back(retile_second[n]);
      end
      retile_stage++;
    end
  endfunction

  // Check pixels, verdicts and credits
  always @(posedge clk) begin
    // Keep the last change of each floor
    for (int k = 0; k < 2; k++) begin
      if (epoch_floor[k] !== floor_last[k]) begin
        floor_before[k]     = floor_last[k];
        floor_last[k]       = epoch_floor[k];
        floor_changed_at[k] = cycle;
      end
    end
    if (rst_n) begin
      if (pix_valid && pix_ready) begin
        judge_until(1'b1);
        if (pixels.size() == 0) begin
          check(1'b0, "pixel with none expected");
        end else begin
          pixel_t   x;
          attempt_t a;
          bit       ok;
          x = pixels.pop_front();
          a = attempts[x.attempt];
          ok = (pix.tag == a.tag) && (int'(pix.index) == x.index)
            && (pix.tile_last == (x.index == a.position.pixels - 1));
          for (int m = 0; m < a.position.channels; m++) begin
            ok &= (pix_acc[m] == a.position.value[x.index][m]);
          end
          check(ok, $sformatf("pixel %0d of seq %0d (%s)", x.index, a.tag.seq, a.tag.mode.name()));
          if (!ok) begin
            $display("  got seq %0d index %0d last %0d epoch %0d, want epoch %0d slot? lanes:",
                     pix.tag.seq, pix.index, pix.tile_last, pix.tag.epoch, a.tag.epoch);
            for (int m = 0; m < a.position.channels; m++) begin
              $display("    lane %0d got %h want %h", m, pix_acc[m], a.position.value[x.index][m]);
            end
          end
          if (latency_check && x.index == 0) begin
            if (a.tag.mode == MODE_PERF) begin
              longint ready_at;
              ready_at = (a.drain_at + G > a.tag_at) ? a.drain_at + G : a.tag_at;
              check(cycle <= ready_at + 6, $sformatf(
                    "PERF cut-through latency %0d", cycle - a.drain_at));
            end else begin
              check(cycle > a.done_at + 1, $sformatf(
                    "redundant tile released %0d cycles after drain start", cycle - a.drain_at));
            end
          end
        end
      end
      vote_port_total += vote_corrected;
      seen_replays += replay;
      seen_escalations += escalate;
      seen_uncorrectable += uncorrectable;
      check(replay == rewind, "replay count pulse with every rewind");
      if (retire || rewind || uncorrectable) begin
        judge_until(1'b0);
        if (events.size() == 0) begin
          check(1'b0, "retire, rewind or uncorrectable with none expected");
        end else begin
          event_t e;
          e = events.pop_front();
          check(
              rewind == e.rewind && uncorrectable == e.uncorrectable
                && retire == !(e.rewind || e.uncorrectable),
              $sformatf(
              "seq %0d: retire %0d rewind %0d uncorrectable %0d, expected rewind %0d uncorrectable %0d",
              attempts[e.attempt].tag.seq,
              retire,
              rewind,
              uncorrectable,
              e.rewind,
              e.uncorrectable
              ));
          check(
              (!retire || retire_ctx == e.ctx) && (!rewind || rewind_ctx == e.ctx)
                  && (!escalate || escalate_ctx == e.ctx),
              $sformatf(
              "seq %0d: context %0d %0d %0d, expected %0d",
              attempts[e.attempt].tag.seq,
              retire_ctx,
              rewind_ctx,
              escalate_ctx,
              e.ctx
              ));
          check(escalate == e.escalate && (!e.escalate || escalate_mode == e.escalate_mode),
                $sformatf(
                "seq %0d: escalate %0d to %0d, expected %0d to %0d",
                attempts[e.attempt].tag.seq,
                escalate,
                escalate_mode,
                e.escalate,
                e.escalate_mode
                ));
          if (rewind || uncorrectable) begin
            check(fault_valid && fault == e.fault, $sformatf(
                  "fault record %p, expected %p", fault, e.fault));
            check(retire_pos == attempts[e.attempt].pos, "failure at the retire position");
          end
          if (rewind) begin
            issue_pos = retire_pos;
            rewinds_due--;
            seq_epoch++;
            // A rewind raises both floors to the new epoch
            if (floor_follow) begin
              epoch_floor <= {2{seq_epoch}};
            end
            apply_retile();
          end else if (retire) begin
            retire_pos++;
          end
        end
      end
      if (fault_valid && !rewind && !uncorrectable) begin
        check(1'b0, "fault event without rewind or uncorrectable");
      end
      if (escalate && !rewind) begin
        check(1'b0, "escalation without rewind");
      end
      // Credits never exceed the tiles whose results have all drained
      if (credit_return) begin
        int unsigned finished;
        finished = 0;
        foreach (attempts[n]) begin
          if (attempts[n].done_at < cycle) begin
            finished++;
          end
        end
        credits++;
        credited_total++;
        check(credited_total <= issued_total, "credit returned beyond tiles issued");
        check(credited_total <= finished,
              "credit returned before the tile's results were all drained");
      end
    end
  end

  // Reset the models to an empty layer
  task automatic clear_models();
    drain_plan.delete();
    tag_plan.delete();
    positions.delete();
    attempts.delete();
    unjudged.delete();
    events.delete();
    pixels.delete();
    raise_pos            = -1;
    raise_at             = -1;
    raise_attempt        = -1;
    late_pos             = -1;
    issue_pos            = 0;
    retire_pos           = 0;
    credits              = HOLD_SLOTS;
    issued_total         = 0;
    credited_total       = 0;
    model_window         = 1'b0;
    rewinds_due          = 0;
    retile_stage         = 0;
    expect_replays       = 0;
    expect_escalations   = 0;
    expect_uncorrectable = 0;
    seen_replays         = 0;
    seen_escalations     = 0;
    seen_uncorrectable   = 0;
    last_drain_at        = cycle;
    last_tag_at          = cycle;
    last_plan_at         = cycle;
  endtask

  // Run until every position has retired and everything has drained
  task automatic run_layer(input string name);
    int guard;
    guard = 0;
    while ((retire_pos < positions.size() || !idle || credits != HOLD_SLOTS || last_plan_at >= cycle)
           && guard < 200000) begin
      @(posedge clk);
      guard++;
    end
    repeat (4) @(posedge clk);
    judge_all();
    check(retire_pos == positions.size(), $sformatf(
          "%s: all %0d positions retired", name, positions.size()));
    check(pixels.size() == 0 && events.size() == 0, $sformatf(
          "%s: every expected pixel and verdict seen", name));
    check(credited_total == issued_total, $sformatf(
          "%s: %0d credits for %0d tiles", name, credited_total, issued_total));
    check(idle, $sformatf("%s: checker idle", name));
    check(vote_port_total - vote_port_base == corrected_expect, $sformatf(
          "%s: corrected votes on the port %0d, expected %0d",
          name,
          vote_port_total - vote_port_base,
          corrected_expect
          ));
    check(
        seen_replays == expect_replays && seen_escalations == expect_escalations
          && seen_uncorrectable == expect_uncorrectable,
        $sformatf(
        "%s: %0d replays, %0d escalations, %0d uncorrectable, expected %0d, %0d, %0d",
        name,
        seen_replays,
        seen_escalations,
        seen_uncorrectable,
        expect_replays,
        expect_escalations,
        expect_uncorrectable
        ));
    check(dut.votes_corrected_r == 16'(corrected_base + corrected_expect), $sformatf(
          "%s: corrected votes %0d, expected %0d",
          name,
          dut.votes_corrected_r,
          corrected_base + corrected_expect
          ));
    begin
      int drops;
      int misses;
      drops  = 0;
      misses = 0;
      foreach (attempts[n]) begin
        drops += (attempts[n].outcome == OUT_DROP);
        misses += (attempts[n].outcome == OUT_MISMATCH);
      end
      $display(
          "%s: %0d tiles issued, %0d mismatched, %0d dropped, %0d escalated, %0d passed, %0d failed",
          name, issued_total, misses, drops, seen_escalations, passed, failed);
    end
  endtask

  // Make a full tile at a given place
  function automatic position_t place(input mode_e mode, input int pixel_base, input int band_base,
                                      input int force_parity);
    position_t p;
    p              = make_position(mode, 1'b1);
    p.pixel_base   = pixel_base;
    p.band_base    = band_base;
    p.force_parity = force_parity;
    return p;
  endfunction

  // Wait for an uncorrectable tile, check that the tiles behind it are dropped, then abort
  task automatic finish_uncorrectable(input string name);
    int guard;
    guard = 0;
    while (seen_uncorrectable == 0 && guard < 20000) begin
      @(posedge clk);
      guard++;
    end
    check(seen_uncorrectable == 1, $sformatf("%s: uncorrectable tile reported", name));
    issue_enable = 1'b0;
    guard = 0;
    while (!(idle && drain_plan.size() == 0 && tag_plan.size() == 0) && guard < 20000) begin
      @(posedge clk);
      guard++;
    end
    repeat (4) @(posedge clk);
    judge_all();
    check(events.size() == 0 && pixels.size() == 0, $sformatf(
          "%s: nothing retires behind the uncorrectable tile", name));
    check(credited_total == issued_total, $sformatf(
          "%s: %0d credits for %0d tiles", name, credited_total, issued_total));
    abort <= 1'b1;
    @(posedge clk);
    abort <= 1'b0;
    @(posedge clk);
    while (!idle) @(posedge clk);
    trk_valid           = 1'b0;
    allow_uncorrectable = 1'b0;
    check(
        seen_replays == expect_replays && seen_escalations == expect_escalations
          && seen_uncorrectable == expect_uncorrectable,
        $sformatf(
        "%s: %0d replays, %0d escalations, %0d uncorrectable, expected %0d, %0d, %0d",
        name,
        seen_replays,
        seen_escalations,
        seen_uncorrectable,
        expect_replays,
        expect_escalations,
        expect_uncorrectable
        ));
    seq_epoch = seq_epoch + 1'b1;
  endtask

  // Three failures of one tile: replay, escalate and replay, uncorrectable
  task automatic escalation_sequence(input mode_e mode);
    string name;
    name = $sformatf("escalation sequence %s", mode.name());
    clear_models();
    layer_id = {LAYER_ID_W'($urandom), LAYER_ID_W'($urandom)};
    positions.push_back(place(mode, 0, 64, 3));
    add_layer(3, int'(mode));
    allow_uncorrectable = 1'b1;
    issue_enable = 1'b1;
    finish_uncorrectable(name);
    check(
        expect_replays == 2 && expect_escalations == ((mode == MODE_TRIPLE) ? 0 : 1)
          && expect_uncorrectable == 1,
        $sformatf("%s: model saw the 1-2-3 sequence", name));

    // The abort cleared the count, so the same position starts again at one
    clear_models();
    positions.push_back(place(mode, 0, 64, 2));
    add_layer(2, int'(mode));
    issue_enable = 1'b1;
    run_layer($sformatf("%s, count cleared by abort", name));
    check(expect_replays == 2 && expect_escalations == ((mode == MODE_TRIPLE) ? 0 : 1), $sformatf(
          "%s: two failures after the abort replay and escalate", name));
  endtask

  // A PERF tile fails, its DUAL replay covers it with two half-width tiles far apart, and the
  // upper half's failure is the second attempt. A TRIPLE replay then covers that half with two
  // tiles. The count clears only when the last quarter retires.
  task automatic narrow_replay(input bit third_fails);
    string name;
    int    p0;
    int    c0;
    name = third_fails ? "narrow replay, third failure" : "narrow replay, position clears";
    p0   = 64 * N;
    c0   = 128;
    clear_models();
    layer_id = {LAYER_ID_W'($urandom), LAYER_ID_W'($urandom)};
    positions.push_back(place(MODE_PERF, p0, c0, 1));
    positions.push_back(place(MODE_PERF, p0 + N, c0, 0));
    retile_first.delete();
    retile_first.push_back(place(MODE_DUAL, p0, c0, 0));
    retile_first.push_back(place(MODE_DUAL, p0 + N, c0, 0));
    retile_first.push_back(place(MODE_DUAL, p0, c0 + G, 1));
    retile_first.push_back(place(MODE_DUAL, p0 + N, c0 + G, 0));
    retile_second.delete();
    retile_second.push_back(place(MODE_TRIPLE, p0, c0 + G, 0));
    retile_second.push_back(place(MODE_TRIPLE, p0 + G, c0 + G, third_fails ? 1 : 0));
    retile_second.push_back(place(MODE_TRIPLE, p0 + N, c0 + G, 0));
    retile_second.push_back(place(MODE_TRIPLE, p0 + N + G, c0 + G, 0));
    if (!third_fails) begin
      retile_second.push_back(place(MODE_DUAL, p0, c0, 1));
    end
    retile_stage        = 1;
    allow_uncorrectable = third_fails;
    issue_enable        = 1'b1;
    if (third_fails) begin
      finish_uncorrectable(name);
      check(expect_replays == 2 && expect_escalations == 1, $sformatf(
            "%s: one replay and one escalation before the third failure", name));
    end else begin
      run_layer(name);
      check(expect_replays == 3 && expect_escalations == 1, $sformatf(
            "%s: a failure after the position cleared counts as a first attempt", name));
    end
  endtask

  // Clear the checker with the array in a draining tile or in a verdict, as a self-test abandon does
  task automatic clear_pass(input int trigger);
    string name;
    int    guard;
    bit    quiet;
    name  = (trigger == 0) ? "clear in a draining tile" : "clear in a verdict";
    guard = 0;
    new_layer(40, int'(MODE_DUAL) + trigger);
    while (!((trigger == 0) ? (dut.u_fill.busy_r && dut.u_fill.row_r == (G > 2 ? G / 2 - 1 : 0)) : dut.judge_busy)
           && guard < 20000) begin
      @(posedge clk);
      guard++;
    end
    check(guard < 20000, $sformatf("%s: trigger seen", name));
    clear <= 1'b1;
    issue_enable = 1'b0;
    array_quiet  = 1'b1;
    @(posedge clk);
    clear <= 1'b0;
    @(posedge clk);
    check(
        dut.occupied == '0 && dut.out_empty && !dut.judge_busy && !dut.judged
          && !dut.u_fill.busy_r && dut.u_fill.strobe_r == '0 && !dut.u_fill.filled_r
          && dut.rows_count_r == '0
          && dut.tag_ptr_r == '0 && dut.fill_ptr_r == '0 && dut.decide_ptr_r == '0
          && dut.read_ptr_r == '0 && dut.release_ptr_r == '0,
        $sformatf("%s: slots, pointers and verdict empty one cycle after the clear", name));
    quiet = 1'b1;
    repeat (3 * N + 8) begin
      quiet &= !pix_valid && !credit_return && !retire && !rewind && !fault_valid && !escalate
            && !uncorrectable;
      @(posedge clk);
    end
    check(quiet, $sformatf("%s: no pixel, credit or verdict after the clear", name));
    array_quiet      = 1'b0;
    corrected_base   = dut.votes_corrected_r;
    corrected_expect = 0;
    vote_port_base   = vote_port_total;
    trk_valid        = 1'b0;
    new_layer(20, -1);
    run_layer($sformatf("after %s", name));
  endtask

  // Plan failures of a position on its next issues
  // PERF tiles fail by a parity error, DUAL tiles by a copy difference and TRIPLE tiles by three
  // different copies or, where asked, by a parity error.
  function automatic void plan_failures(input int pos, input int count, input bit parity);
    if (positions[pos].mode == MODE_PERF || parity) begin
      positions[pos].force_parity = count;
    end else if (positions[pos].mode == MODE_DUAL) begin
      positions[pos].force_copy = count;
    end else begin
      positions[pos].force_vote = count;
    end
  endfunction

  // Raise the floor of the newer layer's context while a tile waits for its verdict
  // The older layer has three positions and the newer one four, and the raise restarts the newer
  // layer from its first position. The cases are:
  //   0: the newer layer's second tile waits for its compare with its tag present
  //   1: the newer layer's second tile waits for its tag after its last result
  //   2: the older layer's last tile waits for its tag, and the newer layer's first tile drains
  //      behind it
  //   3: the newer layer's second tile failed once and its replay waits for its verdict
  //   4: the older layer's last tile failed once and its replay waits for its verdict, with tiles
  //      of the newer layer behind it
  task automatic floor_wait(input mode_e mode, input int kind);
    string name;
    int    close_before;
    int    target;
    bit    tile_failed;
    int    replays;
    int    escalations;
    name = $sformatf("floor raise, %s, case %0d, backpressure %0d", mode.name(), kind, ready_mode);
    close_before = floor_close_calls;
    clear_models();
    layer_id  = {LAYER_ID_W'($urandom), LAYER_ID_W'($urandom)};
    older_ctx = kind[0];
    for (int n = 0; n < 7; n++) begin
      position_t p;
      p     = make_position(mode, 1'b1);
      p.ctx = (n >= 3) ? !older_ctx : older_ctx;
      positions.push_back(p);
    end
    epoch_floor  = {2{seq_epoch}};
    restart_from = 3;
    raise_ctx    = !older_ctx;
    tags_early   = 1'b1;
    target       = (kind == 2) ? 3 : (kind == 4) ? 2 : 4;
    raise_pos    = target;
    raise_issue  = (kind >= 3) ? 2 : 1;
    raise_phase  = (kind == 1 || (kind >= 3 && mode == MODE_PERF)) ? 1 : 0;
    if (raise_phase == 1) begin
      late_pos   = target;
      late_issue = raise_issue;
    end else if (kind == 2) begin
      late_pos   = 2;
      late_issue = 1;
    end

    // A TRIPLE tile that is dropped carries corrected votes, except where it must not fail
    if (kind == 3) begin
      plan_failures(target, 3, 1'b0);
    end else if (kind == 4) begin
      plan_failures(target, 2, 1'b0);
    end else if (mode == MODE_TRIPLE && kind != 1) begin
      positions[target].force_copy = 1;
    end else begin
      plan_failures(target, 1, kind == 1);
    end
    if (mode == MODE_TRIPLE && kind == 2) begin
      positions[2].force_copy = 1;
    end
    issue_enable = 1'b1;
    run_layer(name);

    // The aimed tile, what the raise met, and the recovery counts
    check(raise_attempt >= 0 && raise_at < 0 && raise_met_wait, $sformatf(
          "%s: floor raised while the aimed tile waited for its verdict", name));
    if (raise_phase == 0 && kind != 2) begin
      check(raise_tag_present, $sformatf("%s: the aimed tile's tag was present at the raise", name
            ));
    end
    check(floor_close_calls == close_before, $sformatf(
          "%s: %0d verdicts within %0d cycles of a floor change that decides them",
          name,
          floor_close_calls - close_before,
          FLOOR_MARGIN
          ));
    if (raise_attempt >= 0) begin
      outcome_e want;
      want = (kind == 4) ? OUT_MISMATCH : OUT_DROP;
      check(attempts[raise_attempt].outcome == want, $sformatf(
            "%s: aimed tile judged %s, expected %s",
            name,
            attempts[raise_attempt].outcome.name(),
            want.name()
            ));
    end
    if (kind == 2) begin
      check(raise_other_waiting > 0, $sformatf(
            "%s: %0d tiles of the older layer awaited their verdict at the raise",
            name,
            raise_other_waiting
            ));
      foreach (attempts[n]) begin
        if (attempts[n].pos == 2 && attempts[n].issue == 1) begin
          check(attempts[n].outcome == OUT_COMMIT, $sformatf(
                "%s: the older layer's waiting tile was written", name));
        end
      end
    end
    replays     = (kind >= 3) ? 2 : 0;
    escalations = (kind >= 3 && mode != MODE_TRIPLE) ? 1 : 0;
    check(
        expect_replays == replays && expect_escalations == escalations && expect_uncorrectable == 0,
        $sformatf(
        "%s: model expected %0d replays and %0d escalations, planned %0d and %0d",
        name,
        expect_replays,
        expect_escalations,
        replays,
        escalations
        ));
    tags_early = 1'b0;
    late_pos   = -1;
    older_ctx  = 1'b0;
  endtask

  // Every floor raise case in every mode, with post-processing always ready and half the time
  task automatic floor_wait_all(input int rounds);
    fault_rate    = 0;
    parity_rate   = 0;
    glitch_rate   = 0;
    bump_rate     = 0;
    latency_check = 1'b0;
    floor_auto    = 1'b0;
    spacing_extra = 2 * N;
    floor_follow  = 1'b1;
    trk_valid     = 1'b0;
    for (int round = 0; round < rounds; round++) begin
      for (int rm = 0; rm < 2; rm++) begin
        ready_mode = rm;
        for (int m = 0; m < 3; m++) begin
          for (int kind = 0; kind < 5; kind++) begin
            if (!(kind == 0 && mode_e'(m) == MODE_PERF)) begin
              floor_wait(mode_e'(m), kind);
            end
          end
        end
      end
    end
    floor_follow  = 1'b0;
    spacing_extra = 0;
  endtask

  // Start a new layer
  task automatic new_layer(input int count, input int mode_pick);
    clear_models();
    layer_id = {LAYER_ID_W'($urandom), LAYER_ID_W'($urandom)};
    add_layer(count, mode_pick);
    issue_enable = 1'b1;
  endtask

  // Watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $error("watchdog expired at cycle %0d", cycle);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

  initial begin
    passed              = 0;
    failed              = 0;
    cycle               = 0;
    corrected_expect    = 0;
    corrected_base      = 0;
    vote_port_total     = 0;
    vote_port_base      = 0;
    trk_valid           = 1'b0;
    trk_count           = 0;
    allow_uncorrectable = 1'b0;
    unused_only         = 1'b0;
    unused_hits         = 0;
    seq_epoch           = '0;
    model_epoch         = '0;
    issue_enable        = 1'b0;
    fault_rate          = 0;
    parity_rate         = 0;
    bump_rate           = 0;
    glitch_rate         = 0;
    ready_mode          = 0;
    spacing_extra       = 3 * N;
    latency_check       = 1'b1;
    stall_left          = 0;
    tag_first           = 1'b0;
    split_ctx           = 1'b0;
    floor_auto          = 1'b1;
    array_quiet         = 1'b0;
    restart_at          = -1;
    restart_from        = 0;
    older_ctx           = 1'b0;
    floor_follow        = 1'b0;
    tags_early          = 1'b0;
    late_pos            = -1;
    late_issue          = 0;
    raise_pos           = -1;
    raise_at            = -1;
    raise_attempt       = -1;
    floor_close_calls   = 0;
    floor_last          = '{'0, '0};
    floor_before        = '{'0, '0};
    floor_changed_at    = '{0, 0};
    abort               = 1'b0;
    clear               = 1'b0;
    epoch_floor         = '0;
    clear_models();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    $display("drain N=%0d: reset released", N);

    // Floor raise cases alone
    if ($value$plusargs("floor_rounds=%d", floor_rounds)) begin
      floor_wait_all(floor_rounds);
      $display("%0d passed, %0d failed", passed, failed);
      $finish;
    end

    // Sparse tiles with post-processing always ready
    new_layer(6, int'(MODE_PERF));
    run_layer("PERF cut-through");
    new_layer(6, int'(MODE_DUAL));
    run_layer("DUAL pass-through");
    new_layer(6, int'(MODE_TRIPLE));
    run_layer("TRIPLE pass-through");

    // Dense mixed tiles with backpressure and no faults
    latency_check = 1'b0;
    spacing_extra = 0;
    for (int rm = 1; rm < 4; rm++) begin
      ready_mode = rm;
      new_layer(30, -1);
      run_layer($sformatf("mixed, backpressure %0d", rm));
    end

    // Corrupted copies, three-way differences, parity errors and glitches
    fault_rate  = 40;
    parity_rate = 8;
    glitch_rate = 20;
    for (int rm = 0; rm < 4; rm++) begin
      ready_mode = rm;
      new_layer(40, -1);
      run_layer($sformatf("faults, backpressure %0d", rm));
    end

    // Faults only on outputs beyond the pixel or channel count, which must neither replay nor count
    fault_rate  = 100;
    parity_rate = 0;
    glitch_rate = 0;
    unused_only = 1'b1;
    unused_hits = 0;
    ready_mode  = 1;
    new_layer(30, -1);
    run_layer("faults on unused outputs");
    check(unused_hits > 0 && seen_replays == 0 && seen_uncorrectable == 0, $sformatf(
          "unused outputs: %0d faults placed, %0d replays, %0d uncorrectable",
          unused_hits,
          seen_replays,
          seen_uncorrectable
          ));
    unused_only = 1'b0;
    fault_rate  = 40;
    parity_rate = 8;
    glitch_rate = 20;

    // Epoch bumps without rewind while faults replay tiles
    bump_rate   = 10;
    ready_mode  = 1;
    new_layer(40, -1);
    run_layer("epoch bumps");
    bump_rate = 0;

    // Abort in mid-traffic as a pulse or a level, with the feeder flushed, then a fresh layer
    for (int n = 0; n < 4; n++) begin
      int     wait_cycles;
      int     lost;
      bit     quiet;
      longint abort_at;
      ready_mode = (n < 2) ? 0 : 3;
      new_layer(40, -1);
      wait_cycles = $urandom_range(100, 600);
      repeat (wait_cycles) @(posedge clk);
      abort <= 1'b1;
      issue_enable = 1'b0;
      abort_at = cycle;

      // Drop the tags not yet sent and the results of tiles not yet in the array
      lost = 0;
      foreach (tag_plan[at]) begin
        if (at > abort_at + 1) begin
          tag_plan.delete(at);
        end
      end
      foreach (attempts[a]) begin
        if (attempts[a].drain_at > abort_at + 2) begin
          for (int i = 0; i < N; i++) begin
            for (int j = 0; j < N; j++) begin
              longint at;
              at = attempts[a].drain_at + j / 2 + 2 * (i / 2);
              if (drain_plan.exists(at)) begin
                drain_plan[at][j][i%2].valid = 1'b0;
              end
            end
          end
          if (attempts[a].tag_at > abort_at + 1) begin
            lost++;
          end
        end
      end
      if (n % 2 == 1) begin
        repeat ($urandom_range(1, 30)) @(posedge clk);
      end
      @(posedge clk);
      abort <= 1'b0;
      @(posedge clk);
      quiet = 1'b1;
      while (!(idle && drain_plan.size() == 0 && tag_plan.size() == 0)) begin
        quiet &= !pix_valid && !retire && !rewind && !fault_valid;
        @(posedge clk);
      end
      repeat (2) @(posedge clk);
      check(quiet, "no pixel or verdict during abort");
      check(credited_total + lost == issued_total, $sformatf(
            "abort: %0d credits for %0d tiles, %0d lost in the feeder",
            credited_total,
            issued_total,
            lost
            ));

      // Give back the credits of tiles that the feeder flushed
      credits += lost;
      check(credits == HOLD_SLOTS, "abort: every credit back");
      corrected_base   = dut.votes_corrected_r;
      corrected_expect = 0;
      vote_port_base   = vote_port_total;
      trk_valid        = 1'b0;
      seq_epoch        = EPOCH_W'($urandom);
      new_layer(20, -1);
      run_layer($sformatf("after abort %0d", n));
    end

    // Two layers at a boundary, in contexts 0 and 1, with faults and backpressure
    split_ctx = 1'b1;
    for (int rm = 0; rm < 4; rm += 3) begin
      ready_mode = rm;
      new_layer(40, -1);
      run_layer($sformatf("two contexts, backpressure %0d", rm));
    end

    // Raise the floor of context 1 only, while tiles of context 0 of the same epoch are in flight
    fault_rate   = 0;
    parity_rate  = 0;
    glitch_rate  = 0;
    ready_mode   = 0;
    floor_auto   = 1'b0;
    epoch_floor  = {2{seq_epoch}};
    restart_from = 8;
    restart_at   = 9;
    new_layer(16, int'(MODE_DUAL));
    run_layer("floor raise for context 1");
    begin
      int drops[2];
      drops = '{0, 0};
      foreach (attempts[n]) begin
        if (attempts[n].outcome == OUT_DROP) begin
          drops[positions[attempts[n].pos].ctx]++;
        end
      end
      check(drops[0] == 0 && drops[1] == 1, $sformatf(
            "floor raise: %0d tiles of context 0 and %0d of context 1 dropped", drops[0], drops[1]
            ));
      check(restart_ctx0_pending > 0, $sformatf(
            "floor raise: %0d tiles of context 0 of the same epoch awaited their verdict",
            restart_ctx0_pending
            ));
    end
    split_ctx = 1'b0;
    repeat (2) @(posedge clk);

    // Floor raises while a tile of either context waits for its verdict, its replay included
    floor_wait_all(1);
    floor_auto = 1'b1;
    repeat (2) @(posedge clk);

    // Self-test abandon in a draining tile and in a verdict
    fault_rate  = 40;
    parity_rate = 8;
    ready_mode  = 1;
    clear_pass(0);
    clear_pass(1);

    // Escalation sequence and attempt counter clearing
    fault_rate  = 0;
    parity_rate = 0;
    glitch_rate = 0;
    ready_mode  = 1;
    escalation_sequence(MODE_PERF);
    escalation_sequence(MODE_DUAL);
    escalation_sequence(MODE_TRIPLE);
    narrow_replay(1'b0);
    narrow_replay(1'b1);

    // Correct single-bit upsets in a held tile
    for (int n = 0; n < 2; n++) begin
      int          slot;
      int unsigned count_start;
      int          held_pixels;
      ready_mode = 4;
      clear_models();
      layer_id = {LAYER_ID_W'($urandom), LAYER_ID_W'($urandom)};
      positions.push_back(make_position((n == 0) ? MODE_PERF : MODE_DUAL, 1'b1));
      held_pixels  = positions[0].pixels;
      issue_enable = 1'b1;
      do begin
        @(posedge clk);
      end while (!(dut.filled_r[dut.release_ptr_r] && dut.has_tag_r[dut.release_ptr_r]));
      slot = int'(dut.release_ptr_r);
      for (int k = 0; k < G; k++) begin
        int bit_first;
        int bit_last;
        bit_first = $urandom_range(0, 38);
        bit_last  = $urandom_range(0, 38);
        flip_hold_bit((slot << $clog2(G)) + k, 1'b0, bit_first);
        flip_hold_bit((slot << $clog2(G)) + k, 1'b1, bit_last);
      end
      count_start = dut.hold_corrected_r;
      ready_mode  = 0;
      run_layer($sformatf("hold buffer upsets %0d", n));
      check(
          dut.hold_corrected_r - count_start + 3 >= held_pixels && dut.hold_corrected_r - count_start <= held_pixels,
          $sformatf(
          "%0d hold buffer corrections for %0d pixels",
          dut.hold_corrected_r - count_start,
          held_pixels
          ));
    end
    fault_rate  = 40;
    parity_rate = 8;
    glitch_rate = 20;

    // Reset in mid-traffic, then a tag in the first cycle after reset
    ready_mode  = 1;
    new_layer(40, -1);
    repeat (500) @(posedge clk);
    rst_n <= 1'b0;
    issue_enable = 1'b0;
    @(posedge clk);
    repeat (3) @(posedge clk);
    check(!pix_valid && !credit_return && !retire && !rewind && !fault_valid,
          "outputs quiet in reset");
    corrected_base   = 0;
    corrected_expect = 0;
    vote_port_base   = vote_port_total;
    trk_valid        = 1'b0;
    seq_epoch        = EPOCH_W'($urandom);
    new_layer(20, -1);
    issue_enable = 1'b0;
    tag_first = 1'b1;
    issue();
    @(posedge clk);
    rst_n <= 1'b1;
    issue_enable = 1'b1;
    run_layer("after reset");

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
