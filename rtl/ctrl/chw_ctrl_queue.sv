// Job, completion and fault queues

module chw_ctrl_queue
  import chw_pkg::*;
  import chw_safety_pkg::*;
#(
    parameter int LEVEL_W = $clog2(QUEUE_DEPTH + 2)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Register writes
    input  logic i_push,
    input  job_t i_push_job,
    output logic o_push_refused,
    input  logic i_flush,
    input  logic i_cpl_pop,
    input  logic i_fault_pop,

    // Job queue
    output logic               o_job_valid,
    output job_t               o_job,
    input  logic               i_job_ready,
    output logic [LEVEL_W-1:0] o_job_level,
    output logic               o_job_queued,
    output logic               o_busy,

    // Completion queue
    input  logic                      i_cpl_valid,
    input  completion_t               i_cpl,
    output logic                      o_cpl_head_valid,
    output completion_t               o_cpl_head,
    output logic        [LEVEL_W-1:0] o_cpl_level,

    // Fault record queue
    input  logic                       i_fault_valid,
    input  fault_event_t               i_fault,
    input  logic                       i_selftest_fail,
    input  fault_event_t               i_selftest_fault,
    input  pass_report_t               i_selftest_report,
    output logic                       o_fault_in_valid,
    output logic                       o_fault_dropped,
    output logic                       o_fault_head_valid,
    output fault_event_t               o_fault_head,
    output pass_report_t               o_fault_head_report,
    output logic         [LEVEL_W-1:0] o_fault_level
);

  logic                       busy_r;

  logic                       job_fifo_valid;
  job_t                       job_fifo_data;
  logic         [LEVEL_W-1:0] job_level;
  logic                       job_pop;
  logic                       push_ok;
  logic         [LEVEL_W-1:0] cpl_level;
  logic                       cpl_room;
  logic         [LEVEL_W-1:0] fault_level;
  logic                       fault_push;
  logic                       fault_in_valid;
  fault_event_t               fault_in;
  pass_report_t               report_in;

  // Queue flags read by the assertions only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                       cpl_pop;
  logic                       job_push_ready;
  logic                       cpl_push_ready;
  logic                       fault_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Accept a push if a job leaves the full queue in the same cycle
  assign job_pop = o_job_valid && i_job_ready;
  assign push_ok = i_push && (i_push_job.count != '0)
                   && ((job_level < LEVEL_W'(QUEUE_DEPTH)) || job_pop);

  // Job queue, one entry above its depth so that a push can meet a pop when full
  chw_fifo #(
      .WIDTH($bits(job_t)),
      .DEPTH(QUEUE_DEPTH + 1)
  ) u_job_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(push_ok),
      .o_push_ready(job_push_ready),
      .i_push_data (i_push_job),
      .o_pop_valid (job_fifo_valid),
      .i_pop_ready (i_job_ready && cpl_room),
      .o_pop_data  (job_fifo_data),
      .o_count     (job_level)
  );

  // Hold jobs back until the completion queue has room for the running job and the next
  assign cpl_room    = (cpl_level + LEVEL_W'(busy_r)) < LEVEL_W'(QUEUE_DEPTH);
  assign o_job_valid = job_fifo_valid && cpl_room;
  assign o_job       = job_fifo_data;

  // Mark a job running from its pop to its completion
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
    end else if (job_pop) begin
      busy_r <= 1'b1;
    end else if (i_cpl_valid) begin
      busy_r <= 1'b0;
    end
  end

  // Completion queue
  assign cpl_pop = i_cpl_pop && o_cpl_head_valid;

  chw_fifo #(
      .WIDTH($bits(completion_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_cpl_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(i_cpl_valid),
      .o_push_ready(cpl_push_ready),
      .i_push_data (i_cpl),
      .o_pop_valid (o_cpl_head_valid),
      .i_pop_ready (i_cpl_pop),
      .o_pop_data  (o_cpl_head),
      .o_count     (cpl_level)
  );

  // Fault record queue, one entry above its depth like the job queue
  // A failed self-test writes a fault record of its own
  assign fault_in_valid = i_fault_valid || i_selftest_fail;
  assign fault_in = i_selftest_fail ? i_selftest_fault : i_fault;
  assign report_in = i_selftest_fail ? i_selftest_report : '0;
  assign fault_push     = fault_in_valid
                          && ((fault_level < LEVEL_W'(QUEUE_DEPTH)) || (i_fault_pop && o_fault_head_valid));

  chw_fifo #(
      .WIDTH($bits(pass_report_t) + $bits(fault_event_t)),
      .DEPTH(QUEUE_DEPTH + 1)
  ) u_fault_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(fault_push),
      .o_push_ready(fault_push_ready),
      .i_push_data ({report_in, fault_in}),
      .o_pop_valid (o_fault_head_valid),
      .i_pop_ready (i_fault_pop),
      .o_pop_data  ({o_fault_head_report, o_fault_head}),
      .o_count     (fault_level)
  );

  // Outputs
  assign o_push_refused   = i_push && !push_ok;
  assign o_job_level      = job_level;
  assign o_job_queued     = job_fifo_valid;
  assign o_busy           = busy_r;
  assign o_cpl_level      = cpl_level;
  assign o_fault_in_valid = fault_in_valid;
  assign o_fault_dropped  = fault_in_valid && !fault_push;
  assign o_fault_level    = fault_level;

`ifndef SYNTHESIS
  // Queue levels
  a_job_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_level <= LEVEL_W'(QUEUE_DEPTH));
  a_fault_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fault_level <= LEVEL_W'(QUEUE_DEPTH));
  a_job_push_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_ok |-> job_push_ready);
  a_fault_push_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fault_push |-> fault_push_ready);
  a_cpl_push_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cpl_valid |-> cpl_push_ready);
  a_cpl_never_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cpl_valid |-> (cpl_level < LEVEL_W'(QUEUE_DEPTH)) || cpl_pop);
  a_cpl_only_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cpl_valid |-> busy_r);
  a_job_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_job_queued == (job_level != '0));
  a_job_one_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_pop |-> !busy_r || i_cpl_valid);

  // Self-test records never meet checker records
  a_fault_sources_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_fault_valid && i_selftest_fail));
`endif

endmodule
