// Drain verdict on the used outputs of a tile

module chw_drain_judge
  import chw_pkg::*;
  import chw_drain_pkg::*;
#(
    parameter bit ENABLE_TRIPLE = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Tile to judge, stable from start to result
    input logic              i_start,
    input logic              i_clear,
    input mode_e             i_mode,
    input logic        [5:0] i_pixels,
    input logic        [5:0] i_channels,
    input tile_flags_t       i_flags,

    // First mismatch among the used outputs and the corrected votes among them
    output logic                    o_busy,
    output logic                    o_valid,
    output miss_t                   o_miss,
    output logic  [CORRECTED_W-1:0] o_corrected
);

  localparam int ROW_W = DUAL_ROW_W;
  localparam int FIX_W = $clog2(FLAG_CH + 1);
  localparam int COL_W = $clog2(FLAG_CH);
  localparam int HIT_W = $clog2(FLAG_CH + 1);
  localparam int ROWS = 2 ** ROW_W;
  localparam int SUM_LEVELS = $clog2(FLAG_CH);

  // Stage valids
  logic                               mask_valid_r;
  logic                               min_valid_r;
  logic                               result_valid_r;

  // Mask stage
  logic  [    FLAG_CH-1:0]            used_found;
  logic  [    FLAG_CH-1:0][ROW_W-1:0] used_row;
  logic  [    FLAG_CH-1:0][FIX_W-1:0] used_fixes;
  logic  [    FLAG_CH-1:0]            found_r;
  logic  [    FLAG_CH-1:0][ROW_W-1:0] row_r;
  logic  [    FLAG_CH-1:0][FIX_W-1:0] fixes_r;

  // Lowest row stage
  logic                               any;
  logic  [      ROW_W-1:0]            lowest;
  logic  [CORRECTED_W-1:0]            fix_total;
  logic  [    FLAG_CH-1:0]            min_found_r;
  logic  [    FLAG_CH-1:0][ROW_W-1:0] min_row_r;
  logic                               any_r;
  logic  [      ROW_W-1:0]            lowest_r;
  logic  [CORRECTED_W-1:0]            fix_total_r;

  // Result stage
  logic  [    FLAG_CH-1:0]            hits;
  logic  [      COL_W-1:0]            first_col;
  logic  [      HIT_W-1:0]            hit_count;
  miss_t                              miss_r;
  logic  [CORRECTED_W-1:0]            corrected_r;

  // Step the stages
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      mask_valid_r   <= 1'b0;
      min_valid_r    <= 1'b0;
      result_valid_r <= 1'b0;
    end else begin
      mask_valid_r <= i_start;
      min_valid_r  <= mask_valid_r;
      if (min_valid_r) begin
        result_valid_r <= 1'b1;
      end
    end
  end

  assign o_busy  = mask_valid_r || min_valid_r;
  assign o_valid = result_valid_r;

  // Mask rows at or above the pixel count and channels at or above the channel count
  always_comb begin
    for (int g = 0; g < FLAG_CH; g++) begin
      logic used_channel;
      used_channel = (g < int'(i_channels));
      if (ENABLE_TRIPLE && i_mode == MODE_TRIPLE) begin
        used_found[g] = used_channel && i_flags.triple_found[g]
                     && (int'(i_flags.triple_row[g]) < int'(i_pixels));
        used_row[g] = ROW_W'(i_flags.triple_row[g]);
      end else begin
        used_found[g] = used_channel && i_flags.dual_found[g]
                     && (int'(i_flags.dual_row[g]) < int'(i_pixels));
        used_row[g] = i_flags.dual_row[g];
      end
    end
  end

  // Count the corrected votes of each used row
  always_comb begin
    for (int r = 0; r < FLAG_CH; r++) begin
      logic [FLAG_CH-1:0] used_fixed;
      for (int g = 0; g < FLAG_CH; g++) begin
        used_fixed[g] = i_flags.fixed[r][g] && (g < int'(i_channels));
      end
      if (ENABLE_TRIPLE && i_mode == MODE_TRIPLE && r < int'(i_pixels)) begin
        used_fixes[r] = FIX_W'($countones(used_fixed));
      end else begin
        used_fixes[r] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      found_r <= used_found;
      row_r   <= used_row;
      fixes_r <= used_fixes;
    end
  end

  // Find the lowest mismatching row and total the corrected votes
  // The lowest row is taken from a map of the rows that hold a mismatch, and the total from a
  // tree of adders, so that neither becomes a chain of sixteen steps.
  always_comb begin
    logic [ROWS-1:0] row_map;
    logic [SUM_LEVELS:0][FLAG_CH-1:0][CORRECTED_W-1:0] partial;
    row_map = '0;
    for (int g = 0; g < FLAG_CH; g++) begin
      if (found_r[g]) begin
        row_map[row_r[g]] = 1'b1;
      end
    end
    any    = |row_map;
    lowest = '0;
    for (int r = ROWS - 1; r >= 0; r--) begin
      if (row_map[r]) begin
        lowest = ROW_W'(r);
      end
    end

    partial = '0;
    for (int r = 0; r < FLAG_CH; r++) begin
      partial[0][r] = CORRECTED_W'(fixes_r[r]);
    end
    for (int level = 1; level <= SUM_LEVELS; level++) begin
      for (int r = 0; r < (FLAG_CH >> level); r++) begin
        partial[level][r] = partial[level-1][2*r] + partial[level-1][2*r+1];
      end
    end
    fix_total = partial[SUM_LEVELS][0];
  end

  always_ff @(posedge i_clk) begin
    if (mask_valid_r) begin
      min_found_r <= found_r;
      min_row_r   <= row_r;
      any_r       <= any;
      lowest_r    <= lowest;
      fix_total_r <= fix_total;
    end
  end

  // Take the first channel in the lowest row and count the rest of that row
  always_comb begin
    for (int g = 0; g < FLAG_CH; g++) begin
      hits[g] = min_found_r[g] && (min_row_r[g] == lowest_r);
    end
    first_col = '0;
    for (int g = FLAG_CH - 1; g >= 0; g--) begin
      if (hits[g]) begin
        first_col = COL_W'(g);
      end
    end
    hit_count = HIT_W'($countones(hits));
  end

  always_ff @(posedge i_clk) begin
    if (min_valid_r) begin
      miss_r.found <= any_r;
      miss_r.row <= 5'(int'(lowest_r));
      miss_r.col <= 5'(first_col);
      miss_r.extra <= (int'(hit_count) - 1 > EXTRA_MAX) ? 6'(EXTRA_MAX)
                    : any_r ? 6'(int'(hit_count) - 1) : '0;
      corrected_r <= fix_total_r;
    end
  end

  assign o_miss      = miss_r;
  assign o_corrected = corrected_r;

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy && !o_valid)
  else $error("judge started while busy");
  a_found_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && o_miss.found |-> (int'(o_miss.row) < int'(i_pixels))
                             && (int'(o_miss.col) < int'(i_channels)));
  a_inputs_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) o_busy |-> $stable(
      i_pixels
  ) && $stable(
      i_channels
  ) && $stable(
      i_mode
  ));
`endif

endmodule
