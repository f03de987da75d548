// DMA internal types

package chw_dma_pkg;

  import chw_pkg::*;

  localparam int BEAT_BYTES = AXI_DATA_W / 8;
  localparam int BEAT_OFF_W = $clog2(BEAT_BYTES);
  localparam int BEAT_ADDR_W = AXI_ADDR_W - BEAT_OFF_W;
  localparam int RUN_BEATS_W = 16;
  localparam int GROUP_W = SPAD_BYTE_ADDR_W - BEAT_OFF_W;
  localparam int LANE_W = $clog2(SPAD_DMA_LANES);
  localparam int WORD_BYTES = SPAD_DATA_W / 8;
  localparam int BURST_LEN_W = 4;
  localparam int RD_INFO_DEPTH = AXI_MAX_RD_OUT;
  localparam int WR_INFO_DEPTH = AXI_MAX_WR_OUT;
  localparam int WBUF_DEPTH = 32;
  localparam int FUNNEL_RUNS = 32;
  localparam int LANE_REQ_DEPTH = 4;
  localparam int LANE_RSP_DEPTH = 16;
  localparam int GROUP_DEPTH = 16;

  localparam logic [1:0] RESP_OKAY = 2'b00;

  // Memory side of one run, in beats
  typedef struct packed {
    logic [BEAT_ADDR_W-1:0] addr;
    logic [RUN_BEATS_W-1:0] beats_m1;
  } bus_run_t;

  // One burst out of the splitter
  typedef struct packed {
    logic [BEAT_ADDR_W-1:0] addr;
    logic [BURST_LEN_W-1:0] len_m1;
    logic                   first;
    logic                   last;
  } burst_t;

  // Byte realignment of one run
  typedef struct packed {
    logic [BEAT_OFF_W-1:0] shift;
    logic                  prime;
    logic                  flush;
    logic [BEAT_OFF_W-1:0] out_start;
    logic [BEAT_OFF_W-1:0] out_end;
    logic [GROUP_W-1:0]    group;
  } funnel_run_t;

  // Scratchpad side of one store run, in groups of four words
  typedef struct packed {
    logic [GROUP_W-1:0]     group;
    logic [RUN_BEATS_W-1:0] groups_m1;
    logic [LANE_W-1:0]      first_lane;
    logic [LANE_W-1:0]      last_lane;
  } spad_run_t;

  // One beat of a run stream
  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic                  first;
    logic                  last;
  } run_beat_t;

endpackage
