// Control interface counters

package chw_ctrl_pkg;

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
  localparam int NUM_CNT = 10;

endpackage
