// AXI4-Lite register driver and response monitor

class chw_axil_drv;
  virtual chw_axil_if vif;
  virtual chw_sys_if sys;

  // Timing knobs
  int aw_delay_max = 3;
  int w_delay_max = 3;
  int b_ready_pct = 60;
  int r_ready_pct = 60;
  int timeout = 2000;

  // Handshake counts for the response checks
  longint unsigned aw_count;
  longint unsigned w_count;
  longint unsigned b_count;
  longint unsigned ar_count;
  longint unsigned r_count;

  // Set once an access times out, so that tests stop early
  bit dead;

  semaphore wr_lock;
  semaphore rd_lock;

  function new(virtual chw_axil_if vif, virtual chw_sys_if sys);
    this.vif = vif;
    this.sys = sys;
    wr_lock  = new(1);
    rd_lock  = new(1);
  endfunction

  function void idle();
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    vif.bready  <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.rready  <= 1'b0;
    vif.awaddr  <= '0;
    vif.wdata   <= '0;
    vif.wstrb   <= '0;
    vif.araddr  <= '0;
  endfunction

  // Check that no response comes without a request
  task monitor();
    forever begin
      @(posedge vif.clk);
      if (!sys.rst_n) begin
        aw_count = 0;
        w_count  = 0;
        b_count  = 0;
        ar_count = 0;
        r_count  = 0;
        continue;
      end
      if (vif.awvalid && vif.awready) aw_count++;
      if (vif.wvalid && vif.wready) w_count++;
      if (vif.arvalid && vif.arready) ar_count++;
      if (vif.bvalid === 1'b1) begin
        if (b_count >= aw_count || b_count >= w_count)
          chw_log::check(0, "AXI-Lite B response without a write request");
        if (vif.bready) b_count++;
      end
      if (vif.rvalid === 1'b1) begin
        if (r_count >= ar_count) chw_log::check(0, "AXI-Lite R response without a read request");
        if (vif.rready) r_count++;
      end
    end
  endtask

  // Write one register; returns 0 on a time-out
  task write(bit [11:0] addr, bit [31:0] data, output bit [1:0] resp, input bit [3:0] strb = 4'hf);
    int aw_wait;
    int w_wait;
    int cycles;
    bit aw_done;
    bit w_done;
    wr_lock.get();
    aw_wait = $urandom_range(0, aw_delay_max);
    w_wait = $urandom_range(0, w_delay_max);
    aw_done = 0;
    w_done = 0;
    cycles = 0;
    resp = 2'b11;
    vif.awaddr  <= addr;
    vif.wdata   <= data;
    vif.wstrb   <= strb;
    vif.awvalid <= (aw_wait == 0);
    vif.wvalid  <= (w_wait == 0);
    vif.bready  <= ($urandom_range(0, 99) < b_ready_pct);
    forever begin
      @(posedge vif.clk);
      cycles++;
      if (vif.awvalid && vif.awready) aw_done = 1;
      if (vif.wvalid && vif.wready) w_done = 1;
      if (vif.bvalid === 1'b1 && vif.bready) begin
        resp = vif.bresp;
        break;
      end
      if (cycles > timeout || !sys.rst_n) begin
        chw_log::check(
            0, $sformatf(
            "AXI-Lite write of 0x%08h to 0x%03h got no response in %0d cycles", data, addr, cycles
            ));
        dead = sys.rst_n;
        break;
      end
      aw_wait--;
      w_wait--;
      vif.awvalid <= !aw_done && aw_wait <= 0;
      vif.wvalid  <= !w_done && w_wait <= 0;
      vif.bready  <= ($urandom_range(0, 99) < b_ready_pct);
    end
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    vif.bready  <= 1'b0;
    wr_lock.put();
  endtask

  // Read one register
  task read(bit [11:0] addr, output bit [31:0] data, output bit [1:0] resp);
    int cycles;
    bit ar_done;
    rd_lock.get();
    ar_done = 0;
    cycles = 0;
    data = '0;
    resp = 2'b11;
    vif.araddr  <= addr;
    vif.arvalid <= 1'b1;
    vif.rready  <= ($urandom_range(0, 99) < r_ready_pct);
    forever begin
      @(posedge vif.clk);
      cycles++;
      if (vif.arvalid && vif.arready) ar_done = 1;
      if (vif.rvalid === 1'b1 && vif.rready) begin
        data = vif.rdata;
        resp = vif.rresp;
        break;
      end
      if (cycles > timeout || !sys.rst_n) begin
        chw_log::check(0, $sformatf(
                       "AXI-Lite read of 0x%03h got no response in %0d cycles", addr, cycles));
        dead = sys.rst_n;
        break;
      end
      vif.arvalid <= !ar_done;
      vif.rready  <= ($urandom_range(0, 99) < r_ready_pct);
    end
    vif.arvalid <= 1'b0;
    vif.rready  <= 1'b0;
    rd_lock.put();
  endtask

  // Write and expect OKAY
  task wr(bit [11:0] addr, bit [31:0] data);
    bit [1:0] resp;
    write(addr, data, resp);
    if (resp != 2'b00 && !dead)
      chw_log::check(0, $sformatf("AXI-Lite write to 0x%03h returned response %0d", addr, resp));
  endtask

  // Read and expect OKAY
  task rd(bit [11:0] addr, output bit [31:0] data);
    bit [1:0] resp;
    read(addr, data, resp);
    if (resp != 2'b00 && !dead)
      chw_log::check(0, $sformatf("AXI-Lite read of 0x%03h returned response %0d", addr, resp));
  endtask
endclass
