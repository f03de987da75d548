// Event counters and measurements

module chw_ctrl_count
  import chw_pkg::*;
  import chw_ctrl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Events
    // The lane flag of an uncorrectable event is for the command processor's abort address
    /* verilator lint_off UNUSEDSIGNAL */
    input ecc_event_t                      i_ecc_event,
    /* verilator lint_on UNUSEDSIGNAL */
    input ecc_count_t                      i_ecc_count,
    input logic                            i_fault_valid,
    // Only the count of further mismatches in the row is read
    /* verilator lint_off UNUSEDSIGNAL */
    input fault_event_t                    i_fault,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         [VOTE_COUNT_W-1:0] i_vote_corrected,
    input logic                            i_replay,
    input logic                            i_escalate,
    input logic                            i_uncorrectable_tile,
    input logic                            i_selftest_fail,
    input logic                            i_push_refused,
    input logic                            i_fault_dropped,
    input logic                            i_repair_commit,
    input logic                            i_map_corrected,
    input logic                            i_repair_corr,
    input logic                            i_repair_uncorr,

    // Counters, with a clearing write per counter
    input  logic [NUM_CNT-1:0]       i_clear,
    output logic [NUM_CNT-1:0][31:0] o_count,

    // Last scratchpad error and the error pulses
    output logic        o_ecc_uncorr,
    output logic [16:0] o_ecc_addr,
    output logic        o_err_corr,
    output logic        o_err_uncorr,

    // Job and layer cycle counts
    input  logic        i_job_start,
    input  logic        i_cpl_valid,
    input  logic        i_layer_start,
    input  logic        i_layer_end,
    output logic [31:0] o_perf_job,
    output logic [31:0] o_perf_layer
);

  localparam int CNT_INC_W = VOTE_COUNT_W;

  logic [         31:0] cnt_r          [NUM_CNT];
  logic                 ecc_uncorr_r;
  logic [         16:0] ecc_addr_r;
  logic                 err_corr_r;
  logic                 err_uncorr_r;
  logic                 job_timing_r;
  logic [         31:0] job_cycles_r;
  logic [         31:0] perf_job_r;
  logic                 layer_timing_r;
  logic [         31:0] layer_cycles_r;
  logic [         31:0] perf_layer_r;
  logic [CNT_INC_W-1:0] cnt_inc        [NUM_CNT];

  // Counter increments
  always_comb begin
    for (int i = 0; i < NUM_CNT; i++) begin
      cnt_inc[i] = '0;
    end
    cnt_inc[CNT_ECC_CORR]      = CNT_INC_W'(i_ecc_count.corrected);
    cnt_inc[CNT_ECC_UNCORR]    = CNT_INC_W'(i_ecc_count.uncorrectable);
    cnt_inc[CNT_MISMATCH]      = i_fault_valid ? CNT_INC_W'(i_fault.extra) + 1'b1 : '0;
    cnt_inc[CNT_VOTE_CORR]     = i_vote_corrected;
    cnt_inc[CNT_REPLAY]        = CNT_INC_W'(i_replay);
    cnt_inc[CNT_ESCALATE]      = CNT_INC_W'(i_escalate);
    cnt_inc[CNT_UNCORR_TILE]   = CNT_INC_W'(i_uncorrectable_tile);
    cnt_inc[CNT_SELFTEST_FAIL] = CNT_INC_W'(i_selftest_fail);
    cnt_inc[CNT_QUEUE_REFUSED] = CNT_INC_W'(i_push_refused);
    cnt_inc[CNT_FAULT_DROPPED] = CNT_INC_W'(i_fault_dropped);
    cnt_inc[CNT_REPAIR]        = CNT_INC_W'(i_repair_commit);
    cnt_inc[CNT_MAP_CORR]      = CNT_INC_W'(i_map_corrected);
  end

  // Saturating counters. A clearing write keeps the event of its own cycle.
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < NUM_CNT; i++) begin
      if (!i_rst_n) begin
        cnt_r[i] <= '0;
      end else if (i_clear[i]) begin
        cnt_r[i] <= 32'(cnt_inc[i]);
      end else begin
        cnt_r[i] <= sat_add(cnt_r[i], cnt_inc[i]);
      end
    end
  end

  // Add with saturation at the 32-bit maximum
  function automatic logic [31:0] sat_add(input logic [31:0] value,
                                          input logic [CNT_INC_W-1:0] inc);
    logic [32:0] sum;
    sum = {1'b0, value} + 33'(inc);
    return sum[32] ? '1 : sum[31:0];
  endfunction

  // ECC address and error pulses
  // The event address belongs to an out-of-range access where one meets a corrected word and no
  // uncorrectable one, so ECC_ADDR keeps its value in that cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecc_uncorr_r <= 1'b0;
      ecc_addr_r   <= '0;
      err_corr_r   <= 1'b0;
      err_uncorr_r <= 1'b0;
    end else begin
      if (i_ecc_event.uncorrectable || (i_ecc_event.corrected && !i_ecc_event.range_error)) begin
        ecc_uncorr_r <= i_ecc_event.uncorrectable;
        ecc_addr_r   <= i_ecc_event.addr;
      end
      err_corr_r <= i_ecc_event.corrected || (i_vote_corrected != '0) || i_repair_corr;
      err_uncorr_r <= i_ecc_event.uncorrectable || i_uncorrectable_tile || i_selftest_fail
                      || i_repair_uncorr;
    end
  end

  // Job and layer cycle measurements
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_timing_r   <= 1'b0;
      job_cycles_r   <= '0;
      perf_job_r     <= '0;
      layer_timing_r <= 1'b0;
      layer_cycles_r <= '0;
      perf_layer_r   <= '0;
    end else begin
      if (i_job_start) begin
        job_timing_r <= 1'b1;
        job_cycles_r <= 32'd1;
      end else if (i_cpl_valid) begin
        job_timing_r <= 1'b0;
        perf_job_r   <= job_timing_r ? job_cycles_r : '0;
      end else if (job_timing_r && (job_cycles_r != '1)) begin
        job_cycles_r <= job_cycles_r + 1'b1;
      end

      if (i_layer_start) begin
        layer_timing_r <= 1'b1;
        layer_cycles_r <= 32'd1;
      end else if (i_layer_end && layer_timing_r) begin
        layer_timing_r <= 1'b0;
        perf_layer_r   <= layer_cycles_r;
      end else if (layer_timing_r && (layer_cycles_r != '1)) begin
        layer_cycles_r <= layer_cycles_r + 1'b1;
      end
    end
  end

  // Outputs
  always_comb begin
    for (int i = 0; i < NUM_CNT; i++) begin
      o_count[i] = cnt_r[i];
    end
  end

  assign o_ecc_uncorr = ecc_uncorr_r;
  assign o_ecc_addr   = ecc_addr_r;
  assign o_err_corr   = err_corr_r;
  assign o_err_uncorr = err_uncorr_r;
  assign o_perf_job   = perf_job_r;
  assign o_perf_layer = perf_layer_r;

`ifndef SYNTHESIS
  // ECC counts agree with their flags
  a_ecc_count_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_ecc_event.corrected == (i_ecc_count.corrected != '0))
    && (i_ecc_event.uncorrectable == (i_ecc_count.uncorrectable != '0)));

  // A clearing write names one counter
  a_clear_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_clear));
`endif

endmodule
