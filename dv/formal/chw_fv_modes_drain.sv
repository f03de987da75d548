// One mode per tile checker for the drain checker's copy grouping

module chw_fv_modes_drain
  import chw_pkg::*;
  import chw_drain_pkg::*;
  import chw_fv_pkg::*;
#(
    parameter int N = 4,
    localparam int GROUPS = N / 2,
    localparam int ROW_W = (GROUPS > 1) ? $clog2(GROUPS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // Tile of the result on each drain lane, indexed [column][parity]
    input fv_ghost_t [N-1:0][CHAIN_PAR-1:0] i_lane,

    // Capture and row steps of the fill
    input logic [     N-1:0][CHAIN_PAR-1:0] i_lane_valid,
    input logic                             i_start,
    input logic [SLOT_W-1:0]                i_fill_slot,
    input logic [GROUPS-1:0]                i_strobe,
    input logic [GROUPS-1:0][   SLOT_W-1:0] i_strobe_slot,
    input logic [GROUPS-1:0][    ROW_W-1:0] i_strobe_row,
    input logic                             i_aligned,
    input logic [SLOT_W-1:0]                i_aligned_slot,
    input logic [ ROW_W-1:0]                i_aligned_row,
    input logic                             i_filled,
    input logic [SLOT_W-1:0]                i_filled_slot,

    // Tags held in the slots
    input mode_e [HOLD_SLOTS-1:0]              i_tag_mode,
    input logic  [HOLD_SLOTS-1:0][FV_ID_W-1:0] i_tag_id,

    // Verdict, with the mode the judge groups copies by
    input logic               i_judge_start,
    input logic  [SLOT_W-1:0] i_decide_slot,
    input mode_e              i_judge_mode,

    // Readout, with the mode it reads and votes copies by
    input logic               i_read_issue,
    input logic  [SLOT_W-1:0] i_read_slot,
    input logic  [ ROW_W-1:0] i_read_row,
    input mode_e              i_read_mode,
    input logic               i_read_abort,
    input logic               i_read_advance,
    input logic               i_dec_valid,
    input mode_e              i_dec_mode,

    input logic              i_release,
    input logic [SLOT_W-1:0] i_release_slot
);

  localparam int DEPTH_MAX = GROUPS;

  fv_ghost_t [         N-1:0][CHAIN_PAR-1:0] lane_r;
  fv_ghost_t [HOLD_SLOTS-1:0]                slot_r;
  fv_ghost_t [    GROUPS-1:0][DEPTH_MAX-1:0] line_r;
  fv_ghost_t                                 sum_r;
  fv_ghost_t                                 start_tile;
  fv_ghost_t [    GROUPS-1:0]                step_slot;
  fv_ghost_t [    GROUPS-1:0]                aligned;
  logic      [    GROUPS-1:0]                step_copies;
  logic      [    GROUPS-1:0]                step_foreign;
  logic      [    GROUPS-1:0]                step_ok;
  logic      [    GROUPS-1:0]                aligned_ok;
  logic      [    GROUPS-1:0]                read_ok;
  logic      [         N-1:0][CHAIN_PAR-1:0] capture_match;
  logic                                      capture_ok;
  logic                                      start_ok;
  logic                                      sum_ok;
  logic                                      filled_ok;
  logic                                      judge_ok;
  fv_ghost_t [    GROUPS-1:0]                read_tile;
  fv_ghost_t                                 req_r;
  fv_ghost_t                                 fetch_r;
  fv_ghost_t                                 dec_r;
  logic                                      dec_ok;
  logic                                      drain_ok;

  // Tile in a slot, including the one that starts in this cycle
  function automatic fv_ghost_t slot_view(input logic [SLOT_W-1:0] slot);
    return (i_start && (slot == i_fill_slot)) ? start_tile : slot_r[slot];
  endfunction

  // Valid result of a given tile
  function automatic logic holds(input fv_ghost_t lane, input fv_ghost_t tile);
    return lane.valid && fv_same(lane, tile);
  endfunction

  // Match a slot's tag and the mode in use against a followed tile
  // Results from outside the slice take any tag.
  function automatic logic grouped_as(input logic [SLOT_W-1:0] slot, input fv_ghost_t tile,
                                      input mode_e mode);
    logic tag_match;
    tag_match = (tile.mode == i_tag_mode[slot]) && (tile.id == i_tag_id[slot]);
    return tile.valid && ((tile.mode == FV_FOREIGN) || (tag_match && (mode == tile.mode)));
  endfunction

  // Two valid ghosts of the same tile
  function automatic logic held_by(input fv_ghost_t a, input fv_ghost_t b);
    return a.valid && b.valid && fv_same(a, b);
  endfunction

  // Capture the lanes as the fill does
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      lane_r <= '0;
    end else begin
      lane_r <= i_lane;
    end
  end

  for (genvar j = 0; j < N; j++) begin : g_capture
    for (genvar p = 0; p < CHAIN_PAR; p++) begin : g_par
      assign capture_match[j][p] = (i_lane_valid[j][p] == lane_r[j][p].valid);
    end
  end

  assign capture_ok = &capture_match;

  // Take the tile of a slot from the lanes that start it, PE (0, 0) first, which every mode uses
  always_comb begin
    start_tile = lane_r[0][0];
    if (!lane_r[0][0].valid) begin
      start_tile = lane_r[0][1].valid ? lane_r[0][1] : lane_r[1][0];
    end
  end

  assign start_ok = !i_start || start_tile.valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      slot_r <= '0;
    end else begin
      if (i_release) begin
        slot_r[i_release_slot].valid <= 1'b0;
      end
      if (i_start) begin
        slot_r[i_fill_slot] <= start_tile;
      end
    end
  end

  // Compare only copies of the slot's tile, with the PE (odd, odd) idle in TRIPLE alone
  for (genvar g = 0; g < GROUPS; g++) begin : g_step
    fv_ghost_t lane_a;
    fv_ghost_t lane_b;
    fv_ghost_t lane_c;
    fv_ghost_t lane_d;
    logic in_a;
    logic in_b;
    logic in_c;
    logic in_d;
    fv_ghost_t [HOLD_SLOTS-1:0][GROUPS-1:0] hold_r;

    assign lane_a = lane_r[2*g][0];
    assign lane_b = lane_r[2*g][1];
    assign lane_c = lane_r[2*g+1][0];
    assign lane_d = lane_r[2*g+1][1];
    assign step_slot[g] = slot_view(i_strobe_slot[g]);
    // Take all four copies of the slot's tile, or three where the tile is TRIPLE
    assign in_a = holds(lane_a, step_slot[g]);
    assign in_b = holds(lane_b, step_slot[g]);
    assign in_c = holds(lane_c, step_slot[g]);
    assign in_d = holds(lane_d, step_slot[g]);
    assign step_copies[g] = step_slot[g].valid && in_a && in_b && in_c
                         && ((step_slot[g].mode == MODE_TRIPLE) ? !lane_d.valid : in_d);

    // Take results from outside the slice from one source only
    assign step_foreign[g] = step_slot[g].valid && (step_slot[g].mode == FV_FOREIGN)
                          && (in_a || !lane_a.valid) && (in_b || !lane_b.valid)
                          && (in_c || !lane_c.valid) && (in_d || !lane_d.valid);

    assign step_ok[g] = !i_strobe[g] || step_copies[g] || step_foreign[g];

    // Keep the tile of each written row step of the hold buffer
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        hold_r <= '0;
      end else if (i_strobe[g]) begin
        hold_r[i_strobe_slot[g]][i_strobe_row[g]] <= step_slot[g];
      end
    end

    // Delay the compared tile as the fill delays the compare flags
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_clear) begin
        line_r[g] <= '0;
      end else begin
        line_r[g][0] <= i_strobe[g] ? step_slot[g] : '0;
        for (int d = 1; d < DEPTH_MAX; d++) begin
          line_r[g][d] <= line_r[g][d-1];
        end
      end
    end

    assign aligned[g] = line_r[g][GROUPS-g-1];
    assign aligned_ok[g] = !i_aligned || held_by(aligned[g], slot_r[i_aligned_slot]);

    // Read a row step only once every column pair has written it with the slot's tile
    assign read_tile[g] = hold_r[i_read_slot][i_read_row];
    assign read_ok[g] = !i_read_issue || grouped_as(i_read_slot, read_tile[g], i_read_mode);
  end

  // Gather the row steps of one tile into its flags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      sum_r <= '0;
    end else if (i_aligned) begin
      sum_r <= aligned[0];
    end
  end

  assign sum_ok = !i_aligned || (i_aligned_row == '0) || held_by(aligned[0], sum_r);
  assign filled_ok = !i_filled || held_by(sum_r, slot_r[i_filled_slot]);

  // Judge a slot by the mode of the tile whose results it holds
  assign judge_ok = !i_judge_start || grouped_as(
      i_decide_slot, slot_r[i_decide_slot], i_judge_mode
  );

  // Follow each read through the readout to the select and vote of its copies
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_read_abort) begin
      req_r   <= '0;
      fetch_r <= '0;
      dec_r   <= '0;
    end else if (i_read_advance) begin
      req_r   <= i_read_issue ? read_tile[0] : '0;
      fetch_r <= req_r;
      dec_r   <= fetch_r;
    end
  end

  assign dec_ok = (i_dec_valid == dec_r.valid)
               && (!i_dec_valid || (dec_r.mode == FV_FOREIGN) || (i_dec_mode == dec_r.mode));

  assign drain_ok = capture_ok && start_ok && (&step_ok) && (&aligned_ok) && sum_ok && filled_ok
                 && judge_ok && (&read_ok) && dec_ok;

`ifdef FORMAL
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (capture_ok);
      assert (start_ok);
      assert (&step_ok);
      assert (&aligned_ok);
      assert (sum_ok);
      assert (filled_ok);
      assert (judge_ok);
      assert (&read_ok);
      assert (dec_ok);
    end
  end
`else
  a_fill_capture :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) capture_ok)
  else $error("drain captured a result where the array drained none, or missed one");
  a_fill_start_tile :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_ok)
  else $error("drain started a tile without a result of PE (0, 0)");
  a_compare_one_tile :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &step_ok)
  else $error("drain compared copies of two tiles or modes, or a missing copy");
  a_flags_one_tile :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (&aligned_ok) && sum_ok && filled_ok)
  else $error("drain gathered compare flags of two tiles into one slot");
  a_judge_tile_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) judge_ok)
  else $error("drain judged a slot by a tag of another tile or mode");
  a_read_tile_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &read_ok)
  else $error("drain read a row step not written by the tile its tag names");
  a_vote_tile_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dec_ok)
  else $error("drain selected or voted copies by a mode other than the tile's");
`endif

endmodule
