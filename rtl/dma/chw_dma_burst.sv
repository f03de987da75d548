// DMA burst splitter

module chw_dma_burst
  import chw_pkg::*;
  import chw_dma_pkg::*;
(
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  logic     i_flush,
    input  logic     i_run_valid,
    input  bus_run_t i_run,
    output logic     o_run_ready,
    output logic     o_burst_valid,
    output burst_t   o_burst,
    input  logic     i_burst_ready,
    output logic     o_idle
);

  localparam int PAGE_BEATS_W = 12 - BEAT_OFF_W;

  localparam int PAGE_W = BEAT_ADDR_W - PAGE_BEATS_W;

  logic                      active_r;
  logic   [      PAGE_W-1:0] page_r;
  logic   [      PAGE_W-1:0] page_inc_r;
  logic   [PAGE_BEATS_W-1:0] beat_r;
  logic   [ RUN_BEATS_W-1:0] rem_m1_r;
  logic                      first_r;
  logic                      cand_valid_r;
  burst_t                    cand_r;

  logic                      step;
  logic                      run_load;
  logic   [PAGE_BEATS_W-1:0] page_m1;
  logic                      rem_small;
  logic   [PAGE_BEATS_W-1:0] limit_m1;
  logic   [ BURST_LEN_W-1:0] len_m1;
  logic                      last;
  logic   [  PAGE_BEATS_W:0] beat_next;

  // Limit the burst by the 4 KiB page, 16 beats and the run
  assign page_m1     = ~beat_r;
  assign rem_small   = (rem_m1_r[RUN_BEATS_W-1:BURST_LEN_W] == '0);
  assign limit_m1    = rem_small ? PAGE_BEATS_W'(rem_m1_r[BURST_LEN_W-1:0]) : PAGE_BEATS_W'(15);
  assign len_m1      = (page_m1 < limit_m1) ? page_m1[BURST_LEN_W-1:0] : limit_m1[BURST_LEN_W-1:0];
  assign last        = rem_small && (PAGE_BEATS_W'(rem_m1_r[BURST_LEN_W-1:0]) <= page_m1);

  // Step the beat within the page. The next page number waits in a register,
  // so the page carry is a select and not a wide add behind the length compare.
  assign beat_next   = {1'b0, beat_r} + (PAGE_BEATS_W + 1)'(len_m1) + 1'b1;

  assign step        = active_r && (!cand_valid_r || i_burst_ready);
  assign o_run_ready = !active_r || (step && last);
  assign run_load    = i_run_valid && o_run_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      active_r     <= 1'b0;
      cand_valid_r <= 1'b0;
    end else begin
      if (run_load) begin
        active_r <= 1'b1;
      end else if (step && last) begin
        active_r <= 1'b0;
      end
      if (step) begin
        cand_valid_r <= 1'b1;
      end else if (i_burst_ready) begin
        cand_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (run_load) begin
      page_r     <= i_run.addr[BEAT_ADDR_W-1:PAGE_BEATS_W];
      page_inc_r <= i_run.addr[BEAT_ADDR_W-1:PAGE_BEATS_W] + 1'b1;
      beat_r     <= i_run.addr[PAGE_BEATS_W-1:0];
      rem_m1_r   <= i_run.beats_m1;
      first_r    <= 1'b1;
    end else if (step) begin
      if (beat_next[PAGE_BEATS_W]) begin
        page_r     <= page_inc_r;
        page_inc_r <= page_inc_r + 1'b1;
      end
      beat_r   <= beat_next[PAGE_BEATS_W-1:0];
      rem_m1_r <= rem_m1_r - RUN_BEATS_W'(len_m1) - 1'b1;
      first_r  <= 1'b0;
    end
    if (step) begin
      cand_r.addr   <= {page_r, beat_r};
      cand_r.len_m1 <= len_m1;
      cand_r.first  <= first_r;
      cand_r.last   <= last;
    end
  end

  assign o_burst_valid = cand_valid_r;
  assign o_burst       = cand_r;
  assign o_idle        = !active_r && !cand_valid_r;

`ifndef SYNTHESIS
  a_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_burst_valid |-> ({1'b0, o_burst.addr[PAGE_BEATS_W-1:0]} + (PAGE_BEATS_W + 1)'(o_burst.len_m1)) < (PAGE_BEATS_W + 1)'(2 ** PAGE_BEATS_W));
  a_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_burst_valid && !i_burst_ready && !i_flush |=> o_burst_valid && $stable(
      o_burst
  ));
`endif

endmodule
