// STOP sweep and periodic self-test tests

// Port events that a STOP is aimed at
localparam int SWEEP_AR = 0;
localparam int SWEEP_AW = 1;
localparam int SWEEP_W_FIRST = 2;
localparam int SWEEP_R_LAST = 3;
localparam int SWEEP_B = 4;
localparam int SWEEP_RECORD = 5;
localparam int SWEEP_EVENTS = 6;

// Return the name of a port event
function automatic string sweep_event_name(int kind);
  case (kind)
    SWEEP_AR: return "AR handshake";
    SWEEP_AW: return "AW handshake";
    SWEEP_W_FIRST: return "first W beat";
    SWEEP_R_LAST: return "last R beat";
    SWEEP_B: return "B response";
    SWEEP_RECORD: return "o_irq rise of a completion record";
    SWEEP_EVENTS: return "end of the self-test pass";
    default: return "event";
  endcase
endfunction

// Watch of the AXI4 master and the register slave: events, STOP, and STATUS.IDLE against its
// definition, which is judged from the port handshakes and the layer monitor
class chw_stop_watch;
  virtual chw_axi_if vif;
  virtual chw_axil_if lif;
  virtual chw_sys_if sys;

  // Cycles from the definition holding to IDLE reading 1, and cycles after STOP acts in which a
  // burst formed before it may still be presented
  int idle_bound = 64;
  int stop_grace = 2;

  // Handshake counts and the cycle of the latest event of each kind
  longint unsigned ar;
  longint unsigned r_last;
  longint unsigned aw;
  longint unsigned b;
  longint unsigned w_last;
  longint unsigned at[SWEEP_EVENTS];
  bit w_open;
  bit ar_wait;
  bit aw_wait;
  bit irq_r;

  // First event of a kind after a mark
  bit mark_open[SWEEP_EVENTS];
  bit marked[SWEEP_EVENTS];
  longint unsigned marked_at[SWEEP_EVENTS];

  // Last cycles in which the IDLE definition failed and held, and the bus alone in the latest cycle
  longint unsigned last_busy;
  longint unsigned last_quiet;
  bit bus_busy;
  bit layer_busy;

  // Register writes and the STOP bit they leave
  bit lw_aw;
  bit lw_w;
  longint unsigned lw_aw_cycle;
  longint unsigned lw_w_cycle;
  bit [11:0] lw_addr;
  bit [31:0] lw_data;
  bit act_pending;
  longint unsigned act_due;
  bit [11:0] act_due_addr;
  bit [31:0] act_due_data;
  longint unsigned act_cycle;
  bit stop;
  longint unsigned stop_act;
  int stop_layers;
  int stop_executions;

  // STATUS reads
  bit lr_open;
  bit [11:0] lr_addr;
  longint unsigned lr_ar_cycle;
  int status_reads;
  longint unsigned status_r;

  // State of the running STOP
  bit quiet_in_stop;
  longint unsigned quiet_in_stop_cycle;
  bit idle_in_stop;
  longint unsigned idle_in_stop_cycle;
  int executions_r;
  bit job_r;

  // Violations, each with the message of the latest one
  int late_requests;
  string late_msg;
  int stop_bursts;
  string stop_bursts_msg;
  int idle_early;
  string idle_early_msg;
  int idle_late;
  string idle_late_msg;
  int layer_after_idle;
  string layer_after_idle_msg;
  int take_in_stop;
  string take_in_stop_msg;

  // Bursts presented within the grace after STOP acted, and the latest cycle of one
  int grace_bursts;
  int grace_latest;

  // Signals of the cycle that the last rising edge ended
  longint unsigned s_cycle;
  bit s_rst_n;
  bit s_arvalid;
  bit s_arready;
  bit [39:0] s_araddr;
  bit s_awvalid;
  bit s_awready;
  bit [39:0] s_awaddr;
  bit s_wvalid;
  bit s_wready;
  bit s_wlast;
  bit s_rvalid;
  bit s_rready;
  bit s_rlast;
  bit s_bvalid;
  bit s_bready;
  bit s_irq;
  bit s_l_awvalid;
  bit s_l_awready;
  bit [11:0] s_l_awaddr;
  bit s_l_wvalid;
  bit s_l_wready;
  bit [31:0] s_l_wdata;
  bit s_l_arvalid;
  bit s_l_arready;
  bit [11:0] s_l_araddr;
  bit s_l_rvalid;
  bit s_l_rready;
  bit [31:0] s_l_rdata;

  function new(virtual chw_axi_if vif, virtual chw_axil_if lif, virtual chw_sys_if sys);
    this.vif = vif;
    this.lif = lif;
    this.sys = sys;
  endfunction

  // Describe the bus and the layers for a message
  function string describe();
    return $sformatf(
        "%0d reads and %0d writes outstanding, W burst open %0b, AR %0b AW %0b W %0b presented, %0d layers in flight",
        ar - r_last,
        aw - b,
        w_open || aw != w_last,
        s_arvalid,
        s_awvalid,
        s_wvalid,
        chw_tb_mon_pkg::in_flight()
    );
  endfunction

  // Return whether nothing is outstanding or presented on the bus
  function bit bus_quiet();
    return !bus_busy;
  endfunction

  // Note the next event of a kind
  function void mark(int kind);
    mark_open[kind] = 1;
    marked[kind] = 0;
  endfunction

  function void clear();
    ar = 0;
    r_last = 0;
    aw = 0;
    b = 0;
    w_last = 0;
    w_open = 0;
    ar_wait = 0;
    aw_wait = 0;
    lw_aw = 0;
    lw_w = 0;
    act_pending = 0;
    lr_open = 0;
    stop = 0;
    quiet_in_stop = 0;
    idle_in_stop = 0;
    bus_busy = 0;
    layer_busy = 0;
    last_busy = s_cycle;
    foreach (mark_open[k]) mark_open[k] = 0;
  endfunction

  // Apply a register write in the cycle in which it acts
  function void act(longint unsigned c);
    act_pending = 0;
    act_cycle = c;
    if (act_due_addr[11:2] != REG_CTRL[11:2]) return;
    if (act_due_data[1] && !stop) begin
      stop = 1;
      stop_act = c;
      quiet_in_stop = 0;
      idle_in_stop = 0;
      stop_layers = chw_tb_mon_pkg::in_flight();
      stop_executions = chw_tb_mon_pkg::executions;
    end else if (!act_due_data[1] && stop) stop = 0;
  endfunction

  // Judge one STATUS read against the IDLE definition
  function void judge(bit [31:0] v, longint unsigned ar_c, longint unsigned r_c);
    status_reads++;
    status_r = r_c;
    if (v[0] === 1'b1) begin
      if (last_quiet < ar_c) begin
        idle_early++;
        idle_early_msg = $sformatf(
            "STATUS.IDLE read 1 (address in cycle %0d, data in cycle %0d) although the definition failed in every cycle of the read (%s)",
            ar_c,
            r_c,
            describe()
        );
      end
      if (stop && !idle_in_stop) begin
        idle_in_stop = 1;
        idle_in_stop_cycle = r_c;
      end
    end else if (stop && stop_act + longint'(idle_bound) < ar_c &&
                 last_busy + longint'(idle_bound) < ar_c) begin
      idle_late++;
      idle_late_msg = $sformatf(
          "STATUS.IDLE read 0 (STATUS 0x%08h) in cycle %0d with STOP set since cycle %0d and the definition holding since cycle %0d, bound %0d cycles",
          v,
          ar_c,
          stop_act,
          last_busy + 1,
          idle_bound
      );
    end
  endfunction

  // Judge one cycle from the signals captured at its end
  function void sample();
    longint unsigned c;
    bit ar_hs;
    bit aw_hs;
    bit w_hs;
    bit r_hs;
    bit b_hs;
    bit ar_new;
    bit aw_new;
    c = s_cycle;
    if (act_pending && c >= act_due) act(c);
    ar_hs = s_arvalid && s_arready;
    aw_hs = s_awvalid && s_awready;
    w_hs = s_wvalid && s_wready;
    r_hs = s_rvalid && s_rready;
    b_hs = s_bvalid && s_bready;
    ar_new = s_arvalid && !ar_wait;
    aw_new = s_awvalid && !aw_wait;

    // Judge the definition from the handshakes before this cycle and the requests in it
    bus_busy = ar != r_last || aw != b || aw != w_last || w_open || s_arvalid ||
        s_awvalid || s_wvalid;
    layer_busy = chw_tb_mon_pkg::in_flight() != 0;
    if (bus_busy || layer_busy) last_busy = c;
    else last_quiet = c;

    // Check requests presented under STOP
    if (stop && (ar_new || aw_new)) begin
      string what;
      what = $sformatf(
          "%s to 0x%010h presented in cycle %0d, %0d cycles after STOP acted",
          ar_new ? "AR" : "AW",
          ar_new ? s_araddr : s_awaddr,
          c,
          c - stop_act
      );
      if (c > stop_act + longint'(stop_grace)) begin
        stop_bursts++;
        stop_bursts_msg = what;
      end else begin
        grace_bursts++;
        if (c - stop_act > grace_latest) grace_latest = int'(c - stop_act);
      end
      if (quiet_in_stop && c > stop_act + longint'(stop_grace)) begin
        late_requests++;
        late_msg = $sformatf("%s, %0d cycles after the bus went quiet", what,
                             c - quiet_in_stop_cycle);
      end
    end
    if (stop && !bus_busy && !quiet_in_stop) begin
      quiet_in_stop = 1;
      quiet_in_stop_cycle = c;
    end

    // Check layer starts and job takes under STOP
    if (chw_tb_mon_pkg::executions != executions_r) begin
      if (stop && idle_in_stop) begin
        layer_after_idle++;
        layer_after_idle_msg = $sformatf(
            "a layer started in cycle %0d with STOP set, after STATUS.IDLE read 1 in cycle %0d", c,
            idle_in_stop_cycle);
      end
      executions_r = chw_tb_mon_pkg::executions;
    end
    if (chw_tb_mode_pkg::job_active && !job_r && stop && c > stop_act + longint'(stop_grace)) begin
      take_in_stop++;
      take_in_stop_msg = $sformatf("a job was taken in cycle %0d, %0d cycles after STOP acted", c,
                                   c - stop_act);
    end
    job_r = chw_tb_mode_pkg::job_active;

    // Count events
    if (ar_hs) begin
      ar++;
      note_event(SWEEP_AR, c);
    end
    if (aw_hs) begin
      aw++;
      note_event(SWEEP_AW, c);
    end
    if (w_hs) begin
      if (!w_open) note_event(SWEEP_W_FIRST, c);
      if (s_wlast) begin
        w_last++;
        w_open = 0;
      end else w_open = 1;
    end
    if (r_hs && s_rlast) begin
      r_last++;
      note_event(SWEEP_R_LAST, c);
    end
    if (b_hs) begin
      b++;
      note_event(SWEEP_B, c);
    end
    if (s_irq && !irq_r) note_event(SWEEP_RECORD, c);
    irq_r = s_irq;
    ar_wait = s_arvalid && !ar_hs;
    aw_wait = s_awvalid && !aw_hs;

    // Follow register reads, the response first since a new read may follow it
    if (s_l_rvalid && s_l_rready && lr_open) begin
      lr_open = 0;
      if (lr_addr[11:2] == REG_STATUS[11:2]) judge(s_l_rdata, lr_ar_cycle, c);
    end
    if (s_l_arvalid && s_l_arready) begin
      lr_open = 1;
      lr_addr = s_l_araddr;
      lr_ar_cycle = c;
    end

    // Follow register writes, which act in the cycle after the later of address and data
    if (s_l_awvalid && s_l_awready) begin
      lw_aw = 1;
      lw_aw_cycle = c;
      lw_addr = s_l_awaddr;
    end
    if (s_l_wvalid && s_l_wready) begin
      lw_w = 1;
      lw_w_cycle = c;
      lw_data = s_l_wdata;
    end
    if (lw_aw && lw_w) begin
      act_pending = 1;
      act_due = (lw_aw_cycle > lw_w_cycle ? lw_aw_cycle : lw_w_cycle) + 1;
      act_due_addr = lw_addr;
      act_due_data = lw_data;
      lw_aw = 0;
      lw_w = 0;
    end
  endfunction

  function void note_event(int kind, longint unsigned c);
    at[kind] = c;
    if (mark_open[kind]) begin
      mark_open[kind] = 0;
      marked[kind] = 1;
      marked_at[kind] = c;
    end
  endfunction

  // Capture the signals of the cycle that a rising edge ends
  function void capture();
    s_cycle = sys.cycle;
    s_rst_n = sys.rst_n === 1'b1;
    s_arvalid = vif.arvalid === 1'b1;
    s_arready = vif.arready === 1'b1;
    s_araddr = vif.araddr;
    s_awvalid = vif.awvalid === 1'b1;
    s_awready = vif.awready === 1'b1;
    s_awaddr = vif.awaddr;
    s_wvalid = vif.wvalid === 1'b1;
    s_wready = vif.wready === 1'b1;
    s_wlast = vif.wlast === 1'b1;
    s_rvalid = vif.rvalid === 1'b1;
    s_rready = vif.rready === 1'b1;
    s_rlast = vif.rlast === 1'b1;
    s_bvalid = vif.bvalid === 1'b1;
    s_bready = vif.bready === 1'b1;
    s_irq = sys.irq === 1'b1;
    s_l_awvalid = lif.awvalid === 1'b1;
    s_l_awready = lif.awready === 1'b1;
    s_l_awaddr = lif.awaddr;
    s_l_wvalid = lif.wvalid === 1'b1;
    s_l_wready = lif.wready === 1'b1;
    s_l_wdata = lif.wdata;
    s_l_arvalid = lif.arvalid === 1'b1;
    s_l_arready = lif.arready === 1'b1;
    s_l_araddr = lif.araddr;
    s_l_rvalid = lif.rvalid === 1'b1;
    s_l_rready = lif.rready === 1'b1;
    s_l_rdata = lif.rdata;
  endfunction

  // Capture at each rising edge, and judge once the probes have taken the same edge
  task run();
    forever begin
      @(posedge vif.clk);
      capture();
      #1;
      if (!s_rst_n) clear();
      else sample();
    end
  endtask
endclass

// Base test that aims CTRL.STOP at port events by holding them at the memory side
class chw_stop_sweep_test extends chw_abandon_test;
  localparam int IDLE_WAIT = 40000;
  localparam int HOLD = 24;
  localparam int ARM_LIMIT = 20000;
  localparam int RECORD_WAIT = 60000;

  chw_stop_watch watch;
  chw_job pending[$];
  int write_latency;
  int record_lag;
  int failures;
  int cases;
  int first_offset;
  int last_offset;
  int hits[int];
  int worst_idle;
  string traffic;

  // Memory timing between aimed events
  int knob_ar;
  int knob_aw;
  int knob_w;
  int knob_r;
  int knob_b;
  int knob_lat_min;
  int knob_lat_max;

  // Keep STOP and read STATUS until a running self-test pass has ended
  bit hold_through_pass;

  // Where STOP landed against the layers, for compute traffic
  int before_layer;
  int in_layer;
  int after_layer;

  function new(chw_env env, string name);
    super.new(env, name);
    watch = new(env.axi.vif, env.axil.vif, env.sys);
    if (!$value$plusargs("sweep_first=%d", first_offset)) first_offset = 0;
    if (!$value$plusargs("sweep_last=%d", last_offset)) last_offset = 60;
    traffic = name;
    set_traffic(70, 70, 70, 60, 50, 8, 48);
  endfunction

  // Wait for the next falling edge and let the watch sample it
  task fall();
    @(negedge env.sys.clk);
    #1;
  endtask

  // Wait until the cycle now running is a given one
  task wait_cycle(longint unsigned c);
    while (env.sys.cycle < c) fall();
  endtask

  // Set the memory timing used between aimed events
  function void set_traffic(int ar, int aw, int w, int r, int b, int lat_min, int lat_max);
    knob_ar = ar;
    knob_aw = aw;
    knob_w = w;
    knob_r = r;
    knob_b = b;
    knob_lat_min = lat_min;
    knob_lat_max = lat_max;
    restore_knobs();
  endfunction

  function void restore_knobs();
    env.axi.ar_ready_pct = knob_ar;
    env.axi.aw_ready_pct = knob_aw;
    env.axi.w_ready_pct = knob_w;
    env.axi.r_valid_pct = knob_r;
    env.axi.b_valid_pct = knob_b;
    env.axi.lat_min = knob_lat_min;
    env.axi.lat_max = knob_lat_max;
  endfunction

  // Start the watch and bring the block up with no register delays
  task begin_test(output bit alive);
    fork
      watch.run();
    join_none
    env.axil.aw_delay_max = 0;
    env.axil.w_delay_max  = 0;
    env.axil.b_ready_pct  = 100;
    env.axil.r_ready_pct  = 100;
    up(alive);
    if (!alive) return;
    env.irq_enabled = 0;
    calibrate();
  endtask

  // Reset and bring the block up again, as the start of a test does
  task restart();
    pending.delete();
    env.bring_up();
    if (env.axil.dead) return;
    env.axil.wr(REG_SCRUB_INTERVAL, 32'd0);
    env.axil.wr(REG_FAULT_WINDOW, 32'd0);
    env.irq_enabled = 0;
  endtask

  // Measure the cycles from a write begun at a falling edge to the cycle in which it acts
  task calibrate();
    int seen[3];
    foreach (seen[k]) begin
      longint unsigned c;
      fall();
      c = env.sys.cycle;
      env.axil.wr(REG_CTRL, CTRL_ENABLE);
      fall();
      seen[k] = int'(watch.act_cycle - c);
    end
    write_latency = seen[2];
    chw_log::note($sformatf("%s: a register write acts %0d cycles after it begins", name,
                            write_latency));
    chw_log::check(seen[0] == seen[1] && seen[1] == seen[2] && write_latency > 0, $sformatf(
                   "%s: register write latency varies (%0d, %0d, %0d), so STOP cannot be aimed",
                   name, seen[0], seen[1], seen[2]));
  endtask

  // Place, predict and push a job, keeping it for its record
  task submit_job(chw_job j, bit placed = 0, bit predicted = 0);
    bit [1:0] resp;
    if (!placed) env.place(j);
    if (!predicted) env.predict(j);
    env.push(j, resp);
    j.pushed = resp == 2'b00;
    chw_log::check(j.pushed, $sformatf("%s: JOB_PUSH returned %0d", j.name, resp));
    if (j.pushed) pending.push_back(j);
  endtask

  // Pop and check every completion record present
  task poll_records(bit resume = 1);
    bit [31:0] st;
    forever begin
      env.axil.rd(REG_CPL_STATUS, st);
      if (st[31] !== 1'b1 || env.axil.dead) return;
      take_record(st, resume);
    end
  endtask

  // Pop one completion record and check it against the oldest pending job
  task take_record(bit [31:0] st, bit resume);
    bit [31:0] idx;
    bit [31:0] lo;
    bit [31:0] hi;
    chw_job j;
    env.axil.wr(REG_IRQ_STATUS, IRQ_JOB_DONE | IRQ_JOB_ABORT);
    env.axil.rd(REG_CPL_INDEX, idx);
    env.axil.rd(REG_CPL_ADDR_LO, lo);
    env.axil.rd(REG_CPL_ADDR_HI, hi);
    env.axil.wr(REG_CPL_POP, 32'd1);
    if (pending.size() == 0) begin
      chw_log::check(0, $sformatf("%s: completion record 0x%08h with no job pending", name, st));
      return;
    end
    j = pending.pop_front();
    env.check_record(j, st, idx, {hi[7:0], lo});
    if (j.exp_status != ST_OK || st[3:0] != 0) begin
      env.forget_job(j);
      if (resume) env.axil.wr(REG_CTRL, CTRL_ENABLE | CTRL_RESUME);
    end
  endtask

  // Wait until every pending job has its record
  task drain_records(string tag, int limit = RECORD_WAIT);
    int n;
    n = 0;
    while (pending.size() != 0 && n < limit && !env.axil.dead) begin
      poll_records();
      if (pending.size() != 0) begin
        env.cycles(100);
        n += 100;
      end
    end
    chw_log::check(pending.size() == 0, $sformatf(
                   "%s: %0d jobs without a completion record %0d cycles after STOP was cleared (%s)",
                   tag, pending.size(), n, watch.describe()));
    pending.delete();
  endtask

  // Return whether an address lies in a range
  function bit in_range(bit [39:0] a, bit [39:0] lo, bit [39:0] hi);
    return a >= lo && a < hi;
  endfunction

  // Hold the next event of a kind that falls in an address range at the memory side; returns 0
  // where none came within the limit
  task arm(int kind, bit [39:0] lo, bit [39:0] hi, int limit, output bit armed);
    armed = 0;
    for (int n = 0; n < limit && !armed && !env.axil.dead; n++) begin
      fall();
      case (kind)
        SWEEP_AR: begin
          if (env.axi.vif.arvalid === 1'b1 && env.axi.vif.arready !== 1'b1) begin
            if (in_range(env.axi.vif.araddr, lo, hi)) begin
              env.axi.ar_ready_pct = 0;
              armed = 1;
            end else env.axi.ar_ready_pct = 100;
          end else env.axi.ar_ready_pct = 0;
        end
        SWEEP_AW: begin
          if (env.axi.vif.awvalid === 1'b1 && env.axi.vif.awready !== 1'b1) begin
            if (in_range(env.axi.vif.awaddr, lo, hi)) begin
              env.axi.aw_ready_pct = 0;
              armed = 1;
            end else env.axi.aw_ready_pct = 100;
          end else env.axi.aw_ready_pct = 0;
        end
        SWEEP_W_FIRST: begin
          if (env.axi.vif.wvalid === 1'b1 && env.axi.vif.wready !== 1'b1 && !watch.w_open) begin
            env.axi.w_ready_pct = 0;
            armed = 1;
          end else if (env.axi.vif.wvalid === 1'b1 && watch.w_open) env.axi.w_ready_pct = 100;
          else env.axi.w_ready_pct = 0;
        end
        SWEEP_R_LAST: arm_r(lo, hi, armed);
        default: arm_b(lo, hi, armed);
      endcase
    end
    if (!armed) restore_knobs();
  endtask

  // Keep the last beat of a read burst in a range from being presented
  task arm_r(bit [39:0] lo, bit [39:0] hi, output bit armed);
    int idx;
    int beat;
    int beats;
    bit [39:0] addr;
    armed = 0;

    // Predict the beat that the memory presents at the next edge, where it decides one
    if (!(env.axi.vif.rvalid === 1'b1 && env.axi.vif.rready !== 1'b1)) begin
      idx  = 0;
      beat = env.axi.rd_beat;
      if (env.axi.vif.rvalid === 1'b1 && env.axi.rd_q.size() != 0) begin
        beats = env.axi.rd_q[0].beats;
        beat++;
        if (beat == beats) begin
          idx  = 1;
          beat = 0;
        end
      end
      env.axi.r_valid_pct = knob_r;
      if (idx < env.axi.rd_q.size()) begin
        beats = env.axi.rd_q[idx].beats;
        addr  = env.axi.rd_q[idx].addr;
        if (beat == beats - 1 && in_range(addr, lo, hi)) env.axi.r_valid_pct = 0;
      end
    end

    // Armed once that beat waits at the head, due
    if (env.axi.vif.rvalid !== 1'b1 && env.axi.r_valid_pct == 0 && env.axi.rd_q.size() != 0) begin
      beats = env.axi.rd_q[0].beats;
      addr  = env.axi.rd_q[0].addr;
      armed = env.axi.rd_beat == beats - 1 && in_range(addr, lo, hi) &&
          env.axi.rd_q[0].due <= env.sys.cycle;
    end
  endtask

  // Keep a write response of a burst in a range from being presented
  task arm_b(bit [39:0] lo, bit [39:0] hi, output bit armed);
    int idx;
    bit [39:0] addr;
    armed = 0;
    if (!(env.axi.vif.bvalid === 1'b1 && env.axi.vif.bready !== 1'b1)) begin
      idx = env.axi.vif.bvalid === 1'b1 ? 1 : 0;
      env.axi.b_valid_pct = knob_b;
      if (idx < env.axi.b_q.size()) begin
        addr = env.axi.b_q[idx].addr;
        if (in_range(addr, lo, hi)) env.axi.b_valid_pct = 0;
      end
    end
    if (env.axi.vif.bvalid !== 1'b1 && env.axi.b_valid_pct == 0 && env.axi.b_q.size() != 0) begin
      addr  = env.axi.b_q[0].addr;
      armed = in_range(addr, lo, hi) && env.axi.b_q[0].due <= env.sys.cycle;
    end
  endtask

  // Let a held event through at the next edge
  function void open_gate(int kind);
    case (kind)
      SWEEP_AR: env.axi.ar_ready_pct = 100;
      SWEEP_AW: env.axi.aw_ready_pct = 100;
      SWEEP_W_FIRST: env.axi.w_ready_pct = 100;
      SWEEP_R_LAST: env.axi.r_valid_pct = 100;
      default: env.axi.b_valid_pct = 100;
    endcase
  endfunction

  // Write a CTRL value so that it acts a number of cycles after the held event is let through;
  // a negative distance lets the event through after the write acts
  task aim_write(int gate, int kind, int distance, bit [31:0] ctrl);
    int delta;
    longint unsigned c_write;
    longint unsigned c_open;

    // Where the distance leaves room, let the event through and time the write from the cycle
    // in which it is seen, since the other side may take it a cycle or more later
    if (distance - write_latency >= 2) begin
      int n;
      fall();
      watch.mark(gate);
      watch.mark(kind);
      open_gate(gate);
      n = 0;
      while (!watch.marked[gate] && n < ARM_LIMIT) begin
        fall();
        n++;
      end
      wait_cycle(watch.marked_at[gate] + longint'(distance - write_latency));
      env.axil.wr(REG_CTRL, ctrl);
      return;
    end

    // Otherwise write ahead: the event follows the release by one cycle and the write acts
    // write_latency cycles after it begins
    delta = 1 + distance - write_latency;
    if (delta >= 0) begin
      c_open  = env.sys.cycle + 1;
      c_write = c_open + longint'(delta);
    end else begin
      c_write = env.sys.cycle + 1;
      c_open  = c_write + longint'(-delta);
    end
    fork
      begin
        wait_cycle(c_write);
        env.axil.wr(REG_CTRL, ctrl);
      end
      begin
        wait_cycle(c_open);
        watch.mark(kind);
        open_gate(gate);
      end
    join
  endtask

  // Return the offset of the STOP from the marked event, or a large value where none came
  function int realized(int kind);
    if (!watch.marked[kind]) return 100000;
    return int'(longint'(watch.stop_act) - longint'(watch.marked_at[kind]));
  endfunction

  // Wait for IDLE with STOP set, hold STOP and check the watch; returns whether IDLE rose
  task settle(string tag, output bit idle);
    bit [31:0] v;
    int c0[6];
    int idle_cycles;
    c0 = '{
        watch.late_requests,
        watch.stop_bursts,
        watch.idle_early,
        watch.idle_late,
        watch.layer_after_idle,
        watch.take_in_stop
    };
    idle = 0;
    do begin
      env.axil.rd(REG_STATUS, v);
      if (v[0] === 1'b1) idle = 1;
    end while (!idle && env.sys.cycle < watch.stop_act + IDLE_WAIT && !env.axil.dead);
    if (!idle) begin
      chw_log::check(0, $sformatf("%s: STATUS.IDLE still 0 %0d cycles after STOP acted (STATUS 0x%08h, %s)",
                                  tag, env.sys.cycle - watch.stop_act, v, watch.describe()));
    end else begin
      idle_cycles = int'(watch.status_r - watch.stop_act);
      if (idle_cycles > worst_idle) worst_idle = idle_cycles;
    end

    // Hold STOP and read STATUS again, through the rest of a running pass where asked
    env.cycles(HOLD);
    env.axil.rd(REG_STATUS, v);
    while (hold_through_pass && chw_tb_mode_pkg::st_active && !env.axil.dead) begin
      env.cycles(16);
      env.axil.rd(REG_STATUS, v);
    end
    chw_log::check(watch.late_requests == c0[0], $sformatf(
                   "%s: a burst was presented with STOP set after the bus went quiet: %s", tag,
                   watch.late_msg));
    chw_log::check(watch.stop_bursts == c0[1], $sformatf(
                   "%s: a new burst was presented with STOP set: %s", tag, watch.stop_bursts_msg));
    chw_log::check(watch.idle_early == c0[2], $sformatf("%s: %s", tag, watch.idle_early_msg));
    chw_log::check(watch.idle_late == c0[3], $sformatf("%s: %s", tag, watch.idle_late_msg));
    chw_log::check(watch.layer_after_idle == c0[4], $sformatf("%s: %s", tag,
                                                              watch.layer_after_idle_msg));
    chw_log::check(watch.take_in_stop == c0[5], $sformatf("%s: %s", tag, watch.take_in_stop_msg));
    chw_log::check(!idle || (watch.bus_quiet() && !env.axi.busy()), $sformatf(
                   "%s: transactions left on the bus while STOP holds (%s)", tag, watch.describe()));
  endtask

  // Clear STOP and go back to the memory timing between events
  task release_stop();
    env.axil.wr(REG_CTRL, CTRL_ENABLE);
    restore_knobs();
  endtask

  // One STOP aimed at an event, settled and cleared; returns the offset reached
  task episode(string tag, int kind, int d, bit [39:0] lo, bit [39:0] hi, output bit done,
               output int got, input int limit = ARM_LIMIT);
    bit armed;
    got = 100000;
    arm(kind == SWEEP_RECORD ? SWEEP_B : kind, lo, hi, limit, armed);
    done = armed;
    if (!armed) begin
      chw_log::note($sformatf("%s: no %s came to aim at", tag, sweep_event_name(kind)));
      return;
    end
    finish_episode(tag, kind, d, got);
  endtask

  // Hold an event in the background while placed jobs are pushed; returns whether it was held
  task arm_behind_pushes(int kind, bit [39:0] lo, bit [39:0] hi, chw_job jobs[$], int limit,
                         output bit armed, input bit first_predicted = 0);
    bit finished;
    bit held;
    finished = 0;
    fork
      begin
        arm(kind == SWEEP_RECORD ? SWEEP_B : kind, lo, hi, limit, held);
        finished = 1;
      end
    join_none
    foreach (jobs[i]) submit_job(jobs[i], 1, i == 0 && first_predicted);
    wait (finished);
    armed = held;
  endtask

  task arm_behind_push(int kind, bit [39:0] lo, bit [39:0] hi, chw_job j, int limit,
                       output bit armed);
    arm_behind_pushes(kind, lo, hi, '{j}, limit, armed);
  endtask

  // Aim STOP at the held event, settle and clear it
  task finish_episode(string tag, int kind, int d, output int got);
    bit idle;
    int failed_before;
    failed_before = chw_log::failed;
    aim_write(kind == SWEEP_RECORD ? SWEEP_B : kind, kind,
              kind == SWEEP_RECORD ? d + record_lag : d, CTRL_ENABLE | CTRL_STOP);
    settle(tag, idle);
    got = realized(kind);
    hits[kind*100000+got+1000] = 1;
    classify();
    chw_log::note($sformatf("%s: STOP acted %0d cycles after the event, IDLE read 1 %0d cycles later",
                            tag, got, idle ? int'(watch.status_r - watch.stop_act) : -1));
    if (chw_log::failed != failed_before)
      chw_log::note($sformatf(
                    "%s: CASE FAILED: %s, STOP (CTRL 0x%0h) aimed %0d cycles after the %s, acted in cycle %0d, %0d cycles after it (event in cycle %0d)",
                    tag, traffic, CTRL_ENABLE | CTRL_STOP, d, sweep_event_name(kind),
                    watch.stop_act, got, watch.marked_at[kind]));
    release_stop();
    close_case(tag, failed_before);
  endtask

  // Note where the STOP met the layers of a job
  function void classify();
    if (watch.stop_layers != 0) in_layer++;
    else if (chw_tb_mon_pkg::executions == watch.stop_executions) before_layer++;
    else after_layer++;
  endfunction

  // Count a case as failed where checks failed while it ran
  function void close_case(string tag, int failed_before);
    cases++;
    if (chw_log::failed != failed_before) begin
      failures++;
      chw_log::note($sformatf("%s: FAILED", tag));
    end
  endfunction

  // Check that every offset of a kind in the sweep was reached
  function void check_offsets(int kind, int first, int last);
    string missing;
    int n;
    missing = "";
    n = 0;
    for (int d = first; d <= last; d++)
    if (!hits.exists(kind * 100000 + d + 1000)) begin
      n++;
      missing = {missing, $sformatf(" %0d", d)};
    end
    chw_log::note($sformatf("%s: STOP %0d to %0d cycles after the %s, %0d offsets not reached%s",
                            name, first, last, sweep_event_name(kind), n, missing));
    chw_log::check(n == 0, $sformatf("%s: offsets after the %s never reached:%s", name,
                                     sweep_event_name(kind), missing));
  endfunction

  // Report the cases at the end
  function void summary();
    chw_log::note($sformatf(
                  "%s: %0d of %0d cases failed, longest STOP to IDLE %0d cycles, STOP before a layer start %0d, in a layer %0d, after %0d",
                  name, failures, cases, worst_idle, before_layer, in_layer, after_layer));
    chw_log::note($sformatf("%s: %0d STATUS reads judged against the IDLE definition", name,
                            watch.status_reads));
    chw_log::note($sformatf(
                  "%s: %0d bursts presented in the %0d cycles after STOP acted, the latest %0d cycles after",
                  name, watch.grace_bursts, watch.stop_grace, watch.grace_latest));
  endfunction

  // Return a job of two LOADs and two STOREs of many bursts, one pair contiguous and one strided
  function chw_job xfer_job(string tag, int k);
    chw_job j;
    byte unsigned b[];
    bit [39:0] m;
    bit [19:0] base;
    bit [19:0] spad_a;
    bit [19:0] spad_b;
    int na;
    int run;
    int n1;
    int mem_s1;
    int spad_s1;
    int out_s1;
    base = 20'h10000 + 20'((k % 6) * 'h6000);
    j = new();
    j.name = tag;

    // Contiguous load and its store
    na = $urandom_range(2500, 5000);
    env.random_bytes(b, na);
    m = env.alloc_mem(na);
    env.mem_write(m, b);
    spad_a = base + 20'($urandom_range(0, 63));
    j.add_xfer(env.xfer(0, m, spad_a, na, 1, 1, 0, 0, 0, 0), 0);

    // Strided load of two planes of runs
    run = $urandom_range(100, 400);
    n1 = $urandom_range(3, 6);
    mem_s1 = run + $urandom_range(0, 300);
    env.random_bytes(b, mem_s1 * n1 * 2);
    m = env.alloc_mem(b.size());
    env.mem_write(m, b);
    spad_b = base + 20'h3000 + 20'($urandom_range(0, 63));
    spad_s1 = run + 8 * $urandom_range(0, 4);
    j.add_xfer(env.xfer(0, m, spad_b, run, n1, 2, mem_s1, mem_s1 * n1, spad_s1, spad_s1 * n1), 1);

    // Stores of both regions to new places
    j.add_xfer(env.xfer(1, env.alloc_mem(na), spad_a, na, 1, 1, 0, 0, 0, 0), 1);
    out_s1 = run + $urandom_range(0, 200);
    j.add_xfer(env.xfer(1, env.alloc_mem(out_s1 * n1 * 2), spad_b, run, n1, 2, out_s1, out_s1 * n1,
                        spad_s1, spad_s1 * n1), 1);
    return j;
  endfunction

  // Add a STORE of a few bytes within one 32-byte line; returns the line's address
  function bit [39:0] add_final_store(chw_job j, bit [19:0] spad);
    bit [39:0] m;
    m = env.alloc_mem(64, 1) + 40'($urandom_range(0, 8));
    j.add_xfer(env.xfer(1, m, spad, $urandom_range(8, 24), 1, 1, 0, 0, 0, 0), 1);
    return {m[39:5], 5'd0};
  endfunction

  // Measure the cycles from the B response of a job's last STORE to the rise of o_irq
  task calibrate_record();
    chw_job j;
    bit [39:0] line;
    bit [31:0] st;
    int n;
    poll_records();
    j = new();
    j.name = {name, " record calibration"};
    line = add_final_store(j, 20'h08000);
    watch.mark(SWEEP_RECORD);
    submit_job(j);
    n = 0;
    while (!watch.marked[SWEEP_RECORD] && n < RECORD_WAIT) begin
      env.cycles(10);
      n += 10;
    end
    record_lag = int'(watch.marked_at[SWEEP_RECORD] - watch.at[SWEEP_B]);
    chw_log::note($sformatf("%s: o_irq rises %0d cycles after the B response of a job's last STORE",
                            name, record_lag));
    chw_log::check(watch.marked[SWEEP_RECORD] && record_lag > 0 && record_lag < 200, $sformatf(
                   "%s: the record of a one-STORE job raised no o_irq after its B response", name));
    drain_records({name, " record calibration"});
  endtask

  // Return a job of two small LOADs, two small STOREs and a last STORE of one line, whose
  // descriptors straddle a 4 KiB page; the line goes to final_line
  function chw_job straddle_job(string tag, int k, output bit [39:0] final_line);
    chw_job j;
    byte unsigned b[];
    bit [39:0] m;
    bit [39:0] page;
    bit [19:0] base;
    int n1;
    int n2;
    base = 20'h40000 + 20'((k % 8) * 'h1000);
    j = new();
    j.name = tag;
    n1 = $urandom_range(100, 300);
    env.random_bytes(b, n1);
    m = env.alloc_mem(n1);
    env.mem_write(m, b);
    j.add_xfer(env.xfer(0, m, base + 20'($urandom_range(0, 31)), n1, 1, 1, 0, 0, 0, 0), 0);
    n2 = $urandom_range(60, 200);
    env.random_bytes(b, n2);
    m = env.alloc_mem(n2);
    env.mem_write(m, b);
    j.add_xfer(env.xfer(0, m, base + 20'h400, n2, 1, 1, 0, 0, 0, 0), 1);
    j.add_xfer(env.xfer(1, env.alloc_mem(n1), j.descs[0].xfer.spad_addr, n1, 1, 1, 0, 0, 0, 0), 1);
    j.add_xfer(env.xfer(1, env.alloc_mem(n2), base + 20'h400, n2, 1, 1, 0, 0, 0, 0), 1);
    final_line = add_final_store(j, base + 20'h400);

    // Place the descriptors so that one to four of them lie below a page boundary
    page = (env.desc_next + 40'd320 + 40'hfff) & ~40'hfff;
    if (page > 40'h00_080f_e000) page = 40'h00_0800_1000;
    env.desc_next = page - 40'(64 * $urandom_range(1, 4));
    env.place(j);
    return j;
  endfunction

  // Return a job of one LOAD and its STORE back, with a last STORE of one line
  function chw_job small_job(string tag, int bytes, output bit [39:0] final_line);
    chw_job j;
    byte unsigned b[];
    bit [39:0] m;
    bit [19:0] spad;
    spad = 20'h60000 + 20'($urandom_range(0, 255));
    env.random_bytes(b, bytes);
    m = env.alloc_mem(bytes);
    env.mem_write(m, b);
    j = new();
    j.name = tag;
    j.add_xfer(env.xfer(0, m, spad, bytes, 1, 1, 0, 0, 0, 0), 0);
    j.add_xfer(env.xfer(1, env.alloc_mem(bytes), spad, bytes, 1, 1, 0, 0, 0, 0), 1);
    final_line = add_final_store(j, spad);
    return j;
  endfunction

  // Return the layer of the compute traffic, placed and with its operands loaded by a job
  task compute_layer(bit depthwise, output chw_layer_cfg l);
    chw_job j;
    if (depthwise) begin
      int channels;
      l = plain_layer(3, 3, 0, 12, 20, 48, 48, 0, 0, 1, 1, 1, 1);
      l.depthwise = 1;
      channels = l.c_in;
      l.c_in = 1;
      l.choose_params();
      l.c_in = channels;
    end else l = plain_layer(3, 3, 0, 8, 8, 32, 32, 0, 0, 1, 1, 1, 1);
    l.choose_pitches(1);
    env.place_layer(l);
    chw_log::note($sformatf("%s: %s", name, l.describe()));
    j = new();
    j.name = {name, " operands"};
    env.add_loads(j, l);
    submit_job(j);
    drain_records(j.name);
  endtask

  // Return a job of the layer and a STORE of its outputs, placed
  function chw_job layer_store_job(chw_layer_cfg l, string tag);
    chw_job j;
    j = new();
    j.name = tag;
    j.add_layer(l, 1);
    void'(env.add_store(j, l));
    env.place(j);
    return j;
  endfunction

  // Read SELFTEST_STATUS
  task selftest_status(output bit [31:0] v);
    env.axil.rd(REG_SELFTEST_STATUS, v);
  endtask
endclass

// STOP aimed at AXI4 events of jobs of LOADs and STOREs of many bursts, under memory latency
// and R and B backpressure; side 0 aims at reads, 1 at writes, 2 at both with the scrub running
class test_stop_sweep_xfer extends chw_stop_sweep_test;
  int side;
  int kinds[$];
  int made;

  function new(chw_env env, string name, int side);
    super.new(env, name);
    this.side = side;
    case (side)
      0: kinds = '{SWEEP_AR, SWEEP_R_LAST};
      1: kinds = '{SWEEP_AW, SWEEP_W_FIRST, SWEEP_B};
      default: kinds = '{SWEEP_AR, SWEEP_AW, SWEEP_W_FIRST, SWEEP_R_LAST, SWEEP_B};
    endcase
    traffic = side == 2 ? "LOAD and STORE jobs with the scrub every 4 cycles" :
        "LOAD and STORE jobs of many bursts";
  endfunction

  // Keep jobs queued behind the running one
  task keep_fed(int n);
    poll_records();
    while (pending.size() < n && !env.axil.dead) begin
      chw_job j;
      j = xfer_job($sformatf("%s job %0d", name, made), made);
      made++;
      submit_job(j);
    end
  endtask

  task run();
    bit alive;
    bit [31:0] v;
    int sweeps_before;
    int rounds;
    int adjust;
    begin_test(alive);
    if (!alive) return;

    // Run the scrub at its fastest, with a step every 4 cycles
    if (side == 2) begin
      env.axil.wr(REG_SCRUB_INTERVAL, 32'd4);
      env.axil.wr(REG_SCRUB_INTERVAL_ALERT, 32'd4);
      env.axil.rd(REG_SCRUB_SWEEPS, v);
      sweeps_before = int'(v);
    end

    // Each offset once per kind, or with the scrub one kind per offset in each of two rounds
    rounds = side == 2 ? 2 : 1;
    for (int r = 0; r < rounds; r++)
    for (int d = first_offset; d <= last_offset && !env.axil.dead; d++)
    for (int k = 0; k < kinds.size(); k++) begin
      int kind;
      if (side == 2 && k != (d + 2 * r) % kinds.size()) continue;
      kind = kinds[k];
      adjust = 0;
      for (int attempt = 0; attempt < 4; attempt++) begin
        bit done;
        int got;
        keep_fed(3);
        episode($sformatf("%s STOP %0d after the %s", name, d, sweep_event_name(kind)), kind,
                d + adjust, 40'd0, '1, done, got);
        if (done && got == d) break;
        if (done && got > -1000 && got < 1000) adjust += d - got;
      end
    end
    drain_records({name, " end"});
    env.check_memory(name);
    if (side == 2) begin
      env.axil.rd(REG_SCRUB_SWEEPS, v);
      chw_log::note($sformatf("%s: SCRUB_SWEEPS went from %0d to %0d", name, sweeps_before, v));
      check_any_offsets();
    end else foreach (kinds[k]) check_offsets(kinds[k], first_offset, last_offset);
    summary();
  endtask

  // Check that every offset was reached after one kind or another
  function void check_any_offsets();
    string missing;
    missing = "";
    for (int d = first_offset; d <= last_offset; d++) begin
      bit found;
      found = 0;
      foreach (kinds[k]) if (hits.exists(kinds[k] * 100000 + d + 1000)) found = 1;
      if (!found) missing = {missing, $sformatf(" %0d", d)};
    end
    chw_log::check(missing == "", $sformatf("%s: offsets never reached:%s", name, missing));
  endfunction
endclass

// STOP aimed from the last beat of the descriptor read of a job of a layer and a STORE, so that
// it meets the layer's start and its computing
class test_stop_sweep_layer extends chw_stop_sweep_test;
  bit depthwise;

  function new(chw_env env, string name, bit depthwise);
    super.new(env, name);
    this.depthwise = depthwise;
    traffic = depthwise ? "a DWCONV layer and a STORE" : "a CONV layer and a STORE";
  endfunction

  task run();
    bit alive;
    chw_layer_cfg l;
    int offsets[$];
    int adjust;
    begin_test(alive);
    if (!alive) return;
    if (depthwise && !env.model.has_dw) begin
      chw_log::check(0, $sformatf("%s: the build has no depthwise engine", name));
      return;
    end
    set_traffic(70, 70, 70, 60, 50, 16, 48);
    compute_layer(depthwise, l);

    // Every offset of the sweep, then offsets that reach into the layer's computing
    for (int d = first_offset; d <= last_offset; d++) offsets.push_back(d);
    if (last_offset >= 60) offsets = {offsets, 80, 110, 150, 200, 260, 330, 420, 520, 650, 800};
    foreach (offsets[i]) begin
      int d;
      d = offsets[i];
      adjust = 0;
      for (int attempt = 0; attempt < 4 && !env.axil.dead; attempt++) begin
        chw_job j;
        bit armed;
        int got;
        string tag;
        tag = $sformatf("%s STOP %0d after the descriptor read", name, d);
        j = layer_store_job(l, tag);
        arm_behind_push(SWEEP_R_LAST, j.addr, j.addr + 40'(64 * j.descs.size()), j, 3000, armed);
        if (!armed) chw_log::note($sformatf("%s: the descriptor read was not held", tag));
        else finish_episode(tag, SWEEP_R_LAST, d + adjust, got);
        drain_records(tag);
        if (armed && got == d) break;
        if (armed && got > -1000 && got < 1000) adjust += d - got;
      end
    end
    env.check_memory(name);
    check_offsets(SWEEP_R_LAST, first_offset, last_offset);
    summary();
  endtask
endclass

// STOP aimed at descriptor reads and completion records of a queue of jobs whose descriptors
// straddle a 4 KiB page
class test_stop_sweep_queue extends chw_stop_sweep_test;
  bit [39:0] lines[int];
  int made;

  function new(chw_env env, string name);
    super.new(env, name);
    traffic = "a queue of jobs with descriptors across a 4 KiB page";
  endfunction

  // Keep several jobs queued
  task keep_fed(int n);
    poll_records();
    while (pending.size() < n && !env.axil.dead) begin
      chw_job j;
      bit [39:0] line;
      j = straddle_job($sformatf("%s job %0d", name, made), made, line);
      made++;
      submit_job(j, 1);
      lines[j.id] = line;
    end
  endtask

  task run();
    bit alive;
    int kinds[3] = '{SWEEP_AR, SWEEP_R_LAST, SWEEP_RECORD};
    int adjust;
    begin_test(alive);
    if (!alive) return;
    calibrate_record();
    for (int d = first_offset; d <= last_offset && !env.axil.dead; d++)
    foreach (kinds[k]) begin
      int kind;
      kind = kinds[k];
      adjust = 0;
      for (int attempt = 0; attempt < (kind == SWEEP_RECORD ? 8 : 4); attempt++) begin
        bit done;
        int got;
        bit [39:0] lo;
        bit [39:0] hi;
        string tag;
        tag = $sformatf("%s STOP %0d after the %s", name, d, sweep_event_name(kind));
        keep_fed(5);
        if (kind == SWEEP_RECORD) begin
          int id;
          id = pending[0].id;
          lo = lines[id];
          hi = lo + 40'd32;
        end else begin
          lo = 40'h00_0800_0000;
          hi = 40'h00_0810_0000;
        end
        episode(tag, kind, d + adjust, lo, hi, done, got, 6000);
        if (done && got == d) break;
        if (done && got > -1000 && got < 1000) adjust += d - got;
      end
    end
    drain_records({name, " end"});
    env.check_memory(name);
    foreach (kinds[k]) check_offsets(kinds[k], first_offset, last_offset);
    summary();
  endtask
endclass

// STOP aimed at a self-test pass: from the record of the job that it follows (anchor 0), or from
// the pass's end with a job waiting behind it (anchor 1)
class test_stop_sweep_selftest extends chw_stop_sweep_test;
  int anchor;
  int pass_cycles;

  function new(chw_env env, string name, int anchor);
    super.new(env, name);
    this.anchor = anchor;
    hold_through_pass = anchor == 0;
    traffic = anchor == 0 ? "a job with a self-test pass requested behind it and a job queued" :
        "a self-test pass with a job queued behind it";
  endfunction

  task run();
    bit alive;
    bit [31:0] st;
    begin_test(alive);
    if (!alive) return;
    set_traffic(70, 70, 70, 60, 50, 8, 32);
    calibrate_record();
    pass({name, " calibration"}, st);
    pass_cycles = chw_tb_mode_pkg::st_last_cycles;
    chw_log::note($sformatf("%s: a pass holds the array for %0d cycles", name, pass_cycles));
    for (int d = first_offset; d <= last_offset && !env.axil.dead; d++) begin
      int adjust;
      int got;
      adjust = 0;
      for (int attempt = 0; attempt < (anchor == 0 ? 5 : 1); attempt++) begin
        one_case(d, d + adjust, got);
        if (got == d) break;
        if (got > -1000 && got < 1000) adjust += d - got;
      end
    end
    env.check_memory(name);
    if (anchor == 0) check_offsets(SWEEP_RECORD, first_offset, last_offset);
    else check_offsets(SWEEP_EVENTS, first_offset, last_offset);
    summary();
  endtask

  // One pass with a STOP aimed at an offset; returns the offset reached
  task one_case(int d, int aim, output int got);
    bit [31:0] st0;
    bit [31:0] st;
    bit [39:0] line;
    bit ok;
    bit idle;
    int passes0;
    int overlap0;
    int failed_before;
    string tag;
    chw_job r;
    chw_job j;
    got = 100000;
    failed_before = chw_log::failed;
    tag = $sformatf("%s STOP %0d after the %s", name, d, anchor == 0 ? "record ahead of the pass" :
                    "pass's end");
    selftest_status(st0);
    passes0  = chw_tb_mode_pkg::st_passes;
    overlap0 = chw_tb_mode_pkg::st_job_overlap;
    if (anchor == 0) begin
      bit armed;

      // A job R runs, a pass is requested while it runs, and job J waits behind both
      r = small_job({tag, " R"}, 2048, line);
      env.place(r);
      submit_job(r, 1);
      env.axil.wr(REG_SELFTEST_CTRL, 32'h1);
      j = small_job({tag, " J"}, 256, line);
      env.place(j);
      submit_job(j, 1);
      episode(tag, SWEEP_RECORD, aim, lines_of(r), lines_of(r) + 40'd32, ok, got, 8000);
      chw_log::note($sformatf(
                    "%s: the pass took the array %0d cycles after STOP acted, AR handshakes %0d, first IDLE read 1 in cycle %0d",
                    tag, longint'(chw_tb_mode_pkg::st_rise_cycle) - longint'(watch.stop_act),
                    watch.ar, watch.idle_in_stop_cycle));
    end else begin
      longint unsigned skew;
      longint unsigned target;

      // A pass runs and job J is pushed during it
      env.axil.wr(REG_SELFTEST_CTRL, 32'h1);
      wait_pass_start(tag, ok);
      if (!ok) return;
      j = small_job({tag, " J"}, 256, line);
      env.place(j);
      submit_job(j, 1);

      // Aim at the pass's last cycle as the monitor counts it, from its length
      fall();
      skew = env.sys.cycle - chw_tb_mon_pkg::cycle;
      target = chw_tb_mode_pkg::st_rise_cycle + longint'(pass_cycles) + skew + longint'(aim);
      if (target < env.sys.cycle + longint'(write_latency) + 1) begin
        chw_log::check(0, $sformatf("%s: the push took too long to aim the STOP", tag));
        return;
      end
      wait_cycle(target - longint'(write_latency));
      env.axil.wr(REG_CTRL, CTRL_ENABLE | CTRL_STOP);
      settle(tag, idle);
      wait_pass_end(tag);
      got = int'(longint'(watch.stop_act) - longint'(chw_tb_mode_pkg::st_fall_cycle + skew));
      hits[SWEEP_EVENTS*100000+got+1000] = 1;
      chw_log::note($sformatf("%s: STOP acted %0d cycles after the pass ended, IDLE read 1 %0d cycles after STOP",
                              tag, got, idle ? int'(watch.status_r - watch.stop_act) : -1));
      if (chw_log::failed != failed_before)
        chw_log::note($sformatf("%s: CASE FAILED: %s, STOP acted in cycle %0d, %0d cycles after the pass ended",
                                tag, traffic, watch.stop_act, got));
      release_stop();
    end

    // Every job ends, and the pass ran once to its end without meeting a job
    drain_records(tag);
    wait_pass_end(tag);
    selftest_status(st);
    chw_log::check(st[0] && !st[1] && !st[3] && !st[7] && int'(st[15:8]) == int'(st0[15:8]) + 1,
                   $sformatf("%s: SELFTEST_STATUS 0x%08h after 0x%08h, expected one more clean pass",
                             tag, st, st0));
    chw_log::check(chw_tb_mode_pkg::st_passes == passes0 + 1, $sformatf(
                   "%s: %0d passes handed the array back, expected 1", tag,
                   chw_tb_mode_pkg::st_passes - passes0));
    chw_log::check(chw_tb_mode_pkg::st_job_overlap == overlap0, $sformatf(
                   "%s: a pass and a job were active together", tag));
    chw_log::check(chw_tb_mode_pkg::st_last_cycles <= 4096, $sformatf(
                   "%s: the pass held the array %0d cycles, limit 4,096", tag,
                   chw_tb_mode_pkg::st_last_cycles));
    if (anchor == 1) close_case(tag, failed_before);
  endtask

  // Return the line of a job's last STORE
  function bit [39:0] lines_of(chw_job j);
    chw_xfer_cfg x;
    x = j.descs[j.descs.size()-1].xfer;
    return {x.mem_addr[39:5], 5'd0};
  endfunction
endclass

// The stop-then-reset procedure after a STOP aimed at each kind of traffic: reset once IDLE
// reads 1 with STOP set, with nothing left on the bus, and a job after the reset
class test_stop_sweep_reset extends chw_stop_sweep_test;
  function new(chw_env env, string name);
    super.new(env, name);
  endfunction

  task run();
    bit alive;
    int traffics[12] = '{0, 0, 0, 0, 0, 1, 1, 2, 3, 3, 4, 5};
    int kinds[12] = '{
        SWEEP_AR,
        SWEEP_W_FIRST,
        SWEEP_B,
        SWEEP_R_LAST,
        SWEEP_AW,
        SWEEP_R_LAST,
        SWEEP_R_LAST,
        SWEEP_R_LAST,
        SWEEP_RECORD,
        SWEEP_AR,
        SWEEP_EVENTS,
        SWEEP_R_LAST
    };
    int offsets[12] = '{0, 1, 0, 2, 5, 30, 300, 40, 0, 1, 0, 3};
    begin_test(alive);
    if (!alive) return;

    // Run the cases from +sweep_first to +sweep_last of the plan, all by default
    if (!$test$plusargs("sweep_last=")) last_offset = 11;

    // Traffic 0 is transfers, 1 CONV, 2 DWCONV, 3 a queue across a page, 4 a self-test pass and
    // 5 transfers with the scrub
    foreach (traffics[i]) begin
      if (i < first_offset || i > last_offset) continue;
      if (traffics[i] == 2 && !env.model.has_dw) continue;
      one_case(traffics[i], kinds[i], offsets[i]);
    end
    summary();
  endtask

  task one_case(int kind_of_traffic, int kind, int d);
    string names[6] = '{"transfers", "CONV", "DWCONV", "queue across a page", "self-test pass",
                        "transfers with the scrub"};
    string tag;
    bit armed;
    bit idle;
    bit [39:0] line;
    int failed_before;
    chw_job j;
    chw_layer_cfg l;
    failed_before = chw_log::failed;
    tag = $sformatf("%s %s, STOP %0d after the %s", name, names[kind_of_traffic], d,
                    kind == SWEEP_EVENTS ? "pass's end" : sweep_event_name(kind));
    traffic = names[kind_of_traffic];
    chw_log::note({tag, ": start"});
    restart();
    if (env.axil.dead) return;
    restore_knobs();
    armed = 0;
    case (kind_of_traffic)
      0, 5: begin
        if (kind_of_traffic == 5) begin
          env.axil.wr(REG_SCRUB_INTERVAL, 32'd4);
          env.axil.wr(REG_SCRUB_INTERVAL_ALERT, 32'd4);
        end
        for (int k = 0; k < 2; k++) submit_job(xfer_job($sformatf("%s job %0d", tag, k), k));
        arm(kind, 40'd0, '1, ARM_LIMIT, armed);
      end
      1, 2: begin
        compute_layer(kind_of_traffic == 2, l);
        j = layer_store_job(l, tag);
        arm_behind_push(kind, j.addr, j.addr + 40'(64 * j.descs.size()), j, 3000, armed);
      end
      3: begin
        calibrate_record();
        for (int k = 0; k < 3; k++) begin
          j = straddle_job($sformatf("%s job %0d", tag, k), k, line);
          submit_job(j, 1);
        end
        if (kind == SWEEP_RECORD) begin
          line = pending[0].descs[4].xfer.mem_addr;
          arm(SWEEP_B, {line[39:5], 5'd0}, {line[39:5], 5'd0} + 40'd32, 6000, armed);
        end else arm(kind, 40'h00_0800_0000, 40'h00_0810_0000, 6000, armed);
      end
      default: begin
        bit [31:0] st;
        bit ok;
        longint unsigned skew;
        pass({tag, " calibration"}, st);
        env.axil.wr(REG_SELFTEST_CTRL, 32'h1);
        wait_pass_start(tag, ok);
        if (!ok) return;
        j = small_job({tag, " J"}, 256, line);
        env.place(j);
        submit_job(j, 1);
        fall();
        skew = env.sys.cycle - chw_tb_mon_pkg::cycle;
        wait_cycle(chw_tb_mode_pkg::st_rise_cycle + longint'(chw_tb_mode_pkg::st_last_cycles) +
                   skew + longint'(d) - longint'(write_latency));
        env.axil.wr(REG_CTRL, CTRL_ENABLE | CTRL_STOP);
      end
    endcase
    if (kind_of_traffic != 4) begin
      if (!armed) begin
        chw_log::check(0, $sformatf("%s: no %s came to aim at", tag, sweep_event_name(kind)));
        return;
      end
      aim_write(kind == SWEEP_RECORD ? SWEEP_B : kind, kind,
                kind == SWEEP_RECORD ? d + record_lag : d, CTRL_ENABLE | CTRL_STOP);
    end
    settle(tag, idle);

    // Reset with nothing outstanding or presented on the bus
    chw_log::check(idle && watch.bus_quiet() && !env.axi.busy() &&
                   env.axi.vif.arvalid !== 1'b1 && env.axi.vif.awvalid !== 1'b1 &&
                   env.axi.vif.wvalid !== 1'b1, $sformatf(
                   "%s: reset with IDLE %0b and a partial transaction on the bus (%s)", tag, idle,
                   watch.describe()));
    foreach (pending[k]) env.forget_job(pending[k]);
    restart();
    if (env.axil.dead) return;
    restore_knobs();

    // A job after the reset
    j = small_job({tag, " after the reset"}, 700, line);
    submit_job(j);
    drain_records(j.name);
    env.check_memory(tag);
    if (chw_log::failed != failed_before)
      chw_log::note($sformatf("%s: CASE FAILED: %s, STOP acted in cycle %0d", tag, traffic,
                              watch.stop_act));
    close_case(tag, failed_before);
  endtask
endclass

// STOP meeting RESUME, FLUSH, a push, ENABLE, and aborts by bus and descriptor errors
class test_stop_meet extends chw_stop_sweep_test;
  int made;

  function new(chw_env env, string name);
    super.new(env, name);
    traffic = "STOP meeting other requests";
  endfunction

  // Read STATUS fields
  task status_fields(output bit halted, output bit busy, output int queued, output int records);
    bit [31:0] v;
    env.axil.rd(REG_STATUS, v);
    halted = v[1];
    busy = v[6];
    queued = int'(v[11:8]);
    records = int'(v[15:12]);
  endtask

  // Return a job whose descriptor at an index fails validation
  function chw_job bad_job(string tag, int index);
    chw_job j;
    bit [39:0] line;
    j = small_job(tag, 200, line);
    j.descs[index].freeze();
    j.descs[index].raw[0][3:0] = 4'd0;
    return j;
  endfunction

  // Wait for the record of the oldest pending job without resuming, and check HALTED after it
  task wait_abort(string tag);
    int n;
    int count_before;
    bit halted;
    bit busy;
    int queued;
    int records;
    count_before = pending.size();
    n = 0;
    while (pending.size() == count_before && n < RECORD_WAIT && !env.axil.dead) begin
      poll_records(0);
      if (pending.size() == count_before) begin
        env.cycles(50);
        n += 50;
      end
    end
    chw_log::check(pending.size() < count_before, $sformatf("%s: no record of the aborted job", tag));
    status_fields(halted, busy, queued, records);
    chw_log::check(halted, $sformatf("%s: STATUS.HALTED not set after an aborted job", tag));
  endtask

  // Hold a state for a while and check that no job is taken and no burst is issued
  task check_still(string tag, int cycles, int exp_queued, bit exp_halted);
    longint unsigned ar0;
    longint unsigned aw0;
    bit halted;
    bit busy;
    int queued;
    int records;
    ar0 = watch.ar;
    aw0 = watch.aw;
    env.cycles(cycles);
    status_fields(halted, busy, queued, records);
    chw_log::check(watch.ar == ar0 && watch.aw == aw0, $sformatf(
                   "%s: %0d AR and %0d AW handshakes while nothing may run", tag, watch.ar - ar0,
                   watch.aw - aw0));
    chw_log::check(!busy && queued == exp_queued && halted == exp_halted, $sformatf(
                   "%s: STATUS BUSY %0b, queue level %0d, HALTED %0b, expected 0, %0d and %0b",
                   tag, busy, queued, halted, exp_queued, exp_halted));
  endtask

  // Drop jobs that a flush removed, which never run
  task forget_flushed(string tag, int keep);
    while (pending.size() > keep) begin
      chw_job j;
      j = pending.pop_back();
      env.forget_job(j);
      chw_log::note($sformatf("%s: %s was flushed", tag, j.name));
    end
  endtask

  // Run one clean job
  task clean(string tag);
    chw_job j;
    bit [39:0] line;
    j = small_job({tag, " clean job"}, 300, line);
    submit_job(j);
    drain_records(j.name);
  endtask

  task run();
    bit alive;
    int desc_offsets[5] = '{0, 1, 3, 6, 12};
    begin_test(alive);
    if (!alive) return;
    resume_halted(0);
    resume_halted(1);
    flush_running();
    push_stopped();
    enable_cleared();
    for (int d = 0; d <= 8; d += 2) bus_error(0, d);
    for (int d = 0; d <= 4; d += 2) bus_error(1, d);
    foreach (desc_offsets[i]) desc_error(desc_offsets[i]);
    env.check_memory(name);
    summary();
  endtask

  // CTRL = ENABLE | STOP | RESUME (and FLUSH) in one write while halted with two jobs queued
  task resume_halted(bit flush);
    string tag;
    int failed_before;
    bit [39:0] line;
    failed_before = chw_log::failed;
    tag = $sformatf("%s STOP with RESUME%s while halted", name, flush ? " and FLUSH" : "");
    submit_job(bad_job({tag, " bad"}, 0));
    for (int k = 0; k < 2; k++) begin
      chw_job j;
      j = small_job($sformatf("%s queued %0d", tag, k), 300, line);
      env.place(j);
      submit_job(j, 1);
    end
    wait_abort(tag);
    check_still({tag, ", halted"}, 200, 2, 1);
    env.axil.wr(REG_CTRL, CTRL_ENABLE | CTRL_STOP | CTRL_RESUME | (flush ? CTRL_FLUSH : 0));
    check_still({tag, ", after the write"}, 600, flush ? 0 : 2, 0);
    if (flush) forget_flushed(tag, 0);
    release_stop();
    if (flush) begin
      env.cycles(2000);
      poll_records();
      clean(tag);
    end else drain_records(tag);
    close_case(tag, failed_before);
  endtask

  // CTRL = ENABLE | STOP | FLUSH aimed at an AR of a running job with two jobs queued
  task flush_running();
    string tag;
    int failed_before;
    bit armed;
    bit idle;
    bit halted;
    bit busy;
    int queued;
    int records;
    failed_before = chw_log::failed;
    tag = {name, " STOP with FLUSH while a job runs"};
    for (int k = 0; k < 3; k++) begin
      submit_job(xfer_job($sformatf("%s job %0d", tag, k), made));
      made++;
    end
    env.cycles(100);
    arm(SWEEP_AR, 40'd0, '1, ARM_LIMIT, armed);
    if (!armed) begin
      chw_log::check(0, $sformatf("%s: no AR came to aim at", tag));
      return;
    end
    aim_write(SWEEP_AR, SWEEP_AR, 0, CTRL_ENABLE | CTRL_STOP | CTRL_FLUSH);
    settle(tag, idle);
    status_fields(halted, busy, queued, records);
    chw_log::check(queued == 0, $sformatf("%s: queue level %0d after FLUSH", tag, queued));
    forget_flushed(tag, 1);
    release_stop();
    drain_records(tag);
    check_still({tag, ", after the running job"}, 2000, 0, 0);
    poll_records();
    close_case(tag, failed_before);
  endtask

  // Pushes while STOP is set wait until it is cleared
  task push_stopped();
    string tag;
    int failed_before;
    bit idle;
    bit [39:0] line;
    failed_before = chw_log::failed;
    tag = {name, " pushes with STOP set"};
    env.axil.wr(REG_CTRL, CTRL_ENABLE | CTRL_STOP);
    for (int k = 0; k < 2; k++) begin
      chw_job j;
      j = small_job($sformatf("%s job %0d", tag, k), 300, line);
      env.place(j);
      submit_job(j, 1);
    end
    settle(tag, idle);
    check_still(tag, 600, 2, 0);
    release_stop();
    drain_records(tag);
    close_case(tag, failed_before);
  endtask

  // CTRL = STOP with ENABLE clear, then CTRL = 0: the running job ends and the next waits
  task enable_cleared();
    string tag;
    int failed_before;
    bit armed;
    bit idle;
    failed_before = chw_log::failed;
    tag = {name, " STOP with ENABLE cleared"};
    for (int k = 0; k < 2; k++) begin
      submit_job(xfer_job($sformatf("%s job %0d", tag, k), made));
      made++;
    end
    arm(SWEEP_B, 40'd0, '1, ARM_LIMIT, armed);
    if (!armed) begin
      chw_log::check(0, $sformatf("%s: no B came to aim at", tag));
      return;
    end
    aim_write(SWEEP_B, SWEEP_B, 2, CTRL_STOP);
    settle(tag, idle);
    env.axil.wr(REG_CTRL, 32'd0);
    restore_knobs();
    drain_one(tag);
    check_still({tag, ", ENABLE clear"}, 2000, 1, 0);
    env.axil.wr(REG_CTRL, CTRL_ENABLE);
    drain_records(tag);
    close_case(tag, failed_before);
  endtask

  // Wait for the record of the oldest pending job
  task drain_one(string tag);
    int n;
    int count_before;
    count_before = pending.size();
    n = 0;
    while (pending.size() == count_before && n < RECORD_WAIT && !env.axil.dead) begin
      poll_records();
      if (pending.size() == count_before) begin
        env.cycles(50);
        n += 50;
      end
    end
    chw_log::check(pending.size() < count_before, $sformatf("%s: the running job never ended", tag));
  endtask

  // An error response on a LOAD (write 0) or a STORE (write 1) met by a STOP aimed at the last
  // R beat or the B response of the failing burst
  task bus_error(bit write, int d);
    string tag;
    int failed_before;
    bit armed;
    bit idle;
    bit [39:0] line;
    bit [39:0] bad;
    byte unsigned b[];
    bit [39:0] m;
    chw_job x;
    chw_job y;
    chw_err_rule rule;
    failed_before = chw_log::failed;
    tag = $sformatf("%s STOP %0d after the %s of a failing burst", name, d, write ? "B response" :
                    "last R beat");
    env.axi.clear_errors();

    // Job X moves 4 KiB, and one line in its middle fails
    env.random_bytes(b, 4096);
    m = env.alloc_mem(4096, 1);
    env.mem_write(m, b);
    x = new();
    x.name = {tag, " X"};
    x.add_xfer(env.xfer(0, m, 20'h20000, 4096, 1, 1, 0, 0, 0, 0), 0);
    bad = m + 40'd2048;
    if (write) begin
      m = env.alloc_mem(4096, 1);
      x.add_xfer(env.xfer(1, m, 20'h20000, 4096, 1, 1, 0, 0, 0, 0), 1);
      bad = m + 40'd2048;
    end
    rule = new(write, bad, bad + 40'd32, 2'b10);
    env.axi.rules.push_back(rule);
    env.place(x);
    env.predict(x);
    x.exp_status = ST_BUS_ERROR;
    x.exp_index = write ? 1 : 0;
    x.addr_from_bus = 1;
    y = small_job({tag, " Y"}, 300, line);
    env.place(y);

    // Hold the end of a burst that covers the failing line
    arm_behind_pushes(write ? SWEEP_B : SWEEP_R_LAST, bad - 40'd480, bad + 40'd1, '{x, y}, 8000,
                      armed, 1);
    if (!armed) begin
      chw_log::check(0, $sformatf("%s: the failing burst was not held", tag));
      env.axi.clear_errors();
      return;
    end
    aim_write(write ? SWEEP_B : SWEEP_R_LAST, write ? SWEEP_B : SWEEP_R_LAST, d,
              CTRL_ENABLE | CTRL_STOP);
    settle(tag, idle);
    release_stop();

    // X aborts with BUS_ERROR and the block halts; Y waits for RESUME
    wait_abort(tag);
    env.axi.clear_errors();
    check_still({tag, ", halted"}, 500, 1, 1);
    env.axil.wr(REG_CTRL, CTRL_ENABLE | CTRL_RESUME);
    drain_records(tag);
    if (chw_log::failed != failed_before)
      chw_log::note($sformatf("%s: CASE FAILED: SLVERR on 0x%010h, STOP acted in cycle %0d", tag,
                              bad, watch.stop_act));
    close_case(tag, failed_before);
  endtask

  // A job whose second descriptor fails validation, met by a STOP aimed at the last beat of its
  // descriptor read
  task desc_error(int d);
    string tag;
    int failed_before;
    bit armed;
    bit idle;
    bit [39:0] line;
    chw_job x;
    chw_job y;
    failed_before = chw_log::failed;
    tag = $sformatf("%s STOP %0d after the descriptor read of a job with a bad descriptor", name,
                    d);
    x = bad_job({tag, " X"}, 1);
    env.place(x);
    y = small_job({tag, " Y"}, 300, line);
    env.place(y);
    arm_behind_pushes(SWEEP_R_LAST, x.addr, x.addr + 40'(64 * x.descs.size()), '{x, y}, 6000,
                      armed);
    if (!armed) begin
      chw_log::check(0, $sformatf("%s: the descriptor read was not held", tag));
      return;
    end
    aim_write(SWEEP_R_LAST, SWEEP_R_LAST, d, CTRL_ENABLE | CTRL_STOP);
    settle(tag, idle);
    release_stop();
    wait_abort(tag);
    check_still({tag, ", halted"}, 500, 1, 1);
    env.axil.wr(REG_CTRL, CTRL_ENABLE | CTRL_RESUME);
    drain_records(tag);
    close_case(tag, failed_before);
  endtask
endclass

// Periodic self-test passes with a queue of jobs: every job must be taken within the bounds of
// the pass length, and the pass counters must follow the passes. Alert 0 keeps the alert low,
// alert 1 raises and drops it.
class test_selftest_periodic_starve extends chw_stop_sweep_test;
  localparam int PASS_MAX = 4096;
  localparam int HANDBACK = 16;
  localparam int TAKE_ALLOWANCE = 32;
  localparam int START_ALLOWANCE = 64;
  localparam int JOBS = 3;

  bit alert;
  chw_layer_cfg l;
  int job_cycles;
  int clean_cycles;

  // Events seen by the probes, in monitor cycles
  longint unsigned pass_start[$];
  longint unsigned pass_end[$];
  longint unsigned takes[$];
  longint unsigned ends[$];
  longint unsigned pushes[$];
  longint unsigned alert_changes[$];

  // Stretches in which a job was queued and none ran: start, length and pass starts in them
  longint unsigned wait_begin[$];
  int wait_length[$];
  int wait_passes[$];

  // Part of the test to run from +periodic_part, -1 for all
  int part;

  function new(chw_env env, string name, bit alert);
    super.new(env, name);
    this.alert = alert;
    if (!$value$plusargs("periodic_part=%d", part)) part = -1;
  endfunction

  // Note pass and job starts and ends after every edge
  task sample_events();
    bit st_r;
    bit job_r;
    bit waiting;
    longint unsigned since;
    int passes_in;
    st_r  = 0;
    job_r = 0;
    waiting = 0;
    forever begin
      @(posedge env.sys.clk);
      #1;
      if (chw_tb_mode_pkg::st_active && !st_r) begin
        pass_start.push_back(chw_tb_mon_pkg::cycle);
        passes_in++;
      end
      if (!waiting && chw_tb_mode_pkg::st_queued && !chw_tb_mode_pkg::job_active) begin
        waiting = 1;
        since = chw_tb_mon_pkg::cycle;
        passes_in = 0;
      end else if (waiting && !(chw_tb_mode_pkg::st_queued && !chw_tb_mode_pkg::job_active)) begin
        waiting = 0;
        wait_begin.push_back(since);
        wait_length.push_back(int'(chw_tb_mon_pkg::cycle - since));
        wait_passes.push_back(passes_in);
      end
      if (!chw_tb_mode_pkg::st_active && st_r) pass_end.push_back(chw_tb_mon_pkg::cycle);
      if (chw_tb_mode_pkg::job_active && !job_r) takes.push_back(chw_tb_mon_pkg::cycle);
      if (!chw_tb_mode_pkg::job_active && job_r) ends.push_back(chw_tb_mon_pkg::cycle);
      st_r  = chw_tb_mode_pkg::st_active;
      job_r = chw_tb_mode_pkg::job_active;
    end
  endtask

  function void forget_events();
    pass_start.delete();
    pass_end.delete();
    takes.delete();
    ends.delete();
    pushes.delete();
    alert_changes.delete();
    wait_begin.delete();
    wait_length.delete();
    wait_passes.delete();
  endfunction

  // Check every stretch in which a job waited: its length and the passes that began in it
  function void check_waits(string tag, int bound, int passes_allowed);
    int longest;
    longest = 0;
    foreach (wait_length[i]) begin
      if (wait_length[i] > longest) longest = wait_length[i];
      chw_log::check(wait_length[i] <= bound && wait_passes[i] <= passes_allowed, $sformatf(
                     "%s: a job waited in the queue with no job running for %0d cycles from cycle %0d, with %0d passes starting meanwhile (bound %0d cycles and %0d passes)",
                     tag, wait_length[i], wait_begin[i], wait_passes[i], bound, passes_allowed));
    end
    chw_log::note($sformatf("%s: %0d waits of a queued job, the longest %0d cycles (bound %0d)",
                            tag, wait_length.size(), longest, bound));
  endfunction

  // Return how many cycles of a queue lie in a window
  function int count_in(longint unsigned q[$], longint unsigned lo, longint unsigned hi);
    int n;
    n = 0;
    foreach (q[i]) if (q[i] > lo && q[i] < hi) n++;
    return n;
  endfunction

  // Return the first cycle of a queue after a cycle, or 0
  function longint unsigned first_after(longint unsigned q[$], longint unsigned c);
    foreach (q[i]) if (q[i] > c) return q[i];
    return 0;
  endfunction

  // Push a job of the layer and a STORE, noting when it was queued
  task push_layer_job(string tag);
    submit_job(layer_store_job(l, tag), 1);
    pushes.push_back(chw_tb_mon_pkg::cycle);
  endtask

  // Stop periodic passes and wait for a running pass to end
  task periodic_off();
    env.axil.wr(REG_SELFTEST_CTRL, 32'h0);
    env.cycles(4);
    if (chw_tb_mode_pkg::st_active) wait_pass_end({name, " periodic off"});
  endtask

  task run();
    bit alive;
    bit [31:0] st;
    fork
      sample_events();
    join_none
    begin_test(alive);
    if (!alive) return;
    set_traffic(100, 100, 100, 100, 100, 4, 16);
    env.axil.wr(REG_ALERT_HOLDOFF, 32'd0);
    compute_layer(0, l);

    // Measure a job and a clean pass
    forget_events();
    push_layer_job({name, " measure"});
    drain_records({name, " measure"});
    job_cycles = takes.size() != 0 && ends.size() != 0 ? int'(ends[0] - takes[0]) : 0;
    pass({name, " measure"}, st);
    clean_cycles = chw_tb_mode_pkg::st_last_cycles;
    chw_log::note($sformatf("%s: a job runs %0d cycles and a clean pass %0d cycles", name,
                            job_cycles, clean_cycles));
    chw_log::check(job_cycles > 40, $sformatf("%s: no job time measured", name));
    if (alert) run_alert();
    else run_low();
    periodic_off();
    env.check_memory(name);
    summary();
  endtask

  // Alert low: intervals of 0 to 3 and shorter than a job
  task run_low();
    int intervals[6];
    intervals = '{0, 1, 2, 3, job_cycles / 4, job_cycles * 3 / 4};
    foreach (intervals[i]) if (part < 0 || i / 3 == part) batch_low(intervals[i]);
  endtask

  // A queue of jobs under PERIODIC with the alert low
  task batch_low(int interval);
    string tag;
    bit [31:0] st0;
    bit [31:0] st;
    int passes0;
    int overlap0;
    int failed_before;
    longint unsigned from;
    failed_before = chw_log::failed;
    tag = $sformatf("%s interval %0d", name, interval);
    chw_log::note({tag, ": start"});
    periodic_off();
    env.axil.wr(REG_SELFTEST_INTERVAL, 32'(interval));
    selftest_status(st0);
    passes0 = chw_tb_mode_pkg::st_passes;
    overlap0 = chw_tb_mode_pkg::st_job_overlap;
    forget_events();
    from = chw_tb_mon_pkg::cycle;
    env.axil.wr(REG_SELFTEST_CTRL, 32'h2);
    env.cycles(interval + 20);
    for (int k = 0; k < JOBS; k++) push_layer_job($sformatf("%s job %0d", tag, k));
    drain_records(tag, JOBS * (PASS_MAX + job_cycles + 2000));
    periodic_off();
    selftest_status(st);
    chw_log::note($sformatf(
                  "%s: %0d passes started, %0d ended, %0d jobs taken, SELFTEST_STATUS 0x%08h", tag,
                  pass_start.size(), pass_end.size(), takes.size(), st));

    // Every queued job taken within one pass, and with interval 0 at once
    check_waits(tag, interval == 0 ? TAKE_ALLOWANCE :
                PASS_MAX + START_ALLOWANCE + TAKE_ALLOWANCE, interval == 0 ? 0 : 1);
    if (interval != 0)
      chw_log::check(takes.size() == JOBS, $sformatf(
                     "%s: %0d job starts after an idle gap, expected %0d with a pass between jobs",
                     tag, takes.size(), JOBS));

    // No pass with interval 0; otherwise each pass that ends with a job waiting hands over to it
    if (interval == 0) begin
      chw_log::check(pass_start.size() == 0, $sformatf(
                     "%s: %0d passes started with SELFTEST_INTERVAL 0", tag, pass_start.size()));
    end else begin
      foreach (pass_end[i]) begin
        longint unsigned e;
        longint unsigned t;
        longint unsigned s;
        int waiting;
        e = pass_end[i];
        waiting = count_in(pushes, from, e) - count_in(takes, from, e + 1);
        if (waiting <= 0) continue;
        t = first_after(takes, e);
        s = first_after(pass_start, e);
        chw_log::check(t != 0 && (s == 0 || t < s) && t <= e + TAKE_ALLOWANCE, $sformatf(
                       "%s: a pass ended in cycle %0d with %0d jobs waiting, and the next job was taken %s",
                       tag, e, waiting, t == 0 ? "never" : (s != 0 && s < t) ? $sformatf(
                       "only after another pass started in cycle %0d", s) : $sformatf(
                       "%0d cycles later, allowance %0d", t - e, TAKE_ALLOWANCE)));
      end

      // A request comes within every job shorter than the interval allows, so one pass runs
      // between two jobs
      for (int k = 1; k < takes.size(); k++) begin
        int n;
        n = count_in(pass_start, takes[k-1], takes[k]);
        if (interval <= job_cycles / 2)
          chw_log::check(n == 1, $sformatf("%s: %0d passes between job %0d and job %0d, expected 1",
                                           tag, n, k - 1, k));
        else
          chw_log::check(n <= 1, $sformatf("%s: %0d passes between job %0d and job %0d, expected at most 1",
                                           tag, n, k - 1, k));
      end
    end
    check_counters(tag, st0, st, passes0, 0);
    chw_log::check(chw_tb_mode_pkg::st_job_overlap == overlap0, $sformatf(
                   "%s: a pass and a job were active together", tag));
    close_case(tag, failed_before);
  endtask

  // Check the pass counters: SELFTEST_STATUS counts the passes that ran to their end, which are
  // those as long as a clean pass, and none may fail or take longer than 4,096 cycles
  function void check_counters(string tag, bit [31:0] st0, bit [31:0] st, int passes0,
                               bit abandons_allowed);
    int full;
    int cut;
    int expected;
    full = 0;
    cut  = 0;
    for (int i = 0; i < pass_end.size(); i++) begin
      int length;
      if (i >= pass_start.size()) break;
      length = int'(pass_end[i] - pass_start[i]);
      chw_log::check(length <= PASS_MAX, $sformatf("%s: a pass held the array %0d cycles, limit %0d",
                                                   tag, length, PASS_MAX));
      if (length >= clean_cycles - 1) full++;
      else cut++;
    end
    expected = int'(st0[15:8]) + full;
    if (expected > 255) expected = 255;
    chw_log::note($sformatf("%s: %0d passes ran to their end and %0d were cut short", tag, full,
                            cut));
    chw_log::check(int'(st[15:8]) == expected, $sformatf(
                   "%s: SELFTEST_STATUS counts %0d passes, expected %0d", tag, st[15:8], expected));
    chw_log::check(!st[1] && !st[3], $sformatf("%s: SELFTEST_STATUS 0x%08h shows a failed pass",
                                               tag, st));
    chw_log::check(abandons_allowed || (cut == 0 && !st[7]), $sformatf(
                   "%s: %0d passes cut short and ABANDONED %0b with the alert low", tag, cut, st[7]));
    chw_log::check(chw_tb_mode_pkg::st_passes - passes0 == pass_end.size(), $sformatf(
                   "%s: the probe counted %0d hand-backs and the sampler %0d", tag,
                   chw_tb_mode_pkg::st_passes - passes0, pass_end.size()));
  endfunction

  // Alert high with short intervals, then the alert rising and falling under a stream of jobs
  task run_alert();
    int intervals[3] = '{1, 3, 200};
    env.axil.wr(REG_ALERT_MODE, 32'd2);
    if (part != 1) foreach (intervals[i]) batch_high(intervals[i]);
    if (part != 0) toggling();
  endtask

  // A queue of jobs pushed during a periodic pass with the alert high
  task batch_high(int interval);
    string tag;
    bit [31:0] st0;
    bit [31:0] st;
    bit ok;
    int passes0;
    int overlap0;
    int failed_before;
    longint unsigned fell;
    longint unsigned restarted;
    failed_before = chw_log::failed;
    tag = $sformatf("%s alert high, interval %0d", name, interval);
    chw_log::note({tag, ": start"});
    periodic_off();
    env.sys.rad_alert <= 1'b1;
    env.cycles(8);
    env.axil.wr(REG_SELFTEST_INTERVAL, 32'(interval));
    selftest_status(st0);
    passes0 = chw_tb_mode_pkg::st_passes;
    overlap0 = chw_tb_mode_pkg::st_job_overlap;
    forget_events();
    env.axil.wr(REG_SELFTEST_CTRL, 32'h2);

    // Push the jobs into a running pass, which must give way to them
    wait_pass_start(tag, ok);
    if (!ok) return;
    env.cycles($urandom_range(50, 1500));
    for (int k = 0; k < JOBS; k++) push_layer_job($sformatf("%s job %0d", tag, k));
    drain_records(tag, JOBS * (job_cycles + 2000));
    // No request holds a job back: the pass gives way within its hand-back and none starts
    // while a job waits
    check_waits(tag, HANDBACK + TAKE_ALLOWANCE, 0);

    // The abandoned pass stays requested and the timer is held, so no pass runs until the alert
    // level falls
    env.cycles(2 * interval + 400);
    selftest_status(st);
    chw_log::check(st[7] && count_in(pass_start, pushes[0], chw_tb_mon_pkg::cycle + 1) == 0,
                   $sformatf("%s: SELFTEST_STATUS 0x%08h and %0d passes started after the abandon with the alert high",
                             tag, st, count_in(pass_start, pushes[0], chw_tb_mon_pkg::cycle + 1)));
    env.sys.rad_alert <= 1'b0;
    fell = chw_tb_mon_pkg::cycle;
    wait_pass(chw_tb_mode_pkg::st_passes, tag, st);
    restarted = first_after(pass_start, fell);
    chw_log::check(restarted != 0 && restarted <= fell + 2 + 2 + START_ALLOWANCE, $sformatf(
                   "%s: the abandoned pass started %0d cycles after the alert fell", tag,
                   restarted != 0 ? restarted - fell : -1));
    periodic_off();
    selftest_status(st);
    check_counters(tag, st0, st, passes0, 1);
    chw_log::check(!st[7], $sformatf("%s: ABANDONED still set after a pass ran to its end", tag));
    chw_log::check(chw_tb_mode_pkg::st_job_overlap == overlap0, $sformatf(
                   "%s: a pass and a job were active together", tag));
    close_case(tag, failed_before);
  endtask

  // Jobs kept queued with PERIODIC at interval 2 while the alert rises and falls
  task toggling();
    string tag;
    bit [31:0] st0;
    bit [31:0] st;
    int passes0;
    int overlap0;
    int failed_before;
    int made;
    longint unsigned stop_at;
    failed_before = chw_log::failed;
    tag = {name, " alert rising and falling"};
    chw_log::note({tag, ": start"});
    periodic_off();
    env.sys.rad_alert <= 1'b0;
    env.axil.wr(REG_SELFTEST_INTERVAL, 32'd2);
    env.cycles(8);
    selftest_status(st0);
    passes0 = chw_tb_mode_pkg::st_passes;
    overlap0 = chw_tb_mode_pkg::st_job_overlap;
    forget_events();
    env.axil.wr(REG_SELFTEST_CTRL, 32'h2);
    made = 0;
    stop_at = chw_tb_mon_pkg::cycle + 30000;
    fork
      begin
        // Toggle the alert at random times
        while (chw_tb_mon_pkg::cycle < stop_at) begin
          env.cycles($urandom_range(600, 3000));
          env.sys.rad_alert <= !env.sys.rad_alert;
          alert_changes.push_back(chw_tb_mon_pkg::cycle);
        end
        env.sys.rad_alert <= 1'b0;
      end
      begin
        while (chw_tb_mon_pkg::cycle < stop_at && !env.axil.dead) begin
          poll_records();
          while (pending.size() < 2) begin
            push_layer_job($sformatf("%s job %0d", tag, made));
            made++;
          end
          env.cycles(100);
        end
      end
    join
    drain_records(tag, 4 * (PASS_MAX + job_cycles + 2000));
    periodic_off();
    selftest_status(st);
    chw_log::note($sformatf("%s: %0d jobs, %0d alert changes, %0d passes started", tag, made,
                            alert_changes.size(), pass_start.size()));

    // Each queued job taken within one pass and its hand-back
    check_waits(tag, PASS_MAX + HANDBACK + START_ALLOWANCE + TAKE_ALLOWANCE, 1);
    check_counters(tag, st0, st, passes0, 1);
    chw_log::check(chw_tb_mode_pkg::st_job_overlap == overlap0, $sformatf(
                   "%s: a pass and a job were active together", tag));
    close_case(tag, failed_before);
  endtask
endclass

// Return a test of this file for its name, or null
function automatic chw_test create_stop_sweep(string name, chw_env env);
  test_stop_sweep_xfer t_xfer;
  test_stop_sweep_layer t_layer;
  test_stop_sweep_queue t_queue;
  test_stop_sweep_selftest t_selftest;
  test_stop_sweep_reset t_reset;
  test_stop_meet t_meet;
  test_selftest_periodic_starve t_periodic;
  case (name)
    "stop_sweep_read": begin
      t_xfer = new(env, name, 0);
      return t_xfer;
    end
    "stop_sweep_write": begin
      t_xfer = new(env, name, 1);
      return t_xfer;
    end
    "stop_sweep_scrub": begin
      t_xfer = new(env, name, 2);
      return t_xfer;
    end
    "stop_sweep_conv": begin
      t_layer = new(env, name, 0);
      return t_layer;
    end
    "stop_sweep_dw": begin
      t_layer = new(env, name, 1);
      return t_layer;
    end
    "stop_sweep_queue": begin
      t_queue = new(env, name);
      return t_queue;
    end
    "stop_sweep_selftest_start": begin
      t_selftest = new(env, name, 0);
      return t_selftest;
    end
    "stop_sweep_selftest_end": begin
      t_selftest = new(env, name, 1);
      return t_selftest;
    end
    "stop_sweep_reset": begin
      t_reset = new(env, name);
      return t_reset;
    end
    "stop_meet": begin
      t_meet = new(env, name);
      return t_meet;
    end
    "selftest_periodic_low": begin
      t_periodic = new(env, name, 0);
      return t_periodic;
    end
    "selftest_periodic_alert": begin
      t_periodic = new(env, name, 1);
      return t_periodic;
    end
    default: return null;
  endcase
endfunction
