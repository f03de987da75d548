// Control interface registers and counters

package chw_ctrl_pkg;
  import chw_pkg::*;

  // Register word offsets (byte offset / 4)
  localparam int REG_W = AXIL_ADDR_W - 2;
  localparam logic [REG_W-1:0] REG_ID = REG_W'('h000 >> 2);
  localparam logic [REG_W-1:0] REG_CAPS = REG_W'('h004 >> 2);
  localparam logic [REG_W-1:0] REG_CTRL = REG_W'('h008 >> 2);
  localparam logic [REG_W-1:0] REG_STATUS = REG_W'('h00C >> 2);
  localparam logic [REG_W-1:0] REG_IRQ_STATUS = REG_W'('h010 >> 2);
  localparam logic [REG_W-1:0] REG_IRQ_ENABLE = REG_W'('h014 >> 2);
  localparam logic [REG_W-1:0] REG_JOB_ADDR_LO = REG_W'('h020 >> 2);
  localparam logic [REG_W-1:0] REG_JOB_ADDR_HI = REG_W'('h024 >> 2);
  localparam logic [REG_W-1:0] REG_JOB_PUSH = REG_W'('h028 >> 2);
  localparam logic [REG_W-1:0] REG_CPL_STATUS = REG_W'('h030 >> 2);
  localparam logic [REG_W-1:0] REG_CPL_INDEX = REG_W'('h034 >> 2);
  localparam logic [REG_W-1:0] REG_CPL_ADDR_LO = REG_W'('h038 >> 2);
  localparam logic [REG_W-1:0] REG_CPL_ADDR_HI = REG_W'('h03C >> 2);
  localparam logic [REG_W-1:0] REG_CPL_POP = REG_W'('h040 >> 2);
  localparam logic [REG_W-1:0] REG_MODE_FLOOR = REG_W'('h050 >> 2);
  localparam logic [REG_W-1:0] REG_ALERT_MODE = REG_W'('h054 >> 2);
  localparam logic [REG_W-1:0] REG_ALERT_HOLDOFF = REG_W'('h058 >> 2);
  localparam logic [REG_W-1:0] REG_FAULT_INFO = REG_W'('h060 >> 2);
  localparam logic [REG_W-1:0] REG_FAULT_TILE = REG_W'('h064 >> 2);
  localparam logic [REG_W-1:0] REG_FAULT_POP = REG_W'('h068 >> 2);
  localparam logic [REG_W-1:0] REG_FAULT_PASS = REG_W'('h06C >> 2);
  localparam logic [REG_W-1:0] REG_CNT_FIRST = REG_W'('h080 >> 2);
  localparam logic [REG_W-1:0] REG_ECC_ADDR = REG_W'('h0B0 >> 2);
  localparam logic [REG_W-1:0] REG_AXI_ATTR = REG_W'('h0C0 >> 2);
  localparam logic [REG_W-1:0] REG_PERF_JOB = REG_W'('h0D0 >> 2);
  localparam logic [REG_W-1:0] REG_PERF_LAYER = REG_W'('h0D4 >> 2);
  localparam logic [REG_W-1:0] REG_SELFTEST_CTRL = REG_W'('h0E0 >> 2);
  localparam logic [REG_W-1:0] REG_SELFTEST_INTERVAL = REG_W'('h0E4 >> 2);
  localparam logic [REG_W-1:0] REG_SELFTEST_STATUS = REG_W'('h0E8 >> 2);
  localparam logic [REG_W-1:0] REG_SELFTEST_SIG = REG_W'('h0EC >> 2);
  localparam logic [REG_W-1:0] REG_SCRUB_INTERVAL = REG_W'('h0F0 >> 2);
  localparam logic [REG_W-1:0] REG_SCRUB_INTERVAL_ALERT = REG_W'('h0F4 >> 2);
  localparam logic [REG_W-1:0] REG_SCRUB_SWEEPS = REG_W'('h0F8 >> 2);
  localparam logic [REG_W-1:0] REG_FAULT_WINDOW = REG_W'('h100 >> 2);
  localparam logic [REG_W-1:0] REG_FAULT_THRESHOLD = REG_W'('h104 >> 2);
  localparam logic [REG_W-1:0] REG_REPAIR_CTRL = REG_W'('h110 >> 2);
  localparam logic [REG_W-1:0] REG_REPAIR_STATUS = REG_W'('h114 >> 2);
  localparam logic [REG_W-1:0] REG_REPAIR_FAIL_MAP = REG_W'('h118 >> 2);

  localparam logic [31:0] BLOCK_ID = 32'h4348_5731;
  localparam logic [31:0] HOLDOFF_RESET = 32'h0001_0000;

  // Interrupt bits
  localparam int IRQ_JOB_DONE = 0;
  localparam int IRQ_JOB_ABORT = 1;
  localparam int IRQ_FAULT = 2;
  localparam int IRQ_ECC_CORR = 3;
  localparam int IRQ_ECC_UNCORR = 4;
  localparam int IRQ_QUEUE_REFUSED = 5;
  localparam int IRQ_REPAIR_DONE = 6;
  localparam int IRQ_REPAIR_FAIL = 7;
  localparam int IRQ_W = 8;

  // Counter indices, in register order from CNT_ECC_CORR
  localparam int CNT_ECC_CORR = 0;
  localparam int CNT_ECC_UNCORR = 1;
  localparam int CNT_MISMATCH = 2;
  localparam int CNT_VOTE_CORR = 3;
  localparam int CNT_REPLAY = 4;
  localparam int CNT_ESCALATE = 5;
  localparam int CNT_UNCORR_TILE = 6;
  localparam int CNT_SELFTEST_FAIL = 7;
  localparam int CNT_QUEUE_REFUSED = 8;
  localparam int CNT_FAULT_DROPPED = 9;
  localparam int CNT_REPAIR = 10;
  localparam int CNT_MAP_CORR = 11;
  localparam int NUM_CNT = 12;

  // REPAIR_CTRL fields
  localparam int REPAIR_AUTO_BIT = 0;
  localparam int REPAIR_SKIP_BIT = 1;
  localparam int REPAIR_PAIR_LSB = 8;
  localparam int REPAIR_WRITE_BIT = 16;
  localparam int REPAIR_CLEAR_BIT = 17;

endpackage
