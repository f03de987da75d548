// Chindwin-NPU shared types

package chw_pkg;

  // Array and datapath
  localparam int ARRAY_DIM = 32;
  localparam int ACC_W = 32;
  localparam int CHAIN_PAR = 2;
  localparam int HOLD_SLOTS = 4;
  localparam int CREDIT_W = $clog2(HOLD_SLOTS + 1);

  // Layers in flight at once. Every per-context vector is sized by LAYER_CTXS, but the units
  // order their contexts as older and newer, so the value must stay 2.
  localparam int LAYER_CTXS = 2;
  localparam int CTX_W = $clog2(LAYER_CTXS);
  localparam int VOTE_COUNT_W = $clog2(ARRAY_DIM * ARRAY_DIM / 4 + 1);

  // Bus widths
  localparam int AXIL_ADDR_W = 12;
  localparam int AXIL_DATA_W = 32;
  localparam int AXI_ADDR_W = 40;
  localparam int AXI_DATA_W = 256;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int AXI_ID_W = 4;
  localparam int AXI_MAX_RD_OUT = 32;
  localparam int AXI_MAX_WR_OUT = 8;

  // Scratchpad geometry
  localparam int SPAD_BANKS = 16;
  localparam int SPAD_ROWS = 6144;
  localparam int SPAD_DATA_W = 64;
  localparam int SPAD_CHECK_W = 8;
  localparam int SPAD_CODE_W = SPAD_DATA_W + SPAD_CHECK_W;
  localparam int SPAD_BYTE_ADDR_W = 20;
  localparam int SPAD_WORD_ADDR_W = 17;
  localparam int SPAD_ROW_W = 13;
  localparam int SPAD_BANK_W = 4;
  localparam int SPAD_EVENT_COUNT_W = $clog2(SPAD_BANKS + 1);
  localparam int SPAD_WORDS = SPAD_BANKS * SPAD_ROWS;
  // Capacity and table sizes are part of the specification even where no unit reads them
  /* verilator lint_off UNUSEDPARAM */
  localparam int SPAD_BYTES = SPAD_WORDS * 8;
  /* verilator lint_on UNUSEDPARAM */
  // Shortest read latency from the handshake, reached when the bank is free
  localparam int SPAD_RD_LATENCY = 7;
  // Cycles from a bank's grant of an access to its range_error flag in the scratchpad's event
  localparam int SPAD_CHECK_LATENCY = 6;
  localparam int SPAD_INIT_CYCLES = SPAD_ROWS;

  // Scratchpad client lanes
  localparam int SPAD_DMA_LANES = 4;
  localparam int SPAD_ACT_LANES = 8;
  localparam int SPAD_WGT_LANES = 8;
  localparam int SPAD_POST_WR_LANES = 4;
  localparam int SPAD_POST_RD_LANES = 4;
  localparam int SPAD_DW_LANES = 4;

  // Layer field widths
  localparam int DIM_W = 10;
  localparam int CH_W = 12;
  localparam int PIX_W = 20;
  localparam int EPOCH_W = 4;
  localparam int SEQ_W = 16;
  localparam int LAYER_ID_W = 16;
  localparam int JOB_ID_W = 8;
  localparam int DESC_COUNT_W = 16;
  localparam int QUEUE_DEPTH = 8;

  // Descriptor
  localparam int DESC_BYTES = 64;
  localparam int DESC_WORDS = 16;

  // Parameter table in the scratchpad
  localparam int PARAM_HEADER_BYTES = 32;
  /* verilator lint_off UNUSEDPARAM */
  localparam int PARAM_ENTRY_BYTES = 16;
  /* verilator lint_on UNUSEDPARAM */

  typedef enum logic [1:0] {
    MODE_PERF   = 2'd0,
    MODE_DUAL   = 2'd1,
    MODE_TRIPLE = 2'd2
  } mode_e;

  // Layer context index
  typedef logic [CTX_W-1:0] ctx_t;

  typedef enum logic [2:0] {
    MST_RUN     = 3'd0,
    MST_QUIESCE = 3'd1,
    MST_DRAIN   = 3'd2,
    MST_REGROUP = 3'd3,
    MST_RESUME  = 3'd4
  } mode_state_e;

  typedef enum logic [3:0] {
    OP_LOAD   = 4'd1,
    OP_STORE  = 4'd2,
    OP_CONV   = 4'd3,
    OP_DWCONV = 4'd4
  } opcode_e;

  typedef enum logic [1:0] {
    FMT_INT8  = 2'd0,
    FMT_INT4  = 2'd1,
    FMT_INT32 = 2'd2
  } out_fmt_e;

  typedef enum logic [1:0] {
    POOL_NONE = 2'd0,
    POOL_MAX  = 2'd1,
    POOL_AVG  = 2'd2
  } pool_e;

  typedef enum logic [3:0] {
    STATUS_OK          = 4'd0,
    STATUS_BUS_ERROR   = 4'd1,
    STATUS_POISON      = 4'd2,
    STATUS_DESC_ERROR  = 4'd3,
    STATUS_MISMATCH    = 4'd4,
    STATUS_SELFTEST    = 4'd5,
    STATUS_RANGE_ERROR = 4'd6,
    STATUS_MAP_ERROR   = 4'd7
  } status_e;

  // Scratchpad lane request and response
  typedef struct packed {
    logic                        write;
    logic [SPAD_WORD_ADDR_W-1:0] addr;
    logic [7:0]                  mask;
    logic [SPAD_DATA_W-1:0]      wdata;
  } spad_req_t;

  typedef struct packed {
    logic                   poison;
    logic [7:0]             parity;
    logic [SPAD_DATA_W-1:0] rdata;
  } spad_rsp_t;

  // Scratchpad error event
  typedef struct packed {
    logic                        corrected;
    logic                        uncorrectable;
    logic                        lane_uncorrectable;
    logic                        range_error;
    logic [SPAD_WORD_ADDR_W-1:0] addr;
    logic [SPAD_WORD_ADDR_W-1:0] range_addr;
  } ecc_event_t;

  // Scratchpad client groups, one flag each
  typedef struct packed {
    logic dma;
    logic act;
    logic wgt;
    logic post_rd;
    logic depthwise;
    logic post_wr;
  } spad_clients_t;

  // Scratchpad error counts, in the cycle of their ecc_event_t
  typedef struct packed {
    logic [SPAD_EVENT_COUNT_W-1:0] corrected;
    logic [SPAD_EVENT_COUNT_W-1:0] uncorrectable;
  } ecc_count_t;

  // Job queue entry and completion record
  typedef struct packed {
    logic [JOB_ID_W-1:0]     id;
    logic [DESC_COUNT_W-1:0] count;
    logic [AXI_ADDR_W-1:0]   desc_addr;
  } job_t;

  typedef struct packed {
    logic [JOB_ID_W-1:0]   id;
    status_e               status;
    logic [15:0]           desc_index;
    logic [AXI_ADDR_W-1:0] fail_addr;
  } completion_t;

  // Decoded transfer descriptor
  typedef struct packed {
    logic                        store;
    logic [AXI_ADDR_W-1:0]       mem_addr;
    logic [SPAD_BYTE_ADDR_W-1:0] spad_addr;
    logic [SPAD_BYTE_ADDR_W-1:0] run_bytes;
    logic [15:0]                 count1;
    logic [15:0]                 count2;
    logic [31:0]                 mem_stride1;
    logic [31:0]                 mem_stride2;
    logic [SPAD_BYTE_ADDR_W-1:0] spad_stride1;
    logic [SPAD_BYTE_ADDR_W-1:0] spad_stride2;
  } xfer_t;

  // DMA transfer result
  typedef struct packed {
    logic                  error;
    logic                  poison;
    logic [1:0]            resp;
    logic [AXI_ADDR_W-1:0] addr;
  } xfer_result_t;

  // Descriptor fetch request, in 32-byte beats
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [3:0]            beats_m1;
  } fetch_req_t;

  // Decoded compute layer descriptor
  typedef struct packed {
    logic                        depthwise;
    logic                        int4;
    mode_e                       min_mode;
    logic [LAYER_ID_W-1:0]       layer_id;
    logic [SPAD_BYTE_ADDR_W-1:0] in_base;
    logic [DIM_W-1:0]            in_h;
    logic [DIM_W-1:0]            in_w;
    logic [SPAD_BYTE_ADDR_W-1:0] in_row_pitch;
    logic [15:0]                 in_pitch;
    logic [CH_W-1:0]             c_in;
    logic [2:0]                  kh;
    logic [2:0]                  kw;
    logic                        stride2;
    logic [1:0]                  pad_top;
    logic [1:0]                  pad_bottom;
    logic [1:0]                  pad_left;
    logic [1:0]                  pad_right;
    logic [7:0]                  pad_value;
    logic [DIM_W-1:0]            out_h;
    logic [DIM_W-1:0]            out_w;
    logic [CH_W-1:0]             c_out;
    logic [SPAD_BYTE_ADDR_W-1:0] wgt_base;
    logic [SPAD_BYTE_ADDR_W-1:0] wgt_pitch;
    logic [SPAD_BYTE_ADDR_W-1:0] out_base;
    logic [15:0]                 out_pitch;
    logic [SPAD_BYTE_ADDR_W-1:0] out_row_pitch;
    logic [SPAD_BYTE_ADDR_W-1:0] param_base;
    logic [7:0]                  out_zp;
    logic [7:0]                  clamp_lo;
    logic [7:0]                  clamp_hi;
    out_fmt_e                    out_fmt;
    pool_e                       pool;
    logic                        pool3;
    logic                        pool_stride2;
    logic                        res_en;
  } layer_cfg_t;

  // Output position of the first pixel of a tile
  typedef struct packed {
    logic [DIM_W-1:0]            oy;
    logic [DIM_W-1:0]            ox;
    logic [SPAD_BYTE_ADDR_W-1:0] out_addr;
  } out_pos_t;

  // Tile tag, carried from the sequencer to post-processing
  typedef struct packed {
    out_pos_t           pos;
    logic [EPOCH_W-1:0] epoch;
    logic [SEQ_W-1:0]   seq;
    mode_e              mode;
    logic [CH_W-1:0]    band_base;
    logic [5:0]         band_width;
    logic [PIX_W-1:0]   pixel_base;
    logic [5:0]         pixels;
    logic [5:0]         channels;
    ctx_t               ctx;
    logic               layer_last;
    logic               parity_error;
  } tile_tag_t;

  // Per-row im2col base of one tile row (top-left input position)
  typedef struct packed {
    logic signed [DIM_W+1:0]     y;
    logic signed [DIM_W+1:0]     x;
    logic [SPAD_BYTE_ADDR_W-1:0] addr;
  } row_base_t;

  // Tile command from the sequencer to the feeders
  typedef struct packed {
    tile_tag_t                   tag;
    logic [SPAD_BYTE_ADDR_W-1:0] wgt_addr;
  } tile_cmd_t;

  // One output pixel of a tile, from the drain checker to post-processing
  typedef struct packed {
    tile_tag_t  tag;
    logic [4:0] index;
    logic       tile_last;
  } pix_hdr_t;

  // Operand control flags on an activation chain lane
  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic int4;
  } operand_ctrl_t;

  // One chain lane into the array
  typedef struct packed {
    operand_ctrl_t ctrl;
    logic [7:0]    data;
  } act_lane_t;

  // One drain lane out of the array
  typedef struct packed {
    logic             valid;
    logic [ACC_W-1:0] data;
  } drain_lane_t;

  // Mismatch fault event from the drain checker
  typedef struct packed {
    mode_e                 mode;
    logic [LAYER_ID_W-1:0] layer_id;
    logic [SEQ_W-1:0]      seq;
    logic [4:0]            row;
    logic [4:0]            col;
    logic [5:0]            extra;
  } fault_event_t;

  // Spare column pair and repair map
  localparam int SPARE_PAIRS = 1;
  localparam int MAP_PAIR_W = 5;
  localparam int PHYS_PAIRS_MAX = ARRAY_DIM / 2 + SPARE_PAIRS;

  typedef struct packed {
    logic              skip;
    logic [MAP_PAIR_W-1:0] pair;
  } repair_map_t;

  // Return the higher of two modes
  function automatic mode_e mode_max(input mode_e a, input mode_e b);
    return (a > b) ? a : b;
  endfunction

endpackage
