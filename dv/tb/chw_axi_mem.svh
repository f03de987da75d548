// AXI4 memory model with protocol checks

class chw_axi_mem;
  virtual chw_axi_if vif;
  virtual chw_sys_if sys;
  chw_mem_image mem;

  // Timing knobs, in percent and cycles
  int ar_ready_pct = 70;
  int aw_ready_pct = 70;
  int w_ready_pct = 70;
  int r_valid_pct = 80;
  int b_valid_pct = 80;
  int lat_min = 2;
  int lat_max = 40;

  // Error injection rules: reads fail on the beats inside a rule, writes on
  // the whole burst
  chw_err_rule rules[$];

  typedef struct {
    bit [39:0] addr;
    int beats;
    longint unsigned due;
    bit [1:0] resp;
  } burst_t;

  burst_t rd_q[$];
  burst_t aw_q[$];
  burst_t b_q[$];
  bit [255:0] w_data[$];
  bit [31:0] w_strb[$];
  bit w_last[$];
  int rd_beat;
  int rd_outstanding;
  int wr_outstanding;
  int max_rd_seen;
  int max_wr_seen;

  // First failing burst, for the completion check
  bit err_seen;
  bit [39:0] err_addr;
  bit [1:0] err_resp;
  int err_count;

  // Traffic counters
  longint unsigned rd_bursts;
  longint unsigned wr_bursts;
  longint unsigned first_ar_cycle;
  bit ar_seen;

  function new(virtual chw_axi_if vif, virtual chw_sys_if sys);
    this.vif = vif;
    this.sys = sys;
    mem = new();
  endfunction

  // Set a timing profile by name
  function void profile(string name);
    case (name)
      "fast": begin
        ar_ready_pct = 100;
        aw_ready_pct = 100;
        w_ready_pct = 100;
        r_valid_pct = 100;
        b_valid_pct = 100;
        lat_min = 1;
        lat_max = 4;
      end
      "slow": begin
        ar_ready_pct = 30;
        aw_ready_pct = 30;
        w_ready_pct = 40;
        r_valid_pct = 50;
        b_valid_pct = 40;
        lat_min = 20;
        lat_max = 200;
      end
      default: begin
        ar_ready_pct = 70;
        aw_ready_pct = 70;
        w_ready_pct = 70;
        r_valid_pct = 80;
        b_valid_pct = 80;
        lat_min = 2;
        lat_max = 40;
      end
    endcase
  endfunction

  function void clear_errors();
    rules.delete();
    err_seen  = 0;
    err_count = 0;
  endfunction

  function bit busy();
    return rd_q.size() != 0 || aw_q.size() != 0 || b_q.size() != 0 || w_data.size() != 0;
  endfunction

  // Drop every transaction, as at a reset of the interconnect
  function void reset_state();
    rd_q.delete();
    aw_q.delete();
    b_q.delete();
    w_data.delete();
    w_strb.delete();
    w_last.delete();
    rd_beat = 0;
    rd_outstanding = 0;
    wr_outstanding = 0;
    vif.arready <= 1'b0;
    vif.awready <= 1'b0;
    vif.wready <= 1'b0;
    vif.rvalid <= 1'b0;
    vif.bvalid <= 1'b0;
    vif.rlast <= 1'b0;
    vif.rid <= '0;
    vif.bid <= '0;
    vif.rresp <= '0;
    vif.bresp <= '0;
    vif.rdata <= '0;
  endfunction

  function bit [1:0] match_error(bit write, bit [39:0] addr, int beats);
    foreach (rules[i])
    if (rules[i].write == write && rules[i].overlaps(addr, addr + 40'(beats * 32)))
      return rules[i].resp;
    return 2'b00;
  endfunction

  function void note_error(bit [39:0] addr, bit [1:0] resp);
    err_count++;
    if (err_seen) return;
    err_seen = 1;
    err_addr = addr;
    err_resp = resp;
  endfunction

  function void check_addr(string ch, bit [39:0] addr, bit [7:0] len, bit [2:0] size,
                           bit [1:0] burst, bit [3:0] id);
    chw_log::expect_true(burst == 2'b01, $sformatf(
                         "AXI %s burst type %0d is not INCR at 0x%010h", ch, burst, addr));
    chw_log::expect_true(size == 3'd5, $sformatf(
                         "AXI %s size %0d is not 32 bytes at 0x%010h", ch, size, addr));
    chw_log::expect_true(len <= 8'd15, $sformatf(
                         "AXI %s length %0d beats exceeds 16 at 0x%010h", ch, len + 1, addr));
    chw_log::expect_true(addr[4:0] == 5'd0, $sformatf(
                         "AXI %s address 0x%010h is not 32-byte aligned", ch, addr));
    chw_log::expect_true(id == 4'd0, $sformatf("AXI %s id %0d is not 0", ch, id));
    chw_log::expect_true(addr[39:12] == (addr + 40'(32 * (len + 1)) - 40'd1) >> 12, $sformatf(
                         "AXI %s burst at 0x%010h of %0d beats crosses 4 KiB", ch, addr, len + 1));
  endfunction

  function bit chance(int pct);
    return $urandom_range(0, 99) < pct;
  endfunction

  // Match buffered W beats to the oldest AW
  function void retire_writes();
    while (aw_q.size() != 0) begin
      int n;
      burst_t aw;
      n = -1;
      foreach (w_last[i])
      if (w_last[i]) begin
        n = i + 1;
        break;
      end
      if (n < 0) begin
        if (w_data.size() > aw_q[0].beats)
          chw_log::expect_true(
              0, $sformatf(
              "AXI W burst to 0x%010h has no WLAST on beat %0d", aw_q[0].addr, aw_q[0].beats));
        return;
      end
      aw = aw_q.pop_front();
      chw_log::expect_true(
          n == aw.beats, $sformatf(
          "AXI W burst to 0x%010h has WLAST on beat %0d of %0d", aw.addr, n, aw.beats));
      for (int i = 0; i < n; i++) begin
        if (aw.resp == 2'b00 && i < aw.beats)
          mem.put_line(aw.addr[39:5] + 35'(i), w_data[0], w_strb[0]);
        void'(w_data.pop_front());
        void'(w_strb.pop_front());
        void'(w_last.pop_front());
      end
      aw.due = sys.cycle + longint'($urandom_range(lat_min, lat_max));
      b_q.push_back(aw);
    end
  endfunction

  // Advance one clock edge
  function void step();
    if (!sys.rst_n) begin
      reset_state();
      return;
    end

    // Take read requests
    if (vif.arvalid && vif.arready) begin
      burst_t b;
      check_addr("AR", vif.araddr, vif.arlen, vif.arsize, vif.arburst, vif.arid);
      b.addr  = vif.araddr;
      b.beats = int'(vif.arlen) + 1;
      b.due   = sys.cycle + longint'($urandom_range(lat_min, lat_max));
      rd_q.push_back(b);
      rd_outstanding++;
      rd_bursts++;
      if (!ar_seen) first_ar_cycle = sys.cycle;
      ar_seen = 1;
      if (rd_outstanding > max_rd_seen) max_rd_seen = rd_outstanding;
      chw_log::expect_true(rd_outstanding <= 32, $sformatf(
                           "AXI %0d reads outstanding, limit 32", rd_outstanding));
    end

    // Take write requests and data
    if (vif.awvalid && vif.awready) begin
      burst_t b;
      check_addr("AW", vif.awaddr, vif.awlen, vif.awsize, vif.awburst, vif.awid);
      b.addr  = vif.awaddr;
      b.beats = int'(vif.awlen) + 1;
      b.resp  = match_error(1, b.addr, b.beats);
      aw_q.push_back(b);
      wr_outstanding++;
      wr_bursts++;
      if (wr_outstanding > max_wr_seen) max_wr_seen = wr_outstanding;
      chw_log::expect_true(wr_outstanding <= 8, $sformatf(
                           "AXI %0d writes outstanding, limit 8", wr_outstanding));
    end
    if (vif.wvalid && vif.wready) begin
      w_data.push_back(vif.wdata);
      w_strb.push_back(vif.wstrb);
      w_last.push_back(vif.wlast);
    end
    retire_writes();

    // Finish handshakes of responses
    if (vif.rvalid && vif.rready) begin
      rd_beat++;
      if (rd_beat == rd_q[0].beats) begin
        void'(rd_q.pop_front());
        rd_beat = 0;
        rd_outstanding--;
      end
    end
    if (vif.bvalid && vif.bready) begin
      void'(b_q.pop_front());
      wr_outstanding--;
    end

    // Drive read data
    if (!(vif.rvalid && !vif.rready)) begin
      if (rd_q.size() != 0 && rd_q[0].due <= sys.cycle && chance(r_valid_pct)) begin
        bit [39:0] a;
        a = rd_q[0].addr + 40'(32 * rd_beat);
        vif.rvalid <= 1'b1;
        vif.rdata <= mem.get_line(a[39:5]);
        vif.rresp <= match_error(0, a, 1);
        vif.rlast <= (rd_beat == rd_q[0].beats - 1);
        vif.rid <= '0;
        if (match_error(0, a, 1) != 2'b00) note_error(rd_q[0].addr, match_error(0, a, 1));
      end else begin
        vif.rvalid <= 1'b0;
        vif.rlast  <= 1'b0;
      end
    end

    // Drive write responses
    if (!(vif.bvalid && !vif.bready)) begin
      if (b_q.size() != 0 && b_q[0].due <= sys.cycle && chance(b_valid_pct)) begin
        vif.bvalid <= 1'b1;
        vif.bresp <= b_q[0].resp;
        vif.bid <= '0;
        if (b_q[0].resp != 2'b00) note_error(b_q[0].addr, b_q[0].resp);
      end else vif.bvalid <= 1'b0;
    end

    // Drive ready signals
    vif.arready <= chance(ar_ready_pct);
    vif.awready <= chance(aw_ready_pct);
    vif.wready  <= chance(w_ready_pct);
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      step();
    end
  endtask
endclass
