// DMA write engine

module chw_dma_wr
  import chw_pkg::*;
  import chw_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // AXI4 write channels
    output logic                  o_m_awvalid,
    input  logic                  i_m_awready,
    output logic [AXI_ADDR_W-1:0] o_m_awaddr,
    output logic [           7:0] o_m_awlen,
    output logic [           3:0] o_m_awcache,
    output logic [           2:0] o_m_awprot,
    output logic                  o_m_wvalid,
    input  logic                  i_m_wready,
    output logic [AXI_DATA_W-1:0] o_m_wdata,
    output logic [AXI_STRB_W-1:0] o_m_wstrb,
    output logic                  o_m_wlast,
    input  logic                  i_m_bvalid,
    output logic                  o_m_bready,
    input  logic [  AXI_ID_W-1:0] i_m_bid,
    input  logic [           1:0] i_m_bresp,
    input  logic [           3:0] i_awcache,
    input  logic [           2:0] i_awprot,

    // Bursts and their data
    input  logic                   i_burst_valid,
    input  logic [BEAT_ADDR_W-1:0] i_burst_addr,
    input  logic [BURST_LEN_W-1:0] i_burst_len,
    output logic                   o_burst_ready,
    input  logic                   i_data_valid,
    input  logic [ AXI_DATA_W-1:0] i_data,
    input  logic [ AXI_STRB_W-1:0] i_strb,
    output logic                   o_data_ready,
    input  logic                   i_stop,
    input  logic                   i_abort,

    // First failing burst
    output logic                  o_err_valid,
    output logic [AXI_ADDR_W-1:0] o_err_addr,
    output logic [           1:0] o_err_resp,

    output logic o_quiet,
    output logic o_bus_quiet,
    output logic o_buffer_empty
);

  localparam int WBUF_COUNT_W = $clog2(WBUF_DEPTH + 1);
  localparam int INFO_COUNT_W = $clog2(WR_INFO_DEPTH + 1);
  localparam int WBUF_SLICES = AXI_DATA_W / SPAD_DATA_W;
  localparam int SLICE_W = SPAD_DATA_W + WORD_BYTES;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
  } wr_beat_t;

  typedef struct packed {
    logic [BEAT_ADDR_W-1:0] addr;
    logic [BURST_LEN_W-1:0] len_m1;
    logic [3:0]             cache;
    logic [2:0]             prot;
  } aw_entry_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } w_entry_t;

  // Address channel
  logic                         awvalid;
  aw_entry_t                    aw_out;
  logic                         aw_skid_valid;
  aw_entry_t                    aw_in;
  logic                         aw_room;
  logic                         aw_skid_drop;
  logic                         aw_new;
  // The drop needs no field of the skid entry
  /* verilator lint_off UNUSEDSIGNAL */
  aw_entry_t                    aw_skid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         aw_new_r;
  logic                         aw_sent_r;
  logic      [INFO_COUNT_W-1:0] claims_r;
  logic                         error_seen;
  logic      [WBUF_COUNT_W-1:0] avail_r;
  logic                         aw_load;
  logic                         info_push_ready;
  logic                         len_push_ready;

  // Data buffer and W channel
  logic                         wbuf_push_ready;
  logic                         wbuf_valid;
  wr_beat_t                     wbuf;
  logic                         wbuf_pop;
  logic      [WBUF_COUNT_W-1:0] wbuf_count;
  logic                         len_valid;
  logic      [ BURST_LEN_W-1:0] len_head;
  logic      [INFO_COUNT_W-1:0] len_count;
  logic                         wvalid_r;
  w_entry_t                     w_r;
  logic                         w_skid_valid_r;
  w_entry_t                     w_skid_r;
  w_entry_t                     w_in;
  logic                         w_out_free;
  logic      [ BURST_LEN_W-1:0] wbeat_r;
  logic                         w_load;
  logic                         w_end;

  // Response channel
  logic                         bready_r;
  logic                         b_valid_r;
  logic      [             1:0] b_resp_r;
  logic      [INFO_COUNT_W-1:0] port_bursts_r;
  logic      [INFO_COUNT_W-1:0] port_bursts_next;
  logic                         b_take;
  logic                         info_valid;
  logic      [ BEAT_ADDR_W-1:0] info_addr;
  logic      [INFO_COUNT_W-1:0] info_count;

  // Issue a burst only when all of its beats are buffered. A burst is taken while the skid
  // entry is empty and fewer than the limit of bursts are claimed, so that AWREADY reaches
  // only the output register.
  assign aw_load = aw_room && i_burst_valid && !i_stop && !i_abort && !error_seen &&
                   (claims_r < INFO_COUNT_W'(WR_INFO_DEPTH)) &&
                   (avail_r > WBUF_COUNT_W'(i_burst_len));
  assign o_burst_ready = aw_load;

  assign aw_in.addr = i_burst_addr;
  assign aw_in.len_m1 = i_burst_len;
  assign aw_in.cache = i_awcache;
  assign aw_in.prot = i_awprot;

  // Park the skid entry under stop, and drop it once the transfer fails. W beats of a burst
  // start once its address is valid on the bus, so none has been sent for the skid entry.
  assign aw_skid_drop = aw_skid_valid && (i_abort || error_seen);

  chw_skid #(
      .WIDTH($bits(aw_entry_t))
  ) u_aw_skid (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (aw_load),
      .o_ready     (aw_room),
      .i_data      (aw_in),
      .o_valid     (awvalid),
      .i_ready     (i_m_awready),
      .o_data      (aw_out),
      .i_park      (i_stop),
      .i_drop      (aw_skid_drop),
      .o_skid_valid(aw_skid_valid),
      .o_skid_data (aw_skid),
      .o_load      (aw_new)
  );

  assign o_m_awvalid = awvalid && i_rst_n;
  assign o_m_awaddr  = {aw_out.addr, BEAT_OFF_W'(0)};
  assign o_m_awlen   = 8'(aw_out.len_m1);
  assign o_m_awcache = aw_out.cache;
  assign o_m_awprot  = aw_out.prot;

  // Record each burst in its first cycle in the output register, and count each accepted
  // address one cycle late
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_new_r  <= 1'b0;
      aw_sent_r <= 1'b0;
    end else begin
      aw_new_r  <= aw_new;
      aw_sent_r <= awvalid && i_m_awready;
    end
  end

  // Count bursts from their take to their response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      claims_r <= '0;
    end else begin
      claims_r <= claims_r + INFO_COUNT_W'(aw_load) - INFO_COUNT_W'(b_take) -
                  INFO_COUNT_W'(aw_skid_drop);
    end
  end

  // Count buffered beats not yet claimed by a burst
  assign o_data_ready = wbuf_push_ready || i_abort;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      avail_r <= '0;
    end else begin
      avail_r <= avail_r + WBUF_COUNT_W'(i_data_valid && !i_abort && wbuf_push_ready)
               - (aw_load ? WBUF_COUNT_W'(i_burst_len) + 1'b1 : '0);
    end
  end

  // Slice the buffer by word so that each slice stays within the flop array limit
  for (genvar slice = 0; slice < WBUF_SLICES; slice++) begin : g_wbuf
    logic [     SLICE_W-1:0] slice_in;
    logic [     SLICE_W-1:0] slice_out;
    logic                    slice_push_ready;
    logic                    slice_valid;
    logic [WBUF_COUNT_W-1:0] slice_count;

    assign slice_in = {
      i_strb[slice*WORD_BYTES+:WORD_BYTES], i_data[slice*SPAD_DATA_W+:SPAD_DATA_W]
    };

    chw_fifo #(
        .WIDTH(SLICE_W),
        .DEPTH(WBUF_DEPTH)
    ) u_slice (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_flush     (i_flush),
        .i_push_valid(i_data_valid && !i_abort),
        .o_push_ready(slice_push_ready),
        .i_push_data (slice_in),
        .o_pop_valid (slice_valid),
        .i_pop_ready (wbuf_pop),
        .o_pop_data  (slice_out),
        .o_count     (slice_count)
    );

    assign wbuf.data[slice*SPAD_DATA_W+:SPAD_DATA_W] = slice_out[SPAD_DATA_W-1:0];
    assign wbuf.strb[slice*WORD_BYTES+:WORD_BYTES]   = slice_out[SLICE_W-1:SPAD_DATA_W];

`ifndef SYNTHESIS
    a_slices_agree :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slice_count == wbuf_count && slice_valid == wbuf_valid && slice_push_ready == wbuf_push_ready);
`endif
  end

  assign wbuf_push_ready = g_wbuf[0].slice_push_ready;
  assign wbuf_valid      = g_wbuf[0].slice_valid;
  assign wbuf_count      = g_wbuf[0].slice_count;

  // Queue the length of every loaded burst for the W channel
  chw_fifo #(
      .WIDTH(BURST_LEN_W),
      .DEPTH(WR_INFO_DEPTH)
  ) u_len (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(aw_new_r),
      .o_push_ready(len_push_ready),
      .i_push_data (aw_out.len_m1),
      .o_pop_valid (len_valid),
      .i_pop_ready (w_load && w_end),
      .o_pop_data  (len_head),
      .o_count     (len_count)
  );

  // Send the beats of loaded bursts, strobes low after an error. A beat leaves the buffer
  // while the skid entry is empty, so that WREADY reaches only the output register.
  assign w_load   = !w_skid_valid_r && len_valid;
  assign w_end    = (wbeat_r == len_head);
  assign wbuf_pop = w_load;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wbeat_r <= '0;
    end else if (w_load) begin
      wbeat_r <= w_end ? '0 : wbeat_r + 1'b1;
    end
  end

  assign w_in.data  = wbuf.data;
  assign w_in.strb  = (i_abort || error_seen) ? '0 : wbuf.strb;
  assign w_in.last  = w_end;

  // Move the skid entry or a new beat into the output register
  assign w_out_free = !wvalid_r || i_m_wready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wvalid_r       <= 1'b0;
      w_skid_valid_r <= 1'b0;
    end else if (w_out_free) begin
      wvalid_r       <= w_skid_valid_r || w_load;
      w_skid_valid_r <= w_skid_valid_r && w_load;
    end else if (w_load) begin
      w_skid_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_load) begin
      w_skid_r <= w_in;
    end
    if (w_out_free) begin
      w_r <= w_skid_valid_r ? w_skid_r : w_in;
      if (w_skid_valid_r && (i_abort || error_seen)) begin
        w_r.strb <= '0;
      end
    end
  end

  assign o_m_wvalid = wvalid_r && i_rst_n;
  assign o_m_wdata  = w_r.data;
  assign o_m_wstrb  = w_r.strb;
  assign o_m_wlast  = w_r.last;

  // Keep each burst's address until its response
  chw_fifo #(
      .WIDTH(BEAT_ADDR_W),
      .DEPTH(WR_INFO_DEPTH)
  ) u_info (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(aw_new_r),
      .o_push_ready(info_push_ready),
      .i_push_data (aw_out.addr),
      .o_pop_valid (info_valid),
      .i_pop_ready (b_take),
      .o_pop_data  (info_addr),
      .o_count     (info_count)
  );

  // Register each response before it is counted
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= i_m_bvalid && bready_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (bready_r) begin
      b_resp_r <= i_m_bresp;
    end
  end

  // Raise BREADY only with a response owed. The count lags the bus by a cycle, so a response
  // taken in this cycle is assumed.
  assign port_bursts_next = port_bursts_r + INFO_COUNT_W'(aw_sent_r) - INFO_COUNT_W'(b_valid_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_bursts_r <= '0;
      bready_r      <= 1'b0;
    end else begin
      port_bursts_r <= port_bursts_next;
      bready_r      <= (port_bursts_next > INFO_COUNT_W'(bready_r));
    end
  end

  assign o_m_bready     = bready_r;
  assign b_take         = b_valid_r;
  assign error_seen     = b_take && (b_resp_r != RESP_OKAY);
  assign o_err_valid    = error_seen;
  assign o_err_addr     = {info_addr, BEAT_OFF_W'(0)};
  assign o_err_resp     = b_resp_r;
  assign o_quiet        = (claims_r == '0);
  assign o_bus_quiet    = !awvalid && (info_count == '0);
  assign o_buffer_empty = (wbuf_count == '0);

`ifndef SYNTHESIS
  a_no_valid_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_m_awvalid && !o_m_wvalid);
  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_m_awvalid && !i_m_awready |=> o_m_awvalid && $stable(
      o_m_awaddr
  ) && $stable(
      o_m_awlen
  ) && $stable(
      o_m_awcache
  ) && $stable(
      o_m_awprot
  ));
  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_m_wvalid && !i_m_wready |=> o_m_wvalid && $stable(
      o_m_wdata
  ) && $stable(
      o_m_wstrb
  ) && $stable(
      o_m_wlast
  ));
  a_w_buffered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_load |-> wbuf_valid);
  a_w_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) len_count <= info_count);
  a_bid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_m_bvalid |-> i_m_bid == '0);
  a_b_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_take |-> info_valid);
  a_b_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_m_bvalid && o_m_bready |-> port_bursts_r != '0);
  a_w_skid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_skid_valid_r |-> wvalid_r);
  a_wr_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    info_count <= INFO_COUNT_W'(AXI_MAX_WR_OUT) && claims_r <= INFO_COUNT_W'(AXI_MAX_WR_OUT));
  a_info_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    aw_new_r |-> info_push_ready && len_push_ready);
  a_claims :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    claims_r == info_count + INFO_COUNT_W'(aw_new_r) + INFO_COUNT_W'(aw_skid_valid));
  a_aw_new :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_new_r |-> awvalid);
  a_wbuf_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) avail_r <= wbuf_count);
  a_aw_4k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_awvalid |-> ({1'b0, o_m_awaddr[11:0]} + 13'({o_m_awlen[4:0], 5'b0}) + 13'd32) <= 13'd4096);
`endif

endmodule
