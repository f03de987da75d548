// DMA engine

module chw_dma
  import chw_pkg::*;
  import chw_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // AXI4 master
    output logic                  o_m_awvalid,
    input  logic                  i_m_awready,
    output logic [  AXI_ID_W-1:0] o_m_awid,
    output logic [AXI_ADDR_W-1:0] o_m_awaddr,
    output logic [           7:0] o_m_awlen,
    output logic [           2:0] o_m_awsize,
    output logic [           1:0] o_m_awburst,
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
    output logic                  o_m_arvalid,
    input  logic                  i_m_arready,
    output logic [  AXI_ID_W-1:0] o_m_arid,
    output logic [AXI_ADDR_W-1:0] o_m_araddr,
    output logic [           7:0] o_m_arlen,
    output logic [           2:0] o_m_arsize,
    output logic [           1:0] o_m_arburst,
    output logic [           3:0] o_m_arcache,
    output logic [           2:0] o_m_arprot,
    input  logic                  i_m_rvalid,
    output logic                  o_m_rready,
    input  logic [  AXI_ID_W-1:0] i_m_rid,
    input  logic [AXI_DATA_W-1:0] i_m_rdata,
    input  logic [           1:0] i_m_rresp,
    input  logic                  i_m_rlast,

    // Attributes from the registers
    input logic [3:0] i_arcache,
    input logic [3:0] i_awcache,
    input logic [2:0] i_arprot,
    input logic [2:0] i_awprot,

    // Descriptor fetch
    input  logic                        i_fetch_valid,
    input  fetch_req_t                  i_fetch,
    output logic                        o_fetch_ready,
    output logic                        o_fetch_beat_valid,
    output logic       [AXI_DATA_W-1:0] o_fetch_beat,
    output logic                        o_fetch_beat_last,
    output logic                        o_fetch_beat_error,

    // Transfers
    input  logic         i_xfer_valid,
    input  xfer_t        i_xfer,
    output logic         o_xfer_ready,
    output logic         o_xfer_done,
    output xfer_result_t o_xfer_result,
    input  logic         i_stop,
    output logic         o_idle,

    // Scratchpad lanes
    output logic      [SPAD_DMA_LANES-1:0] o_spad_req_valid,
    output spad_req_t [SPAD_DMA_LANES-1:0] o_spad_req,
    input  logic      [SPAD_DMA_LANES-1:0] i_spad_req_ready,
    input  logic      [SPAD_DMA_LANES-1:0] i_spad_rsp_valid,
    input  spad_rsp_t [SPAD_DMA_LANES-1:0] i_spad_rsp,
    input  logic                           i_spad_pending
);

  localparam int SPAD_RUNS = 4;
  localparam int BUS_RUNS = 4;
  localparam int END_W = SPAD_BYTE_ADDR_W + 1;

  // Transfer state
  logic                                     busy_r;
  logic                                     store_r;
  logic                                     abort_r;
  logic                                     quiet_r;
  logic                                     done_r;
  xfer_result_t                             result_r;
  logic                                     idle_r;
  logic                                     fetch_busy_r;
  logic                                     xfer_accept;
  logic                                     fetch_accept;
  logic                                     done;

  // Run generator
  logic                                     gen_active_r;
  logic         [                     15:0] count1_m1_r;
  logic         [                     15:0] rem1_r;
  logic         [                     15:0] rem2_r;
  logic         [     SPAD_BYTE_ADDR_W-1:0] run_m1_r;
  logic         [           AXI_ADDR_W-1:0] mem_stride1_r;
  logic         [           AXI_ADDR_W-1:0] mem_stride2_r;
  logic         [     SPAD_BYTE_ADDR_W-1:0] spad_stride1_r;
  logic         [     SPAD_BYTE_ADDR_W-1:0] spad_stride2_r;
  logic         [           AXI_ADDR_W-1:0] mem_row_r;
  logic         [           AXI_ADDR_W-1:0] mem_run_r;
  logic         [     SPAD_BYTE_ADDR_W-1:0] spad_row_r;
  logic         [     SPAD_BYTE_ADDR_W-1:0] spad_run_r;
  logic         [           AXI_ADDR_W-1:0] mem_row_next;
  logic         [     SPAD_BYTE_ADDR_W-1:0] spad_row_next;
  logic                                     gen_step;

  // Run setup
  logic                                     setup_valid_r;
  logic         [           AXI_ADDR_W-1:0] setup_mem_r;
  logic         [     SPAD_BYTE_ADDR_W-1:0] setup_spad_r;
  logic         [                END_W-1:0] setup_mem_end_r;
  logic         [                END_W-1:0] setup_spad_end_r;
  logic                                     setup_push;
  logic                                     setup_room;
  logic         [           BEAT_OFF_W-1:0] in_start;
  logic         [           BEAT_OFF_W-1:0] in_end;
  logic         [             BEAT_OFF_W:0] in_end_wrap;
  logic         [             BEAT_OFF_W:0] out_end_wrap;
  bus_run_t                                 bus_run_in;
  funnel_run_t                              funnel_run_in;
  spad_run_t                                spad_run_in;

  // Queues between setup and the engines
  logic                                     bus_run_room;
  logic                                     bus_run_valid;
  bus_run_t                                 bus_run;
  logic                                     bus_run_ready;
  logic         [   $clog2(BUS_RUNS+1)-1:0] bus_run_count;
  logic                                     funnel_run_room;
  logic                                     funnel_run_valid;
  funnel_run_t                              funnel_run;
  logic                                     funnel_run_pop;
  logic         [$clog2(FUNNEL_RUNS+1)-1:0] funnel_run_count;
  logic                                     spad_run_room;
  logic                                     spad_run_valid;
  spad_run_t                                spad_run;
  logic                                     spad_run_ready;
  logic         [  $clog2(SPAD_RUNS+1)-1:0] spad_run_count;

  // Bursts
  logic                                     xfer_burst_valid;
  burst_t                                   xfer_burst;
  logic                                     xfer_burst_ready;
  logic                                     rd_burst_ready;
  logic                                     wr_burst_ready;
  logic                                     xfer_split_idle;
  logic                                     fetch_burst_valid;
  burst_t                                   fetch_burst;
  logic                                     fetch_burst_ready;
  logic                                     fetch_run_ready;
  logic                                     fetch_split_idle;
  bus_run_t                                 fetch_run;

  // Data path
  logic                                     rd_beat_valid;
  run_beat_t                                rd_beat;
  logic                                     rd_beat_ready;
  logic                                     spad_beat_valid;
  run_beat_t                                spad_beat;
  logic                                     spad_beat_poison;
  logic         [     SPAD_BYTE_ADDR_W-1:0] spad_beat_poison_addr;
  logic                                     spad_beat_ready;
  logic                                     funnel_in_valid;
  run_beat_t                                funnel_in;
  logic                                     funnel_in_ready;
  logic                                     funnel_out_valid;
  logic         [           AXI_DATA_W-1:0] funnel_out_data;
  logic         [           BEAT_BYTES-1:0] funnel_out_mask;
  logic         [              GROUP_W-1:0] funnel_out_group;
  logic                                     funnel_out_ready;
  logic                                     funnel_idle;
  logic                                     lane_wr_ready;
  logic                                     wbuf_ready;
  logic                                     lanes_quiet;
  logic                                     lanes_idle;

  // Errors
  logic                                     rd_err_valid;
  logic         [           AXI_ADDR_W-1:0] rd_err_addr;
  logic         [                      1:0] rd_err_resp;
  logic                                     wr_err_valid;
  logic         [           AXI_ADDR_W-1:0] wr_err_addr;
  logic         [                      1:0] wr_err_resp;
  logic                                     poison_valid;
  logic                                     rd_xfer_quiet;
  logic                                     rd_bus_quiet;
  logic                                     wr_quiet;
  logic                                     wr_bus_quiet;
  logic                                     wbuf_empty;
  logic                                     all_idle;
  logic                                     abort_quiet;

  // Accept one transfer and one fetch at a time
  assign o_xfer_ready  = !busy_r && i_rst_n;
  assign xfer_accept   = i_xfer_valid && o_xfer_ready;
  assign o_fetch_ready = !fetch_busy_r && i_rst_n;
  assign fetch_accept  = i_fetch_valid && o_fetch_ready;
  assign done          = quiet_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r       <= 1'b0;
      fetch_busy_r <= 1'b0;
      done_r       <= 1'b0;
      idle_r       <= 1'b0;
    end else begin
      if (xfer_accept) begin
        busy_r <= 1'b1;
      end else if (done) begin
        busy_r <= 1'b0;
      end
      if (fetch_accept) begin
        fetch_busy_r <= 1'b1;
      end else if (o_fetch_beat_valid && o_fetch_beat_last) begin
        fetch_busy_r <= 1'b0;
      end
      done_r <= done;

      // Raise idle under stop even with a transfer or fetch paused, so that the block can be reset once the bus is quiet
      idle_r <= rd_bus_quiet && wr_bus_quiet && (i_stop || (!busy_r && !fetch_busy_r && !fetch_accept &&
                                                        !xfer_accept));
    end
  end

  // Walk the runs with adders, inner dimension first
  assign gen_step      = gen_active_r && !abort_r && (!setup_valid_r || setup_push);
  assign mem_row_next  = mem_row_r + mem_stride2_r;
  assign spad_row_next = spad_row_r + spad_stride2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_active_r <= 1'b0;
      store_r      <= 1'b0;
    end else if (xfer_accept) begin
      gen_active_r <= 1'b1;
      store_r      <= i_xfer.store;
    end else if (abort_r || (gen_step && rem1_r == '0 && rem2_r == '0)) begin
      gen_active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (xfer_accept) begin
      count1_m1_r    <= i_xfer.count1 - 1'b1;
      rem1_r         <= i_xfer.count1 - 1'b1;
      rem2_r         <= i_xfer.count2 - 1'b1;
      run_m1_r       <= i_xfer.run_bytes - 1'b1;
      mem_stride1_r  <= AXI_ADDR_W'(i_xfer.mem_stride1);
      mem_stride2_r  <= AXI_ADDR_W'(i_xfer.mem_stride2);
      spad_stride1_r <= i_xfer.spad_stride1;
      spad_stride2_r <= i_xfer.spad_stride2;
      mem_row_r      <= i_xfer.mem_addr;
      mem_run_r      <= i_xfer.mem_addr;
      spad_row_r     <= i_xfer.spad_addr;
      spad_run_r     <= i_xfer.spad_addr;
    end else if (gen_step) begin
      if (rem1_r != '0) begin
        rem1_r     <= rem1_r - 1'b1;
        mem_run_r  <= mem_run_r + mem_stride1_r;
        spad_run_r <= spad_run_r + spad_stride1_r;
      end else begin
        rem1_r     <= count1_m1_r;
        rem2_r     <= rem2_r - 1'b1;
        mem_row_r  <= mem_row_next;
        mem_run_r  <= mem_row_next;
        spad_row_r <= spad_row_next;
        spad_run_r <= spad_row_next;
      end
    end
  end

  // Find the last byte of the run on each side
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      setup_valid_r <= 1'b0;
    end else if (gen_step) begin
      setup_valid_r <= 1'b1;
    end else if (setup_push || abort_r) begin
      setup_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (gen_step) begin
      setup_mem_r      <= mem_run_r;
      setup_spad_r     <= spad_run_r;
      setup_mem_end_r  <= END_W'(mem_run_r[BEAT_OFF_W-1:0]) + END_W'(run_m1_r);
      setup_spad_end_r <= END_W'(spad_run_r[BEAT_OFF_W-1:0]) + END_W'(run_m1_r);
    end
  end

  // Derive the beat counts and the funnel settings of the run
  always_comb begin
    bus_run_in.addr        = setup_mem_r[AXI_ADDR_W-1:BEAT_OFF_W];
    bus_run_in.beats_m1    = RUN_BEATS_W'(setup_mem_end_r[END_W-1:BEAT_OFF_W]);

    spad_run_in.group      = setup_spad_r[SPAD_BYTE_ADDR_W-1:BEAT_OFF_W];
    spad_run_in.groups_m1  = RUN_BEATS_W'(setup_spad_end_r[END_W-1:BEAT_OFF_W]);
    spad_run_in.first_lane = setup_spad_r[BEAT_OFF_W-1:3];
    spad_run_in.last_lane  = setup_spad_end_r[BEAT_OFF_W-1:3];

    if (store_r) begin
      in_start                = setup_spad_r[BEAT_OFF_W-1:0];
      in_end                  = setup_spad_end_r[BEAT_OFF_W-1:0];
      funnel_run_in.out_start = setup_mem_r[BEAT_OFF_W-1:0];
      funnel_run_in.out_end   = setup_mem_end_r[BEAT_OFF_W-1:0];
    end else begin
      in_start                = setup_mem_r[BEAT_OFF_W-1:0];
      in_end                  = setup_mem_end_r[BEAT_OFF_W-1:0];
      funnel_run_in.out_start = setup_spad_r[BEAT_OFF_W-1:0];
      funnel_run_in.out_end   = setup_spad_end_r[BEAT_OFF_W-1:0];
    end
    funnel_run_in.group = setup_spad_r[SPAD_BYTE_ADDR_W-1:BEAT_OFF_W];
    funnel_run_in.shift = in_start - funnel_run_in.out_start;
    funnel_run_in.prime = (in_start >= funnel_run_in.out_start);

    // A closing beat is needed where the output spans one beat more than the input leaves
    out_end_wrap = {1'b0, funnel_run_in.out_end} + {1'b0, funnel_run_in.shift};
    in_end_wrap = {1'b0, in_end} + {1'b0, funnel_run_in.out_start - in_start};
    funnel_run_in.flush = funnel_run_in.prime ? !out_end_wrap[BEAT_OFF_W] : in_end_wrap[BEAT_OFF_W];
  end

  assign setup_room = bus_run_room && funnel_run_room && (!store_r || spad_run_room);
  assign setup_push = setup_valid_r && setup_room && !abort_r;

  chw_fifo #(
      .WIDTH($bits(bus_run_t)),
      .DEPTH(BUS_RUNS)
  ) u_bus_runs (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (done),
      .i_push_valid(setup_push),
      .o_push_ready(bus_run_room),
      .i_push_data (bus_run_in),
      .o_pop_valid (bus_run_valid),
      .i_pop_ready (bus_run_ready),
      .o_pop_data  (bus_run),
      .o_count     (bus_run_count)
  );

  chw_fifo #(
      .WIDTH($bits(funnel_run_t)),
      .DEPTH(FUNNEL_RUNS)
  ) u_funnel_runs (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (done),
      .i_push_valid(setup_push),
      .o_push_ready(funnel_run_room),
      .i_push_data (funnel_run_in),
      .o_pop_valid (funnel_run_valid),
      .i_pop_ready (funnel_run_pop),
      .o_pop_data  (funnel_run),
      .o_count     (funnel_run_count)
  );

  chw_fifo #(
      .WIDTH($bits(spad_run_t)),
      .DEPTH(SPAD_RUNS)
  ) u_spad_runs (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (done),
      .i_push_valid(setup_push && store_r),
      .o_push_ready(spad_run_room),
      .i_push_data (spad_run_in),
      .o_pop_valid (spad_run_valid),
      .i_pop_ready (spad_run_ready),
      .o_pop_data  (spad_run),
      .o_count     (spad_run_count)
  );

  // Split transfer runs into bursts for whichever engine the direction needs
  chw_dma_burst u_xfer_split (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (done),
      .i_run_valid  (bus_run_valid && !abort_r),
      .i_run        (bus_run),
      .o_run_ready  (bus_run_ready),
      .o_burst_valid(xfer_burst_valid),
      .o_burst      (xfer_burst),
      .i_burst_ready(xfer_burst_ready),
      .o_idle       (xfer_split_idle)
  );

  assign xfer_burst_ready   = store_r ? wr_burst_ready : rd_burst_ready;

  // Split descriptor fetches at 4 KiB
  assign fetch_run.addr     = i_fetch.addr[AXI_ADDR_W-1:BEAT_OFF_W];
  assign fetch_run.beats_m1 = RUN_BEATS_W'(i_fetch.beats_m1);

  chw_dma_burst u_fetch_split (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (1'b0),
      .i_run_valid  (fetch_accept),
      .i_run        (fetch_run),
      .o_run_ready  (fetch_run_ready),
      .o_burst_valid(fetch_burst_valid),
      .o_burst      (fetch_burst),
      .i_burst_ready(fetch_burst_ready),
      .o_idle       (fetch_split_idle)
  );

  chw_dma_rd u_rd (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .o_m_arvalid        (o_m_arvalid),
      .i_m_arready        (i_m_arready),
      .o_m_araddr         (o_m_araddr),
      .o_m_arlen          (o_m_arlen),
      .o_m_arcache        (o_m_arcache),
      .o_m_arprot         (o_m_arprot),
      .i_m_rvalid         (i_m_rvalid),
      .o_m_rready         (o_m_rready),
      .i_m_rid            (i_m_rid),
      .i_m_rdata          (i_m_rdata),
      .i_m_rresp          (i_m_rresp),
      .i_m_rlast          (i_m_rlast),
      .i_arcache          (i_arcache),
      .i_arprot           (i_arprot),
      .i_fetch_burst_valid(fetch_burst_valid),
      .i_fetch_burst      (fetch_burst),
      .o_fetch_burst_ready(fetch_burst_ready),
      .i_xfer_burst_valid (xfer_burst_valid && !store_r),
      .i_xfer_burst       (xfer_burst),
      .o_xfer_burst_ready (rd_burst_ready),
      .i_stop             (i_stop),
      .i_abort            (abort_r),
      .o_fetch_beat_valid (o_fetch_beat_valid),
      .o_fetch_beat       (o_fetch_beat),
      .o_fetch_beat_last  (o_fetch_beat_last),
      .o_fetch_beat_error (o_fetch_beat_error),
      .o_beat_valid       (rd_beat_valid),
      .o_beat             (rd_beat),
      .i_beat_ready       (rd_beat_ready),
      .o_err_valid        (rd_err_valid),
      .o_err_addr         (rd_err_addr),
      .o_err_resp         (rd_err_resp),
      .o_xfer_quiet       (rd_xfer_quiet),
      .o_bus_quiet        (rd_bus_quiet)
  );

  assign o_m_arid    = '0;
  assign o_m_arsize  = 3'd5;
  assign o_m_arburst = 2'b01;

  chw_dma_lanes u_lanes (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_flush           (done),
      .i_abort           (abort_r),
      .i_wr_valid        (funnel_out_valid && !store_r && !abort_r),
      .i_wr_data         (funnel_out_data),
      .i_wr_mask         (funnel_out_mask),
      .i_wr_group        (funnel_out_group),
      .o_wr_ready        (lane_wr_ready),
      .i_run_valid       (spad_run_valid),
      .i_run             (spad_run),
      .o_run_ready       (spad_run_ready),
      .o_beat_valid      (spad_beat_valid),
      .o_beat            (spad_beat),
      .o_beat_poison     (spad_beat_poison),
      .o_beat_poison_addr(spad_beat_poison_addr),
      .i_beat_ready      (spad_beat_ready),
      .o_spad_req_valid  (o_spad_req_valid),
      .o_spad_req        (o_spad_req),
      .i_spad_req_ready  (i_spad_req_ready),
      .i_spad_rsp_valid  (i_spad_rsp_valid),
      .i_spad_rsp        (i_spad_rsp),
      .i_spad_pending    (i_spad_pending),
      .o_quiet           (lanes_quiet),
      .o_idle            (lanes_idle)
  );

  // Feed the funnel from memory on a load and from the lanes on a store
  assign poison_valid    = spad_beat_valid && spad_beat_poison;
  assign funnel_in_valid = store_r ? (spad_beat_valid && !spad_beat_poison) : rd_beat_valid;
  assign funnel_in       = store_r ? spad_beat : rd_beat;
  assign rd_beat_ready   = funnel_in_ready;
  assign spad_beat_ready = funnel_in_ready || spad_beat_poison;

  chw_dma_funnel u_funnel (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (done),
      .i_run_valid (funnel_run_valid),
      .i_run       (funnel_run),
      .o_run_pop   (funnel_run_pop),
      .i_beat_valid(funnel_in_valid),
      .i_beat      (funnel_in),
      .o_beat_ready(funnel_in_ready),
      .o_out_valid (funnel_out_valid),
      .o_out_data  (funnel_out_data),
      .o_out_mask  (funnel_out_mask),
      .o_out_group (funnel_out_group),
      .i_out_ready (funnel_out_ready),
      .o_idle      (funnel_idle)
  );

  assign funnel_out_ready = abort_r || (store_r ? wbuf_ready : lane_wr_ready);

  chw_dma_wr u_wr (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (done),
      .o_m_awvalid   (o_m_awvalid),
      .i_m_awready   (i_m_awready),
      .o_m_awaddr    (o_m_awaddr),
      .o_m_awlen     (o_m_awlen),
      .o_m_awcache   (o_m_awcache),
      .o_m_awprot    (o_m_awprot),
      .o_m_wvalid    (o_m_wvalid),
      .i_m_wready    (i_m_wready),
      .o_m_wdata     (o_m_wdata),
      .o_m_wstrb     (o_m_wstrb),
      .o_m_wlast     (o_m_wlast),
      .i_m_bvalid    (i_m_bvalid),
      .o_m_bready    (o_m_bready),
      .i_m_bid       (i_m_bid),
      .i_m_bresp     (i_m_bresp),
      .i_awcache     (i_awcache),
      .i_awprot      (i_awprot),
      .i_burst_valid (xfer_burst_valid && store_r),
      .i_burst_addr  (xfer_burst.addr),
      .i_burst_len   (xfer_burst.len_m1),
      .o_burst_ready (wr_burst_ready),
      .i_data_valid  (funnel_out_valid && store_r),
      .i_data        (funnel_out_data),
      .i_strb        (funnel_out_mask),
      .o_data_ready  (wbuf_ready),
      .i_stop        (i_stop),
      .i_abort       (abort_r),
      .o_err_valid   (wr_err_valid),
      .o_err_addr    (wr_err_addr),
      .o_err_resp    (wr_err_resp),
      .o_quiet       (wr_quiet),
      .o_bus_quiet   (wr_bus_quiet),
      .o_buffer_empty(wbuf_empty)
  );

  assign o_m_awid    = '0;
  assign o_m_awsize  = 3'd5;
  assign o_m_awburst = 2'b01;

  // Keep the first error of the transfer and wind down
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_r <= 1'b0;
    end else if (xfer_accept || done) begin
      abort_r <= 1'b0;
    end else if (busy_r && (rd_err_valid || wr_err_valid || poison_valid)) begin
      abort_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || xfer_accept) begin
      result_r <= '0;
    end else if (busy_r && !abort_r) begin
      if (rd_err_valid) begin
        result_r.error <= 1'b1;
        result_r.resp  <= rd_err_resp;
        result_r.addr  <= rd_err_addr;
      end else if (wr_err_valid) begin
        result_r.error <= 1'b1;
        result_r.resp  <= wr_err_resp;
        result_r.addr  <= wr_err_addr;
      end else if (poison_valid) begin
        result_r.poison <= 1'b1;
        result_r.addr   <= AXI_ADDR_W'(spad_beat_poison_addr);
      end
    end
  end

  // Finish once every queue is empty, or after an error once the bus and lanes are quiet
  assign all_idle = !gen_active_r && !setup_valid_r && (bus_run_count == '0) && xfer_split_idle &&
                    (funnel_run_count == '0) && funnel_idle && (spad_run_count == '0) && lanes_idle &&
                    rd_xfer_quiet && wr_quiet && wbuf_empty;
  assign abort_quiet = rd_xfer_quiet && wr_quiet && lanes_quiet && !setup_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiet_r <= 1'b0;
    end else begin
      quiet_r <= busy_r && !xfer_accept && !done && (abort_r ? abort_quiet : all_idle);
    end
  end

  assign o_xfer_done   = done_r;
  assign o_xfer_result = result_r;
  assign o_idle        = idle_r;

`ifndef SYNTHESIS
  a_counts_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_xfer_valid && o_xfer_ready |-> i_xfer.count1 != '0 && i_xfer.count2 != '0 && i_xfer.run_bytes != '0);
  a_fetch_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fetch_valid && o_fetch_ready |-> i_fetch.addr[BEAT_OFF_W-1:0] == '0);
  a_fetch_split_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fetch_accept |-> fetch_run_ready && fetch_split_idle);
  a_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && o_xfer_done |=> !o_xfer_done);
  a_done_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done |-> busy_r);
  a_ids :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_arid == '0 && o_m_awid == '0 && o_m_arsize == 3'd5 && o_m_awsize == 3'd5 &&
    o_m_arburst == 2'b01 && o_m_awburst == 2'b01);
  a_done_checked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_xfer_done |-> !i_spad_pending);
  a_fetch_beat_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fetch_beat_valid |-> fetch_busy_r);
`endif

endmodule
