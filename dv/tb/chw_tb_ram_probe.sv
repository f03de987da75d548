// Scratchpad RAM fault probe

// Deposit a value into a design register, where it stays until the register's next update.
// For Verilator the variable is written directly, because a force of a register in a module with
// many instances adds per-instance code to every read of it.
`ifdef VERILATOR
`define CHW_TB_DEPOSIT(target, value) target = value;
`else
`define CHW_TB_DEPOSIT(target, value) \
  begin \
    force target = value; \
    release target; \
  end
`endif

package chw_tb_probe_pkg;

  class chw_ram_probe;
    string path;
    int width;
    int depth;
    int flips;
    int armed_row = -1;
    bit [127:0] mask;

    // Reads of the rows below watch_below, in the order they came, as simulation times
    int watch_below = -1;
    int read_rows[$];
    realtime read_times[$];

    function void arm(int row, bit [127:0] mask);
      armed_row = row;
      this.mask = mask;
    endfunction

    function void disarm();
      armed_row = -1;
    endfunction

    function void note_read(int row, realtime t);
      read_rows.push_back(row);
      read_times.push_back(t);
    endfunction
  endclass

  chw_ram_probe probes[$];

  // Return the probes of RAMs with the given shape
  function automatic void find(int width, int depth, ref chw_ram_probe found[$]);
    found.delete();
    foreach (probes[i])
    if (probes[i].width == width && probes[i].depth == depth) found.push_back(probes[i]);
  endfunction

endpackage

module chw_tb_ram_probe #(
    parameter  int WIDTH  = 72,
    parameter  int DEPTH  = 6144,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input logic              i_clk,
    input logic              i_ce,
    input logic              i_we,
    input logic [ADDR_W-1:0] i_addr,
    input logic [ WIDTH-1:0] i_wdata
);
  logic [WIDTH-1:0] flipped;
  chw_tb_probe_pkg::chw_ram_probe self_probe;
  bit forcing;

  // Register this instance
  initial begin
    self_probe = new();
    self_probe.path = $sformatf("%m");
    self_probe.width = WIDTH;
    self_probe.depth = DEPTH;
    chw_tb_probe_pkg::probes.push_back(self_probe);
  end

  // Log the reads of watched rows
  always @(posedge i_clk) begin
    if (self_probe != null && self_probe.watch_below >= 0 && i_ce === 1'b1 && i_we === 1'b0 &&
        int'(i_addr) < self_probe.watch_below)
      self_probe.note_read(int'(i_addr), $realtime);
  end

  // Corrupt the next write of the armed row. The wrapper's storage is not
  // visible from here, so two bits of the write data are flipped while the
  // row is written, which leaves a word that reads as uncorrectable.
  // This file is the only one that names a module inside the design.
  initial
    forever begin
      @(negedge i_clk);
      if (forcing) release chw_ram_sp.i_wdata;
      forcing = 0;
      if (self_probe.armed_row >= 0 && i_ce === 1'b1 && i_we === 1'b1 &&
          i_addr == ADDR_W'(self_probe.armed_row)) begin
        flipped = i_wdata ^ WIDTH'(self_probe.mask);
        force chw_ram_sp.i_wdata = flipped;
        forcing = 1;
        self_probe.flips++;
        self_probe.disarm();
      end
    end
endmodule

bind chw_ram_sp chw_tb_ram_probe #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_tb_ram_probe (
    .i_clk  (i_clk),
    .i_ce   (i_ce),
    .i_we   (i_we),
    .i_addr (i_addr),
    .i_wdata(i_wdata)
);

// Output and tile invariant monitors
package chw_tb_mon_pkg;
  import chw_pkg::*;

  // Expected output bytes of one predicted compute layer
  class chw_layer_image;
    string name;
    int job;
    bit [15:0] layer_id;
    bit [19:0] out_base;
    bit job_aborted;
    byte unsigned value[int];
  endclass

  // One execution of a layer, from its start to its done pulse or abort
  class chw_exec;
    chw_layer_image image;
    bit [15:0] layer_id;
    bit [19:0] out_base;
    int number;
    int ctx = -1;
    bit done;
    bit aborted;
    int restarts;
    bit rewound_behind;
    int written[int];
    tile_tag_t tiles[$];
    longint unsigned start_cycle;
    longint unsigned done_cycle;
    int highest_mode;
    int seq_mode[int];
    int position_mode[longint];
    int last_epoch = -1;

    function string name();
      return image == null ? $sformatf("layer 0x%04h", layer_id) : image.name;
    endfunction

    // Forget the tiles of an execution that starts again
    function void clear_tiles();
      tiles.delete();
      seq_mode.delete();
      position_mode.delete();
      highest_mode = 0;
      last_epoch = -1;
    endfunction
  endclass

  chw_layer_image expected[$];
  chw_exec open[$];
  chw_exec newest;
  chw_exec closed_last;
  bit measuring;
  longint unsigned cycle;

  // Set by the command processor probe where the design has the layer overlap ports
  bit overlap_ports;

  // Totals
  int executions;
  int restarts;
  int checked_executions;
  int wrong_bytes;
  int measured_wrong_bytes;
  bit measured_wrong_words[int];
  int unpredicted_layers;
  int rewritten;
  string errors[$];

  // Overlap totals
  int overlap_starts;
  longint unsigned overlap_start_cycle;
  int layers_done;
  longint unsigned last_done_cycle;
  int most_in_flight;
  int reentries;
  int abort_in_flight;

  // Tiles taken by the feeder and tile starts at PE (0, 0) since reset, in order
  tile_tag_t array_tiles[$];
  int pe_starts;

  // Tile totals
  int tiles;
  int tiles_by_mode[3];
  longint unsigned first_triple_after;
  longint unsigned first_triple_cycle;

  // Tiles and timing of the newest execution
  tile_tag_t history[$];
  longint unsigned history_cycle[$];
  longint unsigned start_cycle;
  longint unsigned last_drain_cycle;
  longint unsigned layer_last_drain_cycle;
  longint unsigned drain_ends[$];
  bit drain_r;
  int pe_firsts;
  bit alert_r;
  longint unsigned alert_rise_cycle;
  int alert_rises;
  longint unsigned read_last_cycle;
  int read_bursts;

  // Return the valid bits of every drain lane
  function automatic logic [ARRAY_DIM*CHAIN_PAR-1:0] drain_valid_bits(
      drain_lane_t [ARRAY_DIM-1:0][CHAIN_PAR-1:0] lanes);
    for (int j = 0; j < ARRAY_DIM; j++)
    for (int p = 0; p < CHAIN_PAR; p++) drain_valid_bits[j*CHAIN_PAR+p] = lanes[j][p].valid;
  endfunction

  function automatic void fail(string msg);
    if (errors.size() < 64) $display("[%0t] monitor: %s", $time, msg);
    errors.push_back(msg);
  endfunction

  // Return the layers started and neither done nor aborted
  function automatic int in_flight();
    int n;
    n = 0;
    foreach (open[i]) if (!open[i].done && !open[i].aborted) n++;
    return n;
  endfunction

  // Return the oldest layer in flight, or null
  function automatic chw_exec oldest();
    foreach (open[i]) if (!open[i].done && !open[i].aborted) return open[i];
    return null;
  endfunction

  // Check an execution and drop it. A restarted execution may write each byte once per run.
  function automatic void close(chw_exec e, bit complete);
    int missing;
    int twice;
    int i;
    for (i = 0; i < open.size(); i++) if (open[i] == e) break;
    if (i < open.size()) open.delete(i);
    if (e == newest) newest = null;
    closed_last = e;
    if (e.image == null || e.image.job_aborted) return;
    missing = 0;
    twice   = 0;
    foreach (e.written[a]) begin
      if (e.written[a] > 1 + e.restarts) twice++;
      if (e.restarts > 0 && e.written[a] > 1) rewritten++;
    end
    if (complete) foreach (e.image.value[a]) if (!e.written.exists(a)) missing++;
    if (twice != 0)
      fail($sformatf("%s: %0d output bytes written more than once in one execution", e.name(),
                     twice));
    if (missing != 0) fail($sformatf("%s: %0d output bytes never written", e.name(), missing));
    checked_executions++;
  endfunction

  function automatic void on_reset();
    open.delete();
    newest = null;
    closed_last = null;
    expected.delete();
    array_tiles.delete();
    pe_starts = 0;
  endfunction

  // Start the tiles of the newest execution afresh
  function automatic void restart_newest_view();
    executions++;
    history.delete();
    history_cycle.delete();
    start_cycle = cycle;
    pe_firsts = 0;
    layer_last_drain_cycle = last_drain_cycle;
  endfunction

  function automatic void on_start(bit [15:0] layer_id, bit [19:0] out_base);
    chw_exec e;
    chw_exec keep[$];

    // A start of the same layer after an abort restarts it
    if (newest != null && newest.aborted && newest.layer_id == layer_id &&
        newest.out_base == out_base) begin
      restarts++;
      newest.restarts++;
      newest.aborted = 0;
      newest.clear_tiles();
      restart_newest_view();
      return;
    end

    // Drop aborted executions, and without overlap close the previous layer here
    keep = open;
    foreach (keep[i])
    if (keep[i].aborted) close(keep[i], 0);
    else if (!overlap_ports) close(keep[i], 1);
    if (in_flight() >= 2)
      fail($sformatf("layer 0x%04h started while %0d layers were in flight", layer_id, in_flight()));
    if (in_flight() >= 1) begin
      overlap_starts++;
      overlap_start_cycle = cycle;
    end

    e = new();
    e.layer_id = layer_id;
    e.out_base = out_base;
    e.number = executions;
    e.start_cycle = cycle;
    while (expected.size() != 0) begin
      chw_layer_image i;
      i = expected.pop_front();
      if (i.layer_id == layer_id && i.out_base == out_base) begin
        e.image = i;
        break;
      end
    end
    if (e.image == null) unpredicted_layers++;

    // Layers of different jobs never overlap
    foreach (open[i])
    if (!open[i].done && !open[i].aborted && open[i].image != null && e.image != null &&
        open[i].image.job != e.image.job)
      fail($sformatf("%s: started while %s of another job was in flight", e.name(),
                     open[i].name()));
    open.push_back(e);
    newest = e;
    if (in_flight() > most_in_flight) most_in_flight = in_flight();
    restart_newest_view();
  endfunction

  // A job abort ends every layer in flight
  function automatic void on_abort();
    if (in_flight() != 0) abort_in_flight = in_flight();
    foreach (open[i]) open[i].aborted = 1;
  endfunction

  // A layer restart by CTRL.LAYER_REPLAY without an abort
  function automatic void on_restart(int ctx);
    chw_exec e;
    e = null;
    foreach (open[i]) if (!open[i].done && !open[i].aborted && open[i].ctx == ctx) e = open[i];
    if (e == null) e = newest;
    if (e == null) begin
      fail($sformatf("layer restart of context %0d with no layer in flight", ctx));
      return;
    end
    if (e != newest) fail($sformatf("%s: restarted while a younger layer was in flight", e.name()));
    restarts++;
    e.restarts++;
    e.clear_tiles();
    if (e == newest) restart_newest_view();
  endfunction

  // The last write of a layer was granted: layers end in the order they started
  function automatic void on_done(int ctx);
    chw_exec e;
    if (!overlap_ports) return;
    e = oldest();
    layers_done++;
    last_done_cycle = cycle;
    if (e == null) begin
      if (open.size() == 0) fail($sformatf("layer done of context %0d with no layer in flight", ctx));
      return;
    end
    if (e.ctx >= 0 && e.ctx != ctx)
      fail($sformatf("layer done of context %0d while the oldest layer in flight, %s, has context %0d",
                     ctx, e.name(), e.ctx));
    e.done = 1;
    e.done_cycle = cycle;
    close(e, 1);
  endfunction

  // Leave the writes of an aborted job unchecked
  function automatic void job_aborted(int job);
    foreach (expected[i]) if (expected[i].job == job) expected[i].job_aborted = 1;
    foreach (open[i]) if (open[i].image != null && open[i].image.job == job)
      open[i].image.job_aborted = 1;
  endfunction

  // Close every execution at the end of a test
  function automatic void close_all();
    chw_exec keep[$];
    keep = open;
    foreach (keep[i]) close(keep[i], !keep[i].aborted);
  endfunction

  function automatic void on_write(int addr, byte unsigned data);
    chw_exec e;
    e = null;
    foreach (open[i])
    if (open[i].image != null && open[i].image.value.exists(addr)) begin
      e = open[i];
      break;
    end
    if (e == null) begin
      if (overlap_ports && closed_last != null && closed_last.image != null &&
          !closed_last.image.job_aborted && closed_last.image.value.exists(addr)) begin
        fail($sformatf("%s: write to 0x%05h after the layer was done", closed_last.name(), addr));
        return;
      end
      foreach (open[i]) if (open[i].image == null || open[i].image.job_aborted) return;
      if (open.size() != 0)
        fail($sformatf("%s: write to 0x%05h outside the output image", open[$].name(), addr));
      return;
    end
    if (e.image.job_aborted) return;
    e.written[addr] = e.written.exists(addr) ? e.written[addr] + 1 : 1;
    if (e.image.value[addr] == data) return;
    if (measuring) begin
      measured_wrong_bytes++;
      measured_wrong_words[addr/4] = 1;
      return;
    end
    wrong_bytes++;
    fail($sformatf("%s: output byte 0x%05h written as 0x%02h, model 0x%02h", e.name(), addr, data,
                   e.image.value[addr]));
  endfunction

  // Return the execution that a tile belongs to, by its layer context
  function automatic chw_exec tile_owner(tile_tag_t tag);
    foreach (open[i])
    if (!open[i].done && !open[i].aborted && open[i].ctx == int'(tag.ctx)) return open[i];
    for (int i = open.size() - 1; i >= 0; i--)
    if (!open[i].done && !open[i].aborted && open[i].ctx < 0) return open[i];
    return newest;
  endfunction

  // Tell whether an epoch was stamped after another, modulo the counter width
  function automatic bit epoch_after(logic [EPOCH_W-1:0] later, logic [EPOCH_W-1:0] earlier);
    logic [EPOCH_W-1:0] diff;
    diff = later - earlier;
    return diff != '0 && !diff[EPOCH_W-1];
  endfunction

  function automatic void on_tile(tile_tag_t tag);
    chw_exec e;
    int key;
    tiles++;
    tiles_by_mode[int'(tag.mode)%3]++;
    if (tag.mode == MODE_TRIPLE && first_triple_cycle == 0 && cycle >= first_triple_after)
      first_triple_cycle = cycle;
    e = tile_owner(tag);
    if (e == null) return;
    if (e.ctx < 0) e.ctx = int'(tag.ctx);
    if (e == newest) begin
      history.push_back(tag);
      history_cycle.push_back(cycle);
    end

    // A tile of the retiring layer after a tile of the issuing one, with a newer epoch, is a rewind
    // into the retiring layer, and the issuing layer must then start again from its first tile.
    // Array tiles are noted when the feeder takes them but depthwise tiles only when they stream,
    // so a retiring depthwise tile that was issued first can still be noted after tiles of an
    // issuing layer on the array. It carries no newer epoch.
    if (e != newest && newest != null && newest.tiles.size() != 0 &&
        epoch_after(tag.epoch, newest.tiles[$].epoch)) begin
      reentries++;
      newest.rewound_behind = 1;
    end
    if (e == newest && e.rewound_behind) begin
      if (tag.pixel_base != 0 || tag.band_base != 0)
        fail($sformatf("%s: after a rewind into the older layer the tiles go on at pixel %0d channel %0d instead of the first tile",
                       e.name(), tag.pixel_base, tag.band_base));
      e.rewound_behind = 0;
    end
    e.tiles.push_back(tag);

    // Check that the mode never falls inside an execution
    if (int'(tag.mode) < e.highest_mode)
      fail($sformatf("%s: tile %0d of execution %0d issued in mode %0d after a tile in mode %0d",
                     e.name(), tag.seq, e.number, tag.mode, e.highest_mode));
    if (int'(tag.mode) > e.highest_mode) e.highest_mode = int'(tag.mode);

    // Forget an epoch number when it comes round again
    if (int'(tag.epoch) != e.last_epoch) begin
      foreach (e.seq_mode[k]) if (k / 65536 == int'(tag.epoch)) e.seq_mode.delete(k);
      foreach (e.position_mode[k])
      if (k / (longint'(1) << 36) == int'(tag.epoch)) e.position_mode.delete(k);
      e.last_epoch = int'(tag.epoch);
    end
    key = int'(tag.epoch) * 65536 + int'(tag.seq);
    if (e.seq_mode.exists(key) && e.seq_mode[key] != int'(tag.mode))
      fail($sformatf("tile %0d of epoch %0d issued in mode %0d and in mode %0d", tag.seq,
                     tag.epoch, e.seq_mode[key], tag.mode));
    e.seq_mode[key] = int'(tag.mode);
    for (int p = 0; p < int'(tag.pixels); p++)
    for (int c = 0; c < int'(tag.channels); c++) begin
      longint k;
      k = (longint'(tag.epoch) << 36) | (longint'(int'(tag.pixel_base) + p) << 12) |
          longint'(int'(tag.band_base) + c);
      if (e.position_mode.exists(k) && e.position_mode[k] != int'(tag.mode)) begin
        fail($sformatf("output pixel %0d channel %0d in epoch %0d covered in modes %0d and %0d",
                       int'(tag.pixel_base) + p, int'(tag.band_base) + c, tag.epoch,
                       e.position_mode[k], tag.mode));
        return;
      end
      e.position_mode[k] = int'(tag.mode);
    end
  endfunction
endpackage

// PE register flips
package chw_tb_pe_pkg;
  typedef enum int {
    FLIP_ACT  = 0,
    FLIP_WGT  = 1,
    FLIP_PROD = 2,
    FLIP_ACC  = 3
  } flip_kind_e;

  int req_row;
  int req_col;
  flip_kind_e req_kind;
  int req_bit;
  bit req_done;
  bit req_operand_valid;
  int probes_found;
  event kick;

  // Return the index inside brackets after a key of a path
  function automatic int index_after(string path, string key);
    int value;
    for (int i = 0; i + key.len() < path.len(); i++) begin
      if (path.substr(i, i + key.len() - 1) != key) continue;
      value = 0;
      for (int k = i + key.len(); k < path.len() && path[k] >= "0" && path[k] <= "9"; k++)
      value = value * 10 + (path[k] - "0");
      return value;
    end
    return -1;
  endfunction

  // Flip one bit of one PE register now; returns 0 when no PE answered
  task automatic flip(int row, int col, flip_kind_e kind, int bit_index, output bit found,
                      output bit operand_valid);
    req_row  = row;
    req_col  = col;
    req_kind = kind;
    req_bit  = bit_index;
    req_done = 0;
    ->kick;
    #0;
    #0;
    found = req_done;
    operand_valid = req_operand_valid;
  endtask
endpackage

module chw_tb_pe_probe (
    input logic i_clk
);
  import chw_tb_pe_pkg::*;
  int row;
  int col;
  logic [31:0] value32;
  logic [15:0] value16;
  logic [7:0] value8;

  // Register this instance
  initial begin
    row = index_after($sformatf("%m"), "g_row[");
    col = index_after($sformatf("%m"), "g_col[");
    probes_found++;
  end

  // Deposit the flipped value, which the register holds until its next clocked update
  always @(kick) begin
    if (row == req_row && col == req_col) begin
      req_operand_valid = chw_pe.u_ctrl_hop.q_r[3];
      case (req_kind)
        FLIP_ACT: begin
          value8 = chw_pe.u_act_hop.q_r ^ (8'd1 << req_bit);
          `CHW_TB_DEPOSIT(chw_pe.u_act_hop.q_r, value8)
        end
        FLIP_WGT: begin
          value8 = chw_pe.u_wgt_hop.q_r ^ (8'd1 << req_bit);
          `CHW_TB_DEPOSIT(chw_pe.u_wgt_hop.q_r, value8)
        end
        FLIP_PROD: begin
          value16 = chw_pe.prod_r ^ (16'd1 << req_bit);
          `CHW_TB_DEPOSIT(chw_pe.prod_r, value16)
        end
        default: begin
          value32 = chw_pe.acc_r ^ (32'd1 << req_bit);
          `CHW_TB_DEPOSIT(chw_pe.acc_r, value32)
        end
      endcase
      req_done = 1;
    end
  end
endmodule

bind chw_pe chw_tb_pe_probe u_tb_pe_probe (.i_clk(i_clk));

module chw_tb_top_probe
  import chw_pkg::*;
#(
    parameter int LANES = SPAD_POST_WR_LANES
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic       [LANES-1:0] i_write_valid,
    input spad_req_t  [LANES-1:0] i_write,
    input logic       [LANES-1:0] i_write_ready,
    input logic                   i_start,
    input logic                   i_abort,
    input layer_cfg_t             i_cfg,
    input logic                   i_tile_valid,
    input tile_cmd_t              i_tile,
    input logic                   i_tile_ready,
    input logic                   i_drain_valid,
    input logic                   i_first_flags,
    input logic                   i_alert,
    input logic                   i_read_last
);
  logic first_flags_r;
  import chw_tb_mon_pkg::*;

  // Sample every handshake after the clock edge
  always @(posedge i_clk) begin
    cycle++;
    if (i_rst_n !== 1'b1) on_reset();
    else begin
      if (i_start === 1'b1) on_start(i_cfg.layer_id, i_cfg.out_base);
      if (i_abort === 1'b1) on_abort();
      for (int l = 0; l < LANES; l++)
      if (i_write_valid[l] === 1'b1 && i_write_ready[l] === 1'b1 && i_write[l].write === 1'b1)
        for (int b = 0; b < SPAD_DATA_W / 8; b++)
        if (i_write[l].mask[b])
          on_write(int'(i_write[l].addr) * (SPAD_DATA_W / 8) + b, i_write[l].wdata[8*b+:8]);
      if (i_tile_valid === 1'b1 && i_tile_ready === 1'b1) begin
        on_tile(i_tile.tag);
        array_tiles.push_back(i_tile.tag);
      end
      if (i_drain_valid === 1'b1) last_drain_cycle = cycle;
      else if (drain_r) drain_ends.push_back(cycle - 1);
      drain_r = i_drain_valid === 1'b1;
      if (i_first_flags === 1'b1 && first_flags_r !== 1'b1) begin
        pe_firsts++;
        pe_starts++;
      end
      if (i_alert === 1'b1 && alert_r !== 1'b1) begin
        alert_rise_cycle = cycle;
        alert_rises++;
        first_triple_after = cycle;
        first_triple_cycle = 0;
      end
      alert_r = i_alert;
      if (i_read_last === 1'b1) begin
        read_last_cycle = cycle;
        read_bursts++;
      end
      first_flags_r <= i_first_flags;
    end
  end
endmodule

bind chw_top chw_tb_top_probe u_tb_top_probe (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_write_valid(u_spad.i_pwr_req_valid),
    .i_write      (u_spad.i_pwr_req),
    .i_write_ready(u_spad.o_pwr_req_ready),
    .i_start      (u_tileseq.i_start),
    .i_abort      (u_tileseq.i_abort),
    .i_cfg        (u_tileseq.i_cfg),
    .i_tile_valid (u_tileseq.o_tile_valid),
    .i_tile       (u_tileseq.o_tile),
    .i_tile_ready (u_tileseq.i_tile_ready),
    .i_drain_valid(|chw_tb_mon_pkg::drain_valid_bits(u_array.o_drain)),
    // Follow logical PE (0, 0), which a map that skips pair 0 moves to physical column 2
    .i_first_flags(u_array.pair_skipped[0][0][0] ? &u_array.g_row[0].g_col[2].u_pe.u_ctrl_hop.q_r[3:2]
                                                 : &u_array.g_row[0].g_col[0].u_pe.u_ctrl_hop.q_r[3:2]),
    .i_alert      (i_rad_alert),
    .i_read_last  (i_axi_rvalid && o_axi_rready && i_axi_rlast)
);

// Mode state machine, recovery and self-test monitors
package chw_tb_mode_pkg;
  localparam int STATES = 5;

  // State of the cycle that the last clock edge ended, and state of the cycle now running
  int state;
  int live_state;
  int entries[STATES];
  int transitions[STATES][STATES];
  longint unsigned state_cycle;
  int last_length[STATES];
  int flushes;
  int flush_state;
  int aborts;
  int abort_state = -1;
  longint unsigned abort_cycle;
  int tiles_held;
  int take_state;
  longint unsigned entered[STATES];
  longint unsigned first_quiesce;
  int eff_mode;
  int rise_states[$];
  int rise_prev_states[$];
  int prev_state;
  longint unsigned rise_cycles[$];
  string errors[$];

  // Drain checker recovery events and the state they met
  int rewinds;
  int escalations;
  int rewind_state = -1;
  int escalate_state = -1;
  longint unsigned rewind_cycle;
  int uncorrectable_tiles;

  // Self-test passes seen at the safety unit
  bit st_active;
  int st_passes;
  longint unsigned st_rise_cycle;
  longint unsigned st_fall_cycle;
  int st_last_cycles;
  int st_longest;
  int st_job_overlap;
  bit job_active;
  int st_clears;
  longint unsigned st_clear_cycle;
  longint unsigned st_queue_cycle;
  bit st_queued;

  function automatic void fail(string msg);
    if (errors.size() < 32) $display("[%0t] mode monitor: %s", $time, msg);
    errors.push_back(msg);
  endfunction

  function automatic void on_reset();
    state = 0;
    live_state = 0;
    eff_mode = 0;
    st_active = 0;
    job_active = 0;
  endfunction

  function automatic string state_name(int s);
    case (s)
      0: return "RUN";
      1: return "QUIESCE";
      2: return "DRAIN";
      3: return "REGROUP";
      4: return "RESUME";
      default: return $sformatf("state %0d", s);
    endcase
  endfunction

  // Clear the per-state counts
  function automatic void clear_counts();
    foreach (entries[i]) entries[i] = 0;
    foreach (transitions[i, k]) transitions[i][k] = 0;
    flushes = 0;
    aborts = 0;
    abort_state = -1;
    rewinds = 0;
    escalations = 0;
    rewind_state = -1;
    escalate_state = -1;
    first_quiesce = 0;
    rise_states.delete();
    rise_prev_states.delete();
    rise_cycles.delete();
  endfunction
endpackage

module chw_tb_cmd_probe (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic [2:0] i_state,
    input logic       i_flush,
    input logic       i_abort,
    input logic       i_job_active,
    input logic [1:0] i_eff_mode,
    input logic       i_layer_done,
    input logic       i_layer_done_ctx,
    input logic       i_restart,
    input logic       i_restart_ctx
);
  import chw_tb_mode_pkg::*;

  // Follow layer ends and restarts where the design overlaps layers
`ifdef CHW_TB_OVERLAP
  initial chw_tb_mon_pkg::overlap_ports = 1;
`endif
  bit unbound_reported;
  always @(posedge i_clk) begin
    #0;
    if (i_rst_n === 1'b1) begin
`ifndef VERILATOR
      // A port name that the design lacks is bound as an undriven net. A two-state run reads the
      // constant z as 0, so a floating net is told by z that is not also 0. Verilator refuses both
      // the comparison with z and the missing name, so it stops at the build instead.
      if (chw_tb_mon_pkg::overlap_ports && !unbound_reported &&
          ((i_layer_done_ctx === 1'bz && i_layer_done_ctx !== 1'b0) ||
           (i_restart === 1'bz && i_restart !== 1'b0) ||
           (i_restart_ctx === 1'bz && i_restart_ctx !== 1'b0))) begin
        chw_tb_mon_pkg::fail("the command processor lacks i_layer_done_ctx, o_layer_restart or o_restart_ctx");
        unbound_reported = 1;
      end
`endif
      if (i_layer_done === 1'b1) chw_tb_mon_pkg::on_done(int'(i_layer_done_ctx));
      if (i_restart === 1'b1) chw_tb_mon_pkg::on_restart(int'(i_restart_ctx));
    end
  end

  // Follow the state as it changes, for tests that act in a state
  always @(i_state) live_state = int'(i_state);

  // Record every state change with the cycle it happened in. The monitors below wait one step
  // longer, so that each reads the cycle count and the state of the same clock edge.
  always @(posedge i_clk) begin
    #0;
    if (i_rst_n !== 1'b1) on_reset();
    else begin
      if (int'(i_state) != state) begin
        if (int'(i_state) >= STATES) fail($sformatf("mode state %0d is not a state", i_state));
        else begin
          entries[int'(i_state)]++;
          transitions[state][int'(i_state)]++;
        end
        last_length[state] = int'(chw_tb_mon_pkg::cycle - state_cycle);
        state = int'(i_state);
        state_cycle = chw_tb_mon_pkg::cycle;
        if (state < STATES) entered[state] = state_cycle;
        if (state == 1 && first_quiesce == 0) first_quiesce = state_cycle;
      end

      // Note the state that each rise of the effective mode meets, and the state before it
      if (int'(i_eff_mode) > eff_mode) begin
        rise_states.push_back(state);
        rise_prev_states.push_back(prev_state);
        rise_cycles.push_back(chw_tb_mon_pkg::cycle);
      end
      eff_mode = int'(i_eff_mode);
      prev_state = state;
      if (i_flush === 1'b1) begin
        flushes++;
        flush_state = state;
      end
      if (i_abort === 1'b1) begin
        aborts++;
        abort_state = state;
        abort_cycle = chw_tb_mon_pkg::cycle;
      end
      job_active = i_job_active === 1'b1;
    end
  end
endmodule

bind chw_cmd chw_tb_cmd_probe u_tb_cmd_probe (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_state     (o_mode_state),
    .i_flush     (o_flush),
    .i_abort     (o_layer_abort),
    .i_job_active(o_job_active),
    .i_eff_mode  (o_eff_mode),
`ifdef CHW_TB_OVERLAP
    .i_layer_done_ctx(i_layer_done_ctx),
    .i_restart       (o_layer_restart),
    .i_restart_ctx   (o_restart_ctx),
`else
    .i_layer_done_ctx(1'b0),
    .i_restart       (1'b0),
    .i_restart_ctx   (1'b0),
`endif
    .i_layer_done(i_layer_done)
);

module chw_tb_drain_probe (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_rewind,
    input logic i_escalate,
    input logic i_uncorrectable
);
  import chw_tb_mode_pkg::*;

  // Note the mode state that each recovery event meets
  always @(posedge i_clk) begin
    #0;
    #0;
    if (i_rst_n === 1'b1) begin
      if (i_rewind === 1'b1) begin
        rewinds++;
        rewind_state = state;
        rewind_cycle = chw_tb_mon_pkg::cycle;
      end
      if (i_escalate === 1'b1) begin
        escalations++;
        escalate_state = state;
      end
      if (i_uncorrectable === 1'b1) uncorrectable_tiles++;
    end
  end
endmodule

bind chw_drain chw_tb_drain_probe u_tb_drain_probe (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_rewind       (o_rewind),
    .i_escalate     (o_escalate),
    .i_uncorrectable(o_uncorrectable)
);

module chw_tb_seq_probe (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_tile_valid,
    input logic i_tile_ready
);
  import chw_tb_mode_pkg::*;

  // No tile may be taken while the state machine drains or regroups
  always @(posedge i_clk) begin
    #0;
    #0;
    if (i_rst_n === 1'b1 && i_tile_valid === 1'b1 && i_tile_ready === 1'b1) begin
      take_state = state;
      if (state == 2 || state == 3) begin
        tiles_held++;
        fail($sformatf("tile taken in state %s", state_name(state)));
      end
    end
  end
endmodule

bind chw_tileseq chw_tb_seq_probe u_tb_seq_probe (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_tile_valid(o_tile_valid),
    .i_tile_ready(i_tile_ready)
);

module chw_tb_safety_probe (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_st_active,
    input logic i_st_clear,
    input logic i_job_queued
);
  import chw_tb_mode_pkg::*;

  // Time every self-test pass and check that none meets a job
  always @(posedge i_clk) begin
    #0;
    #0;
    if (i_rst_n !== 1'b1) st_active = 0;
    else begin
      if (i_st_active === 1'b1 && !st_active) st_rise_cycle = chw_tb_mon_pkg::cycle;
      if (i_st_active !== 1'b1 && st_active) begin
        st_fall_cycle = chw_tb_mon_pkg::cycle;
        st_last_cycles = int'(chw_tb_mon_pkg::cycle - st_rise_cycle);
        if (st_last_cycles > st_longest) st_longest = st_last_cycles;
        st_passes++;
      end
      if (i_st_active === 1'b1 && job_active) st_job_overlap++;
      st_active = i_st_active === 1'b1;
      if (i_st_clear === 1'b1) begin
        st_clears++;
        st_clear_cycle = chw_tb_mon_pkg::cycle;
      end
      if (i_job_queued === 1'b1 && !st_queued) st_queue_cycle = chw_tb_mon_pkg::cycle;
      st_queued = i_job_queued === 1'b1;
    end
  end
endmodule

bind chw_safety chw_tb_safety_probe u_tb_safety_probe (
    .i_clk      (i_clk),
    .i_rst_n     (i_rst_n),
    .i_st_active (o_st_active),
    .i_st_clear  (o_st_clear),
    .i_job_queued(i_job_queued)
);

// Scrub sweeps seen at the scratchpad
package chw_tb_scrub_pkg;
  int sweeps;
  longint unsigned sweep_cycles[$];
endpackage

module chw_tb_scrub_probe (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_sweep
);
  import chw_tb_scrub_pkg::*;

  always @(posedge i_clk) begin
    #0;
    #0;
    if (i_rst_n === 1'b1 && i_sweep === 1'b1) begin
      sweeps++;
      sweep_cycles.push_back(chw_tb_mon_pkg::cycle);
    end
  end
endmodule

bind chw_spad chw_tb_scrub_probe u_tb_scrub_probe (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_sweep(o_scrub_sweep)
);

// Read latency of the scratchpad lanes
package chw_tb_lane_pkg;
  int reads;
  int short_reads;
  int unmatched;
  int min_latency;
  int max_latency;
  int isolated_reads;
  int isolated_other;

  // Accesses beyond the last row, and those whose range event had not come when their
  // group's pending flag first fell
  int beyond;
  int beyond_late;

  // Handshakes of every lane per cycle and bank, kept for the last few hundred cycles
  int handshakes[longint unsigned];
  int bank_handshakes[longint unsigned];

  // Start the counts again
  function automatic void clear();
    reads = 0;
    short_reads = 0;
    unmatched = 0;
    min_latency = -1;
    max_latency = 0;
    isolated_reads = 0;
    isolated_other = 0;
    beyond = 0;
    beyond_late = 0;
  endfunction

  // Return the handshakes of every lane from cycle lo to cycle hi
  function automatic int handshakes_between(longint unsigned lo, longint unsigned hi);
    int n;
    n = 0;
    for (longint unsigned c = lo; c <= hi; c++) if (handshakes.exists(c)) n += handshakes[c];
    return n;
  endfunction
endpackage

// Match each read response of a group of lanes to its handshake. A read is counted as isolated
// where no lane made a handshake in the 64 cycles before it and no other lane in the same cycle
// to its bank, since its lane buffer was then empty and its bank free unless the scrub held it.
module chw_tb_lane_probe
  import chw_pkg::*;
#(
    parameter int LANES = 4
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic      [LANES-1:0] i_valid,
    input spad_req_t [LANES-1:0] i_req,
    input logic      [LANES-1:0] i_ready,
    input logic      [LANES-1:0] i_rsp_valid,
    input logic                  i_pending,
    input logic                  i_range_event
);
  import chw_tb_lane_pkg::*;
  longint unsigned beyond_cycles[$];
  longint unsigned last_event;
  longint unsigned pending[LANES][$];
  int pending_bank[LANES][$];

  // Return the bank of a word address by the scratchpad's hash
  function automatic int bank_of(logic [SPAD_WORD_ADDR_W-1:0] addr);
    return int'((addr[3:0] ^ addr[7:4] ^ addr[11:8] ^ addr[15:12]));
  endfunction

  always @(posedge i_clk) begin
    #0;
    if (i_rst_n !== 1'b1) begin
      for (int l = 0; l < LANES; l++) begin
        pending[l].delete();
        pending_bank[l].delete();
      end
      beyond_cycles.delete();
    end else begin
      // Range events must have come by the first cycle in which the pending flag is low
      if (i_range_event === 1'b1) last_event = chw_tb_mon_pkg::cycle;
      if (i_pending !== 1'b1 && beyond_cycles.size() > 0) begin
        foreach (beyond_cycles[i]) if (last_event < beyond_cycles[i]) beyond_late++;
        beyond_cycles.delete();
      end

      for (int l = 0; l < LANES; l++) begin
        if (i_valid[l] === 1'b1 && i_ready[l] === 1'b1) begin
          if (handshakes.exists(chw_tb_mon_pkg::cycle)) handshakes[chw_tb_mon_pkg::cycle]++;
          else handshakes[chw_tb_mon_pkg::cycle] = 1;
          if (bank_handshakes.exists(16 * chw_tb_mon_pkg::cycle + bank_of(i_req[l].addr)))
            bank_handshakes[16*chw_tb_mon_pkg::cycle+bank_of(i_req[l].addr)]++;
          else bank_handshakes[16*chw_tb_mon_pkg::cycle+bank_of(i_req[l].addr)] = 1;
          if (int'(i_req[l].addr[SPAD_WORD_ADDR_W-1:4]) >= SPAD_ROWS) begin
            beyond++;
            beyond_cycles.push_back(chw_tb_mon_pkg::cycle);
          end
          if (i_req[l].write !== 1'b1) begin
            pending[l].push_back(chw_tb_mon_pkg::cycle);
            pending_bank[l].push_back(bank_of(i_req[l].addr));
          end
        end
        if (i_rsp_valid[l] === 1'b1) begin
          longint unsigned start;
          int latency;
          int bank;
          if (pending[l].size() == 0) unmatched++;
          else begin
            start = pending[l].pop_front();
            bank = pending_bank[l].pop_front();
            latency = int'(chw_tb_mon_pkg::cycle - start);
            reads++;
            if (latency < SPAD_RD_LATENCY) short_reads++;
            if (min_latency < 0 || latency < min_latency) min_latency = latency;
            if (latency > max_latency) max_latency = latency;
            if (start >= 64 && handshakes_between(start - 64, start - 1) == 0 &&
                bank_handshakes[16*start+bank] == 1) begin
              isolated_reads++;
              if (latency != SPAD_RD_LATENCY) isolated_other++;
            end
          end
        end
      end
      if (chw_tb_mon_pkg::cycle >= 512 && handshakes.exists(chw_tb_mon_pkg::cycle - 512)) begin
        handshakes.delete(chw_tb_mon_pkg::cycle - 512);
        for (int b = 0; b < 16; b++) bank_handshakes.delete(16 * (chw_tb_mon_pkg::cycle - 512) + b);
      end
    end
  end
endmodule

bind chw_spad chw_tb_lane_probe #(
    .LANES(SPAD_DMA_LANES)
) u_tb_lane_dma (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_valid    (i_dma_req_valid),
    .i_req      (i_dma_req),
    .i_ready    (o_dma_req_ready),
    .i_rsp_valid(o_dma_rsp_valid),
    .i_pending  (o_check_pending.dma),
    .i_range_event(o_ecc_event.range_error)
);

bind chw_spad chw_tb_lane_probe #(
    .LANES(SPAD_ACT_LANES)
) u_tb_lane_act (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_valid    (i_act_req_valid),
    .i_req      (i_act_req),
    .i_ready    (o_act_req_ready),
    .i_rsp_valid(o_act_rsp_valid),
    .i_pending  (o_check_pending.act),
    .i_range_event(o_ecc_event.range_error)
);

bind chw_spad chw_tb_lane_probe #(
    .LANES(SPAD_WGT_LANES)
) u_tb_lane_wgt (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_valid    (i_wgt_req_valid),
    .i_req      (i_wgt_req),
    .i_ready    (o_wgt_req_ready),
    .i_rsp_valid(o_wgt_rsp_valid),
    .i_pending  (o_check_pending.wgt),
    .i_range_event(o_ecc_event.range_error)
);

bind chw_spad chw_tb_lane_probe #(
    .LANES(SPAD_POST_RD_LANES)
) u_tb_lane_prd (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_valid    (i_prd_req_valid),
    .i_req      (i_prd_req),
    .i_ready    (o_prd_req_ready),
    .i_rsp_valid(o_prd_rsp_valid),
    .i_pending  (o_check_pending.post_rd),
    .i_range_event(o_ecc_event.range_error)
);

bind chw_spad chw_tb_lane_probe #(
    .LANES(SPAD_DW_LANES)
) u_tb_lane_dw (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_valid    (i_dw_req_valid),
    .i_req      (i_dw_req),
    .i_ready    (o_dw_req_ready),
    .i_rsp_valid(o_dw_rsp_valid),
    .i_pending  (o_check_pending.depthwise),
    .i_range_event(o_ecc_event.range_error)
);

bind chw_spad chw_tb_lane_probe #(
    .LANES(SPAD_POST_WR_LANES)
) u_tb_lane_pwr (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_valid    (i_pwr_req_valid),
    .i_req      (i_pwr_req),
    .i_ready    (o_pwr_req_ready),
    .i_rsp_valid('0),
    .i_pending  (o_check_pending.post_wr),
    .i_range_event(o_ecc_event.range_error)
);

// Stuck-at faults held on a PE register bit or a drain lane bit
package chw_tb_stuck_pkg;
  typedef enum int {
    STUCK_ACT   = 0,
    STUCK_WGT   = 1,
    STUCK_PROD  = 2,
    STUCK_ACC   = 3,
    STUCK_DRAIN = 4
  } stuck_site_e;

  // The PE is named by its row and physical column. A second PE fault can be held at once.
  int pe_row = -1;
  int pe_col = -1;
  int pe_bit;
  bit pe_value;
  stuck_site_e pe_site = STUCK_ACC;
  int pe2_row = -1;
  int pe2_col = -1;
  int pe2_bit;
  bit pe2_value;
  stuck_site_e pe2_site = STUCK_ACC;
  int pe_probes;
  int pe_cols;

  // Set by a test whose held faults change operand bytes or results on purpose, which stops the
  // top-level tile checkers until the next reset
  bit disturbing;
  int lane_col = -1;
  int lane_parity;
  int lane_bit;
  bit lane_value;
endpackage

module chw_tb_pe_stuck (
    input logic i_clk
);
  import chw_tb_stuck_pkg::*;
  int row;
  int col;
  logic [31:0] value;
  logic [15:0] value16;
  logic [7:0] value8;

  // Register this instance and the widest physical column seen
  initial begin
    row = chw_tb_pe_pkg::index_after($sformatf("%m"), "g_row[");
    col = chw_tb_pe_pkg::index_after($sformatf("%m"), "g_col[");
    pe_probes++;
    if (col + 1 > pe_cols) pe_cols = col + 1;
  end

  // Deposit the stuck bit after every rising edge, so that every edge samples it
  always @(negedge i_clk) begin
    if (row == pe_row && col == pe_col) hold(pe_site, pe_bit, pe_value);
    if (row == pe2_row && col == pe2_col) hold(pe2_site, pe2_bit, pe2_value);
  end

  task automatic hold(stuck_site_e site, int bit_index, bit bit_value);
    case (site)
      STUCK_ACT: begin
        value8 = chw_pe.u_act_hop.q_r;
        value8[bit_index%8] = bit_value;
        `CHW_TB_DEPOSIT(chw_pe.u_act_hop.q_r, value8)
      end
      STUCK_WGT: begin
        value8 = chw_pe.u_wgt_hop.q_r;
        value8[bit_index%8] = bit_value;
        `CHW_TB_DEPOSIT(chw_pe.u_wgt_hop.q_r, value8)
      end
      STUCK_PROD: begin
        value16 = chw_pe.prod_r;
        value16[bit_index%16] = bit_value;
        `CHW_TB_DEPOSIT(chw_pe.prod_r, value16)
      end
      STUCK_DRAIN: begin
        value = chw_pe.drain_data_r;
        value[bit_index%32] = bit_value;
        `CHW_TB_DEPOSIT(chw_pe.drain_data_r, value)
      end
      default: begin
        value = chw_pe.acc_r;
        value[bit_index%32] = bit_value;
        `CHW_TB_DEPOSIT(chw_pe.acc_r, value)
      end
    endcase
  endtask
endmodule

bind chw_pe chw_tb_pe_stuck u_tb_pe_stuck (.i_clk(i_clk));

module chw_tb_lane_stuck
  import chw_pkg::*;
(
    input logic i_clk
);
  import chw_tb_stuck_pkg::*;
  drain_lane_t [ARRAY_DIM-1:0][CHAIN_PAR-1:0] lanes;
  bit forcing;

  // Hold one bit of the drain lanes into the checker, refreshed at every falling edge
  initial
    forever begin
      @(negedge i_clk);
      if (forcing) begin
        release chw_array.o_drain;
        forcing = 0;
      end
      if (lane_col >= 0) begin
        #0;
        lanes = chw_array.o_drain;
        lanes[lane_col][lane_parity].data[lane_bit] = lane_value;
        force chw_array.o_drain = lanes;
        forcing = 1;
      end
    end
endmodule

bind chw_array chw_tb_lane_stuck u_tb_lane_stuck (.i_clk(i_clk));

// Bit flips in the keep registers of the feeder's chain lanes and skew lines
package chw_tb_keep_pkg;
  string paths[$];
  int widths[$];
  int flip_index[$];
  int flip_bits[$];
  int flips_done;
  bit nonzero[int];
  event kick;
  event sample;
endpackage

module chw_tb_keep_probe #(
    parameter int WIDTH = 1
) (
    input logic i_clk
);
  import chw_tb_keep_pkg::*;
  int index;
  logic [WIDTH-1:0] value;

  // Register this instance
  initial begin
    index = paths.size();
    paths.push_back($sformatf("%m"));
    widths.push_back(WIDTH);
  end

  // Note whether the register holds anything
  always @(sample) begin
    if (chw_keep_reg.q_r !== '0) nonzero[index] = 1;
  end

  // Deposit the requested flips into its state
  always @(kick) begin
    foreach (flip_index[k]) begin
      if (flip_index[k] != index) continue;
      value = chw_keep_reg.q_r;
      value[flip_bits[k]%WIDTH] = !value[flip_bits[k]%WIDTH];
      `CHW_TB_DEPOSIT(chw_keep_reg.q_r, value)
      flips_done++;
    end
  end
endmodule

bind chw_keep_reg chw_tb_keep_probe #(.WIDTH($bits(q_r))) u_tb_keep_probe (.i_clk(i_clk));

// Depthwise lane register flips
package chw_tb_dw_pkg;
  typedef enum int {
    DW_FLIP_WIN  = 0,
    DW_FLIP_WGT  = 1,
    DW_FLIP_PROD = 2,
    DW_FLIP_ACC  = 3
  } dw_flip_kind_e;

  localparam int LANES = 32;
  localparam int WIDTH[4] = '{72, 72, 144, 32};

  // Tiles that wait fetched, mode-rise cancels, and the first TRIPLE tile issued after a mark
  int queued;
  bit streaming;
  int cancels;
  longint unsigned triple_issue_after;
  longint unsigned triple_issue_cycle;

  // Set by a test that flips the lane control copies, whose upsets break the lane invariants
  bit ctl_flips;

  // Credit takes and tags of depthwise tiles with their cycles, kept while a test records them
  bit recording;
  chw_pkg::tile_tag_t taken[$];
  longint unsigned taken_cycle[$];
  chw_pkg::tile_tag_t streamed[$];
  longint unsigned streamed_cycle[$];
  longint unsigned drain_last_cycle;

  // Start a new record of credit takes and tags
  function automatic void record_start();
    taken.delete();
    taken_cycle.delete();
    streamed.delete();
    streamed_cycle.delete();
    drain_last_cycle = 0;
    recording = 1;
  endfunction

  int req_lane;
  dw_flip_kind_e req_kind;
  int req_bit;
  bit req_done;
  int lanes_found;
  event kick;

  // Flip one bit of one lane register now; returns 0 when no lane answered
  task automatic flip(int lane, dw_flip_kind_e kind, int bit_index, output bit found);
    req_lane = lane;
    req_kind = kind;
    req_bit  = bit_index;
    req_done = 0;
    ->kick;
    #0;
    #0;
    found = req_done;
  endtask
endpackage

`ifdef CHW_TB_DW
module chw_tb_dw_probe
  import chw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n
);
  import chw_tb_dw_pkg::*;
  import chw_tb_mon_pkg::*;

  // Follow depthwise layers, tiles and drain like those of the array
  always @(posedge i_clk) begin
    if (i_rst_n === 1'b1) begin
      if (g_dw.u_dw.i_start === 1'b1) on_start(g_dw.u_dw.i_cfg.layer_id, g_dw.u_dw.i_cfg.out_base);
      if (g_dw.u_dw.i_abort === 1'b1) on_abort();
      if (g_dw.u_dw.o_tag_valid === 1'b1) on_tile(g_dw.u_dw.o_tag);
      if (|drain_valid_bits(g_dw.u_dw.o_drain)) last_drain_cycle = cycle;
      queued = int'(g_dw.u_dw.queued);
      streaming = g_dw.u_dw.u_stream.active_r === 1'b1;
      if (g_dw.u_dw.o_cancel === 1'b1) cancels++;
      if (g_dw.u_dw.o_credit_take === 1'b1 && g_dw.u_dw.u_seq.o_tile.tag.mode == MODE_TRIPLE
          && triple_issue_after != 0 && triple_issue_cycle == 0 && cycle >= triple_issue_after)
        triple_issue_cycle = cycle;
    end
  end

  // Record credit takes and tags once the output monitor has counted the cycle
  always @(posedge i_clk) begin
    #0;
    if (i_rst_n === 1'b1 && recording) begin
      if (g_dw.u_dw.o_credit_take === 1'b1) begin
        taken.push_back(g_dw.u_dw.u_seq.o_tile.tag);
        taken_cycle.push_back(cycle);
      end
      if (g_dw.u_dw.o_tag_valid === 1'b1) begin
        streamed.push_back(g_dw.u_dw.o_tag);
        streamed_cycle.push_back(cycle);
      end
      if (|drain_valid_bits(g_dw.u_dw.o_drain)) drain_last_cycle = cycle;
    end
  end

  // Stop checking the invariants that a lane control upset breaks on purpose
  initial begin
    wait (ctl_flips);
    $assertoff(0, g_dw.u_dw.a_start_lanes);
  end

  // Deposit a flipped value into the register of one lane, as the PE probe does
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    initial begin
      wait (ctl_flips);
      $assertoff(0, g_dw.u_dw.g_lane[l].u_lane.a_pair_order);
    end

    initial begin
      logic [ 71:0] value72;
      logic [143:0] value144;
      logic [ 31:0] value32;
      lanes_found++;
      forever begin
        @(kick);
        if (req_lane == l) begin
          case (req_kind)
            DW_FLIP_WIN: begin
              value72 = g_dw.u_dw.g_lane[l].u_lane.win_r ^ (72'd1 << req_bit);
              force g_dw.u_dw.g_lane[l].u_lane.win_r = value72;
              release g_dw.u_dw.g_lane[l].u_lane.win_r;
            end
            DW_FLIP_WGT: begin
              value72 = g_dw.u_dw.g_lane[l].u_lane.wgt_r ^ (72'd1 << req_bit);
              force g_dw.u_dw.g_lane[l].u_lane.wgt_r = value72;
              release g_dw.u_dw.g_lane[l].u_lane.wgt_r;
            end
            DW_FLIP_PROD: begin
              value144 = g_dw.u_dw.g_lane[l].u_lane.prod_r ^ (144'd1 << req_bit);
              force g_dw.u_dw.g_lane[l].u_lane.prod_r = value144;
              release g_dw.u_dw.g_lane[l].u_lane.prod_r;
            end
            default: begin
              value32 = g_dw.u_dw.g_lane[l].u_lane.acc_r ^ (32'd1 << req_bit);
              force g_dw.u_dw.g_lane[l].u_lane.acc_r = value32;
              release g_dw.u_dw.g_lane[l].u_lane.acc_r;
            end
          endcase
          req_done = 1;
        end
      end
    end
  end
endmodule

bind chw_top chw_tb_dw_probe u_tb_dw_probe (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n)
);
`endif

// Events that tests aim at: poisoned weight reads and the synchronized alert
package chw_tb_aim_pkg;
  int wgt_poison_reads;
  longint unsigned wgt_poison_cycle;
  int wgt_poison_in_flight;
  longint unsigned alert_sync_cycle;
  int alert_sync_rises;
endpackage

module chw_tb_aim_probe
  import chw_pkg::*;
(
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input logic      [SPAD_WGT_LANES-1:0]       i_wgt_rsp_valid,
    input spad_rsp_t [SPAD_WGT_LANES-1:0]       i_wgt_rsp,
    input logic                                 i_alert_sync
);
  import chw_tb_aim_pkg::*;
  bit alert_r;
  bit poison;

  // Note the first poisoned weight read with the layers in flight, and each rise of the
  // synchronized alert, after the output monitor has counted the cycle
  always @(posedge i_clk) begin
    #0;
    if (i_rst_n !== 1'b1) alert_r = 0;
    else begin
      poison = 0;
      for (int l = 0; l < SPAD_WGT_LANES; l++)
      if (i_wgt_rsp_valid[l] === 1'b1 && i_wgt_rsp[l].poison === 1'b1) poison = 1;
      if (poison) begin
        if (wgt_poison_reads == 0) begin
          wgt_poison_cycle = chw_tb_mon_pkg::cycle;
          wgt_poison_in_flight = chw_tb_mon_pkg::in_flight();
        end
        wgt_poison_reads++;
      end
      if (i_alert_sync === 1'b1 && !alert_r) begin
        alert_sync_cycle = chw_tb_mon_pkg::cycle;
        alert_sync_rises++;
      end
      alert_r = i_alert_sync === 1'b1;
    end
  end
endmodule

bind chw_top chw_tb_aim_probe u_tb_aim_probe (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_wgt_rsp_valid(u_spad.o_wgt_rsp_valid),
    .i_wgt_rsp      (u_spad.o_wgt_rsp),
    .i_alert_sync   (u_cmd.i_rad_alert_sync)
);

// Upsets of the feeder's route mode register
package chw_tb_route_pkg;
  int probes_found;
  int flip_at = -1;
  int flip_from;
  int flip_to;
  int operands_seen;
  int flips_done;
  longint unsigned flip_cycle;

  // Arm one flip at the given operand of the given mode, counted from now
  function automatic void arm(int at, int from_mode, int to_mode);
    flip_at = at;
    flip_from = from_mode;
    flip_to = to_mode;
    operands_seen = 0;
  endfunction
endpackage

module chw_tb_route_probe
  import chw_pkg::*;
(
    input logic i_clk
);
  import chw_tb_route_pkg::*;
  mode_e value;

  initial probes_found++;

  // Deposit the new code between two edges, so that one operand is routed under it
  always @(negedge i_clk) begin
    if (flip_at >= 0 && u_feed.op_valid_r === 1'b1 && u_feed.op_mode_r === 2'(flip_from)) begin
      if (operands_seen == flip_at) begin
        value = mode_e'(flip_to);
        `CHW_TB_DEPOSIT(u_feed.op_mode_r, value)
        flip_cycle = chw_tb_mon_pkg::cycle;
        flips_done++;
        flip_at = -1;
      end
      operands_seen++;
    end
  end

  // Stop checking that a tile computes in one mode, which the upset breaks on purpose
  initial begin
    wait (flips_done);
    $assertoff(0, u_fv_modes.u_check_feed.a_lane_one_tile_mode);
    $assertoff(0, u_fv_modes.u_check_array.a_pe_one_tile_mode);
  end
endmodule

bind chw_top chw_tb_route_probe u_tb_route_probe (.i_clk(i_clk));

// Quiet switch for the hand-over assertion, which an upset of pass-active or of the grant during a
// job breaks on purpose
package chw_tb_ctl_pkg;
  bit quiet;
  bit quiet_apply;
endpackage

module chw_tb_ctl_probe;
  always @(chw_tb_ctl_pkg::quiet) begin
    if (chw_tb_ctl_pkg::quiet) $assertoff(0, chw_top.a_no_job_tile_in_selftest);
    else $asserton(0, chw_top.a_no_job_tile_in_selftest);
  end

  // Quiet the repair unit's apply check while a test upsets the apply register on purpose
  always @(chw_tb_ctl_pkg::quiet_apply) begin
    if (chw_tb_ctl_pkg::quiet_apply) $assertoff(0, chw_top.u_safety.u_repair.a_apply_when_allowed);
    else $asserton(0, chw_top.u_safety.u_repair.a_apply_when_allowed);
  end
endmodule

bind chw_top chw_tb_ctl_probe u_tb_ctl_probe ();
