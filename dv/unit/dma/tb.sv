// DMA unit testbench

module tb;
  import chw_pkg::*;
  import tb_axi_mem_pkg::*;

  localparam int LANES = SPAD_DMA_LANES;
  localparam int SPAD_WORDS_ALL = 1 << SPAD_WORD_ADDR_W;
  localparam logic [39:0] FETCH_BASE = 40'h80_0000_0000;
  localparam longint XFER_TIMEOUT = 400000;

  logic                          clk;
  logic                          rst_n;
  longint                        cycle;

  // DUT ports
  logic                          m_awvalid;
  logic                          m_awready;
  logic         [  AXI_ID_W-1:0] m_awid;
  logic         [AXI_ADDR_W-1:0] m_awaddr;
  logic         [           7:0] m_awlen;
  logic         [           2:0] m_awsize;
  logic         [           1:0] m_awburst;
  logic         [           3:0] m_awcache;
  logic         [           2:0] m_awprot;
  logic                          m_wvalid;
  logic                          m_wready;
  logic         [AXI_DATA_W-1:0] m_wdata;
  logic         [AXI_STRB_W-1:0] m_wstrb;
  logic                          m_wlast;
  logic                          m_bvalid;
  logic                          m_bready;
  logic         [  AXI_ID_W-1:0] m_bid;
  logic         [           1:0] m_bresp;
  logic                          m_arvalid;
  logic                          m_arready;
  logic         [  AXI_ID_W-1:0] m_arid;
  logic         [AXI_ADDR_W-1:0] m_araddr;
  logic         [           7:0] m_arlen;
  logic         [           2:0] m_arsize;
  logic         [           1:0] m_arburst;
  logic         [           3:0] m_arcache;
  logic         [           2:0] m_arprot;
  logic                          m_rvalid;
  logic                          m_rready;
  logic         [  AXI_ID_W-1:0] m_rid;
  logic         [AXI_DATA_W-1:0] m_rdata;
  logic         [           1:0] m_rresp;
  logic                          m_rlast;
  logic         [           3:0] arcache;
  logic         [           3:0] awcache;
  logic         [           2:0] arprot;
  logic         [           2:0] awprot;
  logic                          fetch_valid;
  fetch_req_t                    fetch;
  logic                          fetch_ready;
  logic                          fetch_beat_valid;
  logic         [AXI_DATA_W-1:0] fetch_beat;
  logic                          fetch_beat_last;
  logic                          fetch_beat_error;
  logic                          xfer_valid;
  xfer_t                         xfer;
  logic                          xfer_ready;
  logic                          xfer_done;
  xfer_result_t                  xfer_result;
  logic                          stop;
  logic                          idle;
  logic         [     LANES-1:0] spad_req_valid;
  spad_req_t    [     LANES-1:0] spad_req;
  logic         [     LANES-1:0] spad_req_ready;
  logic         [     LANES-1:0] spad_rsp_valid;
  spad_rsp_t    [     LANES-1:0] spad_rsp;
  logic                          spad_pending;

  chw_dma u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .o_m_awvalid       (m_awvalid),
      .i_m_awready       (m_awready),
      .o_m_awid          (m_awid),
      .o_m_awaddr        (m_awaddr),
      .o_m_awlen         (m_awlen),
      .o_m_awsize        (m_awsize),
      .o_m_awburst       (m_awburst),
      .o_m_awcache       (m_awcache),
      .o_m_awprot        (m_awprot),
      .o_m_wvalid        (m_wvalid),
      .i_m_wready        (m_wready),
      .o_m_wdata         (m_wdata),
      .o_m_wstrb         (m_wstrb),
      .o_m_wlast         (m_wlast),
      .i_m_bvalid        (m_bvalid),
      .o_m_bready        (m_bready),
      .i_m_bid           (m_bid),
      .i_m_bresp         (m_bresp),
      .o_m_arvalid       (m_arvalid),
      .i_m_arready       (m_arready),
      .o_m_arid          (m_arid),
      .o_m_araddr        (m_araddr),
      .o_m_arlen         (m_arlen),
      .o_m_arsize        (m_arsize),
      .o_m_arburst       (m_arburst),
      .o_m_arcache       (m_arcache),
      .o_m_arprot        (m_arprot),
      .i_m_rvalid        (m_rvalid),
      .o_m_rready        (m_rready),
      .i_m_rid           (m_rid),
      .i_m_rdata         (m_rdata),
      .i_m_rresp         (m_rresp),
      .i_m_rlast         (m_rlast),
      .i_arcache         (arcache),
      .i_awcache         (awcache),
      .i_arprot          (arprot),
      .i_awprot          (awprot),
      .i_fetch_valid     (fetch_valid),
      .i_fetch           (fetch),
      .o_fetch_ready     (fetch_ready),
      .o_fetch_beat_valid(fetch_beat_valid),
      .o_fetch_beat      (fetch_beat),
      .o_fetch_beat_last (fetch_beat_last),
      .o_fetch_beat_error(fetch_beat_error),
      .i_xfer_valid      (xfer_valid),
      .i_xfer            (xfer),
      .o_xfer_ready      (xfer_ready),
      .o_xfer_done       (xfer_done),
      .o_xfer_result     (xfer_result),
      .i_stop            (stop),
      .o_idle            (idle),
      .o_spad_req_valid  (spad_req_valid),
      .o_spad_req        (spad_req),
      .i_spad_req_ready  (spad_req_ready),
      .i_spad_rsp_valid  (spad_rsp_valid),
      .i_spad_rsp        (spad_rsp),
      .i_spad_pending    (spad_pending)
  );

  // Scoreboard counts
  int passed;
  int failed;

  function automatic void check(bit ok, string msg);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("check failed: %s", msg);
    end
  endfunction

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 3000000) begin
      $error("watchdog: simulation ran past %0d cycles", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  // ---------------------------------------------------------------------------
  // Memory
  // Previous cycle of each channel
  logic                    arvalid_q;
  logic                    awvalid_q;
  logic                    wvalid_q;
  logic                    arready_q;
  logic                    awready_q;
  logic                    wready_q;
  logic   [AXI_ADDR_W-1:0] araddr_q;
  logic   [           7:0] arlen_q;
  logic   [AXI_ADDR_W-1:0] awaddr_q;
  logic   [           7:0] awlen_q;
  logic   [AXI_DATA_W-1:0] wdata_q;
  logic   [AXI_STRB_W-1:0] wstrb_q;
  logic                    wlast_q;
  logic                    stop_q;

  axi_mem                  mem;
  bit                      mem_keeps_state;
  logic   [         255:0] mem_exp         [logic [34:0]];
  bit                      mem_reset;

  assign m_rid = '0;
  assign m_bid = '0;

  always @(posedge clk) begin
    if (!rst_n) begin
      if (m_arvalid || m_awvalid || m_wvalid) check(0, "AXI valid during reset");
      if (spad_req_valid != '0) check(0, "scratchpad valid during reset");
      // A reset after stop and idle must find the bus with nothing open, so the memory keeps its state
      if (mem_keeps_state) begin
        if (!mem.quiet()) check(0, "reset after stop with a bus transaction open");
      end else begin
        mem.reset();
      end
    end else begin
      mem.step(m_arvalid, m_araddr, m_arlen, m_arsize, m_arburst, m_arid, m_rready, m_awvalid,
               m_awaddr, m_awlen, m_awsize, m_awburst, m_awid, m_wvalid, m_wdata, m_wstrb, m_wlast,
               m_bready);

      // After an error, no new transfer burst and no W beat with strobes
      if (mem.err_seen && mem.now - mem.err_now >= 2) begin
        if (m_arvalid && !(arvalid_q && !arready_q) && m_araddr[39:32] != FETCH_BASE[39:32]) begin
          check(0, $sformatf("read burst %h issued after an error", m_araddr));
        end
        if (m_awvalid && !(awvalid_q && !awready_q))
          check(0, $sformatf("write burst %h issued after an error", m_awaddr));
        if (m_wvalid && !(wvalid_q && !wready_q) && m_wstrb != '0)
          check(0, "W beat with strobes after an error");
      end
    end
    m_arready <= mem.arready;
    m_rvalid  <= mem.rvalid;
    m_rdata   <= mem.rdata;
    m_rresp   <= mem.rresp;
    m_rlast   <= mem.rlast;
    m_awready <= mem.awready;
    m_wready  <= mem.wready;
    m_bvalid  <= mem.bvalid;
    m_bresp   <= mem.bresp;
  end


  // Payload must hold while valid waits, and no burst may start while stop is high
  always @(posedge clk) begin
    if (rst_n) begin
      if (arvalid_q && !arready_q && !(m_arvalid && m_araddr == araddr_q && m_arlen == arlen_q)) begin
        check(0, "AR dropped or changed before ready");
      end
      if (awvalid_q && !awready_q && !(m_awvalid && m_awaddr == awaddr_q && m_awlen == awlen_q)) begin
        check(0, "AW dropped or changed before ready");
      end
      if (wvalid_q && !wready_q && !(m_wvalid && m_wdata == wdata_q && m_wstrb == wstrb_q && m_wlast == wlast_q)) begin
        check(0, "W dropped or changed before ready");
      end
      if (m_arvalid && !(arvalid_q && !arready_q) && stop_q)
        check(0, "new read burst while stopped");
      if (m_awvalid && !(awvalid_q && !awready_q) && stop_q)
        check(0, "new write burst while stopped");
      if (idle && !mem.quiet()) check(0, "idle with bus transactions outstanding");
      if (idle && (m_arvalid || m_awvalid || m_wvalid)) check(0, "idle with a valid raised");
    end
    arvalid_q <= m_arvalid && rst_n;
    awvalid_q <= m_awvalid && rst_n;
    wvalid_q  <= m_wvalid && rst_n;
    arready_q <= m_arready;
    awready_q <= m_awready;
    wready_q  <= m_wready;
    araddr_q  <= m_araddr;
    arlen_q   <= m_arlen;
    awaddr_q  <= m_awaddr;
    awlen_q   <= m_awlen;
    wdata_q   <= m_wdata;
    wstrb_q   <= m_wstrb;
    wlast_q   <= m_wlast;
    stop_q    <= stop;
  end

  // Attributes seen on the ports come from the inputs at load time, so hold them per transfer
  always @(posedge clk) begin
    if (m_arvalid && !(arvalid_q && !arready_q)) begin
      if (m_arcache != arcache || m_arprot != arprot)
        check(0, "AR attributes differ from the inputs");
    end
    if (m_awvalid && !(awvalid_q && !awready_q)) begin
      if (m_awcache != awcache || m_awprot != awprot)
        check(0, "AW attributes differ from the inputs");
    end
  end

  // ---------------------------------------------------------------------------
  // Scratchpad lanes
  logic      [63:0] spad_mem            [SPAD_WORDS_ALL];
  logic      [63:0] spad_exp            [SPAD_WORDS_ALL];
  bit               spad_bad            [int];
  int               spad_ready_pct;
  bit               pipe_valid          [         LANES] [SPAD_RD_LATENCY];
  spad_rsp_t        pipe_rsp            [         LANES] [SPAD_RD_LATENCY];
  logic             req_valid_q         [         LANES];
  logic             req_ready_q         [         LANES];
  spad_req_t        req_q               [         LANES];
  longint           spad_reads;
  bit               poison_seen;
  longint           reads_after_poison;
  longint           spad_partial_writes;
  longint           spad_full_writes;

  // Range checks still to report: an access counts from its handshake for SPAD_CHECK_LATENCY
  // cycles, and for up to spad_check_wait_max more to stand for its wait for a bank
  int spad_check_left = 0;
  int spad_check_wait_max = 8;

  always @(posedge clk) begin
    if (!rst_n) begin
      spad_check_left <= 0;
    end else if ((spad_req_valid & spad_req_ready) != '0) begin
      spad_check_left <= SPAD_CHECK_LATENCY + $urandom_range(0, spad_check_wait_max);
    end else if (spad_check_left > 0) begin
      spad_check_left <= spad_check_left - 1;
    end
  end

  assign spad_pending = (spad_check_left > 0);

  function automatic bit spad_in_range(logic [16:0] word);
    return word[16:4] < 13'(SPAD_ROWS);
  endfunction

  always @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int k = 0; k < SPAD_RD_LATENCY - 1; k++) begin
        pipe_valid[lane][k] = pipe_valid[lane][k+1];
        pipe_rsp[lane][k]   = pipe_rsp[lane][k+1];
      end
      pipe_valid[lane][SPAD_RD_LATENCY-1] = 0;
      if (rst_n && req_valid_q[lane] && !req_ready_q[lane] &&
          !(spad_req_valid[lane] && spad_req[lane] == req_q[lane])) begin
        check(0, $sformatf("lane %0d request dropped or changed before ready", lane));
      end
      if (rst_n && spad_req_valid[lane] && spad_req_ready[lane]) begin
        if (spad_req[lane].addr[1:0] != 2'(lane)) check(0, "word on the wrong lane");
        if (spad_req[lane].write) begin
          if (spad_req[lane].mask == 8'hFF) spad_full_writes++;
          else spad_partial_writes++;
          if (spad_req[lane].mask == 0) check(0, "scratchpad write with an empty mask");
          if (spad_in_range(spad_req[lane].addr)) begin
            for (int i = 0; i < 8; i++) begin
              if (spad_req[lane].mask[i])
                spad_mem[spad_req[lane].addr][8*i+:8] = spad_req[lane].wdata[8*i+:8];
            end
          end
        end else begin
          spad_reads++;
          if (poison_seen) reads_after_poison++;
          if (!spad_in_range(spad_req[lane].addr) || spad_bad.exists(int'(spad_req[lane].addr)))
            poison_seen = 1;
          pipe_valid[lane][SPAD_RD_LATENCY-1] = 1;
          if (!spad_in_range(spad_req[lane].addr)) begin
            pipe_rsp[lane][SPAD_RD_LATENCY-1].poison = 1;
            pipe_rsp[lane][SPAD_RD_LATENCY-1].rdata  = '0;
          end else if (spad_bad.exists(int'(spad_req[lane].addr))) begin
            pipe_rsp[lane][SPAD_RD_LATENCY-1].poison = 1;
            pipe_rsp[lane][SPAD_RD_LATENCY-1].rdata  = {$urandom, $urandom};
          end else begin
            pipe_rsp[lane][SPAD_RD_LATENCY-1].poison = 0;
            pipe_rsp[lane][SPAD_RD_LATENCY-1].rdata  = spad_mem[spad_req[lane].addr];
          end
          pipe_rsp[lane][SPAD_RD_LATENCY-1].parity = '0;
        end
      end
      if (!rst_n) begin
        for (int k = 0; k < SPAD_RD_LATENCY; k++) pipe_valid[lane][k] = 0;
      end
      spad_rsp_valid[lane] <= pipe_valid[lane][0];
      spad_rsp[lane]       <= pipe_rsp[lane][0];
      spad_req_ready[lane] <= rst_n && ($urandom_range(99) < spad_ready_pct);
      req_valid_q[lane]    <= spad_req_valid[lane] && rst_n;
      req_ready_q[lane]    <= spad_req_ready[lane];
      req_q[lane]          <= spad_req[lane];
    end
  end

  // ---------------------------------------------------------------------------
  // Reference model of one transfer
  function automatic logic [7:0] mem_exp_byte(logic [39:0] addr);
    logic [255:0] beat;
    beat = mem_exp.exists(addr[39:5]) ? mem_exp[addr[39:5]] : axi_mem::hash(addr[39:5]);
    return beat[8*addr[4:0]+:8];
  endfunction

  function automatic void mem_exp_set(logic [39:0] addr, logic [7:0] value);
    logic [255:0] beat;
    beat = mem_exp.exists(addr[39:5]) ? mem_exp[addr[39:5]] : axi_mem::hash(addr[39:5]);
    beat[8*addr[4:0]+:8] = value;
    mem_exp[addr[39:5]] = beat;
  endfunction

  function automatic logic [39:0] run_mem(xfer_t x, int i1, int i2);
    return x.mem_addr + 40'(i1) * 40'(x.mem_stride1) + 40'(i2) * 40'(x.mem_stride2);
  endfunction

  function automatic logic [19:0] run_spad(xfer_t x, int i1, int i2);
    return x.spad_addr + 20'(i1) * x.spad_stride1 + 20'(i2) * x.spad_stride2;
  endfunction

  function automatic void model_apply(xfer_t x);
    logic [39:0] m;
    logic [19:0] s;
    for (int i2 = 0; i2 < int'(x.count2); i2++) begin
      for (int i1 = 0; i1 < int'(x.count1); i1++) begin
        m = run_mem(x, i1, i2);
        s = run_spad(x, i1, i2);
        for (int b = 0; b < int'(x.run_bytes); b++) begin
          if (x.store) begin
            mem_exp_set(m + 40'(b), spad_exp[17'((s+20'(b))>>3)][8*((s+20'(b))&7)+:8]);
          end else if (spad_in_range(17'((s + 20'(b)) >> 3))) begin
            spad_exp[17'((s+20'(b))>>3)][8*((s+20'(b))&7)+:8] = mem_exp_byte(m + 40'(b));
          end
        end
      end
    end
  endfunction

  // Count the words of a load that only part of a run covers
  function automatic longint model_partials(xfer_t x);
    logic [19:0] s;
    logic [19:0] e;
    longint n;
    n = 0;
    for (int i2 = 0; i2 < int'(x.count2); i2++) begin
      for (int i1 = 0; i1 < int'(x.count1); i1++) begin
        s = run_spad(x, i1, i2);
        e = s + x.run_bytes - 20'd1;
        if (s[19:3] == e[19:3]) begin
          if ((s[2:0] != 0 || e[2:0] != 7) && spad_in_range(s[19:3])) n++;
        end else begin
          if (s[2:0] != 0 && spad_in_range(s[19:3])) n++;
          if (e[2:0] != 7 && spad_in_range(e[19:3])) n++;
        end
      end
    end
    return n;
  endfunction

  // First poisoned or out-of-range word of a store in stream order
  function automatic bit model_poison(xfer_t x, output logic [19:0] addr);
    logic [19:0] s;
    logic [16:0] w;
    logic [16:0] w_last;
    for (int i2 = 0; i2 < int'(x.count2); i2++) begin
      for (int i1 = 0; i1 < int'(x.count1); i1++) begin
        s      = run_spad(x, i1, i2);
        w_last = 17'((s + x.run_bytes - 20'd1) >> 3);
        w      = s[19:3];
        forever begin
          if (spad_bad.exists(int'(w)) || !spad_in_range(w)) begin
            addr = {w, 3'b000};
            return 1;
          end
          if (w == w_last) break;
          w = w + 1'b1;
        end
      end
    end
    return 0;
  endfunction

  // Compare or adopt the destination of a transfer, with a margin on each side
  function automatic void compare_dest(xfer_t x, bit adopt, string name);
    logic [39:0] m;
    logic [19:0] s;
    int bad;
    bad = 0;
    for (int i2 = 0; i2 < int'(x.count2); i2++) begin
      for (int i1 = 0; i1 < int'(x.count1); i1++) begin
        m = run_mem(x, i1, i2);
        s = run_spad(x, i1, i2);
        if (x.store) begin
          for (
              logic [34:0] a = m[39:5] - 1; a != 35'((m + 40'(x.run_bytes) + 40'd31) >> 5) + 1; a++
          ) begin
            if (adopt) begin
              if (mem.mem.exists(a)) mem_exp[a] = mem.mem[a];
            end else if (mem.read_beat(
                    a
                ) != (mem_exp.exists(
                    a
                ) ? mem_exp[a] : axi_mem::hash(
                    a
                ))) begin
              if (bad < 4)
                $display(
                    "  %s: memory beat %h is %h, expected %h",
                    name,
                    {
                      a, 5'd0
                    },
                    mem.read_beat(
                        a
                    ),
                    mem_exp.exists(
                        a
                    ) ? mem_exp[a] : axi_mem::hash(
                        a
                    )
                );
              bad++;
            end
          end
        end else begin
          for (
              logic [16:0] w = s[19:3] - 1; w != 17'((s + x.run_bytes + 20'd7) >> 3) + 1; w++
          ) begin
            if (adopt) begin
              spad_exp[w] = spad_mem[w];
            end else if (spad_mem[w] !== spad_exp[w]) begin
              if (bad < 4)
                $display(
                    "  %s: scratchpad word %h is %h, expected %h",
                    name,
                    {
                      w, 3'd0
                    },
                    spad_mem[w],
                    spad_exp[w]
                );
              bad++;
            end
          end
        end
      end
    end
    if (!adopt) check(bad == 0, $sformatf("%s: destination contents (%0d mismatches)", name, bad));
  endfunction

  // ---------------------------------------------------------------------------
  // Descriptor fetches, run in the background and checked beat by beat
  bit          fetch_enable;
  int          fetch_count;
  int          fetch_beats_left;
  logic [39:0] fetch_next_addr;
  bit          fetch_at_release;

  always @(posedge clk) begin
    if (!rst_n) begin
      if (!fetch_at_release) fetch_valid <= 0;
      fetch_beats_left = 0;
    end else begin
      fetch_at_release = 0;
      if (fetch_valid && fetch_ready) begin
        fetch_valid <= 0;
        fetch_beats_left = int'(fetch.beats_m1) + 1;
        fetch_next_addr  = fetch.addr;
      end
      if (fetch_beat_valid) begin
        logic [255:0] want;
        logic [  1:0] resp;
        want = mem.read_beat(fetch_next_addr[39:5]);
        resp = mem.fetch_resp.exists(fetch_next_addr[39:5]) ?
            mem.fetch_resp[fetch_next_addr[39:5]] : 2'b00;
        if (fetch_beats_left == 0) begin
          check(0, "descriptor beat with no fetch open");
        end else begin
          check(fetch_beat == want, $sformatf("descriptor beat at %h", fetch_next_addr));
          check(fetch_beat_error == (resp != 0), $sformatf(
                "descriptor beat error flag at %h", fetch_next_addr));
          check(fetch_beat_last == (fetch_beats_left == 1), "descriptor last flag");
          fetch_beats_left--;
          fetch_next_addr += 40'd32;
          if (fetch_beats_left == 0) fetch_count++;
        end
      end
      if (fetch_enable && !fetch_valid && fetch_beats_left == 0 && !(fetch_valid && fetch_ready) &&
          $urandom_range(
              99
          ) < 20) begin
        fetch_valid <= 1;
        fetch.addr <= FETCH_BASE | {20'($urandom), $urandom_range(
            127, 0
        ) == 0 ? 7'h7F : 7'($urandom), 5'd0};
        fetch.beats_m1 <= 4'($urandom);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Transfer driver
  longint xfer_cycles;
  longint xfer_start;
  longint data_first;
  longint data_last;
  longint data_beats;
  bit     xfer_open;

  // Count data beats, descriptor beats included, and flag a completion with no transfer open
  always @(posedge clk) begin
    if (rst_n && ((m_rvalid && m_rready) || (m_wvalid && m_wready))) begin
      if (data_beats == 0) data_first = cycle;
      data_last = cycle;
      data_beats++;
    end
    if (rst_n && xfer_done) begin
      check(xfer_open, "completion with no transfer open");
      check(!spad_pending, "completion with a range check pending");
      xfer_open = 0;
    end
    if (rst_n && xfer_valid && xfer_ready) xfer_open = 1;
    if (!rst_n) xfer_open = 0;
  end

  task automatic send_xfer(xfer_t x);
    xfer       <= x;
    xfer_valid <= 1;
    do @(posedge clk); while (!(xfer_ready && rst_n));
    xfer_start = cycle;
    xfer_valid <= 0;
  endtask

  task automatic wait_done(output xfer_result_t result, output bit timed_out);
    longint start;
    start     = cycle;
    timed_out = 0;
    do begin
      @(posedge clk);
      if (cycle - start > XFER_TIMEOUT) begin
        timed_out = 1;
        break;
      end
    end while (!xfer_done);
    result      = xfer_result;
    xfer_cycles = cycle - xfer_start;
  endtask

  // Run one transfer against the model and check its outcome
  task automatic run_xfer(xfer_t x, string name);
    xfer_result_t        result;
    bit                  timed_out;
    bit                  want_poison;
    logic         [19:0] poison_addr;
    longint              partials;
    want_poison = x.store ? model_poison(x, poison_addr) : 0;
    mem.clear_error();
    partials = spad_partial_writes;
    poison_seen = 0;
    reads_after_poison = 0;
    send_xfer(x);
    wait_done(result, timed_out);
    check(!timed_out, $sformatf("%s: finished", name));
    if (timed_out) return;
    check(mem.writes_quiet() && mem.xfer_reads_quiet(), $sformatf("%s: bus quiet at done", name));
    if (mem.err_seen) begin
      check(
          result.error && !result.poison && result.resp == mem.err_resp && result.addr == mem.err_addr,
          $sformatf(
          "%s: bus error result %p, expected %h resp %0d", name, result, mem.err_addr, mem.err_resp
          ));
      compare_dest(x, 1, name);
    end else if (want_poison) begin
      check(!result.error && result.poison && result.addr == 40'(poison_addr), $sformatf(
            "%s: poison result %p, expected %h", name, result, poison_addr));
      check(reads_after_poison <= 100, $sformatf(
            "%s: %0d reads after the poisoned word", name, reads_after_poison));
      compare_dest(x, 1, name);
    end else begin
      check(result == '0, $sformatf("%s: clean result %p", name, result));
      if (!x.store) begin
        check(spad_partial_writes - partials == model_partials(x), $sformatf(
              "%s: %0d partial word writes, expected %0d",
              name,
              spad_partial_writes - partials,
              model_partials(
                  x
              )
              ));
      end
      model_apply(x);
      compare_dest(x, 0, name);
    end
  endtask

  // Draw a random transfer whose runs do not overlap on either side
  function automatic xfer_t random_xfer(bit store, int max_run);
    xfer_t x;
    int    pick;
    int    footprint1;
    int    footprint2;
    x       = '0;
    x.store = store;
    pick    = $urandom_range(9);
    if (pick < 3) x.run_bytes = 20'($urandom_range(64, 1));
    else if (pick < 8) x.run_bytes = 20'($urandom_range(max_run, 1));
    else x.run_bytes = 20'($urandom_range(max_run, max_run / 2));
    x.count1 = 16'($urandom_range(3) == 0 ? 1 : $urandom_range(5, 1));
    x.count2 = 16'($urandom_range(2) == 0 ? 1 : $urandom_range(3, 1));
    if (int'(x.run_bytes) * int'(x.count1) * int'(x.count2) > 48 * 1024) begin
      x.count1 = 1;
      x.count2 = 16'($urandom_range(2, 1));
    end
    x.mem_stride1  = int'(x.run_bytes) + int'($urandom_range(100));
    x.spad_stride1 = 20'(int'(x.run_bytes) + $urandom_range(100));
    footprint1     = int'(x.mem_stride1) * int'(x.count1);
    footprint2     = int'(x.spad_stride1) * int'(x.count1);
    x.mem_stride2  = footprint1 + int'($urandom_range(200));
    x.spad_stride2 = 20'(footprint2 + $urandom_range(200));
    if ($urandom_range(7) == 0) x.mem_addr = 40'hFF_FFFF_F000 + 40'($urandom_range(4095));
    else x.mem_addr = {8'($urandom_range(127)), $urandom};
    x.spad_addr = 20'($urandom_range(SPAD_BYTES - 1 - int'(x.spad_stride2) * int'(x.count2)));
    return x;
  endfunction

  // ---------------------------------------------------------------------------
  // Phases
  task automatic do_reset(int cycles, bit fetch_first);
    rst_n <= 0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1;
    // Present a descriptor fetch in the first cycle after reset
    if (fetch_first) begin
      fetch_at_release = 1;
      fetch_valid    <= 1;
      fetch.addr     <= FETCH_BASE | 40'h0000_0FE0;
      fetch.beats_m1 <= 4'd3;
    end
  endtask

  task automatic set_traffic(int ready_pct, int valid_pct, int lat_min, int lat_max, int spad_pct);
    mem.ready_pct  = ready_pct;
    mem.valid_pct  = valid_pct;
    mem.lat_min    = lat_min;
    mem.lat_max    = lat_max;
    mem.stall_max  = 0;
    mem.aw_after_w = 0;
    spad_ready_pct = spad_pct;
  endtask

  task automatic wait_idle(string name);
    int n;
    n = 0;
    while (!(idle && xfer_ready && fetch_beats_left == 0 && !fetch_valid) && n < 20000) begin
      @(posedge clk);
      n++;
    end
    check(n < 20000, $sformatf("%s: idle", name));
  endtask

  task automatic phase_directed();
    xfer_t x;
    $display("[%0d] directed aligned and unaligned transfers", cycle);
    set_traffic(100, 100, 0, 0, 100);
    x = '0;
    x.mem_addr = 40'h00_1000_0000;
    x.spad_addr = 20'h01000;
    x.run_bytes = 20'd4096;
    x.count1 = 1;
    x.count2 = 1;
    run_xfer(x, "load 4 KiB aligned");
    x.store = 1;
    x.mem_addr = 40'h00_2000_0000;
    run_xfer(x, "store 4 KiB aligned");
    x.store = 0;
    x.mem_addr = 40'h00_1000_0003;
    x.spad_addr = 20'h02005;
    x.run_bytes = 20'd1;
    run_xfer(x, "load 1 byte");
    x.store = 1;
    x.mem_addr = 40'h00_3000_001F;
    run_xfer(x, "store 1 byte");
    x.store = 0;
    x.mem_addr = 40'h00_1000_0FF7;
    x.spad_addr = 20'h0301D;
    x.run_bytes = 20'd700;
    x.count1 = 3;
    x.count2 = 2;
    x.mem_stride1 = 32'd1000;
    x.mem_stride2 = 32'd5000;
    x.spad_stride1 = 20'd800;
    x.spad_stride2 = 20'd3000;
    run_xfer(x, "load 3-D across 4 KiB");
    x.store = 1;
    x.mem_addr = 40'hFF_FFFF_FF05;
    run_xfer(x, "store 3-D across the top of memory");
  endtask

  task automatic phase_throughput();
    xfer_t  x;
    longint beats;
    $display("[%0d] throughput with no latency or backpressure", cycle);
    set_traffic(100, 100, 0, 0, 100);
    x = '0;
    x.mem_addr = 40'h00_4000_0000;
    x.spad_addr = 20'h10000;
    x.run_bytes = 20'd65536;
    x.count1 = 1;
    x.count2 = 1;
    beats = 65536 / 32;
    data_beats = 0;
    run_xfer(x, "long aligned load");
    $display("  load: %0d R beats from first to last in %0d cycles, %0.3f beats per cycle",
             data_beats, data_last - data_first + 1,
             real'(data_beats) / real'(data_last - data_first + 1));
    $display("  load: %0d beats in %0d cycles from accept to done, %0.3f beats per cycle", beats,
             xfer_cycles, real'(beats) / real'(xfer_cycles));
    check(real'(beats) / real'(xfer_cycles) > 0.95, "load sustains one beat per cycle");
    x.store = 1;
    x.mem_addr = 40'h00_5000_0000;
    data_beats = 0;
    run_xfer(x, "long aligned store");
    $display("  store: %0d W beats from first to last in %0d cycles, %0.3f beats per cycle",
             data_beats, data_last - data_first + 1,
             real'(data_beats) / real'(data_last - data_first + 1));
    check(data_beats == beats && data_last - data_first + 1 == beats,
          "store streams W without a gap");
    $display("  store: %0d beats in %0d cycles from accept to done, %0.3f beats per cycle", beats,
             xfer_cycles, real'(beats) / real'(xfer_cycles));
    check(real'(beats) / real'(xfer_cycles) > 0.95, "store sustains one beat per cycle");
  endtask

  task automatic phase_alignment();
    xfer_t x;
    $display("[%0d] every memory and scratchpad byte offset", cycle);
    set_traffic(100, 100, 0, 0, 100);
    for (int mem_off = 0; mem_off < 32; mem_off++) begin
      for (int spad_off = 0; spad_off < 32; spad_off++) begin
        x = '0;
        x.store = 1'((mem_off + spad_off) % 2);
        x.mem_addr = {8'h01, 7'($urandom), 20'($urandom_range(255)), 5'(mem_off)};
        x.spad_addr = {3'b010, 12'($urandom_range(4095)), 5'(spad_off)};
        x.run_bytes = 20'($urandom_range(100, 1));
        x.count1 = 2;
        x.count2 = 1;
        x.mem_stride1 = 32 * int'($urandom_range(8, 4));
        x.spad_stride1 = 20'(32 * $urandom_range(8, 4));
        run_xfer(x, $sformatf("offsets %0d %0d run %0d", mem_off, spad_off, x.run_bytes));
      end
    end
  endtask

  task automatic phase_random(int n, int err_pct, bit fetches);
    xfer_t x;
    $display("[%0d] %0d random transfers, error rate %0d%%, fetches %0d", cycle, n, err_pct,
             fetches);
    fetch_enable = fetches;
    for (int i = 0; i < n; i++) begin
      case ($urandom_range(
          4
      ))
        0: set_traffic(100, 100, 0, 0, 100);
        1: set_traffic(70, 70, 0, 10, 70);
        2: set_traffic(40, 50, 2, 40, 40);
        3: begin
          // Stall the ready signals for stretches, so bursts wait in the address queues
          set_traffic(70, 90, 0, 10, 90);
          mem.stall_max = 16;
        end
        default: set_traffic(90, 90, 20, 60, 90);
      endcase
      mem.rd_err_pct = ($urandom_range(3) == 0) ? err_pct : 0;
      mem.wr_err_pct = mem.rd_err_pct;
      x = random_xfer(1'($urandom_range(1)), ($urandom_range(3) == 0) ? 6000 : 300);
      run_xfer(x, $sformatf(
               "random %0d %s run %0d x %0d x %0d mem %h spad %h",
               i,
               x.store ? "store" : "load",
               x.run_bytes,
               x.count1,
               x.count2,
               x.mem_addr,
               x.spad_addr
               ));
    end
    mem.rd_err_pct = 0;
    mem.wr_err_pct = 0;
    fetch_enable   = 0;
    wait_idle("random");
  endtask

  task automatic phase_queue_stalls();
    xfer_t x;
    $display("[%0d] long ready stalls with errors, bursts waiting in the address queues", cycle);
    for (int i = 0; i < 24; i++) begin
      set_traffic(20, 100, 0, 0, 90);
      mem.stall_max = 64;
      mem.rd_err_pct = (i % 4 < 2) ? 0 : 40;
      mem.wr_err_pct = mem.rd_err_pct;
      x = random_xfer(1'(i % 2), 6000);
      x.run_bytes = (i % 3 == 0) ? 20'd2048 : 20'($urandom_range(160, 32));
      x.count1 = (i % 3 == 0) ? 16'd4 : 16'd24;
      x.count2 = 1;
      x.mem_stride1 = 32'd2048;
      x.spad_stride1 = 20'd2048;
      x.spad_addr = 20'h20000 + 20'($urandom_range(255));
      run_xfer(x, $sformatf("queue stall %0d", i));
    end
    mem.rd_err_pct = 0;
    mem.wr_err_pct = 0;
  endtask

  task automatic phase_address_after_data();
    $display("[%0d] stores to a slave that takes each write address after its first W beat", cycle);
    for (int i = 0; i < 6; i++) begin
      set_traffic(80, 80, 0, 10, 90);
      mem.aw_after_w = 1;
      run_xfer(random_xfer(1, 3000), $sformatf("address after data %0d", i));
    end
    set_traffic(100, 100, 0, 0, 100);
  endtask

  task automatic phase_fetch_errors();
    $display("[%0d] descriptor fetches with errors", cycle);
    set_traffic(60, 60, 0, 20, 100);
    mem.rd_err_pct = 30;
    fetch_enable   = 1;
    repeat (3000) @(posedge clk);
    fetch_enable = 0;
    wait_idle("fetch errors");
    mem.rd_err_pct = 0;
  endtask

  task automatic phase_poison();
    xfer_t x;
    $display("[%0d] poisoned words during stores", cycle);
    for (int i = 0; i < 12; i++) begin
      set_traffic(80, 80, 0, 20, 60);
      x = random_xfer(1, 2000);
      if (i % 3 == 0) begin
        x.run_bytes = 20'd6000;
        x.count1 = 2;
        x.count2 = 1;
        x.mem_stride1 = 32'd6100;
        x.spad_stride1 = 20'd6100;
        x.spad_addr = 20'h20000 + 20'($urandom_range(63));
      end
      spad_bad.delete();
      for (int k = 0; k < 3; k++) begin
        spad_bad[int'(17'((x.spad_addr+20'($urandom_range(int'(x.spad_stride2)*int'(x.count2))))>>
                          3))] = 1;
      end
      if (i % 3 == 0) spad_bad[int'(17'((x.spad_addr+20'd500)>>3))] = 1;
      run_xfer(x, $sformatf("poison %0d", i));
    end
    spad_bad.delete();
    x = '0;
    x.store = 1;
    x.mem_addr = 40'h00_0600_0000;
    x.spad_addr = 20'hBFF00;
    x.run_bytes = 20'd512;
    x.count1 = 1;
    x.count2 = 1;
    run_xfer(x, "store reading past the scratchpad");
  endtask

  task automatic phase_stop();
    xfer_t x;
    bit    saw_idle;
    $display("[%0d] stop in mid-transfer, then resume", cycle);
    for (int i = 0; i < 12; i++) begin
      if (i < 8) begin
        set_traffic(80, 80, 0, 30, 80);
      end else begin
        set_traffic(30, 80, 0, 30, 80);
        mem.stall_max = 32;
      end
      x = random_xfer(1'(i % 2), 6000);
      x.run_bytes = 20'd4000;
      x.count1 = 12;
      x.count2 = 1;
      x.mem_stride1 = 32'd4100;
      x.spad_stride1 = 20'd4100;
      x.spad_addr = 20'h10000 + 20'($urandom_range(255));
      x.mem_stride2 = 32'd0;
      x.spad_stride2 = 20'd0;
      fork
        run_xfer(x, $sformatf("stop %0d", i));
        begin
          repeat ($urandom_range(200, 20)) @(posedge clk);
          stop <= 1;
          saw_idle = 0;
          for (int n = 0; n < 4000 && !(saw_idle && n > 300); n++) begin
            @(posedge clk);
            if (idle) saw_idle = 1;
          end
          check(saw_idle, $sformatf("stop %0d: idle while stopped", i));
          stop <= 0;
        end
      join
    end
  endtask

  task automatic phase_stop_reset();
    xfer_t x;
    int    n;
    $display("[%0d] stop, wait for idle, then reset with the memory left running", cycle);
    for (int i = 0; i < 4; i++) begin
      set_traffic(70, 70, 0, 40, 80);
      fetch_enable = 1;
      x = random_xfer(1'(i % 2), 6000);
      x.run_bytes = 20'd5000;
      x.count1 = 6;
      x.count2 = 1;
      x.mem_stride1 = 32'd5100;
      x.spad_stride1 = 20'd5100;
      x.spad_addr = 20'h30000 + 20'($urandom_range(255));
      send_xfer(x);
      repeat ($urandom_range(300, 10)) @(posedge clk);
      stop <= 1;
      fetch_enable = 0;
      n = 0;
      do begin
        @(posedge clk);
        n++;
      end while (!idle && n < 4000);
      check(idle, $sformatf("stop and reset %0d: idle", i));
      mem_keeps_state = 1;
      stop <= 0;
      do_reset(2, 0);
      @(posedge clk);
      mem_keeps_state = 0;
      compare_dest(x, 1, "stop and reset");
      run_xfer(random_xfer(!x.store, 3000), $sformatf("after stop and reset %0d", i));
    end
    wait_idle("stop and reset");
  endtask

  task automatic phase_reset();
    xfer_t x;
    xfer_t first;
    $display("[%0d] reset in mid-burst with the memory reset alongside", cycle);
    for (int i = 0; i < 6; i++) begin
      set_traffic(80, 80, 0, 20, 80);
      fetch_enable = 1;
      x = random_xfer(1'(i % 2), 6000);
      x.run_bytes = 20'd3000;
      mem.clear_error();
      send_xfer(x);
      repeat ($urandom_range(300, 5)) @(posedge clk);
      while (!(m_rvalid || m_wvalid)) @(posedge clk);
      fetch_enable = 0;
      do_reset($urandom_range(4, 1), 1);
      compare_dest(x, 1, "reset");
      // Present a transfer in the first cycle after reset
      first = random_xfer(!x.store, 500);
      run_xfer(first, $sformatf("first after reset %0d", i));
    end
    wait_idle("reset");
  endtask

  initial begin
    mem = new();
    mem.fetch_region = FETCH_BASE[39:32];
    cycle = 0;
    passed = 0;
    failed = 0;
    rst_n = 0;
    stop = 0;
    xfer_valid = 0;
    xfer = '0;
    fetch_valid = 0;
    fetch = '0;
    fetch_enable = 0;
    fetch_at_release = 0;
    mem_keeps_state = 0;
    arcache = 4'h3;
    awcache = 4'h7;
    arprot = 3'h2;
    awprot = 3'h1;
    spad_ready_pct = 100;
    for (int w = 0; w < SPAD_WORDS_ALL; w++) begin
      spad_mem[w] = {$urandom, $urandom};
      spad_exp[w] = spad_mem[w];
    end
    repeat (4) @(posedge clk);
    rst_n <= 1;
    @(posedge clk);

    phase_directed();
    phase_throughput();
    phase_alignment();
    phase_random(120, 0, 1);
    phase_random(60, 40, 1);
    phase_queue_stalls();
    phase_address_after_data();
    phase_fetch_errors();
    phase_poison();
    phase_stop();
    phase_stop_reset();
    phase_reset();
    arcache = 4'hA;
    awprot  = 3'h5;
    phase_random(20, 10, 1);

    check(mem.errors == 0, "memory model protocol checks");
    check(mem.max_rd_out == AXI_MAX_RD_OUT, "read bursts reached the outstanding limit");
    check(mem.max_wr_out == AXI_MAX_WR_OUT, "write bursts reached the outstanding limit");
    $display("[%0d] fetches %0d, reads outstanding peak %0d, writes outstanding peak %0d", cycle,
             fetch_count, mem.max_rd_out, mem.max_wr_out);
    $display("[%0d] scratchpad reads %0d, full writes %0d, partial writes %0d", cycle, spad_reads,
             spad_full_writes, spad_partial_writes);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
