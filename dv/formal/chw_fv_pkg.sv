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

  // Mode sources and command processor state of the mode state machine, left free in the proofs
  typedef struct packed {
    mode_e                  floor_mode;
    mode_e                  alert_mode;
    logic                   rad_alert;
    mode_e                  policy_mode;
    logic                   layer_replay;
    logic                   escalate;
    logic                   escalate_ctx;
    mode_e                  escalate_mode;
    mode_e                  start_min_mode;
    logic                   change_req;
    logic [LAYER_CTXS-1:0]  ctx_busy;
    mode_e [LAYER_CTXS-1:0] ctx_min_mode;
    logic                   layer_done;
    logic                   layer_done_ctx;
    logic                   layer_running;
    logic                   layer_leave;
    logic                   job_run;
  } fv_mode_sources_t;

  // Same tile and mode, whatever the valid bits
  function automatic logic fv_same(input fv_ghost_t a, input fv_ghost_t b);
    return (a.mode == b.mode) && (a.id == b.id);
  endfunction

endpackage
