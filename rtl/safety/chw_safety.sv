// Safety unit

module chw_safety
  import chw_pkg::*;
  import chw_safety_pkg::*;
  import chw_selftest_sig_pkg::*;
#(
    parameter int N = ARRAY_DIM,
    parameter bit ENABLE_TRIPLE = 1'b1,
    parameter bit ENABLE_INT4 = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Registers
    input  safety_cfg_t             i_cfg,
    input  logic                    i_selftest_start,
    input  logic                    i_rate_restart,
    input  logic                    i_rad_alert_sync,
    input  logic             [31:0] i_alert_holdoff,
    output selftest_status_t        o_selftest_status,
    output logic             [31:0] o_selftest_sig,
    output logic                    o_selftest_busy,
    output logic             [31:0] o_scrub_sweeps,

    // Failure report
    output logic         o_selftest_fail,
    output fault_event_t o_selftest_fault,

    // Command processor
    input  logic  i_job_queued,
    input  logic  i_job_active,
    input  logic  i_compute_idle,
    output logic  o_job_block,
    output mode_e o_policy_mode,
    output logic  o_st_request,
    input  logic  i_st_grant,

    // Scratchpad scrub
    output logic [31:0] o_scrub_interval,
    input  logic        i_scrub_sweep,

    // Self-test lanes into the array and tags into the drain checker
    output logic                                  o_st_active,
    output logic                                  o_st_clear,
    output logic                                  o_st_test,
    output act_lane_t [N-1:0][CHAIN_PAR-1:0]      o_st_act,
    output logic      [N-1:0][CHAIN_PAR-1:0][7:0] o_st_wgt,
    output logic                                  o_st_tag_valid,
    output tile_tag_t                             o_st_tag,
    output logic                                  o_st_abort,

    // Drain checker outputs
    input  logic                                       i_drain_idle,
    input  logic                                       i_pix_valid,
    input  pix_hdr_t                                   i_pix,
    input  logic         [           N-1:0][ACC_W-1:0] i_pix_acc,
    output logic                                       o_pix_ready,
    input  logic                                       i_credit_return,
    input  logic                                       i_retire,
    input  logic                                       i_rewind,
    input  logic                                       i_fault_valid,
    input  fault_event_t                               i_fault,
    input  logic                                       i_escalate,
    input  logic                                       i_uncorrectable,
    input  logic         [VOTE_COUNT_W-1:0]            i_vote_corrected,

    // Spare-column repair
    input  repair_cfg_t                   i_repair_cfg,
    output repair_status_t                o_repair_status,
    output repair_event_t                 o_repair_event,
    output pass_report_t                  o_selftest_report,
    input  logic                          i_cpl_valid,
    input  logic           [JOB_ID_W-1:0] i_cpl_id,
    output logic                          o_map_apply,
    output repair_map_t                   o_map_new,
    input  repair_map_t                   i_map,
    input  logic                          i_map_error,
    input  logic                          i_map_corrected
);

  localparam int SUBPASSES = ENABLE_TRIPLE ? ST_SUBPASSES : ST_SUBPASSES / 2;
  localparam int TILES = SUBPASSES * ST_TILES_PER_SUBPASS;
  localparam int CYCLE_W = $clog2(ST_PASS_LIMIT + 1);
  localparam int FLUSH_WAIT = 4;
  localparam int ABANDON_MAP_WAIT = 2;
  localparam int CLEAR_COUNT_W = $clog2(ST_CLEAR_AT);
  localparam logic [LAYER_ID_W-1:0] SELFTEST_LAYER_ID = '1;

  // A build without the INT4 path feeds every tile as INT8, so it has its own constants
  localparam logic [ST_SUBPASSES-1:0][SIG_W-1:0] EXPECTED =
      ENABLE_INT4 ? SELFTEST_SIGNATURE : SELFTEST_SIGNATURE_INT8;
  localparam logic [SIG_W-1:0] TRIAL_EXPECTED =
      ENABLE_INT4 ? SELFTEST_TRIAL_SIGNATURE : SELFTEST_TRIAL_SIGNATURE_INT8;

  typedef enum logic [3:0] {
    PASS_IDLE      = 4'd0,
    PASS_FLUSH_IN  = 4'd1,
    PASS_FEED      = 4'd2,
    PASS_FINISH    = 4'd3,
    PASS_FLUSH_OUT = 4'd4,
    PASS_REPORT    = 4'd5,
    PASS_ABANDON   = 4'd6,
    PASS_CLEAR     = 4'd7,
    PASS_SWITCH    = 4'd8,
    PASS_RESTORE   = 4'd9
  } pass_state_e;

  typedef enum logic [1:0] {
    STEP_QUIET  = 2'd0,
    STEP_FEED   = 2'd1,
    STEP_SETTLE = 2'd2
  } clear_step_e;

  // Pass control
  pass_state_e                                     state_r;
  logic                                            pending_r;
  logic                                            again_r;
  logic             [             31:0]            alert_left_r;
  logic                                            alert_on;
  logic                                            level_r;
  logic                                            pass_running;
  logic                                            abandon;
  logic                                            clear_nxt;
  logic                                            clear_r;
  logic                                            clear_late_r;
  logic                                            clear_owed_r;
  logic                                            clear_again;
  logic                                            owned;
  logic                                            active_nxt;
  clear_step_e                                     step_r;
  logic             [CLEAR_COUNT_W-1:0]            step_count_r;
  logic                                            step_done_r;
  logic                                            at_break;
  logic                                            quiet;
  logic                                            clear_go;
  logic                                            step_clear;
  logic                                            step_settled;
  logic                                            abandon_done;
  logic                                            periodic_on;
  logic             [             31:0]            timer_r;
  logic             [      CYCLE_W-1:0]            cycles_r;
  logic             [              2:0]            wait_r;
  logic             [     CREDIT_W-1:0]            credits_r;
  logic                                            timeout_r;
  logic                                            active_r;
  logic                                            abort_nxt;
  logic                                            abort_r;
  logic                                            pass_ready;
  logic                                            pass_start;
  logic                                            clear;
  logic                                            go;
  logic                                            tile_start;
  logic                                            gen_done;
  logic                                            gen_test;
  logic                                            timed_out;
  logic                                            flush_done;
  logic                                            tiles_done;

  // Map switches of the pass
  logic                                            at_trial;
  logic                                            trial_quiet;
  logic                                            trial_done_r;
  logic                                            trial_phase_r;
  logic                                            trial_on;
  logic                                            confirm_want;
  logic                                            hold;
  logic                                            map_go;
  map_select_e                                     map_select;
  logic                                            map_ok;
  logic                                            restore_done;
  logic                                            restore_want;
  logic                                            restore_ready;
  logic                                            restore_only_r;

  // Signatures and outcome
  logic             [ ST_SUBPASSES-1:0][SIG_W-1:0] sig;
  logic             [        SIG_W-1:0]            trial_sig;
  logic             [          N/2-1:0]            regular_pairs;
  logic             [          N/2-1:0]            trial_pairs;
  logic                                            diag_busy;
  logic                                            sig_fail;
  logic             [    ST_TILE_W-1:0]            verdicts;
  logic                                            stray;
  logic                                            misr_busy;
  logic             [ ST_SUBPASSES-1:0]            sig_wrong;
  logic             [ ST_SUBPASS_W-1:0]            first_wrong;
  logic             [ ST_SUBPASS_W-1:0]            stalled_subpass;
  logic             [        SIG_W-1:0]            sig_total;
  logic                                            pass_fail;
  selftest_status_t                                status_r;
  logic             [        SIG_W-1:0]            sig_r;
  logic                                            fail_r;
  fault_event_t                                    fault_r;

  // Scrub and rate policy
  mode_e                                           rate_mode;
  logic             [             31:0]            scrub_interval_r;
  logic             [             31:0]            sweeps_r;

  // Follow the alert level as the command processor forms it
  // The level stays high for the hold-off after the synchronized alert falls.
  assign alert_on = i_rad_alert_sync || (alert_left_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alert_left_r <= '0;
      level_r      <= 1'b0;
    end else begin
      if (i_rad_alert_sync) begin
        alert_left_r <= i_alert_holdoff;
      end else if (alert_left_r != '0) begin
        alert_left_r <= alert_left_r - 1'b1;
      end
      level_r <= alert_on;
    end
  end

  // Request no periodic pass at an interval of 0
  // At 0 the job block would rise in the cycle in which the grant falls after a pass, so no job
  // could be taken between two passes. At 1 one such cycle remains.
  assign periodic_on = i_cfg.selftest_periodic && (i_cfg.selftest_interval != '0);

  // Request a pass by a write, by the periodic timer or again after an abandon
  // With the alert level low a request blocks new jobs at once, and the pass starts once the
  // running job has written its completion and the compute units are empty. With the level high
  // a request blocks nothing and the pass starts only with no job queued.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
      again_r   <= 1'b0;
      timer_r   <= '0;
    end else begin
      if (pass_start) begin
        pending_r <= 1'b0;
      end else if (state_r == PASS_IDLE && !pending_r) begin
        pending_r <= (i_selftest_start && !again_r) || (again_r && !level_r)
                  || (confirm_want && !again_r)
                  || (periodic_on && !again_r && (timer_r >= i_cfg.selftest_interval));
      end

      if (abandon) begin
        again_r <= 1'b1;
      end else if (pass_start) begin
        again_r <= 1'b0;
      end

      if (!i_cfg.selftest_periodic || state_r != PASS_IDLE || pending_r || again_r) begin
        timer_r <= '0;
      end else if (timer_r != '1) begin
        timer_r <= timer_r + 1'b1;
      end
    end
  end

  // Step through the pass
  assign timed_out = (cycles_r >= CYCLE_W'(ST_TIMEOUT));
  assign flush_done = (wait_r == 3'(FLUSH_WAIT)) && i_drain_idle;
  assign tiles_done = gen_done && (credits_r == CREDIT_W'(HOLD_SLOTS))
                   && (verdicts == ST_TILE_W'(TILES)) && i_drain_idle && !misr_busy && !diag_busy;

  // Ask the command processor for the array, and start only once it is granted
  assign pass_ready = pending_r && !i_job_active && i_compute_idle && !(level_r && i_job_queued);
  assign o_st_request = (state_r != PASS_IDLE) || pass_ready || restore_ready;
  assign pass_start = (state_r == PASS_IDLE) && pass_ready && i_st_grant && !restore_want;

  // Ask for the array at once, whatever the alert level, where it lost the committed map
  // The apply level rises with the request, so the map loads in the first cycle of the grant.
  assign restore_ready = (state_r == PASS_IDLE) && restore_want && !i_job_active && i_compute_idle;

  // Abandon on a rise of the alert level, on a queued job while the level is high, where the
  // grant or pass-active has gone, or where a map copy was corrected or lost its majority
  // Either register low in a running state is an upset that took the array from the pass for a
  // cycle, so the pass is run again rather than reported as a failure. A map upset may have failed
  // a healthy pair, which a repair must not be spent on.
  assign pass_running = (state_r == PASS_FLUSH_IN) || (state_r == PASS_FEED)
                     || (state_r == PASS_SWITCH) || (state_r == PASS_CLEAR)
                     || (state_r == PASS_FINISH) || (state_r == PASS_FLUSH_OUT);
  assign abandon = pass_running && ((alert_on && !level_r) || (level_r && i_job_queued)
                                    || !i_st_grant || !active_r || i_map_corrected
                                    || i_map_error);
  assign abandon_done = (wait_r == 3'(ST_ABANDON_WAIT)) && i_drain_idle && !clear_r
                     && !clear_late_r && !clear_owed_r && map_ok;

  // Hold the array while the pass runs
  // The register is formed again from the pass state in every cycle, so an upset lasts one cycle.
  // It is one of the two registers that must agree before the self-test drives the array.
  assign active_nxt = pass_start || pass_running || (state_r == PASS_REPORT)
                   || (state_r == PASS_RESTORE && !restore_done)
                   || (state_r == PASS_ABANDON && !abandon_done);

  chw_keep_reg #(
      .WIDTH(1)
  ) u_active (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (active_nxt),
      .o_q    (active_r)
  );

  assign owned = active_r && i_st_grant;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= PASS_IDLE;
      cycles_r  <= '0;
      wait_r    <= '0;
      timeout_r <= 1'b0;
    end else begin
      if (state_r == PASS_IDLE) begin
        cycles_r <= '0;
      end else if (cycles_r != '1) begin
        cycles_r <= cycles_r + 1'b1;
      end

      if (abort_nxt || abandon || step_clear || clear_again) begin
        wait_r <= '0;
      end else if (wait_r != 3'(FLUSH_WAIT)) begin
        wait_r <= wait_r + 1'b1;
      end

      if (abandon) begin
        state_r <= PASS_ABANDON;
      end else begin
        case (state_r)
          PASS_IDLE: begin
            if (pass_start) begin
              state_r   <= PASS_FLUSH_IN;
              timeout_r <= 1'b0;
            end else if (restore_ready) begin
              state_r <= PASS_RESTORE;
            end
          end
          PASS_FLUSH_IN: begin
            if (timed_out) begin
              state_r   <= PASS_FLUSH_OUT;
              timeout_r <= 1'b1;
            end else if (flush_done && map_ok) begin
              state_r <= PASS_FEED;
            end
          end
          PASS_FEED, PASS_SWITCH, PASS_CLEAR, PASS_FINISH: begin
            if (timed_out) begin
              state_r   <= PASS_FLUSH_OUT;
              timeout_r <= 1'b1;
            end else if (state_r == PASS_FEED && at_trial && !trial_done_r) begin
              state_r <= PASS_SWITCH;
            end else if (state_r == PASS_SWITCH && trial_quiet && map_ok) begin
              state_r <= PASS_FEED;
            end else if (state_r == PASS_FEED && at_break && !step_done_r) begin
              state_r <= PASS_CLEAR;
            end else if (state_r == PASS_FEED && gen_done) begin
              state_r <= PASS_FINISH;
            end else if (state_r == PASS_CLEAR && step_settled) begin
              state_r <= PASS_FEED;
            end else if (state_r == PASS_FINISH && tiles_done) begin
              state_r <= PASS_FLUSH_OUT;
            end
          end
          PASS_FLUSH_OUT: begin
            if (flush_done) begin
              state_r <= PASS_REPORT;
            end
          end
          PASS_REPORT: begin
            state_r <= PASS_RESTORE;
          end
          PASS_RESTORE: begin
            if (restore_done) begin
              state_r <= PASS_IDLE;
            end
          end
          PASS_ABANDON: begin
            if (abandon_done) begin
              state_r <= PASS_IDLE;
            end
          end
          default: state_r <= PASS_IDLE;
        endcase
      end
    end
  end

  // Note a restore step that no pass ran, which leaves SELFTEST_BUSY clear
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      restore_only_r <= 1'b0;
    end else if (state_r == PASS_IDLE) begin
      restore_only_r <= !pass_start && restore_ready;
    end
  end

  // Run the clear step once tiles 0 to 15 have drained
  // The clear tile enters from an idle array and checker, so that in a fault-free pass nothing of it
  // is left once the clear has landed, whatever the checker held of it.
  assign quiet = at_break && (credits_r == CREDIT_W'(HOLD_SLOTS))
              && (verdicts >= ST_TILE_W'(ST_CLEAR_AFTER)) && i_drain_idle && !misr_busy
              && !diag_busy;
  assign clear_go = (state_r == PASS_CLEAR) && (step_r == STEP_QUIET) && quiet && map_ok
                 && !timed_out && !abandon;
  assign step_clear = (state_r == PASS_CLEAR) && (step_r == STEP_FEED)
                   && (step_count_r == CLEAR_COUNT_W'(ST_CLEAR_AT - 1)) && !abandon;
  assign step_settled = (step_r == STEP_SETTLE) && (wait_r == 3'(FLUSH_WAIT)) && i_drain_idle
                     && !clear_r && !clear_late_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || pass_start) begin
      step_r       <= STEP_QUIET;
      step_count_r <= '0;
      step_done_r  <= 1'b0;
    end else if (state_r == PASS_CLEAR) begin
      case (step_r)
        STEP_QUIET: begin
          if (clear_go) begin
            step_r       <= STEP_FEED;
            step_count_r <= CLEAR_COUNT_W'(1);
          end
        end
        STEP_FEED: begin
          step_count_r <= step_count_r + 1'b1;
          if (step_clear) begin
            step_r <= STEP_SETTLE;
          end
        end
        default: begin
          if (step_settled) begin
            step_r      <= STEP_QUIET;
            step_done_r <= 1'b1;
          end
        end
      endcase
    end
  end

  // Pulse the clear in the clear step and in the cycle after an abandon
  // The agreement stage in front of the array and the checker adds one cycle, and the generator's
  // lanes are cleared in that same cycle from the delayed copy.
  assign clear_nxt = abandon || step_clear || clear_again;

  chw_keep_reg #(
      .WIDTH(1)
  ) u_clear (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    (clear_nxt),
      .o_q    (clear_r)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_late_r <= 1'b0;
    end else begin
      clear_late_r <= clear_r;
    end
  end

  // Clear again once the grant is back where the abandon's clear met no grant
  // The array and the checker take a clear only while pass-active and the grant agree, so a clear
  // sent while an upset held the grant low leaves the pass's tiles in them. The map loads after
  // the second clear, since the copies may change only with the array empty.
  assign clear_again = (state_r == PASS_ABANDON) && clear_owed_r && owned && !clear_r
                    && !clear_late_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r == PASS_IDLE) begin
      clear_owed_r <= 1'b0;
    end else if (clear_r) begin
      clear_owed_r <= !owned;
    end
  end

  assign o_st_clear = clear_r;
  assign o_st_test = gen_test;

  // Pulse the checker's abort in the first cycle of either flush
  // The pulse leaves a register, since the checker's abort fans out into its whole slot table.
  assign abort_nxt = !abandon
                  && (pass_start
                      || ((state_r == PASS_FLUSH_IN || state_r == PASS_FEED
                           || state_r == PASS_SWITCH || state_r == PASS_CLEAR
                           || state_r == PASS_FINISH) && timed_out)
                      || (state_r == PASS_FINISH && tiles_done));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_r <= 1'b0;
    end else begin
      abort_r <= abort_nxt;
    end
  end

  assign o_st_abort = abort_r;
  assign clear = pass_start || clear_late_r;

  // Spend a credit per tile and take back the checker's returns
  // No tile starts in the cycle of an abandon, since its tag would leave the generator one cycle
  // later, when the pass no longer runs and the checker is about to be cleared.
  assign go = (state_r == PASS_FEED) && (credits_r != '0) && !(at_break && !step_done_r)
           && !(at_trial && !trial_done_r) && !abandon;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      credits_r <= CREDIT_W'(HOLD_SLOTS);
    end else if (state_r == PASS_FEED || state_r == PASS_SWITCH || state_r == PASS_CLEAR
                 || state_r == PASS_FINISH) begin
      credits_r <= credits_r - CREDIT_W'(tile_start) + CREDIT_W'(i_credit_return);
    end
  end

  // Patterns, tags and signatures
  chw_safety_gen #(
      .N            (N),
      .ENABLE_TRIPLE(ENABLE_TRIPLE),
      .ENABLE_INT4  (ENABLE_INT4)
  ) u_gen (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (pass_start),
      .i_flush     (clear_late_r),
      .i_go        (go),
      .i_clear_go  (clear_go),
      .i_stop      (state_r != PASS_FEED && state_r != PASS_CLEAR),
      .o_tile_start(tile_start),
      .o_at_break  (at_break),
      .o_at_trial  (at_trial),
      .o_done      (gen_done),
      .o_test      (gen_test),
      .o_act       (o_st_act),
      .o_wgt       (o_st_wgt),
      .o_tag_valid (o_st_tag_valid),
      .o_tag       (o_st_tag)
  );

  chw_safety_misr #(
      .N            (N),
      .ENABLE_TRIPLE(ENABLE_TRIPLE)
  ) u_misr (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_clear         (pass_start),
      .i_pix_valid     (i_pix_valid && owned),
      .i_pix           (i_pix),
      .i_pix_acc       (i_pix_acc),
      .i_retire        (i_retire && owned),
      .i_vote_corrected(i_vote_corrected),
      .i_fault_valid   (i_fault_valid && owned),
      .i_fault         (i_fault),
      .i_rewind        (i_rewind),
      .i_escalate      (i_escalate),
      .i_uncorrectable (i_uncorrectable),
      .o_sig           (sig),
      .o_trial_sig     (trial_sig),
      .o_verdicts      (verdicts),
      .o_stray         (stray),
      .o_busy          (misr_busy)
  );

  // Results of each column pair
  chw_safety_diag #(
      .N          (N),
      .ENABLE_INT4(ENABLE_INT4)
  ) u_diag (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (pass_start),
      .i_pix_valid   (i_pix_valid && owned),
      .i_pix         (i_pix),
      .i_pix_acc     (i_pix_acc),
      .i_fault_valid (i_fault_valid && owned),
      .i_fault       (i_fault),
      .o_regular_fail(regular_pairs),
      .o_trial_fail  (trial_pairs),
      .o_busy        (diag_busy)
  );

  // Switch to the trial map once tiles 0 to 11 have drained, and back at the clear step
  // Both switches wait for an empty array, so no tile is computed under two maps.
  assign trial_quiet = at_trial && (credits_r == CREDIT_W'(HOLD_SLOTS))
                    && (verdicts >= ST_TILE_W'(ST_TRIAL_FIRST)) && i_drain_idle && !misr_busy
                    && !diag_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || pass_start) begin
      trial_done_r  <= 1'b0;
      trial_phase_r <= 1'b0;
    end else begin
      if (state_r == PASS_SWITCH && trial_quiet && map_ok && !timed_out && !abandon) begin
        trial_done_r  <= 1'b1;
        trial_phase_r <= trial_on;
      end
      if (state_r == PASS_CLEAR) begin
        trial_phase_r <= 1'b0;
      end
    end
  end

  // Pick the map for the array and the points at which it may load
  // After an abandon the map may load once the clear has landed, while the checker still drains,
  // because the cleared PEs drive no valid result into the drain lanes.
  always_comb begin
    map_select = MAP_PASS;
    if (state_r == PASS_IDLE || state_r == PASS_RESTORE || state_r == PASS_ABANDON) begin
      map_select = MAP_HOME;
    end else if ((state_r == PASS_SWITCH || (state_r == PASS_FEED && trial_phase_r))
                 && trial_on) begin
      map_select = MAP_TRIAL;
    end
  end

  assign map_go = (state_r == PASS_FLUSH_IN && flush_done) || (state_r == PASS_SWITCH && trial_quiet)
               || (state_r == PASS_CLEAR && step_r == STEP_QUIET && quiet)
               || (state_r == PASS_RESTORE) || restore_ready
               || (state_r == PASS_ABANDON && (wait_r >= 3'(ABANDON_MAP_WAIT)) && !clear_r
                   && !clear_late_r && !clear_owed_r);
  assign restore_done = map_ok;

  // Repair state, map loads and the report of a failed pass
  chw_safety_repair #(
      .N(N)
  ) u_repair (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_repair_cfg     (i_repair_cfg),
      .o_repair_status  (o_repair_status),
      .o_repair_event   (o_repair_event),
      .o_selftest_report(o_selftest_report),
      .i_cpl_valid      (i_cpl_valid),
      .i_cpl_id         (i_cpl_id),
      .i_pass_start     (pass_start),
      .i_pass_report    (state_r == PASS_REPORT),
      .i_pass_abandon   (abandon),
      .o_trial_on       (trial_on),
      .o_confirm_want   (confirm_want),
      .o_hold           (hold),
      .o_restore_want   (restore_want),
      .i_sig_fail       (sig_fail),
      .i_trial_sig_fail (trial_sig != TRIAL_EXPECTED),
      .i_pairs_void     (timeout_r || stray),
      .i_regular_pairs  (regular_pairs),
      .i_trial_pairs    (trial_pairs),
      .o_regular_fail   (pass_fail),
      .i_map_go         (map_go),
      .i_map_select     (map_select),
      .o_map_ok         (map_ok),
      .o_map_apply      (o_map_apply),
      .o_map_new        (o_map_new),
      .i_map            (i_map),
      .i_map_error      (i_map_error)
  );

  // Compare the signatures with the reference model's constants

  always_comb begin
    sig_total   = '0;
    sig_wrong   = '0;
    first_wrong = '0;
    for (int s = ST_SUBPASSES - 1; s >= 0; s--) begin
      if (s < SUBPASSES) begin
        sig_total = sig_total ^ sig[s];
        sig_wrong[s] = (sig[s] != EXPECTED[s]);
        if (sig_wrong[s]) begin
          first_wrong = ST_SUBPASS_W'(s);
        end
      end
    end
  end

  // Name the sub-pass of the first tile without a verdict after a time-out
  // A pass that failed in a column pair alone names sub-pass 0, where every pair is compacted.
  assign stalled_subpass = !(timeout_r || stray) ? '0
                         : (verdicts >= ST_TILE_W'(TILES)) ? ST_SUBPASS_W'(SUBPASSES - 1)
                         : verdicts[6:4];
  assign sig_fail = (|sig_wrong) || timeout_r || stray;

  // Report the outcome
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      status_r <= '0;
      sig_r    <= '0;
      fail_r   <= 1'b0;
    end else begin
      fail_r <= 1'b0;
      status_r.running <= (state_r != PASS_IDLE) && (state_r != PASS_REPORT)
                       && (state_r != PASS_RESTORE);
      if (state_r == PASS_ABANDON && abandon_done) begin
        status_r.abandoned    <= 1'b1;
        status_r.fail         <= 1'b0;
        status_r.timeout      <= 1'b0;
        status_r.fail_subpass <= '0;
      end
      if (state_r == PASS_REPORT) begin
        status_r.abandoned <= 1'b0;
        status_r.done    <= 1'b1;
        status_r.fail    <= pass_fail;
        status_r.timeout <= timeout_r;
        status_r.fail_subpass <= pass_fail ? ((|sig_wrong) ? first_wrong : stalled_subpass) : '0;
        if (status_r.passes != '1) begin
          status_r.passes <= status_r.passes + 1'b1;
        end
        sig_r  <= sig_total;
        fail_r <= pass_fail;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == PASS_REPORT) begin
      fault_r          <= '0;
      fault_r.layer_id <= SELFTEST_LAYER_ID;
      fault_r.mode     <= subpass_mode((|sig_wrong) ? first_wrong : stalled_subpass);
      fault_r.seq      <= SEQ_W'((|sig_wrong) ? first_wrong : stalled_subpass) << 4;
    end
  end

  assign o_selftest_status = status_r;
  assign o_selftest_sig = sig_r;
  assign o_selftest_busy = pending_r || again_r || ((state_r != PASS_IDLE) && !restore_only_r);
  assign o_selftest_fail = fail_r;
  assign o_selftest_fault = fault_r;
  assign o_job_block = (!level_r && (i_selftest_start || pending_r)) || (state_r != PASS_IDLE)
                    || restore_want;

  // Hold every tile at TRIPLE while a map change is pending

  assign o_policy_mode = hold ? mode_max(
      rate_mode, ENABLE_TRIPLE ? MODE_TRIPLE : MODE_DUAL
  ) : rate_mode;
  assign o_st_active = active_r;
  assign o_pix_ready = 1'b1;

  // Fault level from the mismatch rate of jobs
  chw_safety_rate #(
      .ENABLE_TRIPLE(ENABLE_TRIPLE)
  ) u_rate (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_window   (i_cfg.fault_window),
      .i_threshold(i_cfg.fault_threshold),
      .i_restart  (i_rate_restart),
      .i_fault    (i_fault_valid && !owned),
      .o_level    (rate_mode)
  );

  // Scrub interval and sweep count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_interval_r <= SCRUB_INTERVAL_RESET;
      sweeps_r         <= '0;
    end else begin
      scrub_interval_r <= i_rad_alert_sync ? i_cfg.scrub_interval_alert : i_cfg.scrub_interval;
      if (i_scrub_sweep && sweeps_r != '1) begin
        sweeps_r <= sweeps_r + 1'b1;
      end
    end
  end

  assign o_scrub_interval = scrub_interval_r;
  assign o_scrub_sweeps   = sweeps_r;

`ifndef SYNTHESIS
  a_pass_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_st_active |-> cycles_r < CYCLE_W'(ST_PASS_LIMIT))
  else $error("self-test pass exceeded its cycle bound");
  a_no_job_in_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) owned |-> !i_job_active)
  else $error("a job ran during a self-test pass");
  a_block_in_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) owned |-> o_job_block);
  a_start_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pass_start |-> o_st_request);
  a_clear_step_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    step_done_r && state_r != PASS_IDLE |-> !clear_go)
  else $error("the clear step ran twice in one pass");
  a_clear_tile_from_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clear_go |-> i_drain_idle && !tile_start);
  a_credits_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credits_r <= CREDIT_W'(HOLD_SLOTS));
  a_tile_has_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tile_start |-> credits_r != '0);
  a_tag_only_in_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_st_tag_valid |-> pass_running);
  a_flush_sees_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == PASS_FLUSH_IN || state_r == PASS_FLUSH_OUT) && flush_done |-> !abort_r);
  a_alert_request_never_blocks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    level_r && state_r == PASS_IDLE && !restore_want |-> !o_job_block)
  else $error("a self-test request blocked jobs under the alert level");
  a_queued_job_abandons :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && level_r && i_job_queued && pass_running |=> state_r == PASS_ABANDON)
  else $error("a queued job under the alert level did not abandon the pass");
  a_no_start_with_queued_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pass_start |-> !(level_r && i_job_queued));
  a_abandon_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && abandon |=> clear_r);
  a_owned_in_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) owned |-> state_r != PASS_IDLE);
  a_no_job_without_map :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_map_error |-> o_job_block);
  a_restore_without_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == PASS_IDLE && restore_want |-> !pass_start);
  a_clear_owed_in_abandon :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    clear_owed_r |-> state_r == PASS_ABANDON || state_r == PASS_IDLE);
  a_fail_reports_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_selftest_fail |=> !o_selftest_fail);
`endif

endmodule
