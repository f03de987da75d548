// Environment, job builder and scoreboard

class chw_env;
  virtual chw_sys_if sys;
  chw_axi_mem axi;
  chw_axil_drv axil;
  chw_ref_model model;
  chw_cov cov;

  // Memory bytes whose content is undefined after an aborted job
  bit mem_unknown[bit [39:0]];
  bit spad_unknown[int];

  bit [39:0] desc_next;
  bit [39:0] data_next;
  bit [7:0] next_id;
  int job_timeout = 400000;
  bit irq_enabled;
  longint unsigned irq_cycle;

  // Interrupt bookkeeping of wait_record: the last cycle with o_irq high, the cycle of the last
  // clear of the job bits, and the records that were queued when that clear was made
  longint unsigned irq_high_cycle;
  longint unsigned irq_clear_cycle;
  int irq_covered;

  function new(virtual chw_sys_if sys, virtual chw_axi_if axi_vif, virtual chw_axil_if axil_vif);
    this.sys = sys;
    axi = new(axi_vif, sys);
    axil = new(axil_vif, sys);
    model = new();
    cov = new();
    desc_next = 40'h00_0800_0000;
    data_next = 40'h01_2000_0000;
    next_id = 8'd1;
    void'($value$plusargs("job_timeout=%d", job_timeout));
  endfunction

  task start();
    axil.idle();
    axi.reset_state();
    sys.rad_alert <= 1'b0;
    fork
      axi.run();
      axil.monitor();
      watch_irq();
    join_none
  endtask

  // Note the last cycle in which o_irq was high
  task watch_irq();
    forever begin
      @(posedge sys.clk);
      if (sys.irq === 1'b1) irq_high_cycle = sys.cycle;
    end
  endtask

  task cycles(int n);
    repeat (n) @(posedge sys.clk);
  endtask

  // Reset the block and the memory model together
  task reset(int n = 8);
    sys.rst_n <= 1'b0;
    repeat (n) @(posedge sys.clk);
    sys.rst_n <= 1'b1;
    @(posedge sys.clk);
    model.reset_spad();
    spad_unknown.delete();
    irq_enabled = 0;
    irq_clear_cycle = sys.cycle;
    irq_covered = 0;
  endtask

  // Wait for the scratchpad init sweep
  task wait_init();
    bit [31:0] v;
    int n;
    n = 0;
    do begin
      axil.rd(REG_STATUS, v);
      cycles(64);
      n += 70;
    end while (v[2] !== 1'b1 && n < 20000 && !axil.dead);
    chw_log::check(v[2] === 1'b1, $sformatf("STATUS.INIT_DONE not set %0d cycles after reset", n));
  endtask

  task enable();
    axil.wr(REG_IRQ_ENABLE, IRQ_JOB_DONE | IRQ_JOB_ABORT);
    axil.wr(REG_CTRL, CTRL_ENABLE);
    irq_enabled = 1;
  endtask

  // Reset, check the identity register, wait for the sweep and enable
  task bring_up();
    bit [31:0] v;
    reset();
    axil.rd(REG_ID, v);
    chw_log::check(v == ID_VALUE, $sformatf("ID reads 0x%08h, expected 0x%08h", v, ID_VALUE));
    if (axil.dead) begin
      chw_log::note("the block does not answer on AXI-Lite, so the test stops here");
      return;
    end
    wait_init();
    enable();
  endtask

  // Write bytes into memory and into the model's memory
  function void mem_write(bit [39:0] addr, byte unsigned b[]);
    foreach (b[i]) begin
      axi.mem.set_byte(addr + 40'(i), b[i]);
      model.mem.set_byte(addr + 40'(i), b[i]);
      if (mem_unknown.exists(addr + 40'(i))) mem_unknown.delete(addr + 40'(i));
    end
  endfunction

  function void random_bytes(ref byte unsigned b[], input int n);
    b = new[n];
    foreach (b[i]) b[i] = 8'($urandom);
  endfunction

  // Reserve memory for staging data, at a random byte offset
  function bit [39:0] alloc_mem(int bytes, bit aligned = 0);
    bit [39:0] a;
    a = data_next + (aligned ? 40'd0 : 40'($urandom_range(0, 63)));
    data_next = ((a + 40'(bytes) + 40'd4095) & ~40'hfff) + 40'h1000 * 40'($urandom_range(0, 1));
    if (data_next > 40'h01_8000_0000) data_next = 40'h01_2000_0000;
    return a;
  endfunction

  // Place a job's descriptors in memory
  function void place(chw_job j);
    j.addr = desc_next;
    desc_next += 40'(64 * (j.descs.size() + $urandom_range(0, 3)));
    if (desc_next > 40'h00_0810_0000) desc_next = 40'h00_0800_0000;
    foreach (j.descs[k]) begin
      byte unsigned b[];
      b = new[64];
      for (int i = 0; i < 16; i++)
      for (int n = 0; n < 4; n++) b[4*i+n] = j.descs[k].word(i) >> (8 * n);
      mem_write(j.addr + 40'(64 * k), b);
    end
    j.id = next_id++;
  endfunction

  // Mark the destination of a descriptor as undefined
  function void forget_dest(chw_desc d);
    if (d.use_raw) return;
    if (d.xfer != null) begin
      for (int i2 = 0; i2 < d.xfer.count2; i2++)
      for (int i1 = 0; i1 < d.xfer.count1; i1++)
      for (int b = 0; b < d.xfer.run_bytes; b++)
      if (d.xfer.store) mem_unknown[d.xfer.mem_at(i1, i2, b)] = 1;
      else spad_unknown[int'(d.xfer.spad_at(i1, i2, b))] = 1;
    end else begin
      chw_layer_cfg l;
      l = d.layer;
      for (int a = 0; a < (l.final_h() - 1) * l.out_row_pitch + l.final_w() * l.out_pitch; a++)
      spad_unknown[(l.out_base+a)%SPAD_SPACE] = 1;
    end
  endfunction

  // Run a job through the model and set its expected record
  function void predict(chw_job j);
    j.exp_status = ST_OK;
    j.exp_index  = j.descs.size() - 1;
    j.exp_addr   = 0;
    foreach (j.descs[k]) begin
      bit [31:0] w[16];
      int st;
      j.descs[k].words(w);
      if (!model.desc_ok(w)) begin
        j.exp_status = ST_DESC_ERROR;
        j.exp_index  = k;
        j.exp_addr   = j.addr + 40'(64 * k);
        break;
      end
      if (j.descs[k].xfer != null) begin
        cov.sample_xfer(j.descs[k].xfer);
        st = model.transfer(j.descs[k].xfer);
        if (j.descs[k].xfer.store) propagate_unknown(j.descs[k].xfer);
        else
          for (int i2 = 0; i2 < j.descs[k].xfer.count2; i2++)
          for (int i1 = 0; i1 < j.descs[k].xfer.count1; i1++)
          for (int b = 0; b < j.descs[k].xfer.run_bytes; b++)
          if (spad_unknown.exists(int'(j.descs[k].xfer.spad_at(i1, i2, b))))
            spad_unknown.delete(int'(j.descs[k].xfer.spad_at(i1, i2, b)));
      end else begin
        cov.sample_layer(j.descs[k].layer, j.descs[k].layer.min_mode);
        st = model.conv(j.descs[k].layer);
        if (st == ST_OK) expect_image(j, j.descs[k].layer);
      end
      if (st != ST_OK) begin
        j.exp_status = st;
        j.exp_index = k;
        j.addr_in_range = 1;
        j.addr_lo = 40'hC0000;
        j.addr_hi = 40'h100000;
        break;
      end
    end
  endfunction

  // Hand the model's output bytes of a layer to the output monitor
  function void expect_image(chw_job j, chw_layer_cfg l);
    chw_tb_mon_pkg::chw_layer_image image;
    image = new();
    image.name = j.name;
    image.job = j.id;
    image.layer_id = l.layer_id;
    image.out_base = l.out_base;
    for (int py = 0; py < l.final_h(); py++)
    for (int px = 0; px < l.final_w(); px++)
    for (int b = 0; b < l.out_pixel_bytes(); b++) begin
      int a;
      a = (int'(l.out_base) + py * l.out_row_pitch + px * l.out_pitch + b) % SPAD_SPACE;
      image.value[a] = model.spad[a];
    end
    chw_tb_mon_pkg::expected.push_back(image);
  endfunction

  // Leave the monitored writes of an aborted job unchecked
  function void monitor_job_aborted(chw_job j);
    chw_tb_mon_pkg::job_aborted(j.id);
  endfunction

  // Report the invariant monitors' findings as checks
  function void close_monitors();
    chw_tb_mon_pkg::close_all();
    foreach (chw_tb_mon_pkg::errors[i]) chw_log::check(0, chw_tb_mon_pkg::errors[i]);
    chw_log::check(chw_tb_mon_pkg::errors.size() == 0, "invariant monitors");
    chw_log::note($sformatf(
                  "monitors: %0d layer executions (%0d restarts, %0d unpredicted), %0d checked, %0d tiles (PERF %0d, DUAL %0d, TRIPLE %0d)",
                  chw_tb_mon_pkg::executions,
                  chw_tb_mon_pkg::restarts,
                  chw_tb_mon_pkg::unpredicted_layers,
                  chw_tb_mon_pkg::checked_executions,
                  chw_tb_mon_pkg::tiles,
                  chw_tb_mon_pkg::tiles_by_mode[0],
                  chw_tb_mon_pkg::tiles_by_mode[1],
                  chw_tb_mon_pkg::tiles_by_mode[2]
                  ));
    chw_log::note($sformatf(
                  "monitors: %0d layers started with another in flight, at most %0d in flight, %0d rewinds into an older layer",
                  chw_tb_mon_pkg::overlap_starts,
                  chw_tb_mon_pkg::most_in_flight,
                  chw_tb_mon_pkg::reentries
                  ));
  endfunction

  // Carry undefined scratchpad bytes out through a store
  function void propagate_unknown(chw_xfer_cfg x);
    for (int i2 = 0; i2 < x.count2; i2++)
    for (int i1 = 0; i1 < x.count1; i1++)
    for (int b = 0; b < x.run_bytes; b++) begin
      if (spad_unknown.exists(int'(x.spad_at(i1, i2, b)))) mem_unknown[x.mem_at(i1, i2, b)] = 1;
      else if (mem_unknown.exists(x.mem_at(i1, i2, b))) mem_unknown.delete(x.mem_at(i1, i2, b));
    end
  endfunction

  // Push a job and return the write response
  task push(chw_job j, output bit [1:0] resp);
    axil.wr(REG_JOB_ADDR_LO, j.addr[31:0]);
    axil.wr(REG_JOB_ADDR_HI, {24'd0, j.addr[39:32]});
    axil.write(REG_JOB_PUSH, {8'd0, j.id, 16'(j.descs.size())}, resp);
  endtask

  // Wait for one completion record and pop it
  task wait_record(output bit ok, output bit [31:0] st, output bit [31:0] idx, output bit [39:0] fa,
                   input int timeout = 0);
    int n;
    bit irq_seen;
    bit [31:0] lo;
    bit [31:0] hi;
    bit [31:0] level;
    longint unsigned cleared;
    if (timeout == 0) timeout = job_timeout;
    ok = 0;
    n = 0;
    irq_seen = 0;
    while (n < timeout && !axil.dead) begin
      if (irq_enabled) begin
        for (int i = 0; i < 500 && sys.irq !== 1'b1; i++) @(posedge sys.clk);
        if (sys.irq === 1'b1 && !irq_seen) irq_cycle = sys.cycle;
        n += 500;
      end else begin
        cycles(200);
        n += 200;
      end
      irq_seen |= sys.irq === 1'b1;
      axil.rd(REG_CPL_STATUS, st);
      if (st[31] === 1'b1) begin
        ok = 1;
        break;
      end
      // Read again behind the interrupt, since a record can arrive while the first read is in flight
      if (sys.irq === 1'b1) begin
        bit [31:0] irq_status;
        axil.rd(REG_IRQ_STATUS, irq_status);
        axil.rd(REG_CPL_STATUS, st);
        if (st[31] === 1'b1) begin
          ok = 1;
          break;
        end
        chw_log::check((irq_status & (IRQ_JOB_DONE | IRQ_JOB_ABORT)) == 0, $sformatf(
                       "job interrupt with no completion record, IRQ_STATUS %h", irq_status));
      end
    end
    if (!ok) return;

    // Clear the job bits ahead of the pop, so that a record arriving later sets them again
    axil.wr(REG_IRQ_STATUS, IRQ_JOB_DONE | IRQ_JOB_ABORT);
    cleared = sys.cycle;
    axil.rd(REG_STATUS, level);

    // A record queued before the last clear may have lost its bit to that clear, as the
    // specification allows. Any other record must have raised o_irq since that clear took effect.
    if (irq_covered > 0) irq_covered--;
    else if (irq_enabled)
      chw_log::check(irq_high_cycle > irq_clear_cycle + 2,
                     "completion record present but o_irq never rose");
    irq_covered = int'(level[15:12]) - 1;
    irq_clear_cycle = cleared;
    axil.rd(REG_CPL_INDEX, idx);
    axil.rd(REG_CPL_ADDR_LO, lo);
    axil.rd(REG_CPL_ADDR_HI, hi);
    fa = {hi[7:0], lo};
    axil.wr(REG_CPL_POP, 32'd1);
  endtask

  // Compare a completion record with its job
  function void check_record(chw_job j, bit [31:0] st, bit [31:0] idx, bit [39:0] fa);
    bit [39:0] ea;
    j.status = st[3:0];
    j.index = idx[15:0];
    j.fail_addr = fa;
    j.done = 1;
    cov.sample_status(j.status);
    chw_log::check(st[23:16] == j.id, $sformatf(
                   "%s: completion id %0d, expected %0d", j.name, st[23:16], j.id));
    chw_log::check(st[3:0] == 4'(j.exp_status), $sformatf(
                   "%s: completion status %0d, expected %0d", j.name, st[3:0], j.exp_status));
    chw_log::check(idx[15:0] == 16'(j.exp_index), $sformatf(
                   "%s: completion index %0d, expected %0d", j.name, idx[15:0], j.exp_index));
    if (j.exp_status == ST_OK) return;
    if (j.addr_in_range) begin
      chw_log::check(
          fa >= j.addr_lo && fa < j.addr_hi, $sformatf(
          "%s: failing address 0x%010h outside 0x%010h..0x%010h", j.name, fa, j.addr_lo, j.addr_hi
          ));
      return;
    end
    ea = j.addr_from_bus ? axi.err_addr : j.exp_addr;
    if (j.addr_from_bus)
      chw_log::check(axi.err_seen, $sformatf("%s: no error response was given", j.name));
    chw_log::check(fa == ea, $sformatf(
                   "%s: failing address 0x%010h, expected 0x%010h", j.name, fa, ea));
  endfunction

  // Leave every destination of an aborted job undefined
  function void forget_job(chw_job j);
    monitor_job_aborted(j);
    foreach (j.descs[k]) forget_dest(j.descs[k]);
  endfunction

  // Place, predict, push and check one job
  task run_job(chw_job j, bit do_predict = 1);
    submit(j, do_predict);
    collect(j);
  endtask

  // Place, predict and push a job without waiting for it
  task submit(chw_job j, bit do_predict = 1);
    bit [1:0] resp;
    place(j);
    if (do_predict) predict(j);
    push(j, resp);
    chw_log::check(resp == 2'b00, $sformatf("%s: JOB_PUSH returned response %0d", j.name, resp));
    j.pushed = resp == 2'b00;
  endtask

  // Wait for the record of the oldest pushed job and check it
  task collect(chw_job j);
    bit ok;
    bit [31:0] st;
    bit [31:0] idx;
    bit [39:0] fa;
    if (!j.pushed) return;
    wait_record(ok, st, idx, fa);
    chw_log::check(ok, $sformatf("%s: no completion record within %0d cycles", j.name, job_timeout
                   ));
    if (!ok) return;
    check_record(j, st, idx, fa);
    if (j.exp_status != ST_OK || st[3:0] != 0) begin
      forget_job(j);
      axil.wr(REG_CTRL, CTRL_ENABLE | CTRL_RESUME);
    end
  endtask

  // Compare memory with the model, leaving out undefined bytes
  function void check_memory(string what);
    bit [34:0] keys[$];
    int bad;
    foreach (axi.mem.lines[k]) keys.push_back(k);
    foreach (model.mem.lines[k]) if (!axi.mem.lines.exists(k)) keys.push_back(k);
    bad = 0;
    foreach (keys[n]) begin
      bit [255:0] got;
      bit [255:0] exp;
      got = axi.mem.get_line(keys[n]);
      exp = model.mem.get_line(keys[n]);
      if (got == exp) continue;
      for (int i = 0; i < 32; i++) begin
        bit [39:0] a;
        a = {keys[n], 5'd0} + 40'(i);
        if (got[i*8+:8] == exp[i*8+:8] || mem_unknown.exists(a)) continue;
        bad++;
        if (bad <= 8)
          $display("  memory 0x%010h: got 0x%02h, expected 0x%02h", a, got[i*8+:8], exp[i*8+:8]);
      end
    end
    chw_log::check(bad == 0, $sformatf("%s: %0d memory bytes differ from the model", what, bad));
    if (bad == 0)
      chw_log::note($sformatf("%s: memory matches the model (%0d lines)", what, keys.size()));
  endfunction

  // Place a layer in the scratchpad at random aligned bases
  function void place_layer(chw_layer_cfg l, bit [19:0] base = 20'h00100);
    bit [19:0] a;
    a = base + 20'(8 * $urandom_range(0, 8));
    l.in_base = a;
    a += 20'(l.in_h * l.in_row_pitch + 8 * $urandom_range(0, 8));
    l.wgt_base = a;
    a += 20'(l.c_out * l.wgt_pitch + 8 * $urandom_range(0, 8));
    l.param_base = a;
    a += 20'((l.param_table_bytes() + 7) / 8 * 8 + 8 * $urandom_range(0, 8));
    l.res_base = a;
    a += 20'(l.res_en ? l.out_h * l.res_row_pitch + 8 * $urandom_range(1, 8) : 0);
    l.out_base = a + 20'd128;
  endfunction

  // Make a transfer between a dense memory image and a strided scratchpad image
  function chw_xfer_cfg xfer(bit store, bit [39:0] mem, bit [19:0] spad, int run, int n1, int n2,
                             int mem_s1, int mem_s2, int spad_s1, int spad_s2);
    chw_xfer_cfg x;
    x = new();
    x.store = store;
    x.mem_addr = mem;
    x.spad_addr = spad;
    x.run_bytes = 20'(run);
    x.count1 = 16'(n1);
    x.count2 = 16'(n2);
    x.mem_stride1 = 32'(mem_s1);
    x.mem_stride2 = 32'(mem_s2);
    x.spad_stride1 = 20'(spad_s1);
    x.spad_stride2 = 20'(spad_s2);
    return x;
  endfunction

  // Stage random operands in memory and add the loads to a job
  function void add_loads(chw_job j, chw_layer_cfg l);
    byte unsigned b[];
    bit [39:0] m;
    int n;

    // Input pixels, dense in memory
    n = l.in_h * l.in_w * l.pos_bytes();
    random_bytes(b, n);
    m = alloc_mem(n);
    mem_write(m, b);
    j.add_xfer(xfer(
               0,
               m,
               l.in_base,
               l.pos_bytes(),
               l.in_w,
               l.in_h,
               l.pos_bytes(),
               l.in_w * l.pos_bytes(),
               l.in_pitch,
               l.in_row_pitch
               ), 0);

    // Weight vectors
    n = l.c_out * l.k_len();
    random_bytes(b, n);
    m = alloc_mem(n);
    mem_write(m, b);
    j.add_xfer(
        xfer(
        0, m, l.wgt_base, l.k_len(), l.c_out, 1, l.k_len(), n, l.wgt_pitch, l.c_out * l.wgt_pitch),
        1);

    // Parameter table
    l.param_bytes(b);
    m = alloc_mem(b.size());
    mem_write(m, b);
    j.add_xfer(xfer(0, m, l.param_base, b.size(), 1, 1, 0, 0, 0, 0), 1);

    // Residual tensor
    if (l.res_en) begin
      n = l.out_h * l.out_w * l.c_out;
      random_bytes(b, n);
      m = alloc_mem(n);
      mem_write(m, b);
      j.add_xfer(xfer(
                 0,
                 m,
                 l.res_base,
                 l.c_out,
                 l.out_w,
                 l.out_h,
                 l.c_out,
                 l.out_w * l.c_out,
                 l.res_pitch,
                 l.res_row_pitch
                 ), 1);
    end
  endfunction

  // Add a store of the output region with a margin on each side
  function chw_xfer_cfg add_store(chw_job j, chw_layer_cfg l);
    int lo;
    int bytes;
    bit [39:0] m;
    lo = int'(l.out_base) - 8 * $urandom_range(1, 8);
    bytes = (l.final_h() - 1) * l.out_row_pitch + l.final_w() * l.out_pitch +
        8 * $urandom_range(1, 8) + (int'(l.out_base) - lo);
    m = alloc_mem(bytes);
    add_store = xfer(1, m, 20'(lo), bytes, 1, 1, 0, 0, 0, 0);
    j.add_xfer(add_store, 1);
  endfunction

  // Run one layer as one job
  task run_layer(chw_layer_cfg l, string name, int slack_words = 2);
    chw_job j;
    j = layer_job(l, name, slack_words);
    run_job(j);
    check_memory(name);
  endtask

  // Build load, compute and store of one layer as one job
  function chw_job layer_job(chw_layer_cfg l, string name, int slack_words = 2);
    chw_job j;
    l.choose_pitches(slack_words);
    if (l.bias.size() != l.c_out) l.choose_params();
    place_layer(l);
    j = new();
    j.name = name;
    add_loads(j, l);
    j.add_layer(l, 1);
    void'(add_store(j, l));
    chw_log::note($sformatf("%s: %s", name, l.describe()));
    return j;
  endfunction

  // Return STATUS
  task status(output bit [31:0] v);
    axil.rd(REG_STATUS, v);
  endtask
endclass
