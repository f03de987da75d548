// DMA read engine

module chw_dma_rd
  import chw_pkg::*;
  import chw_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // AXI4 read channels
    output logic                  o_m_arvalid,
    input  logic                  i_m_arready,
    output logic [AXI_ADDR_W-1:0] o_m_araddr,
    output logic [           7:0] o_m_arlen,
    output logic [           3:0] o_m_arcache,
    output logic [           2:0] o_m_arprot,
    input  logic                  i_m_rvalid,
    output logic                  o_m_rready,
    input  logic [  AXI_ID_W-1:0] i_m_rid,
    input  logic [AXI_DATA_W-1:0] i_m_rdata,
    input  logic [           1:0] i_m_rresp,
    input  logic                  i_m_rlast,
    input  logic [           3:0] i_arcache,
    input  logic [           2:0] i_arprot,

    // Burst candidates
    input  logic   i_fetch_burst_valid,
    input  burst_t i_fetch_burst,
    output logic   o_fetch_burst_ready,
    input  logic   i_xfer_burst_valid,
    input  burst_t i_xfer_burst,
    output logic   o_xfer_burst_ready,
    input  logic   i_stop,
    input  logic   i_abort,

    // Descriptor beats
    output logic                  o_fetch_beat_valid,
    output logic [AXI_DATA_W-1:0] o_fetch_beat,
    output logic                  o_fetch_beat_last,
    output logic                  o_fetch_beat_error,

    // Transfer beats towards the funnel
    output logic      o_beat_valid,
    output run_beat_t o_beat,
    input  logic      i_beat_ready,

    // First failing burst of a transfer
    output logic                  o_err_valid,
    output logic [AXI_ADDR_W-1:0] o_err_addr,
    output logic [           1:0] o_err_resp,

    output logic o_xfer_quiet,
    output logic o_bus_quiet
);

  localparam int INFO_COUNT_W = $clog2(RD_INFO_DEPTH + 1);
  localparam int PORT_BEATS_W = $clog2(RD_INFO_DEPTH * 16 + 1);
  localparam int RQUEUE_DEPTH = 4;
  localparam int RQUEUE_COUNT_W = $clog2(RQUEUE_DEPTH + 1);

  typedef struct packed {
    logic                   fetch;
    logic                   run_first;
    logic                   run_last;
    logic [BURST_LEN_W-1:0] len_m1;
    logic [BEAT_ADDR_W-1:0] addr;
  } rd_info_t;

  typedef struct packed {
    rd_info_t   info;
    logic [3:0] cache;
    logic [2:0] prot;
  } ar_entry_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic                  fetch;
    logic                  first;
    logic                  last;
    logic                  burst_last;
    logic                  error;
  } rd_beat_t;

  // Address channel
  logic                           arvalid;
  ar_entry_t                      ar_out;
  logic                           ar_skid_valid;
  // Only the fetch flag of the skid entry and no load strobe are read here
  /* verilator lint_off UNUSEDSIGNAL */
  ar_entry_t                      ar_skid;
  logic                           ar_new;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           ar_skid_drop;
  logic                           ar_room;
  ar_entry_t                      ar_in;
  logic                           ar_sent_r;
  rd_info_t                       ar_sent_info_r;
  logic      [  INFO_COUNT_W-1:0] claims_r;
  logic                           xfer_error;
  logic                           take_fetch;
  logic                           take_xfer;
  logic                           ar_load;
  burst_t                         ar_burst;

  // Burst records
  logic                           info_push;
  rd_info_t                       info_in;
  logic                           info_push_ready;
  logic                           info_valid;
  rd_info_t                       info;
  logic                           info_pop;
  logic      [  INFO_COUNT_W-1:0] info_count;

  // Data channel
  logic                           rready_r;
  logic                           r_valid_r;
  logic      [    AXI_DATA_W-1:0] r_data_r;
  logic      [               1:0] r_resp_r;
  logic                           r_last_r;
  logic      [  PORT_BEATS_W-1:0] port_beats_r;
  logic      [  PORT_BEATS_W-1:0] port_beats_next;
  logic      [  PORT_BEATS_W-1:0] ar_sent_beats;
  logic      [RQUEUE_COUNT_W-1:0] rqueue_count_next;
  logic      [   BURST_LEN_W-1:0] beat_r;
  logic      [  INFO_COUNT_W-1:0] xfer_bursts_r;
  logic                           r_take;
  logic                           burst_end;
  rd_beat_t                       rqueue_in;
  logic                           rqueue_push_ready;
  logic                           rqueue_valid;
  rd_beat_t                       rqueue;
  logic                           rqueue_pop;
  logic      [RQUEUE_COUNT_W-1:0] rqueue_count;
  logic                           fetch_beat_valid_r;
  logic      [    AXI_DATA_W-1:0] fetch_beat_r;
  logic                           fetch_beat_last_r;
  logic                           fetch_beat_error_r;

  // Pick a fetch burst ahead of a transfer burst. A burst is taken while the skid entry is
  // empty and fewer than the limit of bursts are claimed, so that ARREADY reaches only the
  // output register and not the burst records.
  assign take_fetch = ar_room && !i_stop && (claims_r < INFO_COUNT_W'(RD_INFO_DEPTH)) &&
                      i_fetch_burst_valid;
  assign take_xfer = ar_room && !i_stop && (claims_r < INFO_COUNT_W'(RD_INFO_DEPTH)) &&
                     !i_fetch_burst_valid && i_xfer_burst_valid && !i_abort && !xfer_error;
  assign ar_load = take_fetch || take_xfer;
  assign ar_burst = take_fetch ? i_fetch_burst : i_xfer_burst;

  assign o_fetch_burst_ready = take_fetch;
  assign o_xfer_burst_ready = take_xfer;

  // Hold the attributes with the address so the payload stays stable
  assign ar_in.info.fetch = take_fetch;
  assign ar_in.info.run_first = ar_burst.first;
  assign ar_in.info.run_last = ar_burst.last;
  assign ar_in.info.len_m1 = ar_burst.len_m1;
  assign ar_in.info.addr = ar_burst.addr;
  assign ar_in.cache = i_arcache;
  assign ar_in.prot = i_arprot;

  // Park the skid entry under stop, and drop a transfer burst there once the transfer fails.
  // Such a burst has not reached the bus, so nothing is owed for it.
  assign ar_skid_drop = ar_skid_valid && !ar_skid.info.fetch && (i_abort || xfer_error);

  chw_skid #(
      .WIDTH($bits(ar_entry_t))
  ) u_ar_skid (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (ar_load),
      .o_ready     (ar_room),
      .i_data      (ar_in),
      .o_valid     (arvalid),
      .i_ready     (i_m_arready),
      .o_data      (ar_out),
      .i_park      (i_stop),
      .i_drop      (ar_skid_drop),
      .o_skid_valid(ar_skid_valid),
      .o_skid_data (ar_skid),
      .o_load      (ar_new)
  );

  assign o_m_arvalid = arvalid && i_rst_n;
  assign o_m_araddr  = {ar_out.info.addr, BEAT_OFF_W'(0)};
  assign o_m_arlen   = 8'(ar_out.info.len_m1);
  assign o_m_arcache = ar_out.cache;
  assign o_m_arprot  = ar_out.prot;

  // Record each burst one cycle after its address is accepted
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_sent_r <= 1'b0;
    end else begin
      ar_sent_r <= arvalid && i_m_arready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (arvalid) begin
      ar_sent_info_r <= ar_out.info;
    end
  end

  // Count bursts from their take to their last beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      claims_r <= '0;
    end else begin
      claims_r <= claims_r + INFO_COUNT_W'(ar_load) - INFO_COUNT_W'(info_pop) -
                  INFO_COUNT_W'(ar_skid_drop);
    end
  end

  assign info_push = ar_sent_r;
  assign info_in   = ar_sent_info_r;

  chw_fifo #(
      .WIDTH($bits(rd_info_t)),
      .DEPTH(RD_INFO_DEPTH)
  ) u_info (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(info_push),
      .o_push_ready(info_push_ready),
      .i_push_data (info_in),
      .o_pop_valid (info_valid),
      .i_pop_ready (info_pop),
      .o_pop_data  (info),
      .o_count     (info_count)
  );

  // Register every R beat before it is tagged and queued
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_r <= 1'b0;
    end else begin
      r_valid_r <= i_m_rvalid && rready_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rready_r) begin
      r_data_r <= i_m_rdata;
      r_resp_r <= i_m_rresp;
      r_last_r <= i_m_rlast;
    end
  end

  // Count owed beats from the registered address and data handshakes
  assign ar_sent_beats = ar_sent_r ? PORT_BEATS_W'(ar_sent_info_r.len_m1) + 1'b1 : '0;
  assign port_beats_next = port_beats_r + ar_sent_beats - PORT_BEATS_W'(r_valid_r);
  assign rqueue_count_next = rqueue_count + RQUEUE_COUNT_W'(r_valid_r) -
                             RQUEUE_COUNT_W'(rqueue_pop);

  // Raise RREADY only with a beat owed and a queue slot for a beat in the input register.
  // The counts lag the bus by a cycle, so a beat taken in this cycle is assumed.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_beats_r <= '0;
      rready_r     <= 1'b0;
    end else begin
      port_beats_r <= port_beats_next;
      rready_r <= (port_beats_next > PORT_BEATS_W'(rready_r)) &&
                  (rqueue_count_next + RQUEUE_COUNT_W'(rready_r) < RQUEUE_COUNT_W'(RQUEUE_DEPTH));
    end
  end

  assign o_m_rready = rready_r;
  assign r_take     = r_valid_r;
  assign burst_end  = (beat_r == info.len_m1);
  assign info_pop   = r_take && burst_end;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= '0;
    end else if (r_take) begin
      beat_r <= burst_end ? '0 : beat_r + 1'b1;
    end
  end

  // Tag each beat with its place in the run
  assign rqueue_in.data       = r_data_r;
  assign rqueue_in.fetch      = info.fetch;
  assign rqueue_in.first      = info.run_first && (beat_r == '0);
  assign rqueue_in.last       = info.run_last && burst_end;
  assign rqueue_in.burst_last = burst_end;
  assign rqueue_in.error      = (r_resp_r != RESP_OKAY);

  chw_fifo #(
      .WIDTH($bits(rd_beat_t)),
      .DEPTH(RQUEUE_DEPTH)
  ) u_rqueue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(r_take),
      .o_push_ready(rqueue_push_ready),
      .i_push_data (rqueue_in),
      .o_pop_valid (rqueue_valid),
      .i_pop_ready (rqueue_pop),
      .o_pop_data  (rqueue),
      .o_count     (rqueue_count)
  );

  // Report the first failing transfer burst at the port
  assign xfer_error   = r_take && !info.fetch && rqueue_in.error;
  assign o_err_valid  = xfer_error;
  assign o_err_addr   = {info.addr, BEAT_OFF_W'(0)};
  assign o_err_resp   = r_resp_r;

  // Route beats: descriptor beats always drain, failed or aborted beats are dropped
  assign o_beat_valid = rqueue_valid && !rqueue.fetch && !rqueue.error && !i_abort;
  assign o_beat.data  = rqueue.data;
  assign o_beat.first = rqueue.first;
  assign o_beat.last  = rqueue.last;
  assign rqueue_pop   = rqueue_valid && (rqueue.fetch || rqueue.error || i_abort || i_beat_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      xfer_bursts_r      <= '0;
      fetch_beat_valid_r <= 1'b0;
    end else begin
      xfer_bursts_r <= xfer_bursts_r + INFO_COUNT_W'(take_xfer) - INFO_COUNT_W'(ar_skid_drop)
                     - INFO_COUNT_W'(rqueue_pop && !rqueue.fetch && rqueue.burst_last);
      fetch_beat_valid_r <= rqueue_pop && rqueue.fetch;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rqueue_pop && rqueue.fetch) begin
      fetch_beat_r       <= rqueue.data;
      fetch_beat_last_r  <= rqueue.last;
      fetch_beat_error_r <= rqueue.error;
    end
  end

  assign o_fetch_beat_valid = fetch_beat_valid_r;
  assign o_fetch_beat       = fetch_beat_r;
  assign o_fetch_beat_last  = fetch_beat_last_r;
  assign o_fetch_beat_error = fetch_beat_error_r;

  assign o_xfer_quiet       = (xfer_bursts_r == '0);
  assign o_bus_quiet        = !arvalid && !ar_sent_r && (info_count == '0);

`ifndef SYNTHESIS
  a_no_valid_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_m_arvalid);
  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_m_arvalid && !i_m_arready |=> o_m_arvalid && $stable(
      o_m_araddr
  ) && $stable(
      o_m_arlen
  ) && $stable(
      o_m_arcache
  ) && $stable(
      o_m_arprot
  ));
  a_r_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_m_rvalid && o_m_rready |-> info_valid && (port_beats_r != '0));
  a_r_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_take |-> info_valid);
  a_rlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_take |-> (r_last_r == burst_end));
  a_rd_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    info_count <= INFO_COUNT_W'(AXI_MAX_RD_OUT) && claims_r <= INFO_COUNT_W'(AXI_MAX_RD_OUT));
  a_info_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) info_push |-> info_push_ready);
  a_claims :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    claims_r == info_count + INFO_COUNT_W'(ar_sent_r) + INFO_COUNT_W'(arvalid) +
                INFO_COUNT_W'(ar_skid_valid));
  a_ar_4k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_arvalid |-> ({1'b0, o_m_araddr[11:0]} + 13'({o_m_arlen[4:0], 5'b0}) + 13'd32) <= 13'd4096);
  a_ar_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_m_arvalid |-> o_m_arlen < 8'd16);
  a_rin_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_take |-> rqueue_push_ready);
  a_rin_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_take |-> rqueue_count < RQUEUE_COUNT_W'(RQUEUE_DEPTH));
  a_rid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_m_rvalid |-> i_m_rid == '0);
`endif

endmodule
