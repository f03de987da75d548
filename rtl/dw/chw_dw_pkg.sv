// Depthwise engine types

package chw_dw_pkg;
  import chw_pkg::*;

  // Line buffer geometry
  localparam int DW_SLOTS = 4;
  localparam int DW_SLOT_W = 2;
  localparam int DW_MAX_IN_W = 256;
  localparam int DW_COL_W = $clog2(DW_MAX_IN_W);
  localparam int DW_LB_ADDR_W = DW_COL_W - 1;

  // Position and tap widths
  localparam int DW_POS_W = DIM_W + 2;
  localparam int DW_TAPS = 3;

  // Scratchpad beats in flight
  localparam int DW_OUTSTANDING = 16;

  // Tiles that wait fetched or are being fetched
  localparam int DW_QUEUE = 2;
  localparam int DW_QUEUE_W = $clog2(DW_QUEUE + 1);

  // Copies of the lane control, one per lane quarter and lane parity
  localparam int DW_CTL_COPIES = 8;

  // Return the lane control copy that drives a lane
  function automatic int dw_ctl_copy(input int lane, input int lanes);
    return (lane / (lanes / 4)) * 2 + (lane % 2);
  endfunction

  // Walker at the first pixel of a tile
  typedef struct packed {
    logic [PIX_W-1:0]               pixel;
    logic [DIM_W-1:0]               oy;
    logic [DIM_W-1:0]               ox;
    logic [DIM_W-1:0]               cols_left;
    logic                           row_last;
    logic signed [DW_POS_W-1:0]     y0;
    logic signed [DW_POS_W-1:0]     xs;
    logic [SPAD_BYTE_ADDR_W-1:0]    in_row_addr;
    logic [SPAD_BYTE_ADDR_W-1:0]    in_addr;
    logic [SPAD_BYTE_ADDR_W-1:0]    out_row_addr;
    logic [SPAD_BYTE_ADDR_W-1:0]    out_addr;
  } dw_walk_t;

  // Tile command from the sequencer to the fetch unit
  typedef struct packed {
    tile_tag_t                   tag;
    logic                        cold;
    logic                        row_end;
    logic signed [DW_POS_W-1:0]  y0;
    logic signed [DW_POS_W-1:0]  xs;
    logic [SPAD_BYTE_ADDR_W-1:0] act_addr;
    logic [SPAD_BYTE_ADDR_W-1:0] wgt_addr;
  } dw_tile_t;

  // Tile waiting for the stream
  typedef struct packed {
    tile_tag_t                  tag;
    logic signed [DW_POS_W-1:0] y0;
    logic signed [DW_POS_W-1:0] xs;
    logic [2:0]                 row_in;
    logic [DW_SLOTS-1:0]        read_slots;
    logic [1:0]                 pass;
    logic                       cont;
  } dw_entry_t;

  // Stream control to the lanes, one step
  typedef struct packed {
    mode_e                  mode;
    logic                   step;
    logic                   two;
    logic                   bank_a;
    logic                   bank_b;
    logic                   pad_a;
    logic                   pad_b;
    logic [2:0]             pad_row;
    logic [2:0][DW_SLOT_W-1:0] slot;
    logic [7:0]             pad_value;
    logic                   produce;
    logic                   clear;
    logic                   odd;
    logic                   load_wgt;
  } dw_ctl_t;

  // Two drain results of one lane
  typedef struct packed {
    logic             v0;
    logic [ACC_W-1:0] d0;
    logic             v1;
    logic [ACC_W-1:0] d1;
  } dw_pair_t;

endpackage
