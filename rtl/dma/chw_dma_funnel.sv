// DMA funnel shifter

module chw_dma_funnel
  import chw_pkg::*;
  import chw_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // Current run, popped when its last beat leaves
    input  logic        i_run_valid,
    input  funnel_run_t i_run,
    output logic        o_run_pop,

    // Source beats
    input  logic      i_beat_valid,
    input  run_beat_t i_beat,
    output logic      o_beat_ready,

    // Realigned beats with byte enables
    output logic                  o_out_valid,
    output logic [AXI_DATA_W-1:0] o_out_data,
    output logic [BEAT_BYTES-1:0] o_out_mask,
    output logic [   GROUP_W-1:0] o_out_group,
    input  logic                  i_out_ready,

    output logic o_idle
);

  logic [  AXI_DATA_W-1:0] prev_r;
  logic                    flush_pending_r;
  logic                    out_first_r;
  logic [     GROUP_W-1:0] group_r;
  logic                    out_valid_r;
  logic [  AXI_DATA_W-1:0] out_data_r;
  logic [  BEAT_BYTES-1:0] out_mask_r;
  logic [     GROUP_W-1:0] out_group_r;

  logic                    advance;
  logic                    prime_now;
  logic                    take;
  logic                    emit;
  logic                    emit_last;
  logic [2*AXI_DATA_W-1:0] window;
  logic [  AXI_DATA_W-1:0] shifted;
  logic [  BEAT_BYTES-1:0] low_mask;
  logic [  BEAT_BYTES-1:0] high_mask;
  logic [     GROUP_W-1:0] emit_group;

  // Decide between priming, a data beat and the closing flush beat
  assign advance      = !out_valid_r || i_out_ready;
  assign prime_now    = i_beat.first && i_run.prime;
  assign take         = i_beat_valid && i_run_valid && !flush_pending_r && (prime_now || advance);
  assign emit         = (flush_pending_r && advance) || (take && !prime_now);
  assign emit_last    = flush_pending_r || (i_beat.last && !i_run.flush);
  assign o_run_pop    = emit && emit_last;

  assign o_beat_ready = take;

  // Shift the two-beat window right by the run's byte offset
  assign window       = {i_beat.data, prev_r};
  assign shifted      = AXI_DATA_W'(window >> {i_run.shift, 3'b000});

  // Mask bytes outside the run in its first and last beats
  assign low_mask     = out_first_r ? ('1 << i_run.out_start) : '1;
  assign high_mask    = emit_last ? ('1 >> (BEAT_OFF_W'(BEAT_BYTES - 1) - i_run.out_end)) : '1;
  assign emit_group   = out_first_r ? i_run.group : group_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      flush_pending_r <= 1'b0;
      out_first_r     <= 1'b1;
      out_valid_r     <= 1'b0;
    end else begin
      if (take && i_beat.last && i_run.flush) begin
        flush_pending_r <= 1'b1;
      end else if (emit) begin
        flush_pending_r <= 1'b0;
      end
      if (emit) begin
        out_first_r <= emit_last;
      end
      if (emit) begin
        out_valid_r <= 1'b1;
      end else if (i_out_ready) begin
        out_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      prev_r <= i_beat.data;
    end
    if (emit) begin
      group_r     <= emit_group + 1'b1;
      out_data_r  <= shifted;
      out_mask_r  <= low_mask & high_mask;
      out_group_r <= emit_group;
    end
  end

  assign o_out_valid = out_valid_r;
  assign o_out_data  = out_data_r;
  assign o_out_mask  = out_mask_r;
  assign o_out_group = out_group_r;
  assign o_idle      = !out_valid_r && !flush_pending_r;

`ifndef SYNTHESIS
  a_run_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_valid |-> i_run_valid);
  a_single_primed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take && prime_now && i_beat.last |-> i_run.flush);
  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_out_valid && !i_out_ready && !i_flush |=> o_out_valid && $stable(
      o_out_data
  ) && $stable(
      o_out_mask
  ));
  a_mask_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_out_valid |-> o_out_mask != '0);
`endif

endmodule
