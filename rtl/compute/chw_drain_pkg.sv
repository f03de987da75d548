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

  // Check results of one drained tile, for both redundant groupings
  typedef struct packed {
    miss_t                  dual;
    miss_t                  triple;
    logic [CORRECTED_W-1:0] corrected;
  } tile_check_t;

  // Slot progress
  typedef enum logic [1:0] {
    SLOT_OPEN   = 2'd0,
    SLOT_COMMIT = 2'd1,
    SLOT_DROP   = 2'd2
  } slot_state_e;

endpackage
