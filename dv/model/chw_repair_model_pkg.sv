// Spare-column repair reference model

package chw_repair_model_pkg;

  // Register classes that can hold a permanent fault
  typedef enum int {
    SITE_ACT    = 0,
    SITE_WGT    = 1,
    SITE_PROD   = 2,
    SITE_ACC    = 3,
    SITE_SHADOW = 4,
    SITE_DRAIN  = 5,
    SITE_VOTER  = 6
  } fault_site_e;

  typedef enum int {
    SOURCE_NONE   = 0,
    SOURCE_AUTO   = 1,
    SOURCE_SW     = 2,
    SOURCE_RELOAD = 3
  } map_source_e;

  // What the specification promises for a job that computes on a faulty register
  typedef enum int {
    JOB_EXACT       = 0,
    JOB_REPLAYED    = 1,
    JOB_VOTED       = 2,
    JOB_UNSPECIFIED = 3
  } job_promise_e;

  function automatic string site_name(fault_site_e s);
    case (s)
      SITE_ACT: return "activation";
      SITE_WGT: return "weight";
      SITE_PROD: return "product";
      SITE_ACC: return "accumulator";
      SITE_SHADOW: return "shadow";
      SITE_DRAIN: return "drain";
      default: return "voter";
    endcase
  endfunction

  // One permanent stuck-at fault. A PE fault names the PE row and its physical column. A voter
  // fault names the drain lane at the checker's input, by logical column and row parity.
  class chw_stuck_fault;
    fault_site_e site;
    int row;
    int col;
    int bit_index;
    bit value;

    function new(fault_site_e site, int row, int col, int bit_index, bit value);
      this.site = site;
      this.row = row;
      this.col = col;
      this.bit_index = bit_index;
      this.value = value;
    endfunction

    function string describe();
      if (site == SITE_VOTER)
        return $sformatf("voter input lane (%0d, %0d) bit %0d at %0d", col, row, bit_index, value);
      return $sformatf(
          "%s of PE (%0d, %0d) bit %0d at %0d", site_name(site), row, col, bit_index, value
      );
    endfunction
  endclass

  // A repair map: at most one physical pair skipped
  class chw_repair_map;
    bit skip;
    int pair;

    function new(bit skip = 0, int pair = 0);
      this.skip = skip;
      this.pair = pair;
    endfunction

    function chw_repair_map copy();
      chw_repair_map m;
      m = new(skip, pair);
      return m;
    endfunction

    function string describe();
      return skip ? $sformatf("skip %0d", pair) : "no map";
    endfunction
  endclass

  // What one pass gives: its parts, their failing pairs and the reports it makes
  class chw_pass_outcome;
    bit confirm;
    chw_repair_map map;
    bit trial_ran;
    int trial_pair;
    bit [31:0] regular_fail;
    bit [31:0] trial_fail_pairs;
    bit trial_fail;
    bit failed;
    int diag_pair;
    bit committed;
    bit reverted;
    bit spare_marked;
    bit change_made;
    int uncorrectable_pulses;
    int correctable_pulses;
    bit [31:0] fault_pass;

    function string describe();
      string s;
      s = $sformatf("%s pass under %s", confirm ? "confirm" : "regular", map.describe());
      if (trial_ran)
        s = {
          s, $sformatf(", trial part under skip %0d fails 0x%05h", trial_pair, trial_fail_pairs)
        };
      s = {s, $sformatf(", regular part fails 0x%05h", regular_fail)};
      if (failed) s = {s, $sformatf(", diagnosed pair %0d", diag_pair)};
      if (change_made) s = {s, ", change made"};
      if (committed) s = {s, ", committed"};
      if (reverted) s = {s, ", reverted"};
      if (spare_marked) s = {s, ", spare marked bad"};
      return s;
    endfunction
  endclass

  // Repair state and register values, written from the interface specification
  class chw_repair_model;
    int n;
    bit has_triple;

    // Map in use and pending change
    chw_repair_map map;
    map_source_e source;
    bit pending;
    chw_repair_map pending_map;
    map_source_e pending_source;

    // Status bits and the trial rotation
    bit auto_en;
    bit spare_bad;
    bit failed;
    bit dropped;
    int trial_next;
    int trial_pair;
    bit trial_ran;
    bit [31:0] fail_map;
    bit trial_fail;

    // Floor and its value before the failed pass that made the pending change
    int floor;
    int floor_saved;
    bit floor_written;

    // Counters, interrupt bits and the last completed job
    int cnt_repair;
    int cnt_selftest_fail;
    bit irq_fault;
    bit irq_repair_done;
    bit irq_repair_fail;
    bit last_job_valid;
    int last_job;
    int passes;
    bit [31:0] records[$];
    bit [31:0] last_fail;

    function new(int n, bit has_triple = 1);
      this.n = n;
      this.has_triple = has_triple;
      reset();
    endfunction

    // Return to the state after reset
    function void reset();
      map = new();
      source = SOURCE_NONE;
      pending = 0;
      pending_map = new();
      pending_source = SOURCE_NONE;
      auto_en = 0;
      spare_bad = 0;
      failed = 0;
      dropped = 0;
      trial_next = 0;
      trial_pair = 0;
      trial_ran = 0;
      fail_map = 0;
      trial_fail = 0;
      floor = 0;
      floor_saved = 0;
      floor_written = 0;
      cnt_repair = 0;
      cnt_selftest_fail = 0;
      irq_fault = 0;
      irq_repair_done = 0;
      irq_repair_fail = 0;
      last_job_valid = 0;
      last_job = 0;
      passes = 0;
      records.delete();
      last_fail = 0;
    endfunction

    function int pairs();
      return n / 2;
    endfunction

    function int spare();
      return n / 2;
    endfunction

    function int top_mode();
      return has_triple ? 2 : 1;
    endfunction

    // Tell whether a physical pair computes a logical pair under a map
    function bit pair_used(chw_repair_map m, int q);
      if (m.skip && m.pair < spare()) return q != m.pair;
      return q < spare();
    endfunction

    // Return the physical pair that computes a logical pair under a map
    function int phys_pair(chw_repair_map m, int logical);
      if (m.skip && m.pair < spare() && logical >= m.pair) return logical + 1;
      return logical;
    endfunction

    // Return the physical pairs whose results differ from the reference under a map. A PE fault
    // fails its own pair where that pair is in use. An activation fault also reaches every pair
    // in use to its right on the same chain, through the bypass of a skipped pair. A voter fault
    // fails the pair that computes its logical pair.
    function bit [31:0] failing_pairs(chw_repair_map m, chw_stuck_fault faults[$]);
      bit [31:0] f;
      f = 0;
      foreach (faults[k]) begin
        int q;
        if (faults[k].site == SITE_VOTER) begin
          f[phys_pair(m, faults[k].col/2)] = 1'b1;
          continue;
        end
        q = faults[k].col / 2;
        if (!pair_used(m, q)) continue;
        if (faults[k].site == SITE_ACT) begin
          for (int r = q; r <= spare(); r++) if (pair_used(m, r)) f[r] = 1'b1;
        end else f[q] = 1'b1;
      end
      return f;
    endfunction

    // Return the lowest set bit, or -1
    function int lowest(bit [31:0] v);
      for (int i = 0; i < 32; i++) if (v[i]) return i;
      return -1;
    endfunction

    // Software writes
    function void write_floor(int v);
      floor = v >= 2 ? top_mode() : v;
      floor_written = 1;
    endfunction

    function void write_auto(bit v);
      auto_en = v;
    endfunction

    function void write_clear();
      failed = 0;
      spare_bad = 0;
      dropped = 0;
    endfunction

    // Return whether a software map write is refused with SLVERR
    function bit write_map(bit skip, int pair, bit confirming = 0);
      if (confirming || (skip && pair > spare())) return 1;
      pending = 1;
      pending_map = new(skip && pair < spare(), skip && pair < spare() ? pair : 0);
      pending_source = SOURCE_SW;
      return 0;
    endfunction

    function void job_completed(int id);
      last_job_valid = 1;
      last_job = id;
    endfunction

    // Tell whether a pass follows at the next job boundary with the alert level low
    function bit pass_due();
      return pending;
    endfunction

    // End one pass that ran to its end, with the faults present during it, and make its reports
    function chw_pass_outcome end_pass(chw_stuck_fault faults[$]);
      chw_pass_outcome o;
      chw_repair_map   trial_map;
      o = new();
      o.confirm = pending;
      o.map = pending ? pending_map.copy() : map.copy();
      o.trial_ran = !pending && !in_use() && !spare_bad;
      o.trial_pair = trial_next;
      o.regular_fail = failing_pairs(o.map, faults);
      if (o.trial_ran) begin
        trial_map = new(1, trial_next);
        o.trial_fail_pairs = failing_pairs(trial_map, faults);
        o.trial_fail = o.trial_fail_pairs != 0;
      end

      // A trial failure alone below the trial pair, where the trial map routes as no map does, is
      // judged as a failure of the regular part
      if (o.regular_fail == 0 && o.trial_fail && lowest(o.trial_fail_pairs) < o.trial_pair)
        o.regular_fail = o.trial_fail_pairs;
      o.failed = o.regular_fail != 0;
      o.diag_pair = lowest(o.regular_fail);
      passes++;

      // Registers of every pass that ends
      fail_map   = o.regular_fail;
      trial_fail = o.trial_fail;
      trial_ran  = o.trial_ran;
      if (o.trial_ran) begin
        trial_pair = trial_next;
        trial_next = trial_next + 1 == pairs() ? 0 : trial_next + 1;
      end

      // A failed pass is reported whatever follows
      if (o.failed) begin
        o.uncorrectable_pulses = 1;
        o.fault_pass = {10'd0, 1'b1, 5'(o.diag_pair), 7'd0, last_job_valid, 8'(last_job)};
        records.push_back(o.fault_pass);
        last_fail = o.fault_pass;
        cnt_selftest_fail++;
        irq_fault = 1;
        if (!o.confirm && auto_en && !in_use() && !pending && !spare_bad && !failed) begin
          floor_saved = floor;
          floor_written = 0;
          pending = 1;
          pending_map = new(1, o.diag_pair);
          pending_source = SOURCE_AUTO;
          o.change_made = 1;
        end
        floor = top_mode();
      end

      // The outcome of a confirm pass
      if (o.confirm) begin
        if (o.failed) begin
          o.reverted = 1;
          failed = 1;
          irq_repair_fail = 1;
        end else begin
          o.committed = 1;
          map = pending_map.copy();
          source = pending_source;
          if (!map.skip || map.pair >= spare()) source = SOURCE_NONE;
          cnt_repair++;
          irq_repair_done = 1;
          o.correctable_pulses++;
          if (pending_source == SOURCE_AUTO && !floor_written) floor = floor_saved;
        end
        pending = 0;
      end else if (!o.failed && o.trial_fail) begin
        o.spare_marked = 1;
        spare_bad = 1;
        irq_repair_fail = 1;
        o.correctable_pulses++;
      end
      return o;
    endfunction

    // Register values
    function bit in_use();
      return map.skip && map.pair < spare();
    endfunction

    function bit [31:0] repair_status();
      bit [31:0] v;
      v = 0;
      v[0] = in_use();
      v[2:1] = in_use() ? 2'(source) : 2'd0;
      v[3] = pending;
      v[5] = spare_bad;
      v[6] = failed;
      v[7] = dropped;
      v[12:8] = in_use() ? 5'(map.pair) : 5'd0;
      v[13] = pending && pending_map.skip;
      v[15:14] = pending ? 2'(pending_source) : 2'd0;
      v[20:16] = pending ? 5'(pending_map.pair) : 5'd0;
      v[28:24] = 5'(trial_pair);
      v[29] = trial_ran;
      return v;
    endfunction

    // Bits of REPAIR_STATUS that the specification defines in the present state. PAIR and the
    // pending fields have no stated value while no map is committed or no change is pending, and
    // CONFIRMING is compared only where a test knows that no pass runs.
    function bit [31:0] repair_status_mask();
      bit [31:0] m;
      m = 32'h6000_00EF;
      m[28:24] = '1;
      if (in_use()) m[12:8] = '1;
      if (pending) m[20:13] = '1;
      return m;
    endfunction

    function bit [31:0] repair_fail_map();
      bit [31:0] v;
      v = fail_map & ((32'd1 << (spare() + 1)) - 1);
      v[31] = trial_fail;
      return v;
    endfunction

    // Return the mode of the tiles of a layer with a MIN_MODE, the alert level low and no fault
    // level: the floor, and TRIPLE while a change is pending
    function int job_mode(int min_mode);
      int m;
      m = min_mode > floor ? min_mode : floor;
      if (pending) m = top_mode();
      if (m > top_mode()) m = top_mode();
      return m;
    endfunction

    // Return what a job in a mode may expect with the faults present under the map in use
    function job_promise_e job_promise(int mode, chw_stuck_fault faults[$]);
      if (failing_pairs(map, faults) == 0) return JOB_EXACT;
      if (mode == 0) return JOB_UNSPECIFIED;
      return mode == 1 ? JOB_REPLAYED : JOB_VOTED;
    endfunction
  endclass

endpackage
