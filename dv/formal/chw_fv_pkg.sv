// Proof checker types

package chw_fv_pkg;

  import chw_pkg::*;

  // Low bits of the tile number that tell apart every tile in flight
  // The drain checker's credits bound the tiles between hand-over and release to HOLD_SLOTS.
  localparam int FV_ID_W = 3;

  // Tile an operand or a result belongs to, as the checkers follow it
  typedef struct packed {
    logic               valid;
    mode_e              mode;
    logic [FV_ID_W-1:0] id;
  } fv_ghost_t;

  // Mode of results from outside the followed slice, a self-test pass or the depthwise engine
  localparam mode_e FV_FOREIGN = mode_e'(2'd3);

  // Same tile and mode, whatever the valid bits
  function automatic logic fv_same(input fv_ghost_t a, input fv_ghost_t b);
    return (a.mode == b.mode) && (a.id == b.id);
  endfunction

endpackage
