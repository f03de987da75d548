// Scratchpad

module chw_spad
  import chw_pkg::*;
  import chw_spad_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_init_done,

    // Scrub schedule
    input  logic [31:0] i_scrub_interval,
    output logic        o_scrub_sweep,

    // DMA lanes, read and write
    input  logic      [SPAD_DMA_LANES-1:0] i_dma_req_valid,
    input  spad_req_t [SPAD_DMA_LANES-1:0] i_dma_req,
    output logic      [SPAD_DMA_LANES-1:0] o_dma_req_ready,
    output logic      [SPAD_DMA_LANES-1:0] o_dma_rsp_valid,
    output spad_rsp_t [SPAD_DMA_LANES-1:0] o_dma_rsp,

    // Activation feeder lanes, read only
    input  logic      [SPAD_ACT_LANES-1:0] i_act_req_valid,
    input  spad_req_t [SPAD_ACT_LANES-1:0] i_act_req,
    output logic      [SPAD_ACT_LANES-1:0] o_act_req_ready,
    output logic      [SPAD_ACT_LANES-1:0] o_act_rsp_valid,
    output spad_rsp_t [SPAD_ACT_LANES-1:0] o_act_rsp,

    // Weight feeder lanes, read only
    input  logic      [SPAD_WGT_LANES-1:0] i_wgt_req_valid,
    input  spad_req_t [SPAD_WGT_LANES-1:0] i_wgt_req,
    output logic      [SPAD_WGT_LANES-1:0] o_wgt_req_ready,
    output logic      [SPAD_WGT_LANES-1:0] o_wgt_rsp_valid,
    output spad_rsp_t [SPAD_WGT_LANES-1:0] o_wgt_rsp,

    // Post-processing write lanes
    input  logic      [SPAD_POST_WR_LANES-1:0] i_pwr_req_valid,
    input  spad_req_t [SPAD_POST_WR_LANES-1:0] i_pwr_req,
    output logic      [SPAD_POST_WR_LANES-1:0] o_pwr_req_ready,

    // Post-processing read lanes
    input  logic      [SPAD_POST_RD_LANES-1:0] i_prd_req_valid,
    input  spad_req_t [SPAD_POST_RD_LANES-1:0] i_prd_req,
    output logic      [SPAD_POST_RD_LANES-1:0] o_prd_req_ready,
    output logic      [SPAD_POST_RD_LANES-1:0] o_prd_rsp_valid,
    output spad_rsp_t [SPAD_POST_RD_LANES-1:0] o_prd_rsp,

    // Depthwise engine lanes, read only
    input  logic      [SPAD_DW_LANES-1:0] i_dw_req_valid,
    input  spad_req_t [SPAD_DW_LANES-1:0] i_dw_req,
    output logic      [SPAD_DW_LANES-1:0] o_dw_req_ready,
    output logic      [SPAD_DW_LANES-1:0] o_dw_rsp_valid,
    output spad_rsp_t [SPAD_DW_LANES-1:0] o_dw_rsp,

    // No request of the post-processing write lanes waits in its lane buffers
    output logic o_pwr_lanes_empty,

    // Client groups with an access whose range check has not yet reported
    output spad_clients_t o_check_pending,

    // Grants of the post-processing write lanes
    output logic [SPAD_POST_WR_LANES-1:0] o_pwr_grant,

    // Error events
    output ecc_event_t o_ecc_event,
    output ecc_count_t o_ecc_count
);

  localparam int LANES = SPAD_LANES;
  localparam int BANKS = SPAD_BANKS;

  // Init sweep
  logic                                                 init_valid;
  logic        [      SPAD_ROW_W-1:0]                   init_row;
  logic                                                 init_done;

  // Lanes in one vector
  logic        [           LANES-1:0]                   lane_valid;
  spad_req_t   [           LANES-1:0]                   lane_req;
  logic        [           LANES-1:0]                   lane_write;
  logic        [           LANES-1:0]                   lane_ready;
  lane_entry_t [           LANES-1:0]                   lane_in;

  // Lane buffers
  logic        [           LANES-1:0]                   head_valid;
  lane_entry_t [           LANES-1:0]                   head;
  logic        [           LANES-1:0]                   head_pop;
  logic        [           LANES-1:0]                   skid_valid;
  logic        [           LANES-1:0][SPAD_CHECK_W-1:0] head_check;

  // Arbitration and crossbar
  logic        [           BANKS-1:0][       LANES-1:0] bank_req;
  logic        [           BANKS-1:0][       LANES-1:0] bank_grant;
  logic        [           LANES-1:0][       BANKS-1:0] lane_grant;
  logic        [           BANKS-1:0]                   bank_hold;
  logic        [           BANKS-1:0]                   bank_hold_out;
  logic        [           BANKS-1:0]                   scrub_grant;

  // Scrub engine
  logic        [           BANKS-1:0]                   scrub_req;
  logic        [           BANKS-1:0][  SPAD_ROW_W-1:0] scrub_row;
  logic        [           BANKS-1:0]                   scrub_urgent;
  logic        [           BANKS-1:0]                   bank_read_corr;
  logic        [           BANKS-1:0][  SPAD_ROW_W-1:0] bank_corr_row;
  logic        [           BANKS-1:0]                   bank_req_valid;
  bank_req_t   [           BANKS-1:0]                   bank_req_sel;

  // Bank outputs
  logic        [           BANKS-1:0]                   bank_rsp_valid;
  logic        [           BANKS-1:0][      LANE_W-1:0] bank_rsp_lane;
  spad_rsp_t   [           BANKS-1:0]                   bank_rsp;
  ecc_event_t  [           BANKS-1:0]                   bank_event;

  // Lane outputs
  logic        [      READ_LANES-1:0]                   rsp_valid_nxt;
  spad_rsp_t   [      READ_LANES-1:0]                   rsp_nxt;
  logic        [      READ_LANES-1:0]                   rsp_valid_r;
  spad_rsp_t   [      READ_LANES-1:0]                   rsp_r;

  // Merged events
  logic        [           BANKS-1:0]                   bank_corr;
  logic        [           BANKS-1:0]                   bank_uncorr;
  logic        [           BANKS-1:0]                   bank_lane_uncorr;
  logic        [           BANKS-1:0]                   bank_range;
  logic        [SPAD_WORD_ADDR_W-1:0]                   corr_addr;
  logic        [SPAD_WORD_ADDR_W-1:0]                   uncorr_addr;
  logic        [SPAD_WORD_ADDR_W-1:0]                   lane_uncorr_addr;
  logic        [SPAD_WORD_ADDR_W-1:0]                   range_addr;
  ecc_event_t                                           event_nxt;
  ecc_event_t                                           event_r;
  ecc_count_t                                           count_nxt;
  ecc_count_t                                           count_r;

  // Count the set bits of a bank vector with an adder tree
  // The tree has four levels, so it needs sixteen banks.
  function automatic logic [SPAD_EVENT_COUNT_W-1:0] count_banks(input logic [BANKS-1:0] bits);
    logic [1:0] pair_sum[BANKS/2];
    logic [2:0] quad_sum[BANKS/4];
    logic [3:0] half_sum[2];
    for (int i = 0; i < BANKS / 2; i++) begin
      pair_sum[i] = {1'b0, bits[2*i]} + {1'b0, bits[2*i+1]};
    end
    for (int i = 0; i < BANKS / 4; i++) begin
      quad_sum[i] = {1'b0, pair_sum[2*i]} + {1'b0, pair_sum[2*i+1]};
    end
    for (int i = 0; i < 2; i++) begin
      half_sum[i] = {1'b0, quad_sum[2*i]} + {1'b0, quad_sum[2*i+1]};
    end
    return {1'b0, half_sum[0]} + {1'b0, half_sum[1]};
  endfunction

  if (BANKS != 16) begin : g_bank_count_check
    $error("chw_spad: the event count tree needs 16 banks");
  end

  chw_spad_init u_init (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_valid(init_valid),
      .o_row  (init_row),
      .o_done (init_done)
  );

  chw_spad_scrub u_scrub (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_init_done (init_done),
      .i_interval  (i_scrub_interval),
      .o_sweep     (o_scrub_sweep),
      .i_corr_valid(bank_read_corr),
      .i_corr_row  (bank_corr_row),
      .o_req       (scrub_req),
      .o_row       (scrub_row),
      .o_urgent    (scrub_urgent),
      .i_grant     (scrub_grant)
  );

  // Gather the lanes
  assign lane_valid = {
    i_pwr_req_valid,
    i_dw_req_valid,
    i_prd_req_valid,
    i_wgt_req_valid,
    i_act_req_valid,
    i_dma_req_valid
  };
  assign lane_req = {i_pwr_req, i_dw_req, i_prd_req, i_wgt_req, i_act_req, i_dma_req};

  // Fix the direction of single-purpose lanes
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane < ACT_BASE) begin
        lane_write[lane] = lane_req[lane].write;
      end else if (lane >= PWR_BASE) begin
        lane_write[lane] = 1'b1;
      end else begin
        lane_write[lane] = 1'b0;
      end
    end
  end

  // Decode the bank ahead of the lane buffer
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_in[lane].target.bank = '0;
      lane_in[lane].target.bank[bank_of(lane_req[lane].addr[15:0])] = 1'b1;
      lane_in[lane].target.addr = lane_req[lane].addr;
      lane_in[lane].payload.write = lane_write[lane];
      lane_in[lane].payload.mask = lane_req[lane].mask;
      lane_in[lane].payload.wdata = lane_req[lane].wdata;
    end
  end

  // Buffer every lane so that ready comes from a register
  // A lane's ready never depends on the requests of this cycle, its own included. The bank
  // arbiters see only the buffered heads, at the cost of one cycle of read latency.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic buffer_ready;

    // Neither the skid entry nor the load strobe is needed here
    /* verilator lint_off UNUSEDSIGNAL */
    logic skid_load;
    /* verilator lint_on UNUSEDSIGNAL */

    if (lane < ACT_BASE || lane >= PWR_BASE) begin : g_write
      /* verilator lint_off UNUSEDSIGNAL */
      lane_entry_t skid_entry;
      /* verilator lint_on UNUSEDSIGNAL */

      chw_skid #(
          .WIDTH($bits(lane_entry_t))
      ) u_skid (
          .i_clk       (i_clk),
          .i_rst_n     (i_rst_n),
          .i_valid     (lane_valid[lane] && init_done),
          .o_ready     (buffer_ready),
          .i_data      (lane_in[lane]),
          .o_valid     (head_valid[lane]),
          .i_ready     (head_pop[lane]),
          .o_data      (head[lane]),
          .i_park      (1'b0),
          .i_drop      (1'b0),
          .o_skid_valid(skid_valid[lane]),
          .o_skid_data (skid_entry),
          .o_load      (skid_load)
      );

      // Encode the head's data ahead of the crossbar
      // The check bits travel with the request, so that a full write reaches the RAM from the
      // bank's first register with no encoder in between.
      chw_secded_enc #(
          .DATA_W(SPAD_DATA_W)
      ) u_enc (
          .i_data (head[lane].payload.wdata),
          .o_check(head_check[lane])
      );
    end else begin : g_read
      /* verilator lint_off UNUSEDSIGNAL */
      lane_target_t skid_entry;
      /* verilator lint_on UNUSEDSIGNAL */

      chw_skid #(
          .WIDTH($bits(lane_target_t))
      ) u_skid (
          .i_clk       (i_clk),
          .i_rst_n     (i_rst_n),
          .i_valid     (lane_valid[lane] && init_done),
          .o_ready     (buffer_ready),
          .i_data      (lane_in[lane].target),
          .o_valid     (head_valid[lane]),
          .i_ready     (head_pop[lane]),
          .o_data      (head[lane].target),
          .i_park      (1'b0),
          .i_drop      (1'b0),
          .o_skid_valid(skid_valid[lane]),
          .o_skid_data (skid_entry),
          .o_load      (skid_load)
      );

      assign head[lane].payload = '0;
      assign head_check[lane]   = '0;
    end

    assign lane_ready[lane] = buffer_ready && init_done;
  end

  // Route each buffered head to its bank, unless a scrub has waited too long there
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        bank_req[bank][lane]   = head_valid[lane] && head[lane].target.bank[bank] && !scrub_urgent[bank];
        lane_grant[lane][bank] = bank_grant[bank][lane];
      end
      head_pop[lane] = |lane_grant[lane];
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    // Arbitrate among the lanes, scrub lowest
    chw_spad_arb #(
        .LANES(LANES)
    ) u_arb (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_req        (bank_req[bank]),
        .i_scrub_req  (scrub_req[bank]),
        .i_hold       (bank_hold[bank]),
        .o_grant      (bank_grant[bank]),
        .o_scrub_grant(scrub_grant[bank])
    );

    // Select the granted access
    always_comb begin
      bank_req_sel[bank] = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (bank_grant[bank][lane]) begin
          bank_req_sel[bank].lane |= LANE_W'(lane);
          bank_req_sel[bank].write |= head[lane].payload.write;
          bank_req_sel[bank].row |= head[lane].target.addr[SPAD_WORD_ADDR_W-1:SPAD_BANK_W];
          bank_req_sel[bank].mask |= head[lane].payload.mask;
          bank_req_sel[bank].wdata |= head[lane].payload.wdata;
          bank_req_sel[bank].check |= head_check[lane];
        end
      end
    end

    assign bank_req_valid[bank] = |bank_grant[bank];

    // Follow the bank's read-modify-writes to hold its arbiter
    // The copy rises and falls in the same cycles as the bank's own o_hold, but from registers
    // beside the arbiter, so that no path runs from the bank to the arbiter and back in one cycle.
    logic       rmw_grant;
    logic [2:0] rmw_stage_r;

    always_comb begin
      if (scrub_grant[bank]) begin
        rmw_grant = !row_out_of_range(scrub_row[bank]);
      end else begin
        rmw_grant = bank_req_valid[bank] && bank_req_sel[bank].write
            && !(&bank_req_sel[bank].mask) && !row_out_of_range(bank_req_sel[bank].row);
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rmw_stage_r <= '0;
      end else begin
        rmw_stage_r <= {rmw_stage_r[1:0], rmw_grant};
      end
    end

    assign bank_hold[bank] = |rmw_stage_r;

    chw_spad_bank #(
        .BANK(bank)
    ) u_bank (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_init_valid(init_valid),
        .i_init_row  (init_row),
        .i_req_valid (bank_req_valid[bank]),
        .i_req       (bank_req_sel[bank]),
        .o_hold      (bank_hold_out[bank]),
        .o_rsp_valid (bank_rsp_valid[bank]),
        .o_rsp_lane  (bank_rsp_lane[bank]),
        .o_rsp       (bank_rsp[bank]),
        .o_event     (bank_event[bank]),

        // Scrub access and corrected reads for its queue
        .i_scrub_valid   (scrub_grant[bank]),
        .i_scrub_row     (scrub_row[bank]),
        .o_read_corrected(bank_read_corr[bank])
    );

    assign bank_corr_row[bank] = bank_event[bank].addr[SPAD_WORD_ADDR_W-1:SPAD_BANK_W];
  end

  // Return each response to its lane
  always_comb begin
    for (int lane = 0; lane < READ_LANES; lane++) begin
      rsp_valid_nxt[lane] = 1'b0;
      rsp_nxt[lane]       = '0;
      for (int bank = 0; bank < BANKS; bank++) begin
        if (bank_rsp_valid[bank] && bank_rsp_lane[bank] == LANE_W'(lane)) begin
          rsp_valid_nxt[lane] = 1'b1;
          rsp_nxt[lane] |= bank_rsp[bank];
        end
      end
    end
  end

  // Find the lowest bank of each event kind
  always_comb begin
    corr_addr        = '0;
    uncorr_addr      = '0;
    lane_uncorr_addr = '0;
    range_addr       = '0;
    for (int bank = BANKS - 1; bank >= 0; bank--) begin
      bank_corr[bank]        = bank_event[bank].corrected;
      bank_uncorr[bank]      = bank_event[bank].uncorrectable;
      bank_lane_uncorr[bank] = bank_event[bank].lane_uncorrectable;
      bank_range[bank]       = bank_event[bank].range_error;
      if (bank_event[bank].corrected) begin
        corr_addr = bank_event[bank].addr;
      end
      if (bank_event[bank].uncorrectable) begin
        uncorr_addr = bank_event[bank].addr;
      end
      if (bank_event[bank].lane_uncorrectable) begin
        lane_uncorr_addr = bank_event[bank].addr;
      end
      if (bank_event[bank].range_error) begin
        range_addr = bank_event[bank].addr;
      end
    end
  end

  // Merge the events of all banks
  // Take the address of an uncorrectable lane read first, then of an uncorrectable scrub read, then
  // of an out-of-range access, then of a corrected word. A lane read goes ahead of the scrub because
  // the command processor reports its word when the read aborts a job.
  always_comb begin
    event_nxt.corrected          = |bank_corr;
    event_nxt.uncorrectable      = |bank_uncorr;
    event_nxt.lane_uncorrectable = |bank_lane_uncorr;
    event_nxt.range_error        = |bank_range;
    event_nxt.range_addr         = range_addr;
    if (|bank_lane_uncorr) begin
      event_nxt.addr = lane_uncorr_addr;
    end else if (|bank_uncorr) begin
      event_nxt.addr = uncorr_addr;
    end else if (|bank_range) begin
      event_nxt.addr = range_addr;
    end else begin
      event_nxt.addr = corr_addr;
    end
    count_nxt.corrected     = count_banks(bank_corr);
    count_nxt.uncorrectable = count_banks(bank_uncorr);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= '0;
      event_r     <= '0;
      count_r     <= '0;
    end else begin
      rsp_valid_r <= rsp_valid_nxt;
      event_r     <= event_nxt;
      count_r     <= count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    rsp_r <= rsp_nxt;
  end

  // Range checks still to report
  spad_clients_t group_waiting;
  spad_clients_t group_granted;
  spad_clients_t check_history_r[SPAD_CHECK_LATENCY-1];
  spad_clients_t check_pending;

  // Follow each client group's accesses until their range checks report
  // An access counts from its lane buffer through the SPAD_CHECK_LATENCY - 1 cycles after its
  // grant, so its range_error is in o_ecc_event by the first cycle in which it no longer counts.
  assign group_waiting = '{
          dma: |head_valid[DMA_BASE+:SPAD_DMA_LANES],
          act: |head_valid[ACT_BASE+:SPAD_ACT_LANES],
          wgt: |head_valid[WGT_BASE+:SPAD_WGT_LANES],
          post_rd: |head_valid[PRD_BASE+:SPAD_POST_RD_LANES],
          depthwise: |head_valid[DW_BASE+:SPAD_DW_LANES],
          post_wr: |head_valid[PWR_BASE+:SPAD_POST_WR_LANES]
      };
  assign group_granted = '{
          dma: |head_pop[DMA_BASE+:SPAD_DMA_LANES],
          act: |head_pop[ACT_BASE+:SPAD_ACT_LANES],
          wgt: |head_pop[WGT_BASE+:SPAD_WGT_LANES],
          post_rd: |head_pop[PRD_BASE+:SPAD_POST_RD_LANES],
          depthwise: |head_pop[DW_BASE+:SPAD_DW_LANES],
          post_wr: |head_pop[PWR_BASE+:SPAD_POST_WR_LANES]
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < SPAD_CHECK_LATENCY - 1; stage++) begin
        check_history_r[stage] <= '0;
      end
    end else begin
      check_history_r[0] <= group_granted;
      for (int stage = 1; stage < SPAD_CHECK_LATENCY - 1; stage++) begin
        check_history_r[stage] <= check_history_r[stage-1];
      end
    end
  end

  always_comb begin
    check_pending = group_waiting;
    for (int stage = 0; stage < SPAD_CHECK_LATENCY - 1; stage++) begin
      check_pending |= check_history_r[stage];
    end
  end

  // Drive the lane ports
  assign o_init_done       = init_done;

  assign o_dma_req_ready   = lane_ready[DMA_BASE+:SPAD_DMA_LANES];
  assign o_dma_rsp_valid   = rsp_valid_r[DMA_BASE+:SPAD_DMA_LANES];
  assign o_dma_rsp         = rsp_r[DMA_BASE+:SPAD_DMA_LANES];
  assign o_act_req_ready   = lane_ready[ACT_BASE+:SPAD_ACT_LANES];
  assign o_act_rsp_valid   = rsp_valid_r[ACT_BASE+:SPAD_ACT_LANES];
  assign o_act_rsp         = rsp_r[ACT_BASE+:SPAD_ACT_LANES];
  assign o_wgt_req_ready   = lane_ready[WGT_BASE+:SPAD_WGT_LANES];
  assign o_wgt_rsp_valid   = rsp_valid_r[WGT_BASE+:SPAD_WGT_LANES];
  assign o_wgt_rsp         = rsp_r[WGT_BASE+:SPAD_WGT_LANES];
  assign o_pwr_req_ready   = lane_ready[PWR_BASE+:SPAD_POST_WR_LANES];
  assign o_prd_req_ready   = lane_ready[PRD_BASE+:SPAD_POST_RD_LANES];
  assign o_prd_rsp_valid   = rsp_valid_r[PRD_BASE+:SPAD_POST_RD_LANES];
  assign o_prd_rsp         = rsp_r[PRD_BASE+:SPAD_POST_RD_LANES];
  assign o_dw_req_ready    = lane_ready[DW_BASE+:SPAD_DW_LANES];
  assign o_dw_rsp_valid    = rsp_valid_r[DW_BASE+:SPAD_DW_LANES];
  assign o_dw_rsp          = rsp_r[DW_BASE+:SPAD_DW_LANES];
  assign o_pwr_lanes_empty = !(|head_valid[PWR_BASE+:SPAD_POST_WR_LANES]);
  assign o_check_pending   = check_pending;
  assign o_pwr_grant       = head_pop[PWR_BASE+:SPAD_POST_WR_LANES];
  assign o_ecc_event       = event_r;
  assign o_ecc_count       = count_r;

`ifndef SYNTHESIS
  logic [READ_LANES-1:0] read_fire;
  logic [READ_LANES-1:0] read_grant;

  assign read_fire = lane_valid[READ_LANES-1:0] & lane_ready[READ_LANES-1:0]
                   & ~lane_write[READ_LANES-1:0];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_check
    // Hold a request until it is taken
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && lane_valid[lane] && !lane_ready[lane] |=> lane_valid[lane] && $stable(
        lane_req[lane]
    ));

    // Accept nothing before the sweep has ended
    assert property (@(posedge i_clk) disable iff (!i_rst_n) lane_ready[lane] |-> init_done);

    // Grant only the head, and never beyond a full buffer
    assert property (@(posedge i_clk) disable iff (!i_rst_n) head_pop[lane] |-> head_valid[lane]);
    assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid[lane] |-> head_valid[lane]);

    // Respond a fixed time after the grant, and owe a response for every read taken
    if (lane < READ_LANES) begin : g_read
      logic [7:0] owed_r;

      assign read_grant[lane] = head_pop[lane] && !head[lane].payload.write;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          owed_r <= '0;
        end else begin
          owed_r <= owed_r + 8'(read_fire[lane]) - 8'(rsp_valid_r[lane]);
        end
      end

      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        init_done |-> (rsp_valid_r[lane] == $past(
          read_grant[lane], SPAD_RD_LATENCY - 1
      )));
      assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_valid_r[lane] |-> owed_r != '0);
    end

    // Keep one grant per lane
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(lane_grant[lane]));
  end

  // Keep the flags and the counts together
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (event_r.corrected == (count_r.corrected != '0))
    && (event_r.uncorrectable == (count_r.uncorrectable != '0))
    && (count_r.corrected <= SPAD_EVENT_COUNT_W'(BANKS))
    && (count_r.uncorrectable <= SPAD_EVENT_COUNT_W'(BANKS)));

  // Raise range_error exactly SPAD_CHECK_LATENCY cycles after the grant of an access out of range,
  // and only then
  logic [BANKS-1:0] grant_out_of_range;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_range_grant
    assign grant_out_of_range[bank] = bank_req_valid[bank] && row_out_of_range(
        bank_req_sel[bank].row
    );
  end

  a_range_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && (grant_out_of_range != '0) |-> ##SPAD_CHECK_LATENCY o_ecc_event.range_error);
  a_range_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ecc_event.range_error |-> $past(
      grant_out_of_range != '0, SPAD_CHECK_LATENCY
  ));

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_check
    // Respond to at most one lane per bank
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {bank_grant[bank], scrub_grant[bank]}
    ));

    // Hold the arbiter exactly while the bank holds
    assert property (@(posedge i_clk) disable iff (!i_rst_n) bank_hold[bank] == bank_hold_out[bank]);

    // Grant the scrub once it shuts out the lanes and the bank is free
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (scrub_urgent[bank] && !bank_hold[bank]) |-> scrub_grant[bank]);
  end
`endif

endmodule
