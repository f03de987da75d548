// Spare-column repair state

module chw_safety_repair
  import chw_pkg::*;
  import chw_safety_pkg::*;
#(
    parameter int N = ARRAY_DIM
) (
    input logic i_clk,
    input logic i_rst_n,

    // Registers
    input  repair_cfg_t    i_repair_cfg,
    output repair_status_t o_repair_status,
    output repair_event_t  o_repair_event,
    output pass_report_t   o_selftest_report,

    // Completion records of jobs
    input logic                i_cpl_valid,
    input logic [JOB_ID_W-1:0] i_cpl_id,

    // Pass steps from the pass state machine
    input  logic i_pass_start,
    input  logic i_pass_report,
    input  logic i_pass_abandon,
    output logic o_trial_on,
    output logic o_confirm_want,
    output logic o_hold,

    // Pass results
    input  logic           i_sig_fail,
    input  logic           i_trial_sig_fail,
    input  logic [N/2-1:0] i_regular_pairs,
    input  logic [N/2-1:0] i_trial_pairs,
    output logic           o_regular_fail,

    // Map loads into the array, only while the pass state machine finds the array empty
    input  logic        i_map_go,
    input  map_select_e i_map_select,
    output logic        o_map_ok,
    output logic        o_map_apply,
    output repair_map_t o_map_new,
    input  repair_map_t i_map,
    input  logic        i_map_error
);

  localparam int PAIRS = N / 2;
  localparam int PHYS = PAIRS + SPARE_PAIRS;
  localparam logic [MAP_PAIR_W-1:0] LAST_PAIR = MAP_PAIR_W'(PAIRS - 1);
  localparam logic [MAP_PAIR_W-1:0] SPARE_PAIR = MAP_PAIR_W'(PAIRS);

  // Saved map with its source and parity
  typedef struct packed {
    logic        valid;
    repair_map_t map;
    repair_src_e source;
    logic        parity;
  } saved_map_t;

  // Map in use and the change
  repair_map_t                        map_r;
  repair_src_e                        source_r;
  saved_map_t                         pending_r;
  saved_map_t                         previous_r;
  logic                               pending_bad;
  logic                               previous_bad;
  logic                               confirming_r;
  logic                               trial_on_r;
  logic          [    MAP_PAIR_W-1:0] trial_next_r;
  logic          [    MAP_PAIR_W-1:0] trial_pair_r;
  logic                               trial_ran_r;
  logic                               spare_bad_r;
  logic                               failed_r;
  logic                               dropped_r;
  logic                               map_error_r;
  logic                               map_error_seen_r;
  repair_map_t                        pass_map;
  repair_map_t                        trial_map;
  repair_map_t                        target;
  logic                               apply_nxt;
  logic                               apply_r;

  // Results of the pass, settled while the end flush runs
  logic          [          PHYS-1:0] regular_phys;
  logic          [          PHYS-1:0] trial_phys;
  logic                               regular_fail;
  logic                               trial_fail;
  logic          [          PHYS-1:0] regular_phys_r;
  logic                               regular_fail_r;
  logic                               trial_fail_r;
  logic                               pair_found_r;
  logic          [    MAP_PAIR_W-1:0] pair_r;

  // Outcome of a report
  logic                               commit;
  logic                               confirm_failed;
  logic                               spare_only;
  logic                               auto_change;
  logic                               map_error_rise;
  logic                               write_taken;
  logic          [PHYS_PAIRS_MAX-1:0] fail_map_r;
  logic                               trial_fail_shown_r;
  repair_event_t                      event_r;
  pass_report_t                       report_r;
  logic                               last_job_valid_r;
  logic          [      JOB_ID_W-1:0] last_job_r;
  logic                               pass_job_valid_r;
  logic          [      JOB_ID_W-1:0] pass_job_r;

  // Form a saved map with its parity
  function automatic saved_map_t save(input repair_map_t map, input repair_src_e source);
    saved_map_t value;
    value.valid  = 1'b1;
    value.map    = map;
    value.source = source;
    value.parity = ^{map, source};
    return value;
  endfunction

  // Assign the result of each logical pair to the physical pair that computed it
  function automatic logic [PHYS-1:0] to_physical(input logic [PAIRS-1:0] logical,
                                                  input repair_map_t map);
    logic [PHYS-1:0] physical;
    for (int q = 0; q < PHYS; q++) begin
      if (!map.skip || q < int'(map.pair)) begin
        physical[q] = (q < PAIRS) ? logical[q] : 1'b0;
      end else if (q == int'(map.pair)) begin
        physical[q] = 1'b0;
      end else begin
        physical[q] = logical[q-1];
      end
    end
    return physical;
  endfunction

  // Check the parity of the saved maps
  assign pending_bad = pending_r.valid && (^{pending_r.map, pending_r.source} != pending_r.parity);
  assign previous_bad = !previous_r.valid
                     || (^{previous_r.map, previous_r.source} != previous_r.parity);

  // Pick the map that the array should hold
  assign pass_map = confirming_r ? pending_r.map : map_r;
  assign trial_map = '{skip: 1'b1, pair: trial_next_r};

  always_comb begin
    case (i_map_select)
      MAP_PASS:  target = pass_map;
      MAP_TRIAL: target = trial_map;
      default:   target = map_r;
    endcase
  end

  // Load the target while the pass state machine allows it, until the array shows it
  // The apply level leaves a register of its own, one of the two that must agree before the
  // copies load, and it is formed again in every cycle.
  // Copies that lost their agreement show no map to trust, so the target is loaded again.
  assign apply_nxt = i_map_go && ((i_map != target) || i_map_error);

  chw_keep_reg #(
      .WIDTH(1)
  ) u_map_apply (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (apply_nxt),
      .o_q    (apply_r)
  );

  assign o_map_apply = apply_r;
  assign o_map_new = target;
  assign o_map_ok = (i_map == target) && !apply_r && !i_map_error;

  // Judge the parts of the pass by physical pair
  // The trial part counts as regular where no trial map ran.
  assign regular_phys = to_physical(
      i_regular_pairs, pass_map
  ) | (trial_on_r ? '0 : to_physical(
      i_trial_pairs, pass_map
  ));
  assign trial_phys = to_physical(i_trial_pairs, trial_map);
  assign regular_fail = i_sig_fail || (|i_regular_pairs)
                     || (!trial_on_r && (i_trial_sig_fail || (|i_trial_pairs)));
  assign trial_fail = trial_on_r && (i_trial_sig_fail || (|trial_phys));

  always_ff @(posedge i_clk) begin
    regular_phys_r <= regular_phys;
    regular_fail_r <= regular_fail;
    trial_fail_r   <= trial_fail;
  end

  // Find the lowest failing physical pair
  always_ff @(posedge i_clk) begin
    pair_found_r <= |regular_phys_r;
    pair_r       <= '0;
    for (int q = PHYS - 1; q >= 0; q--) begin
      if (regular_phys_r[q]) begin
        pair_r <= MAP_PAIR_W'(q);
      end
    end
  end

  assign o_regular_fail = regular_fail_r;

  // Decide the outcome of a pass that ran to its end
  assign commit = i_pass_report && confirming_r && pending_r.valid && !regular_fail_r;
  assign confirm_failed = i_pass_report && confirming_r && !commit;
  assign spare_only = i_pass_report && trial_fail_r && !regular_fail_r;
  assign auto_change = i_pass_report && !confirming_r && regular_fail_r && pair_found_r
                    && i_repair_cfg.auto_en && !map_r.skip && !pending_r.valid && !spare_bad_r
                    && !failed_r;
  assign map_error_rise = i_map_error && !map_error_seen_r;
  assign write_taken = i_repair_cfg.write && !confirming_r
                    && !(i_repair_cfg.map.skip && i_repair_cfg.map.pair > SPARE_PAIR);

  // Keep the map in use, the change and the saved previous map
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      map_r            <= '0;
      source_r         <= REPAIR_SRC_NONE;
      pending_r        <= '0;
      previous_r       <= save('0, REPAIR_SRC_NONE);
      confirming_r     <= 1'b0;
      trial_on_r       <= 1'b0;
      spare_bad_r      <= 1'b0;
      failed_r         <= 1'b0;
      dropped_r        <= 1'b0;
      map_error_seen_r <= 1'b0;
      event_r          <= '0;
    end else begin
      event_r          <= '0;
      map_error_seen_r <= i_map_error;

      if (i_repair_cfg.clear) begin
        failed_r    <= 1'b0;
        spare_bad_r <= 1'b0;
        dropped_r   <= 1'b0;
      end

      // Take the pass: a change that is pending is tried by it
      if (i_pass_start) begin
        confirming_r <= pending_r.valid && !pending_bad;
        previous_r   <= save(map_r, source_r);
        trial_on_r   <= !pending_r.valid && !map_r.skip && !spare_bad_r;
      end

      // Drop a change whose parity is wrong
      if (pending_bad) begin
        pending_r             <= '0;
        dropped_r             <= 1'b1;
        event_r.fail          <= 1'b1;
        event_r.uncorrectable <= 1'b1;
      end

      // Hand the map back on an abandon, leaving the change pending
      if (i_pass_abandon && confirming_r) begin
        confirming_r <= 1'b0;
        if (previous_bad) begin
          map_r                 <= '0;
          source_r              <= REPAIR_SRC_NONE;
          failed_r              <= 1'b1;
          dropped_r             <= 1'b1;
          event_r.fail          <= 1'b1;
          event_r.uncorrectable <= 1'b1;
        end else begin
          map_r    <= previous_r.map;
          source_r <= previous_r.source;
        end
      end
      if (i_pass_abandon) begin
        trial_on_r <= 1'b0;
      end

      // Commit or revert after a confirm pass
      if (commit) begin
        map_r <= pending_r.map;
        source_r <= (pending_r.source == REPAIR_SRC_RELOAD) ? source_r : pending_r.source;
        pending_r <= '0;
        event_r.commit <= 1'b1;
        event_r.commit_auto <= pending_r.source == REPAIR_SRC_AUTO;
        event_r.correctable <= 1'b1;
      end
      if (confirm_failed) begin
        pending_r    <= '0;
        failed_r     <= 1'b1;
        event_r.fail <= 1'b1;
        if (previous_bad) begin
          map_r                 <= '0;
          source_r              <= REPAIR_SRC_NONE;
          dropped_r             <= 1'b1;
          event_r.uncorrectable <= 1'b1;
        end else begin
          map_r    <= previous_r.map;
          source_r <= previous_r.source;
        end
      end
      if (i_pass_report) begin
        confirming_r <= 1'b0;
        trial_on_r   <= 1'b0;
      end

      // Mark the spare path where the trial part alone failed
      if (spare_only) begin
        spare_bad_r         <= 1'b1;
        event_r.fail        <= 1'b1;
        event_r.correctable <= 1'b1;
      end

      // Make the changes: repair after a failed pass, reload after a map error, software write
      if (auto_change) begin
        pending_r <= save('{skip: 1'b1, pair: pair_r}, REPAIR_SRC_AUTO);
      end
      if (map_error_rise && !confirming_r) begin
        pending_r <= save(map_r, REPAIR_SRC_RELOAD);
      end
      if (write_taken) begin
        pending_r <= save(i_repair_cfg.map, REPAIR_SRC_SW);
      end
    end
  end

  // Step the trial pair after every pass that ran a trial part to its end
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trial_next_r       <= '0;
      trial_pair_r       <= '0;
      trial_ran_r        <= 1'b0;
      fail_map_r         <= '0;
      trial_fail_shown_r <= 1'b0;
    end else if (i_pass_report) begin
      trial_ran_r <= trial_on_r;
      for (int q = 0; q < PHYS_PAIRS_MAX; q++) begin
        fail_map_r[q] <= (q < PHYS) ? regular_phys_r[q] : 1'b0;
      end
      trial_fail_shown_r <= trial_fail_r;
      if (trial_on_r) begin
        trial_pair_r <= trial_next_r;
        trial_next_r <= (trial_next_r == LAST_PAIR) ? '0 : trial_next_r + 1'b1;
      end
    end
  end

  // Note the last completed job and the report of a failed pass
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_job_valid_r <= 1'b0;
      last_job_r       <= '0;
      pass_job_valid_r <= 1'b0;
      pass_job_r       <= '0;
      report_r         <= '0;
    end else begin
      if (i_cpl_valid) begin
        last_job_valid_r <= 1'b1;
        last_job_r       <= i_cpl_id;
      end
      if (i_pass_start) begin
        pass_job_valid_r <= last_job_valid_r;
        pass_job_r       <= last_job_r;
      end
      if (i_pass_report) begin
        report_r.last_job_valid <= pass_job_valid_r;
        report_r.last_job       <= pass_job_r;
        report_r.pair_valid     <= pair_found_r;
        report_r.pair           <= pair_found_r ? pair_r : '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      map_error_r <= 1'b0;
    end else begin
      map_error_r <= i_map_error;
    end
  end

  // Show the state
  always_comb begin
    o_repair_status = '0;
    o_repair_status.in_use = map_r.skip;
    o_repair_status.source = source_r;
    o_repair_status.pair = map_r.skip ? map_r.pair : '0;
    o_repair_status.pending = pending_r.valid;
    o_repair_status.pending_skip = pending_r.valid && pending_r.map.skip;
    o_repair_status.pending_source = pending_r.valid ? pending_r.source : REPAIR_SRC_NONE;
    o_repair_status.pending_pair   = (pending_r.valid && pending_r.map.skip) ? pending_r.map.pair
                                                                              : '0;
    o_repair_status.confirming = confirming_r;
    o_repair_status.spare_bad = spare_bad_r;
    o_repair_status.failed = failed_r;
    o_repair_status.dropped = dropped_r;
    o_repair_status.trial_pair = trial_pair_r;
    o_repair_status.trial_ran = trial_ran_r;
    o_repair_status.map_error = map_error_r;
    o_repair_status.trial_fail = trial_fail_shown_r;
    o_repair_status.fail_map = fail_map_r;
  end

  assign o_repair_event = event_r;
  assign o_selftest_report = report_r;
  assign o_trial_on = trial_on_r;
  assign o_confirm_want = pending_r.valid && !confirming_r;
  assign o_hold = pending_r.valid;

`ifndef SYNTHESIS
  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(commit && confirm_failed));
  a_trial_not_in_confirm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(trial_on_r && confirming_r));
  a_trial_only_without_map :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trial_on_r |-> !map_r.skip);
  a_no_write_in_confirm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    confirming_r && !i_pass_report |-> $stable(
      pending_r.map
  ) || !pending_r.valid);
  a_apply_when_allowed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) apply_r |-> $past(i_map_go));
  a_pair_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pending_r.valid && pending_r.map.skip |-> pending_r.map.pair <= SPARE_PAIR);
  a_trial_pair_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trial_next_r <= LAST_PAIR);
`endif

endmodule
