// Self-test results per column pair

module chw_safety_diag
  import chw_pkg::*;
  import chw_safety_pkg::*;
  import chw_selftest_sig_pkg::*;
#(
    parameter int N = ARRAY_DIM,
    parameter bit ENABLE_INT4 = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // Pixels and fault events of the pass from the drain checker
    input logic                            i_pix_valid,
    // Only the tile number and mode of a pixel header select a part
    /* verilator lint_off UNUSEDSIGNAL */
    input pix_hdr_t                        i_pix,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         [N-1:0][ACC_W-1:0] i_pix_acc,
    input logic                            i_fault_valid,
    // Only the tile and the first mismatching channel of a fault event name a pair
    /* verilator lint_off UNUSEDSIGNAL */
    input fault_event_t                    i_fault,
    /* verilator lint_on UNUSEDSIGNAL */

    // Logical pairs whose results differ from the reference, in each part of the pass
    output logic [N/2-1:0] o_regular_fail,
    output logic [N/2-1:0] o_trial_fail,
    output logic           o_busy
);

  localparam int PAIRS = N / 2;
  localparam int TILES_PER_SUB = ST_TILES_PER_SUBPASS;

  // The constants hold the pairs of the full-size array, of which a smaller build uses the first
  localparam int CONSTANT_PAIRS = ARRAY_DIM / 2;
  localparam logic [CONSTANT_PAIRS-1:0][SIG_W-1:0] REGULAR_EXPECTED =
      ENABLE_INT4 ? SELFTEST_PAIR_REGULAR : SELFTEST_PAIR_REGULAR_INT8;
  localparam logic [CONSTANT_PAIRS-1:0][SIG_W-1:0] TRIAL_EXPECTED =
      ENABLE_INT4 ? SELFTEST_PAIR_TRIAL : SELFTEST_PAIR_TRIAL_INT8;

  // Pixel stage
  logic                        take;
  logic                        take_r;
  logic                        trial_r;
  logic [    N-1:0][ACC_W-1:0] acc_r;

  // Pair signatures and fault-event flags
  logic [PAIRS-1:0][SIG_W-1:0] regular_sig_r;
  logic [PAIRS-1:0][SIG_W-1:0] trial_sig_r;
  logic [PAIRS-1:0]            event_fail_r;
  logic                        event_take;
  logic [PAIRS-1:0]            regular_fail_r;
  logic [PAIRS-1:0]            trial_fail_r;
  logic                        settle_r;

  // Take the PERF pixels of sub-pass 0, which always retire, so each pair's lanes stand alone
  assign take = i_pix_valid && (i_pix.tag.seq < SEQ_W'(TILES_PER_SUB))
             && (i_pix.tag.mode == MODE_PERF);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      take_r <= 1'b0;
    end else begin
      take_r <= take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      trial_r <= in_trial(ST_TILE_W'(i_pix.tag.seq));
      acc_r   <= i_pix_acc;
    end
  end

  // Step the register of each pair by its two lanes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      regular_sig_r <= {PAIRS{MISR_SEED}};
      trial_sig_r   <= {PAIRS{MISR_SEED}};
    end else if (take_r) begin
      for (int q = 0; q < PAIRS; q++) begin
        if (trial_r) begin
          trial_sig_r[q] <= sig_step(sig_step(trial_sig_r[q], acc_r[2*q]), acc_r[2*q+1]);
        end else begin
          regular_sig_r[q] <= sig_step(sig_step(regular_sig_r[q], acc_r[2*q]), acc_r[2*q+1]);
        end
      end
    end
  end

  // Blame the first mismatching channel of a tile whose copies should agree or be outvoted
  // Sub-passes 1, 3 and 4 give no mismatch on a fault-free array, and a DUAL or TRIPLE channel
  // is the column pair of the same number. Sub-passes 2 and 5 mismatch on every tile anyway.
  assign event_take = i_fault_valid
                   && ((i_fault.seq[6:4] == 3'd1) || (i_fault.seq[6:4] == 3'd3)
                       || (i_fault.seq[6:4] == 3'd4))
                   && (i_fault.seq < SEQ_W'(ST_TILES));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      event_fail_r <= '0;
    end else if (event_take) begin
      for (int q = 0; q < PAIRS; q++) begin
        if (int'(i_fault.col) == q) begin
          event_fail_r[q] <= 1'b1;
        end
      end
    end
  end

  // Compare with the reference model's constants
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      regular_fail_r <= '0;
      trial_fail_r   <= '0;
      settle_r       <= 1'b0;
    end else begin
      for (int q = 0; q < PAIRS; q++) begin
        regular_fail_r[q] <= (regular_sig_r[q] != REGULAR_EXPECTED[q]) || event_fail_r[q];
        trial_fail_r[q]   <= (trial_sig_r[q] != TRIAL_EXPECTED[q]);
      end
      settle_r <= take_r || event_take;
    end
  end

  assign o_regular_fail = regular_fail_r;
  assign o_trial_fail = trial_fail_r;
  assign o_busy = take_r || settle_r;

`ifndef SYNTHESIS
  a_pairs_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) PAIRS <= CONSTANT_PAIRS);
  a_perf_in_subpass_0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pix_valid && i_pix.tag.seq < SEQ_W'(TILES_PER_SUB) |-> i_pix.tag.mode == MODE_PERF);
`endif

endmodule
