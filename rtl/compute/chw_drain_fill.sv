// Drain capture, copy compare and row summary

module chw_drain_fill
  import chw_pkg::*;
  import chw_drain_pkg::*;
#(
    parameter int N = ARRAY_DIM,
    parameter bit ENABLE_TRIPLE = 1'b1,
    localparam int GROUPS = N / 2,
    localparam int ROW_W = (GROUPS > 1) ? $clog2(GROUPS) : 1,
    localparam int ADDR_W = SLOT_W + ROW_W
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // Drain lanes from the array
    input drain_lane_t [N-1:0][CHAIN_PAR-1:0] i_drain,

    // Tile start
    input  logic [SLOT_W-1:0] i_fill_slot,
    output logic              o_start,
    output logic              o_busy,

    // Hold buffer writes, one port per column pair
    output logic [GROUPS-1:0]                           o_wr_en,
    output logic [GROUPS-1:0][   ADDR_W-1:0]            o_wr_addr,
    output logic [     N-1:0][CHAIN_PAR-1:0][ACC_W-1:0] o_wr_data,

    // Row steps written by the last column pair
    output logic              o_rows_valid,
    output logic [SLOT_W-1:0] o_rows_slot,
    output logic [   ROW_W:0] o_rows_count,

    // Tile fully drained, with its compare flags
    output logic                     o_filled,
    output logic        [SLOT_W-1:0] o_filled_slot,
    output tile_flags_t              o_flags
);

  localparam int FLAG_W = 4;
  localparam int FLAG_DUAL_EVEN = 0;
  localparam int FLAG_DUAL_ODD = 1;
  localparam int FLAG_TRIPLE_MISS = 2;
  localparam int FLAG_TRIPLE_FIX = 3;

  // Input registers
  logic        [     N-1:0][CHAIN_PAR-1:0]            lane_valid_r;
  logic        [     N-1:0][CHAIN_PAR-1:0][ACC_W-1:0] lane_data_r;

  // Row strobes of each column pair
  logic                                               start;
  logic                                               busy_r;
  logic                                               phase_r;
  logic        [ ROW_W-1:0]                           row_r;
  logic        [SLOT_W-1:0]                           slot_r;
  logic        [GROUPS-1:0]                           strobe;
  logic        [GROUPS-1:0][    ROW_W-1:0]            strobe_row;
  logic        [GROUPS-1:0][   SLOT_W-1:0]            strobe_slot;
  logic        [GROUPS-1:1]                           strobe_r;
  logic        [GROUPS-1:1][    ROW_W-1:0]            strobe_row_r;
  logic        [GROUPS-1:1][   SLOT_W-1:0]            strobe_slot_r;

  // Copy compare flags and their deskew
  logic        [GROUPS-1:0][   FLAG_W-1:0]            flags;
  logic        [GROUPS-1:0][   FLAG_W-1:0]            flags_aligned;
  logic                                               aligned_r;
  logic        [ ROW_W-1:0]                           aligned_row_r;
  logic        [SLOT_W-1:0]                           aligned_slot_r;

  // Tile flags
  tile_flags_t                                        flags_r;
  tile_flags_t                                        flags_nxt;
  logic                                               filled_r;
  logic        [SLOT_W-1:0]                           filled_slot_r;

  // Equal results, where two results without valid are equal whatever their data
  function automatic logic same(input logic valid_a, input logic [ACC_W-1:0] data_a,
                                input logic valid_b, input logic [ACC_W-1:0] data_b);
    return (valid_a == valid_b) && (!valid_a || (data_a == data_b));
  endfunction

  // Capture the drain lanes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      lane_valid_r <= '0;
    end else begin
      for (int j = 0; j < N; j++) begin
        for (int p = 0; p < CHAIN_PAR; p++) begin
          lane_valid_r[j][p] <= i_drain[j][p].valid;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < N; j++) begin
      for (int p = 0; p < CHAIN_PAR; p++) begin
        lane_data_r[j][p] <= i_drain[j][p].data;
      end
    end
  end

  // Detect a tile by a two-of-three vote of PEs (0,0), (0,1) and (1,0)
  // These sit on three different activation chains, so a single upset neither starts nor loses a tile.
  assign start = !busy_r && ((lane_valid_r[0][0] && lane_valid_r[1][0])
                          || (lane_valid_r[0][0] && lane_valid_r[0][1])
                          || (lane_valid_r[1][0] && lane_valid_r[0][1]));

  // Step the first column pair through its row strobes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      busy_r  <= 1'b0;
      phase_r <= 1'b0;
      row_r   <= '0;
      slot_r  <= '0;
    end else if (start) begin
      busy_r  <= 1'b1;
      phase_r <= 1'b1;
      row_r   <= '0;
      slot_r  <= i_fill_slot;
    end else if (busy_r) begin
      phase_r <= !phase_r;
      if (phase_r) begin
        row_r <= row_r + 1'b1;
      end else if (row_r == ROW_W'(GROUPS - 1)) begin
        busy_r <= 1'b0;
      end
    end
  end

  assign o_start        = start;

  // Flag results of the tile in the fill still to cross the drain lanes
  // Each lane result is captured in the cycle before its strobe, so the fill is busy while any
  // strobe of this cycle or a later one is due.
  assign o_busy         = start || busy_r || (|strobe_r);
  assign strobe[0]      = start || (busy_r && !phase_r);
  assign strobe_row[0]  = start ? '0 : row_r;
  assign strobe_slot[0] = start ? i_fill_slot : slot_r;

  // Delay the strobe by one cycle per column pair
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      strobe_r <= '0;
    end else begin
      for (int g = 1; g < GROUPS; g++) begin
        strobe_r[g] <= strobe[g-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int g = 1; g < GROUPS; g++) begin
      strobe_row_r[g]  <= strobe_row[g-1];
      strobe_slot_r[g] <= strobe_slot[g-1];
    end
  end

  for (genvar g = 1; g < GROUPS; g++) begin : g_strobe
    assign strobe[g]      = strobe_r[g];
    assign strobe_row[g]  = strobe_row_r[g];
    assign strobe_slot[g] = strobe_slot_r[g];
  end

  // Write both rows of a column pair into the hold buffer
  for (genvar g = 0; g < GROUPS; g++) begin : g_write
    assign o_wr_en[g]   = strobe[g];
    assign o_wr_addr[g] = {strobe_slot[g], strobe_row[g]};
  end

  assign o_wr_data = lane_data_r;

  // Compare copies of each column pair
  // Lanes of pair g: a = PE (2k, 2g), b = PE (2k+1, 2g), c = PE (2k, 2g+1), d = PE (2k+1, 2g+1).
  for (genvar g = 0; g < GROUPS; g++) begin : g_compare
    logic same_ac;
    logic same_bd;

    assign same_ac = same(
        lane_valid_r[2*g][0], lane_data_r[2*g][0], lane_valid_r[2*g+1][0], lane_data_r[2*g+1][0]
    );
    assign same_bd = same(
        lane_valid_r[2*g][1], lane_data_r[2*g][1], lane_valid_r[2*g+1][1], lane_data_r[2*g+1][1]
    );
    assign flags[g][FLAG_DUAL_EVEN] = !same_ac;
    assign flags[g][FLAG_DUAL_ODD] = !same_bd;

    if (ENABLE_TRIPLE) begin : g_triple
      logic same_ab;
      logic same_bc;

      assign same_ab = same(
          lane_valid_r[2*g][0], lane_data_r[2*g][0], lane_valid_r[2*g][1], lane_data_r[2*g][1]
      );
      assign same_bc = same(
          lane_valid_r[2*g][1], lane_data_r[2*g][1], lane_valid_r[2*g+1][0], lane_data_r[2*g+1][0]
      );
      assign flags[g][FLAG_TRIPLE_MISS] = !same_ab && !same_ac && !same_bc;
      assign flags[g][FLAG_TRIPLE_FIX] = (same_ab ^ same_ac ^ same_bc) && !(same_ab && same_ac);
    end else begin : g_no_triple
      assign flags[g][FLAG_TRIPLE_MISS] = 1'b0;
      assign flags[g][FLAG_TRIPLE_FIX]  = 1'b0;
    end

    // Delay by the remaining column pairs so that one row step lines up
    localparam int DEPTH = GROUPS - g;
    logic [DEPTH-1:0][FLAG_W-1:0] delay_r;

    always_ff @(posedge i_clk) begin
      delay_r[0] <= flags[g];
      for (int d = 1; d < DEPTH; d++) begin
        delay_r[d] <= delay_r[d-1];
      end
    end

    assign flags_aligned[g] = delay_r[DEPTH-1];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      aligned_r <= 1'b0;
    end else begin
      aligned_r <= strobe[GROUPS-1];
    end
  end

  always_ff @(posedge i_clk) begin
    aligned_row_r  <= strobe_row[GROUPS-1];
    aligned_slot_r <= strobe_slot[GROUPS-1];
  end

  assign o_rows_valid = aligned_r;
  assign o_rows_slot  = aligned_slot_r;
  assign o_rows_count = {1'b0, aligned_row_r} + 1'b1;

  // Keep the lowest mismatching row of each channel and every corrected vote
  always_comb begin
    tile_flags_t base;
    base = (aligned_row_r == '0) ? '0 : flags_r;
    flags_nxt = base;
    for (int g = 0; g < GROUPS; g++) begin
      if (!base.dual_found[g] && flags_aligned[g][FLAG_DUAL_EVEN]) begin
        flags_nxt.dual_found[g] = 1'b1;
        flags_nxt.dual_row[g]   = DUAL_ROW_W'(2 * int'(aligned_row_r));
      end else if (!base.dual_found[g] && flags_aligned[g][FLAG_DUAL_ODD]) begin
        flags_nxt.dual_found[g] = 1'b1;
        flags_nxt.dual_row[g]   = DUAL_ROW_W'(2 * int'(aligned_row_r) + 1);
      end
      if (!base.triple_found[g] && flags_aligned[g][FLAG_TRIPLE_MISS]) begin
        flags_nxt.triple_found[g] = 1'b1;
        flags_nxt.triple_row[g]   = TRIPLE_ROW_W'(int'(aligned_row_r));
      end
      flags_nxt.fixed[aligned_row_r][g] = flags_aligned[g][FLAG_TRIPLE_FIX];
    end
  end

  always_ff @(posedge i_clk) begin
    if (aligned_r) begin
      flags_r <= flags_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      filled_r <= 1'b0;
    end else begin
      filled_r <= aligned_r && (aligned_row_r == ROW_W'(GROUPS - 1));
    end
  end

  always_ff @(posedge i_clk) begin
    filled_slot_r <= aligned_slot_r;
  end

  assign o_filled      = filled_r;
  assign o_filled_slot = filled_slot_r;
  assign o_flags       = flags_r;

`ifndef SYNTHESIS
  logic tile_lanes;
  assign tile_lanes = (lane_valid_r[0][0] && lane_valid_r[1][0])
                   || (lane_valid_r[0][0] && lane_valid_r[0][1])
                   || (lane_valid_r[1][0] && lane_valid_r[0][1]);

  a_even_dim :
  assert property (@(posedge i_clk) (N % 2 == 0) && (N >= 4));

  // Results of one tile leave the finding lanes only on row step cycles, so finding lanes live
  // between two row steps belong to a tile that came less than N cycles after the one draining.
  a_tile_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    busy_r && phase_r |-> !tile_lanes)
  else $error("tile results less than N cycles after the previous tile");
`endif

endmodule
