// PE array with spare pair

module chw_array
  import chw_pkg::*;
#(
    parameter int N = ARRAY_DIM,
    parameter bit ENABLE_INT4 = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Self-test controls, which act only while pass-active and grant agree
    input logic i_st_active,
    input logic i_st_grant,
    input logic i_clear,
    input logic i_test,

    // Repair map, loaded only while apply and grant agree
    input  logic        i_map_apply,
    input  logic        i_map_grant,
    input  repair_map_t i_map_new,
    input  logic        i_judged_live,
    output repair_map_t o_map,
    output logic        o_map_corrected,
    output logic        o_map_event,
    output logic        o_map_error,

    input  act_lane_t   [N-1:0][CHAIN_PAR-1:0]      i_act,
    input  logic        [N-1:0][CHAIN_PAR-1:0][7:0] i_wgt,
    output drain_lane_t [N-1:0][CHAIN_PAR-1:0]      o_drain
);

  localparam int PAIRS = N / CHAIN_PAR;
  localparam int PHYS_PAIRS = PAIRS + SPARE_PAIRS;
  localparam int COLS = PHYS_PAIRS * CHAIN_PAR;

  // Chain taps at the output of every PE, indexed [row][physical column]
  act_lane_t   [        N-1:0][     COLS-1:0]                 act_tap;
  logic        [        N-1:0][     COLS-1:0][           7:0] wgt_tap;
  drain_lane_t [        N-1:0][     COLS-1:0]                 drain_tap;

  // Weight lanes after the lane multiplexers, indexed [physical column][row parity]
  logic        [     COLS-1:0][CHAIN_PAR-1:0][           7:0] wgt_lane;

  // Test controls of each physical column and row parity
  logic        [     COLS-1:0][CHAIN_PAR-1:0]                 test_r;
  logic        [     COLS-1:0][CHAIN_PAR-1:0]                 clear_r;

  // Map copy of each PE class and its decoded pair steering, indexed [row parity][column parity]
  repair_map_t [CHAIN_PAR-1:0][CHAIN_PAR-1:0]                 class_map;
  logic        [CHAIN_PAR-1:0][CHAIN_PAR-1:0][PHYS_PAIRS-1:0] pair_skipped;
  logic        [CHAIN_PAR-1:0][CHAIN_PAR-1:0][PHYS_PAIRS-1:0] pair_below;

  // Clear as each PE sees it, for the checks at the end
`ifndef SYNTHESIS
  logic [N-1:0][COLS-1:0] pe_clear;
`endif

  // Hold the four map copies
  chw_array_map u_map (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_map_apply    (i_map_apply),
      .i_map_grant    (i_map_grant),
      .i_map_new      (i_map_new),
      .i_judged_live  (i_judged_live),
      .o_class_map    (class_map),
      .o_map          (o_map),
      .o_map_corrected(o_map_corrected),
      .o_map_event    (o_map_event),
      .o_map_error    (o_map_error)
  );

  // Decode each copy into the skipped pair and the pairs below it
  // Without a skip the spare pair is the one left out. A pair above the spare skips nothing,
  // and the spare then gets zero weights and is never read.
  for (genvar r = 0; r < CHAIN_PAR; r++) begin : g_class_row
    for (genvar c = 0; c < CHAIN_PAR; c++) begin : g_class_col
      for (genvar q = 0; q < PHYS_PAIRS; q++) begin : g_pair
        assign pair_skipped[r][c][q] = class_map[r][c].skip ? (class_map[r][c].pair == MAP_PAIR_W'(q))
                                                            : (q == PAIRS);
        assign pair_below[r][c][q] = class_map[r][c].skip ? (class_map[r][c].pair > MAP_PAIR_W'(q))
                                                          : (q < PAIRS);
      end
    end
  end

  // Register the agreement of pass-active and grant beside the PEs it drives
  // Each pair of registers serves the PEs of one column and row parity. The copies of an output
  // differ in column or in row parity in every mode, so an upset here reaches one copy only.
  for (genvar j = 0; j < COLS; j++) begin : g_ctl_col
    for (genvar q = 0; q < CHAIN_PAR; q++) begin : g_par
      chw_keep_reg #(
          .WIDTH(2)
      ) u_ctl (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_en   (1'b1),
          .i_d    ({i_st_active && i_st_grant && i_test, i_st_active && i_st_grant && i_clear}),
          .o_q    ({test_r[j][q], clear_r[j][q]})
      );
    end
  end

  // Steer the weight lanes into the physical columns
  // Column j takes logical lane j below the skipped pair and lane j - 2 above it, so every
  // column keeps the skew of its logical lane. The skipped pair takes zero.
  for (genvar j = 0; j < COLS; j++) begin : g_wgt_lane
    for (genvar m = 0; m < CHAIN_PAR; m++) begin : g_par
      logic [7:0] lane_same;
      logic [7:0] lane_shift;

      if (j < N) begin : g_same
        assign lane_same = i_wgt[j][m];
      end else begin : g_same_none
        assign lane_same = '0;
      end

      if (j >= CHAIN_PAR) begin : g_shift
        assign lane_shift = i_wgt[j-CHAIN_PAR][m];
      end else begin : g_shift_none
        assign lane_shift = '0;
      end

      always_comb begin
        if (pair_below[m][j%CHAIN_PAR][j/CHAIN_PAR]) begin
          wgt_lane[j][m] = lane_same;
        end else if (pair_skipped[m][j%CHAIN_PAR][j/CHAIN_PAR]) begin
          wgt_lane[j][m] = '0;
        end else begin
          wgt_lane[j][m] = lane_shift;
        end
      end
    end
  end

  for (genvar i = 0; i < N; i++) begin : g_row
    for (genvar j = 0; j < COLS; j++) begin : g_col
      act_lane_t act_from;
      act_lane_t act_in;
      logic [7:0] wgt_in;
      drain_lane_t drain_in;

      // Enter activation chain (i, j mod 2) at pair 0, or bypass the pair before a skipped one
      // The bypass takes the chain from two pairs back, or from the head at pair 1, so pairs
      // beyond the skipped one see each operand with the timing of their logical column.
      if (j < CHAIN_PAR) begin : g_act_head
        assign act_from = i_act[i][j];
      end else if (j < 2 * CHAIN_PAR) begin : g_act_first
        assign act_from = pair_skipped[i%CHAIN_PAR][j%CHAIN_PAR][j/CHAIN_PAR-1]
                        ? i_act[i][j%CHAIN_PAR] : act_tap[i][j-CHAIN_PAR];
      end else begin : g_act_hop
        assign act_from = pair_skipped[i%CHAIN_PAR][j%CHAIN_PAR][j/CHAIN_PAR-1]
                        ? act_tap[i][j-2*CHAIN_PAR] : act_tap[i][j-CHAIN_PAR];
      end

      // Send bubbles into the skipped pair
      always_comb begin
        act_in = act_from;
        if (pair_skipped[i%CHAIN_PAR][j%CHAIN_PAR][j/CHAIN_PAR]) begin
          act_in.ctrl = '0;
        end
      end

      // Enter weight chain (j, i mod 2) at row i mod 2
      if (i < CHAIN_PAR) begin : g_wgt_head
        assign wgt_in = wgt_lane[j][i];
      end else begin : g_wgt_hop
        assign wgt_in = wgt_tap[i-CHAIN_PAR][j];
      end

      // Drain chain (j, i mod 2) flows towards row i mod 2
      if (i + CHAIN_PAR < N) begin : g_drain_hop
        assign drain_in = drain_tap[i+CHAIN_PAR][j];
      end else begin : g_drain_tail
        assign drain_in = '0;
      end

      chw_pe #(
          .ENABLE_INT4(ENABLE_INT4),
          .DRAIN_TAIL (i + CHAIN_PAR >= N)
      ) u_pe (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_clear(clear_r[j][i%CHAIN_PAR]),
          .i_test (test_r[j][i%CHAIN_PAR]),
          .i_act  (act_in),
          .o_act  (act_tap[i][j]),
          .i_wgt  (wgt_in),
          .o_wgt  (wgt_tap[i][j]),
          .i_drain(drain_in),
          .o_drain(drain_tap[i][j])
      );

`ifndef SYNTHESIS
      // Take the clear that the PE itself sees, for the checks below
      assign pe_clear[i][j] = u_pe.i_clear;
`endif
    end
  end

  // Take logical drain lane c from physical column c, or c + 2 at and above the skipped pair
  // Drain chains run within one column, so the lane keeps the timing of its logical column.
  for (genvar c = 0; c < N; c++) begin : g_drain_out
    for (genvar m = 0; m < CHAIN_PAR; m++) begin : g_par
      assign o_drain[c][m] = pair_below[m][c%CHAIN_PAR][c/CHAIN_PAR] ? drain_tap[m][c]
                                                                     : drain_tap[m][c+CHAIN_PAR];
    end
  end

`ifndef SYNTHESIS
  // Track the tiles open at each PE, between its first and its last operand
  // A clear closes the PE's tile, because it drops the operand flags and the product stage, so
  // nothing of the tile reaches the accumulator or the drain chain after it.
  logic [N-1:0][COLS-1:0] tile_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tile_open_r <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        for (int j = 0; j < COLS; j++) begin
          if (pe_clear[i][j]) begin
            tile_open_r[i][j] <= 1'b0;
          end else if (act_tap[i][j].ctrl.valid) begin
            tile_open_r[i][j] <= !act_tap[i][j].ctrl.last;
          end
        end
      end
    end
  end

  // Note each PE cleared since its last valid operand
  logic [N-1:0][COLS-1:0] cleared_r;
  logic                   late_operand;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cleared_r <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        for (int j = 0; j < COLS; j++) begin
          if (pe_clear[i][j]) begin
            cleared_r[i][j] <= 1'b1;
          end else if (act_tap[i][j].ctrl.valid) begin
            cleared_r[i][j] <= 1'b0;
          end
        end
      end
    end
  end

  // Find an operand of a cleared tile that reaches a PE after the clear
  always_comb begin
    late_operand = 1'b0;
    for (int i = 0; i < N; i++) begin
      for (int j = 0; j < COLS; j++) begin
        late_operand |= cleared_r[i][j] && act_tap[i][j].ctrl.valid && !act_tap[i][j].ctrl.first;
      end
    end
  end

  // Find any valid operand, open tile or result in the array
  logic array_live;

  always_comb begin
    array_live = |tile_open_r;
    for (int i = 0; i < N; i++) begin
      for (int p = 0; p < CHAIN_PAR; p++) begin
        array_live |= i_act[i][p].ctrl.valid;
      end
      for (int j = 0; j < COLS; j++) begin
        array_live |= act_tap[i][j].ctrl.valid || drain_tap[i][j].valid;
      end
    end
  end

  // Change the map in use only with the array empty, so that no tile computes under two maps
  // The product stage of a PE holds what its operand register held one cycle before.
  a_map_change_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $changed(
      o_map
  ) |-> !array_live && !$past(
      array_live
  ) && !$past(
      array_live, 2
  ))
  else $error("repair map changed with a tile in the array");

  // Start every tile after a clear from its first operand, so that the clear closes the tiles
  // that the map check counts as open
  a_tile_after_clear_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !late_operand)
  else $error("an operand of a cleared tile reached a PE after the clear");
`endif

endmodule
