// AXI4 memory model for the DMA testbench

package tb_axi_mem_pkg;

  typedef struct {
    logic [34:0] addr;
    int          len;
    longint      due;
    int          err_beat;
    logic [1:0]  err_resp;
  } burst_s;

  typedef struct {
    logic [255:0] data;
    logic [31:0]  strb;
    logic         last;
  } wbeat_s;

  typedef struct {
    logic [34:0] addr;
    logic [1:0]  resp;
    longint      due;
  } bresp_s;

  class axi_mem;

    // Storage by beat address, unwritten beats read a hash of the address
    logic   [255:0] mem[logic            [34:0]];

    // Settings
    int             ready_pct                     = 100;
    int             valid_pct                     = 100;
    int             lat_min                       = 0;
    int             lat_max                       = 0;
    int             rd_err_pct                    = 0;
    int             stall_max                     = 0;
    bit             aw_after_w                    = 0;
    int             wr_err_pct                    = 0;
    logic   [  7:0] fetch_region                  = 8'h80;

    // Bursts in flight
    burst_s         ar_q            [$];
    int             r_beat;
    int             ar_stall;
    int             aw_stall;
    int             w_stall;
    burst_s         aw_q            [$];
    wbeat_s         w_q             [$];
    bresp_s         b_q             [$];
    int             rd_out;
    int             wr_out;
    int             max_rd_out;
    int             max_wr_out;
    longint         now;

    // First failing transfer burst since the last clear
    bit             err_seen;
    longint         err_now;
    logic   [ 39:0] err_addr;
    logic   [  1:0] err_resp;

    // Response sent for each descriptor beat
    logic   [  1:0] fetch_resp[logic     [34:0]];

    // Outputs towards the master
    logic           arready;
    logic           rvalid;
    logic   [255:0] rdata;
    logic   [  1:0] rresp;
    logic           rlast;
    logic           awready;
    logic           wready;
    logic           bvalid;
    logic   [  1:0] bresp;

    int             errors;

    function new();
      reset();
    endfunction

    function void reset();
      ar_q.delete();
      aw_q.delete();
      w_q.delete();
      b_q.delete();
      r_beat = 0;
      ar_stall = 0;
      aw_stall = 0;
      w_stall = 0;
      rd_out = 0;
      wr_out = 0;
      arready = 0;
      rvalid = 0;
      rdata = '0;
      rresp = 0;
      rlast = 0;
      awready = 0;
      wready = 0;
      bvalid = 0;
      bresp = 0;
    endfunction

    function void clear_error();
      err_seen = 0;
      err_addr = '0;
      err_resp = '0;
    endfunction

    function void fail(string msg);
      errors++;
      $error("memory model: %s", msg);
    endfunction

    static function logic [255:0] hash(logic [34:0] addr);
      logic [255:0] value;
      logic [ 31:0] x;
      x = addr[31:0] ^ {29'd0, addr[34:32]} * 32'h7FEB_352D;
      for (int i = 0; i < 8; i++) begin
        x = x * 32'h9E37_79B1 + 32'h85EB_CA6B + i;
        x = x ^ (x >> 15);
        value[32*i+:32] = x;
      end
      return value;
    endfunction

    function logic [255:0] read_beat(logic [34:0] addr);
      if (mem.exists(addr)) begin
        return mem[addr];
      end
      return hash(addr);
    endfunction

    function void write_beat(logic [34:0] addr, logic [255:0] data, logic [31:0] strb);
      logic [255:0] value;
      value = read_beat(addr);
      for (int i = 0; i < 32; i++) begin
        if (strb[i]) begin
          value[8*i+:8] = data[8*i+:8];
        end
      end
      mem[addr] = value;
    endfunction

    function bit chance(int pct);
      return ($urandom_range(99) < pct);
    endfunction

    function longint latency();
      return longint'($urandom_range(lat_max, lat_min));
    endfunction

    // Check one address request against the burst rules
    function void check_request(string name, logic [39:0] addr, logic [7:0] len, logic [2:0] size,
                                logic [1:0] burst, logic [3:0] id);
      if (addr[4:0] != 0) fail($sformatf("%s address %h not 32-byte aligned", name, addr));
      if (len > 15) fail($sformatf("%s length %0d over 16 beats", name, len + 1));
      if (size != 3'd5) fail($sformatf("%s size %0d", name, size));
      if (burst != 2'b01) fail($sformatf("%s burst type %0d", name, burst));
      if (id != 0) fail($sformatf("%s id %0d", name, id));
      if (({1'b0, addr[11:0]} + (13'(len) + 13'd1) * 13'd32) > 13'd4096) begin
        fail($sformatf("%s at %h with %0d beats crosses 4 KiB", name, addr, len + 1));
      end
    endfunction

    // Advance one clock edge with the master's outputs sampled before it
    function void step(input logic arvalid, input logic [39:0] araddr, input logic [7:0] arlen,
                       input logic [2:0] arsize, input logic [1:0] arburst, input logic [3:0] arid,
                       input logic rready, input logic awvalid, input logic [39:0] awaddr,
                       input logic [7:0] awlen, input logic [2:0] awsize, input logic [1:0] awburst,
                       input logic [3:0] awid, input logic wvalid, input logic [255:0] wdata,
                       input logic [31:0] wstrb, input logic wlast, input logic bready);
      burst_s b;
      wbeat_s w;
      bresp_s br;

      now++;

      // Address requests
      if (arvalid && arready) begin
        check_request("AR", araddr, arlen, arsize, arburst, arid);
        b.addr     = araddr[39:5];
        b.len      = int'(arlen);
        b.due      = now + latency();
        b.err_beat = chance(rd_err_pct) ? $urandom_range(b.len) : -1;
        b.err_resp = ($urandom_range(1) != 0) ? 2'b10 : 2'b11;
        ar_q.push_back(b);
        rd_out++;
        if (rd_out > max_rd_out) max_rd_out = rd_out;
        if (rd_out > 32) fail("more than 32 reads outstanding");
      end
      if (awvalid && awready) begin
        check_request("AW", awaddr, awlen, awsize, awburst, awid);
        b.addr = awaddr[39:5];
        b.len  = int'(awlen);
        aw_q.push_back(b);
        wr_out++;
        if (wr_out > max_wr_out) max_wr_out = wr_out;
        if (wr_out > 8) fail("more than 8 writes outstanding");
      end

      // Read data
      if (rvalid && rready) begin
        if (ar_q.size() == 0) begin
          fail("R beat with no read outstanding");
        end else begin
          if (ar_q[0].addr[34:27] == fetch_region) begin
            fetch_resp[ar_q[0].addr+35'(r_beat)] = rresp;
          end else if (rresp != 0 && !err_seen) begin
            err_seen = 1;
            err_now  = now;
            err_addr = {ar_q[0].addr, 5'd0};
            err_resp = rresp;
          end
          if (r_beat == ar_q[0].len) begin
            void'(ar_q.pop_front());
            rd_out--;
            r_beat = 0;
          end else begin
            r_beat++;
          end
        end
      end

      // Write data, committed once the whole burst is in
      if (wvalid && wready) begin
        w.data = wdata;
        w.strb = wstrb;
        w.last = wlast;
        w_q.push_back(w);
      end
      while (aw_q.size() > 0 && w_q.size() > aw_q[0].len) begin
        b = aw_q.pop_front();
        for (int i = 0; i <= b.len; i++) begin
          w = w_q.pop_front();
          if (w.last != (i == b.len))
            fail($sformatf("WLAST %0d on beat %0d of %0d", w.last, i, b.len + 1));
          write_beat(b.addr + 35'(i), w.data, w.strb);
        end
        br.addr = b.addr;
        br.resp = chance(wr_err_pct) ? (($urandom_range(1) != 0) ? 2'b10 : 2'b11) : 2'b00;
        br.due  = now + latency();
        b_q.push_back(br);
      end
      if (aw_q.size() == 0 && w_q.size() > 16) fail("W beats far ahead of any write address");

      // Write responses
      if (bvalid && bready) begin
        br = b_q.pop_front();
        wr_out--;
        if (br.resp != 0 && !err_seen) begin
          err_seen = 1;
          err_now  = now;
          err_addr = {br.addr, 5'd0};
          err_resp = br.resp;
        end
      end

      // Drive the next cycle, holding any valid not yet taken
      arready = next_ready(ar_stall);
      awready = next_ready(aw_stall);
      wready  = next_ready(w_stall);

      // Hold AWREADY until a W beat of the burst is in, as a slave may
      if (aw_after_w && !(aw_q.size() == 0 && w_q.size() > 0)) awready = 0;

      if (!(rvalid && !rready)) begin
        rvalid = 0;
        if (ar_q.size() > 0 && ar_q[0].due <= now && chance(valid_pct)) begin
          rvalid = 1;
          rdata  = read_beat(ar_q[0].addr + 35'(r_beat));
          rresp  = (r_beat == ar_q[0].err_beat) ? ar_q[0].err_resp : 2'b00;
          rlast  = (r_beat == ar_q[0].len);
        end
      end
      if (!(bvalid && !bready)) begin
        bvalid = 0;
        if (b_q.size() > 0 && b_q[0].due <= now && chance(valid_pct)) begin
          bvalid = 1;
          bresp  = b_q[0].resp;
        end
      end
    endfunction

    // Hold a ready low for a stretch of up to stall_max cycles where stalls are on
    function bit next_ready(inout int stall);
      if (stall_max == 0) return chance(ready_pct);
      if (stall > 0) begin
        stall--;
        return 0;
      end
      if (chance(ready_pct)) return 1;
      stall = $urandom_range(stall_max - 1);
      return 0;
    endfunction

    function bit writes_quiet();
      return (aw_q.size() == 0) && (w_q.size() == 0) && (b_q.size() == 0);
    endfunction

    function bit xfer_reads_quiet();
      foreach (ar_q[i]) begin
        if (ar_q[i].addr[34:27] != fetch_region) return 0;
      end
      return 1;
    endfunction

    function bit quiet();
      return (ar_q.size() == 0) && (aw_q.size() == 0) && (w_q.size() == 0) && (b_q.size() == 0);
    endfunction

  endclass

endpackage
