// Scratchpad internal types

package chw_spad_pkg;

  import chw_pkg::*;

  // Lane numbering across the client groups
  localparam int SPAD_LANES = SPAD_DMA_LANES + SPAD_ACT_LANES + SPAD_WGT_LANES
                            + SPAD_POST_WR_LANES + SPAD_POST_RD_LANES + SPAD_DW_LANES;
  localparam int LANE_W = $clog2(SPAD_LANES);
  localparam int DMA_BASE = 0;
  localparam int ACT_BASE = DMA_BASE + SPAD_DMA_LANES;
  localparam int WGT_BASE = ACT_BASE + SPAD_ACT_LANES;
  localparam int PRD_BASE = WGT_BASE + SPAD_WGT_LANES;
  localparam int DW_BASE = PRD_BASE + SPAD_POST_RD_LANES;
  localparam int PWR_BASE = DW_BASE + SPAD_DW_LANES;

  // Lanes below PWR_BASE can read
  localparam int READ_LANES = PWR_BASE;

  // Check-bit syndrome stored with a word whose data is poisoned
  // All-ones is even and non-zero, so it always decodes as uncorrectable. It also
  // keeps the most weight-3 columns from aliasing to a single error after one more flip.
  localparam logic [SPAD_CHECK_W-1:0] POISON_SYNDROME = '1;

  // Scrub queue and priority
  // A scrub access that has waited SCRUB_WAIT_LIMIT cycles shuts out the lanes of its bank, and
  // the longest lane hold (a partial write) adds three cycles to its wait.
  localparam int SCRUB_QUEUE_DEPTH = 2;
  localparam int SCRUB_WAIT_LIMIT = 16;
  localparam int SCRUB_GRANT_BOUND = SCRUB_WAIT_LIMIT + 3;

  // Access presented to one bank by the crossbar
  typedef struct packed {
    logic [LANE_W-1:0]       lane;
    logic                    write;
    logic [SPAD_ROW_W-1:0]   row;
    logic [7:0]              mask;
    logic [SPAD_DATA_W-1:0]  wdata;
    logic [SPAD_CHECK_W-1:0] check;
  } bank_req_t;

  // Request held in a lane buffer, with its bank decoded
  typedef struct packed {
    logic [SPAD_BANKS-1:0]       bank;
    logic [SPAD_WORD_ADDR_W-1:0] addr;
  } lane_target_t;

  // Write fields of a request, kept only on lanes that write
  typedef struct packed {
    logic                   write;
    logic [7:0]             mask;
    logic [SPAD_DATA_W-1:0] wdata;
  } lane_payload_t;

  typedef struct packed {
    lane_target_t  target;
    lane_payload_t payload;
  } lane_entry_t;

  // Bank of a word address
  function automatic logic [SPAD_BANK_W-1:0] bank_of(input logic [15:0] addr);
    return addr[3:0] ^ addr[7:4] ^ addr[11:8] ^ addr[15:12];
  endfunction

  // Word address of a bank row
  function automatic logic [SPAD_WORD_ADDR_W-1:0] word_of(input logic [SPAD_BANK_W-1:0] bank,
                                                          input logic [SPAD_ROW_W-1:0] row);
    return {row, bank ^ row[3:0] ^ row[7:4] ^ row[11:8]};
  endfunction

  // Row out of range
  function automatic logic row_out_of_range(input logic [SPAD_ROW_W-1:0] row);
    return row >= SPAD_ROW_W'(SPAD_ROWS);
  endfunction

endpackage
