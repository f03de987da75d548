// Safety unit types

package chw_safety_pkg;

  import chw_pkg::*;

  // Self-test pass shape
  localparam int ST_SUBPASSES = 6;
  localparam int ST_TILES_PER_SUBPASS = 16;
  localparam int ST_TILES = ST_SUBPASSES * ST_TILES_PER_SUBPASS;
  localparam int ST_OPERANDS = 32;
  localparam int ST_HOLD_AT = 16;
  localparam int ST_SLOTS = ST_OPERANDS + 1;
  localparam int ST_TILE_W = $clog2(ST_TILES + 1);
  localparam int ST_SUBPASS_W = 3;
  localparam int ST_COPIES = 3;
  localparam int ST_PASS_LIMIT = 4096;
  localparam int ST_TIMEOUT = 3968;

  // Clear step after sub-pass 0, counted from the clear tile's first slot on row 0
  localparam int ST_CLEAR_AFTER = ST_TILES_PER_SUBPASS;
  localparam int ST_CLEAR_AT = 40;

  // Trial part, tiles 12 to 15 of sub-pass 0, scored apart from the regular part
  localparam int ST_TRIAL_FIRST = 12;
  localparam int ST_TRIAL_TILES = 4;
  localparam int ST_SIG_SLOTS = ST_SUBPASSES + 1;
  localparam int ST_TRIAL_SLOT = ST_SUBPASSES;

  // Generator and signature constants
  localparam int SIG_W = 32;
  localparam logic [SIG_W-1:0] SIG_POLY = 32'h0040_0007;
  localparam logic [SIG_W-1:0] GEN_SEED_ACT = 32'h1C3A_5F27;
  localparam logic [SIG_W-1:0] GEN_SEED_WGT = 32'h8B6D_0E93;
  localparam logic [SIG_W-1:0] MISR_SEED = 32'hFFFF_FFFF;
  localparam int COPY_SHIFT = 11;

  // Self-test status encoding
  localparam int ST_ABANDON_WAIT = 4;

  // Register reset values
  localparam logic [31:0] SELFTEST_INTERVAL_RESET = 32'h0010_0000;
  localparam logic [31:0] SCRUB_INTERVAL_RESET = 32'h0000_0400;
  localparam logic [31:0] SCRUB_INTERVAL_ALERT_RESET = 32'h0000_0040;
  localparam logic [31:0] FAULT_WINDOW_RESET = 32'h0001_0000;
  localparam logic [15:0] FAULT_THRESHOLD_RESET = 16'h0804;

  // Safety registers programmed through the control interface
  typedef struct packed {
    logic        selftest_periodic;
    logic [31:0] selftest_interval;
    logic [31:0] scrub_interval;
    logic [31:0] scrub_interval_alert;
    logic [31:0] fault_window;
    logic [15:0] fault_threshold;
  } safety_cfg_t;

  // Self-test outcome shown in SELFTEST_STATUS
  typedef struct packed {
    logic [7:0]              passes;
    logic                    abandoned;
    logic [ST_SUBPASS_W-1:0] fail_subpass;
    logic                    timeout;
    logic                    running;
    logic                    fail;
    logic                    done;
  } selftest_status_t;

  // Map that the pass asks the array to hold
  typedef enum logic [1:0] {
    MAP_HOME  = 2'd0,
    MAP_PASS  = 2'd1,
    MAP_TRIAL = 2'd2
  } map_select_e;

  // Repair control from the registers, write and clear as one-cycle pulses
  typedef struct packed {
    logic        auto_en;
    logic        write;
    repair_map_t map;
    logic        clear;
  } repair_cfg_t;

  typedef enum logic [1:0] {
    REPAIR_SRC_NONE   = 2'd0,
    REPAIR_SRC_AUTO   = 2'd1,
    REPAIR_SRC_SW     = 2'd2,
    REPAIR_SRC_RELOAD = 2'd3
  } repair_src_e;

  // Repair state shown in REPAIR_STATUS and REPAIR_FAIL_MAP
  typedef struct packed {
    logic                      map_error;
    logic                      trial_ran;
    logic [MAP_PAIR_W-1:0]     trial_pair;
    logic [MAP_PAIR_W-1:0]     pending_pair;
    repair_src_e               pending_source;
    logic                      pending_skip;
    logic [MAP_PAIR_W-1:0]     pair;
    logic                      dropped;
    logic                      failed;
    logic                      spare_bad;
    logic                      confirming;
    logic                      pending;
    repair_src_e               source;
    logic                      in_use;
    logic                      trial_fail;
    logic [PHYS_PAIRS_MAX-1:0] fail_map;
  } repair_status_t;

  // Repair events, one-cycle pulses
  typedef struct packed {
    logic commit;
    logic commit_auto;
    logic fail;
    logic correctable;
    logic uncorrectable;
  } repair_event_t;

  // Self-test fields of the fault record of a failed pass
  typedef struct packed {
    logic                  last_job_valid;
    logic [JOB_ID_W-1:0]   last_job;
    logic                  pair_valid;
    logic [MAP_PAIR_W-1:0] pair;
  } pass_report_t;

  // One unskewed operand of the pass, kept for the skew of later rows and columns
  typedef struct packed {
    logic                      live;
    logic                      valid;
    logic                      first;
    logic                      last;
    logic                      int4;
    logic [2:0]                tile_low;
    mode_e                     mode;
    logic [ST_COPIES-1:0][1:0] data_index;
    logic [SIG_W-1:0]          act_state;
    logic [SIG_W-1:0]          wgt_state;
  } st_operand_t;

  // Step a generator or signature register by one word
  function automatic logic [SIG_W-1:0] sig_step(input logic [SIG_W-1:0] state,
                                                input logic [SIG_W-1:0] word);
    return {state[SIG_W-2:0], 1'b0} ^ (state[SIG_W-1] ? SIG_POLY : '0) ^ word;
  endfunction

  // Rotate a generator state right and take its low byte
  function automatic logic [7:0] rot_byte(input logic [SIG_W-1:0] state, input int unsigned shift);
    logic [2*SIG_W-1:0] doubled;
    doubled = {state, state};
    return doubled[shift%SIG_W+:8];
  endfunction

  // Corner operand pair of a tile's last operand, INT8 pairs for even and INT4 pairs for odd tiles
  function automatic logic [7:0] corner_act(input logic [2:0] index);
    case (index)
      3'd0, 3'd2: return 8'h80;
      3'd1: return 8'h88;
      3'd3: return 8'h87;
      3'd4, 3'd6: return 8'h7F;
      3'd5: return 8'h78;
      default: return 8'h77;
    endcase
  endfunction

  function automatic logic [7:0] corner_wgt(input logic [2:0] index);
    case (index)
      3'd0, 3'd4: return 8'h80;
      3'd1: return 8'h88;
      3'd3: return 8'h78;
      3'd2, 3'd6: return 8'h7F;
      3'd5: return 8'h87;
      default: return 8'h77;
    endcase
  endfunction

  // Tell whether a tile belongs to the trial part
  function automatic logic in_trial(input logic [ST_TILE_W-1:0] tile);
    return (tile >= ST_TILE_W'(ST_TRIAL_FIRST))
        && (tile < ST_TILE_W'(ST_TRIAL_FIRST + ST_TRIAL_TILES));
  endfunction

  // Mode of a sub-pass
  function automatic mode_e subpass_mode(input logic [ST_SUBPASS_W-1:0] subpass);
    case (subpass)
      3'd0: return MODE_PERF;
      3'd1, 3'd2: return MODE_DUAL;
      default: return MODE_TRIPLE;
    endcase
  endfunction

endpackage
