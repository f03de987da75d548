// Drain checker types

package chw_drain_pkg;

  import chw_pkg::*;

  localparam int SLOT_W = (HOLD_SLOTS > 1) ? $clog2(HOLD_SLOTS) : 1;
  localparam int CORRECTED_W = $clog2(ARRAY_DIM * ARRAY_DIM / 4 + 1);
  localparam int EXTRA_MAX = 63;

  // First mismatching output of a tile and the further mismatches in its row
  typedef struct packed {
    logic       found;
    logic [4:0] row;
    logic [4:0] col;
    logic [5:0] extra;
  } miss_t;

  // Compare flags of one drained tile, kept per channel until its tag is known
  // A channel keeps the lowest row of its mismatches, which is enough to find the first mismatch
  // of the tile and to count the rest of that row below any pixel count.
  localparam int FLAG_CH = ARRAY_DIM / 2;
  localparam int DUAL_ROW_W = $clog2(ARRAY_DIM);
  localparam int TRIPLE_ROW_W = $clog2(FLAG_CH);

  typedef struct packed {
    logic [FLAG_CH-1:0]                   dual_found;
    logic [FLAG_CH-1:0][DUAL_ROW_W-1:0]   dual_row;
    logic [FLAG_CH-1:0]                   triple_found;
    logic [FLAG_CH-1:0][TRIPLE_ROW_W-1:0] triple_row;
    logic [FLAG_CH-1:0][FLAG_CH-1:0]      fixed;
  } tile_flags_t;

  // Slot progress
  typedef enum logic [1:0] {
    SLOT_OPEN   = 2'd0,
    SLOT_COMMIT = 2'd1,
    SLOT_DROP   = 2'd2
  } slot_state_e;

endpackage
