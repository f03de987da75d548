// Scratchpad unit testbench

module tb;

  import chw_pkg::*;

  // Lane numbering of the testbench
  localparam int DMA0 = 0;
  localparam int ACT0 = DMA0 + SPAD_DMA_LANES;
  localparam int WGT0 = ACT0 + SPAD_ACT_LANES;
  localparam int PWR0 = WGT0 + SPAD_WGT_LANES;
  localparam int PRD0 = PWR0 + SPAD_POST_WR_LANES;
  localparam int DW0 = PRD0 + SPAD_POST_RD_LANES;
  localparam int LANES = DW0 + SPAD_DW_LANES;
  localparam int WORDS = SPAD_WORDS;
  localparam int LATENCY = SPAD_RD_LATENCY - 1;
  localparam int WATCHDOG_CYCLES = 4_000_000;

  // Scrub figures of the specification
  localparam int STEPS = SPAD_ROWS;
  localparam int SCRUB_WAIT_BOUND = 19;
  localparam int STEP_BOUND = 43;

  // Word states of the reference
  localparam byte CLEAN = 0;
  localparam byte SINGLE = 1;
  localparam byte POISONED = 2;

  typedef struct {
    longint    taken;
    spad_req_t req;
  } pending_t;

  typedef struct {
    longint      due;
    longint      taken;
    logic [63:0] data;
    bit          poison;
    bit          check_data;
    int unsigned addr;
  } expect_t;

  logic                   clk;
  logic                   rst_n;
  logic                   init_done;

  logic       [LANES-1:0] valid;
  spad_req_t  [LANES-1:0] req;
  logic       [LANES-1:0] ready;
  logic       [LANES-1:0] rsp_valid;
  spad_rsp_t  [LANES-1:0] rsp;
  ecc_event_t             ecc_event;
  ecc_count_t             ecc_count;
  logic                   pwr_lanes_empty;
  spad_clients_t          check_pending;
  logic       [SPAD_POST_WR_LANES-1:0] pwr_grant;
  logic       [     31:0] scrub_interval;
  logic                   scrub_sweep;

  chw_spad u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .o_init_done     (init_done),
      .i_scrub_interval(scrub_interval),
      .o_scrub_sweep   (scrub_sweep),
      .i_dma_req_valid (valid[DMA0+:SPAD_DMA_LANES]),
      .i_dma_req       (req[DMA0+:SPAD_DMA_LANES]),
      .o_dma_req_ready (ready[DMA0+:SPAD_DMA_LANES]),
      .o_dma_rsp_valid (rsp_valid[DMA0+:SPAD_DMA_LANES]),
      .o_dma_rsp       (rsp[DMA0+:SPAD_DMA_LANES]),
      .i_act_req_valid (valid[ACT0+:SPAD_ACT_LANES]),
      .i_act_req       (req[ACT0+:SPAD_ACT_LANES]),
      .o_act_req_ready (ready[ACT0+:SPAD_ACT_LANES]),
      .o_act_rsp_valid (rsp_valid[ACT0+:SPAD_ACT_LANES]),
      .o_act_rsp       (rsp[ACT0+:SPAD_ACT_LANES]),
      .i_wgt_req_valid (valid[WGT0+:SPAD_WGT_LANES]),
      .i_wgt_req       (req[WGT0+:SPAD_WGT_LANES]),
      .o_wgt_req_ready (ready[WGT0+:SPAD_WGT_LANES]),
      .o_wgt_rsp_valid (rsp_valid[WGT0+:SPAD_WGT_LANES]),
      .o_wgt_rsp       (rsp[WGT0+:SPAD_WGT_LANES]),
      .i_pwr_req_valid (valid[PWR0+:SPAD_POST_WR_LANES]),
      .i_pwr_req       (req[PWR0+:SPAD_POST_WR_LANES]),
      .o_pwr_req_ready (ready[PWR0+:SPAD_POST_WR_LANES]),
      .i_prd_req_valid (valid[PRD0+:SPAD_POST_RD_LANES]),
      .i_prd_req       (req[PRD0+:SPAD_POST_RD_LANES]),
      .o_prd_req_ready (ready[PRD0+:SPAD_POST_RD_LANES]),
      .o_prd_rsp_valid (rsp_valid[PRD0+:SPAD_POST_RD_LANES]),
      .o_prd_rsp       (rsp[PRD0+:SPAD_POST_RD_LANES]),
      .i_dw_req_valid  (valid[DW0+:SPAD_DW_LANES]),
      .i_dw_req        (req[DW0+:SPAD_DW_LANES]),
      .o_dw_req_ready  (ready[DW0+:SPAD_DW_LANES]),
      .o_dw_rsp_valid  (rsp_valid[DW0+:SPAD_DW_LANES]),
      .o_dw_rsp        (rsp[DW0+:SPAD_DW_LANES]),
      .o_pwr_lanes_empty(pwr_lanes_empty),
      .o_check_pending (check_pending),
      .o_pwr_grant     (pwr_grant),
      .o_ecc_event     (ecc_event),
      .o_ecc_count     (ecc_count)
  );

  // Post write lanes have no response port
  assign rsp_valid[PWR0+:SPAD_POST_WR_LANES] = '0;
  assign rsp[PWR0+:SPAD_POST_WR_LANES]       = '0;

  // Probe the scrub accesses and the bank pipelines
  // The scrub runs on its own schedule, so the testbench takes the cycle and row of each scrub
  // grant from the design and applies it to its own model of the words in grant order.
  logic [15:0]                                 scrub_take;
  logic [15:0][SPAD_ROW_W-1:0]                 scrub_row;
  logic [15:0]                                 scrub_asked;
  logic [15:0][           3:0]                 stage_valid;
  logic [15:0][           3:0][SPAD_ROW_W-1:0] stage_row;

  assign scrub_take  = u_dut.scrub_grant;
  assign scrub_row   = u_dut.scrub_row;
  assign scrub_asked = u_dut.scrub_req;

  for (genvar b = 0; b < 16; b++) begin : g_probe
    assign stage_valid[b] = {
      u_dut.g_bank[b].u_bank.s4_valid_r,
      u_dut.g_bank[b].u_bank.s3_valid_r,
      u_dut.g_bank[b].u_bank.s2_valid_r,
      u_dut.g_bank[b].u_bank.s1_valid_r
    };
    assign stage_row[b] = {
      u_dut.g_bank[b].u_bank.s4_row_r,
      u_dut.g_bank[b].u_bank.s3_row_r,
      u_dut.g_bank[b].u_bank.s2_row_r,
      u_dut.g_bank[b].u_bank.s1_req_r.row
    };
  end

  // A word is busy while an access granted earlier has yet to read or write it
  function automatic bit word_busy(input int unsigned word);
    int unsigned bank;
    bank = bank_of(word);
    for (int stage = 0; stage < 4; stage++) begin
      if (stage_valid[bank][stage] !== 1'b0 && stage_row[bank][stage] == (word >> 4)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #2 clk = !clk;
  end

  longint cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
      $finish;
    end
  end

  // Scoreboard counters
  int passed = 0;
  int failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 40) begin
        $error("cycle %0d: %s", cycle, what);
      end
    end
  endtask

  // Reference model of the word addressing
  function automatic int unsigned bank_of(input int unsigned word);
    return (word ^ (word >> 4) ^ (word >> 8) ^ (word >> 12)) & 15;
  endfunction

  function automatic int unsigned word_at(input int unsigned bank, input int unsigned row);
    return (row << 4) | ((bank ^ row ^ (row >> 4) ^ (row >> 8)) & 15);
  endfunction

  function automatic bit lane_reads(input int lane);
    return lane < PWR0 || lane >= PRD0;
  endfunction

  function automatic bit lane_writes(input int lane, input spad_req_t request);
    if (lane >= PWR0 && lane < PRD0) return 1'b1;
    if (lane < ACT0) return request.write;
    return 1'b0;
  endfunction

  // Lane of the scratchpad that serves a testbench lane
  function automatic int dut_lane(input int lane);
    if (lane >= DW0) return lane - DW0 + SPAD_DMA_LANES + SPAD_ACT_LANES + SPAD_WGT_LANES
                          + SPAD_POST_RD_LANES;
    if (lane >= PRD0) return lane - PRD0 + SPAD_DMA_LANES + SPAD_ACT_LANES + SPAD_WGT_LANES;
    if (lane >= PWR0) return lane - PWR0 + LANES - SPAD_POST_WR_LANES;
    return lane;
  endfunction

  function automatic logic [7:0] parity_of(input logic [63:0] data);
    logic [7:0] parity;
    for (int i = 0; i < 8; i++) parity[i] = ^data[i*8+:8];
    return parity;
  endfunction

  // Reference memory
  logic       [63:0] ref_mem                [WORDS];
  byte               ref_state              [WORDS];
  expect_t           expect_q               [LANES]   [$];
  pending_t          pending_q              [LANES]   [$];
  ecc_event_t        event_due              [longint];
  ecc_count_t        count_due              [longint];

  // Scrub bookkeeping
  bit                scrubbed               [WORDS];
  int                scrubbed_count = 0;
  longint            scrub_total = 0;
  longint            scrub_corrected = 0;
  longint            scrub_poisoned = 0;
  longint            sweeps_seen = 0;
  longint            last_sweep_cycle = -1;
  longint            sweep_cycles           [    $];
  bit                interval_steady = 1'b0;
  int                longest_scrub_wait = 0;
  int                scrub_wait             [   16];
  int                first_scrub_row        [   16];

  task automatic clear_scrubbed();
    for (int w = 0; w < WORDS; w++) scrubbed[w] = 1'b0;
    scrubbed_count = 0;
  endtask

  task automatic clear_reference();
    for (int w = 0; w < WORDS; w++) begin
      ref_mem[w]   = '0;
      ref_state[w] = CLEAN;
    end
    clear_scrubbed();
    last_sweep_cycle = -1;
    interval_steady  = 1'b0;
    for (int lane = 0; lane < LANES; lane++) expect_q[lane].delete();
    for (int lane = 0; lane < LANES; lane++) pending_q[lane].delete();
    event_due.delete();
    count_due.delete();
  endtask

  // Phase statistics
  int poison_reads = 0;
  int clean_reads = 0;
  longint fires_total = 0;
  longint feed_fires = 0;
  longint first_fire_cycle = -1;
  longint init_done_cycle = -1;
  int count_histogram[2][17];

  // Post write lane bookkeeping
  int reset_cycles = 0;
  longint pwr_pushed[SPAD_POST_WR_LANES];
  longint pwr_granted[SPAD_POST_WR_LANES];
  longint pwr_full_cycles[SPAD_POST_WR_LANES];
  longint pwr_all_full_cycles = 0;

  // Grant of a lane's oldest buffered request
  // The post write lanes take it from the grant port, the other lanes from the arbiters.
  // Client groups and the cycle of each group's last grant
  localparam int CLIENT_DMA = 0;
  localparam int CLIENT_ACT = 1;
  localparam int CLIENT_WGT = 2;
  localparam int CLIENT_PWR = 3;
  localparam int CLIENT_PRD = 4;
  localparam int CLIENT_DW = 5;

  longint last_grant[6] = '{default: -100};
  int     pending_after_grant_cycles = 0;

  function automatic int client_of(input int lane);
    if (lane < ACT0) return CLIENT_DMA;
    if (lane < WGT0) return CLIENT_ACT;
    if (lane < PWR0) return CLIENT_WGT;
    if (lane < PRD0) return CLIENT_PWR;
    if (lane < DW0) return CLIENT_PRD;
    return CLIENT_DW;
  endfunction

  // A group's access awaits its range check from its handshake until its event is due
  function automatic bit group_pending(input int first, input int last, input int client);
    bit waiting = 1'b0;
    for (int lane = first; lane < last; lane++) begin
      if (pending_q[lane].size() > 0) waiting = 1'b1;
    end
    return waiting || (cycle - last_grant[client] < SPAD_CHECK_LATENCY);
  endfunction

  function automatic bit lane_granted(input int lane);
    if (lane >= PWR0 && lane < PRD0) return pwr_grant[lane-PWR0] === 1'b1;
    return u_dut.head_pop[dut_lane(lane)] === 1'b1;
  endfunction

  // Event cycles of one kind with 2 to 15 words
  function automatic int middle_counts(input int kind);
    int total = 0;
    for (int count = 2; count < 16; count++) total += count_histogram[kind][count];
    return total;
  endfunction

  // Monitor: check responses and events, then apply this cycle's accesses
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int lane = 0; lane < LANES; lane++) expect_q[lane].delete();
      for (int lane = 0; lane < LANES; lane++) pending_q[lane].delete();
      foreach (last_grant[k]) last_grant[k] = -100;
      event_due.delete();
      count_due.delete();
      if (reset_cycles > 0) begin
        check(pwr_grant === '0, $sformatf("post write grant %b in reset", pwr_grant));
      end
      reset_cycles++;
      foreach (pwr_pushed[k]) begin
        pwr_pushed[k]  = 0;
        pwr_granted[k] = 0;
      end
    end else begin
      bit          bank_used   [16];
      int          corr_bank;
      int          uncorr_bank;
      int          lane_uncorr_bank;
      int          range_bank;
      int unsigned bank_addr   [16];
      ecc_event_t  event_next;
      ecc_count_t  count_next;
      ecc_event_t  event_seen;
      ecc_count_t  count_seen;

      // Check responses due now
      for (int lane = 0; lane < LANES; lane++) begin
        if (expect_q[lane].size() > 0 && expect_q[lane][0].due == cycle) begin
          expect_t e;
          e = expect_q[lane].pop_front();
          check(rsp_valid[lane] === 1'b1, $sformatf(
                "lane %0d: missing response for word %0h", lane, e.addr));
          check(cycle - e.taken >= SPAD_RD_LATENCY, $sformatf(
                "lane %0d word %0h: response %0d cycles after the handshake", lane, e.addr,
                cycle - e.taken));
          check(
              rsp[lane].poison === e.poison, $sformatf(
              "lane %0d word %0h: poison %b, expected %b", lane, e.addr, rsp[lane].poison, e.poison
              ));
          if (e.check_data) begin
            check(rsp[lane].rdata === e.data, $sformatf(
                  "lane %0d word %0h: data %h, expected %h", lane, e.addr, rsp[lane].rdata, e.data
                  ));
            check(rsp[lane].parity === parity_of(e.data), $sformatf(
                  "lane %0d word %0h: parity %h", lane, e.addr, rsp[lane].parity));
          end
          if (rsp[lane].poison === 1'b1) poison_reads++;
          else clean_reads++;
        end else if (rsp_valid[lane] !== 1'b0) begin
          check(1'b0, $sformatf("lane %0d: unexpected response", lane));
        end
      end

      // Check the event and the counts due now
      event_seen = ecc_event;
      count_seen = ecc_count;
      if (event_due.exists(cycle)) begin
        check(event_seen === event_due[cycle], $sformatf(
              "event %p, expected %p", event_seen, event_due[cycle]));
        check(count_seen === count_due[cycle], $sformatf(
              "counts %p, expected %p", count_seen, count_due[cycle]));
        count_histogram[0][count_due[cycle].corrected]++;
        count_histogram[1][count_due[cycle].uncorrectable]++;
        event_due.delete(cycle);
        count_due.delete(cycle);
      end else begin
        check(!event_seen.corrected && !event_seen.uncorrectable && !event_seen.range_error,
              $sformatf("unexpected event %p", event_seen));
        check(count_seen === '0, $sformatf("unexpected counts %p", count_seen));
      end

      reset_cycles = 0;

      // Check readiness against the sweep
      if (init_done !== 1'b1) begin
        check(ready === '0, "ready during the init sweep");
        check(pwr_grant === '0, $sformatf("post write grant %b during the init sweep", pwr_grant));
        check(scrub_asked === '0 && scrub_take === '0, "scrub during the init sweep");
      end else if (init_done_cycle < 0) begin
        init_done_cycle = cycle;
      end

      // Check each lane buffer of two entries against the requests waiting before this cycle
      if (init_done === 1'b1) begin
        for (int lane = 0; lane < LANES; lane++) begin
          check(pending_q[lane].size() <= 2, $sformatf(
                "lane %0d: %0d requests taken and not granted", lane, pending_q[lane].size()));
          check(ready[lane] === (pending_q[lane].size() < 2), $sformatf(
                "lane %0d: ready %b with %0d requests in its buffer", lane, ready[lane],
                pending_q[lane].size()));
        end
      end
      for (int lane = PWR0; lane < PRD0; lane++) begin
        if (pending_q[lane].size() == 2) pwr_full_cycles[lane-PWR0]++;
        pwr_granted[lane-PWR0] += (pwr_grant[lane-PWR0] === 1'b1);
      end
      if (pending_q[PWR0].size() == 2 && pending_q[PWR0+1].size() == 2
          && pending_q[PWR0+2].size() == 2 && pending_q[PWR0+3].size() == 2) begin
        pwr_all_full_cycles++;
      end

      // Check the empty flag and the pending range checks against the requests waiting before
      // this cycle's grants and the grants of the cycles before
      begin
        bit            pwr_waiting;
        spad_clients_t expected;
        pwr_waiting = 1'b0;
        for (int lane = PWR0; lane < PRD0; lane++) begin
          if (pending_q[lane].size() > 0) pwr_waiting = 1'b1;
        end
        check(pwr_lanes_empty === !pwr_waiting, $sformatf(
              "post write lanes empty %b with requests waiting %b", pwr_lanes_empty, pwr_waiting));
        expected = '{
            dma: group_pending(DMA0, ACT0, CLIENT_DMA),
            act: group_pending(ACT0, WGT0, CLIENT_ACT),
            wgt: group_pending(WGT0, PWR0, CLIENT_WGT),
            post_rd: group_pending(PRD0, DW0, CLIENT_PRD),
            depthwise: group_pending(DW0, LANES, CLIENT_DW),
            post_wr: group_pending(PWR0, PRD0, CLIENT_PWR)
        };
        check(check_pending === expected, $sformatf(
              "range checks pending %b, expected %b", check_pending, expected));
        if (check_pending.dma && !pending_q[DMA0].size() && !pending_q[DMA0+1].size()
            && !pending_q[DMA0+2].size() && !pending_q[DMA0+3].size()) begin
          pending_after_grant_cycles++;
        end
      end

      // Apply the accesses granted in this cycle in the order a memory would
      // A lane's buffered requests are granted oldest first. The testbench keeps its own copy of
      // each request from its handshake and takes from the design only which lane's oldest
      // request its bank granted.
      corr_bank   = 16;
      uncorr_bank = 16;
      lane_uncorr_bank = 16;
      range_bank  = 16;
      event_next  = '0;
      count_next  = '0;
      foreach (bank_used[b]) bank_used[b] = 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane_granted(lane) && pending_q[lane].size() == 0) begin
          check(1'b0, $sformatf("lane %0d: grant with no request waiting", lane));
        end else if (lane_granted(lane)) begin
          pending_t    granted;
          spad_req_t   request;
          int unsigned word;
          int unsigned bank;
          bit          in_range;
          bit          write;
          ecc_event_t  lane_event;
          granted         = pending_q[lane].pop_front();
          request         = granted.req;
          word            = request.addr;
          bank            = bank_of(word);
          in_range        = word < WORDS;
          write           = lane_writes(lane, request);
          lane_event      = '0;
          lane_event.addr = request.addr;
          check(!bank_used[bank], $sformatf("two accesses to bank %0d in one cycle", bank));
          bank_used[bank] = 1'b1;
          if (!in_range) begin
            lane_event.range_error = 1'b1;
            if (!write) begin
              expect_t e;
              e = '{
                  due: cycle + LATENCY,
                  taken: granted.taken,
                  data: '0,
                  poison: 1'b1,
                  check_data: 1'b1,
                  addr: word
              };
              expect_q[lane].push_back(e);
            end
          end else if (!write) begin
            expect_t e;
            e = '{
                due: cycle + LATENCY,
                taken: granted.taken,
                data: ref_mem[word],
                poison: ref_state[word] == POISONED,
                check_data: ref_state[word] != POISONED,
                addr: word
            };
            expect_q[lane].push_back(e);
            lane_event.corrected     = ref_state[word] == SINGLE;
            lane_event.uncorrectable = ref_state[word] == POISONED;
          end else if (request.mask == 8'hFF) begin
            ref_mem[word]   = request.wdata;
            ref_state[word] = CLEAN;
          end else begin
            lane_event.corrected     = ref_state[word] == SINGLE;
            lane_event.uncorrectable = ref_state[word] == POISONED;
            for (int i = 0; i < 8; i++) begin
              if (request.mask[i]) ref_mem[word][i*8+:8] = request.wdata[i*8+:8];
            end
            if (ref_state[word] == SINGLE) ref_state[word] = CLEAN;
          end
          // Count every event, and keep the lowest bank of each kind
          bank_addr[bank] = word;
          if (lane_event.corrected) begin
            count_next.corrected++;
            if (bank < corr_bank) corr_bank = bank;
          end
          if (lane_event.uncorrectable) begin
            count_next.uncorrectable++;
            if (bank < uncorr_bank) uncorr_bank = bank;
            if (!write && bank < lane_uncorr_bank) lane_uncorr_bank = bank;
          end
          if (lane_event.range_error && bank < range_bank) range_bank = bank;
        end
      end

      // Apply the scrub accesses granted in this cycle
      for (int bank = 0; bank < 16; bank++) begin
        if (scrub_take[bank] === 1'b1) begin
          int unsigned word;
          word = word_at(bank, scrub_row[bank]);
          check(!bank_used[bank], $sformatf("scrub and lane in bank %0d in one cycle", bank));
          check(scrub_row[bank] < SPAD_ROWS, $sformatf("scrub of row %0d", scrub_row[bank]));
          bank_used[bank] = 1'b1;
          bank_addr[bank] = word;
          scrub_total++;
          if (!scrubbed[word]) scrubbed_count++;
          scrubbed[word] = 1'b1;
          if (ref_state[word] == SINGLE) begin
            scrub_corrected++;
            count_next.corrected++;
            if (bank < corr_bank) corr_bank = bank;
            ref_state[word] = CLEAN;
          end else if (ref_state[word] == POISONED) begin
            scrub_poisoned++;
            count_next.uncorrectable++;
            if (bank < uncorr_bank) uncorr_bank = bank;
          end
        end
      end

      // Take the address of an uncorrectable lane read, else scrub word, else out of range, else corrected
      event_next.corrected          = corr_bank < 16;
      event_next.uncorrectable      = uncorr_bank < 16;
      event_next.lane_uncorrectable = lane_uncorr_bank < 16;
      event_next.range_error        = range_bank < 16;
      if (lane_uncorr_bank < 16) event_next.addr = SPAD_WORD_ADDR_W'(bank_addr[lane_uncorr_bank]);
      else if (uncorr_bank < 16) event_next.addr = SPAD_WORD_ADDR_W'(bank_addr[uncorr_bank]);
      else if (range_bank < 16) event_next.addr = SPAD_WORD_ADDR_W'(bank_addr[range_bank]);
      else if (corr_bank < 16) event_next.addr = SPAD_WORD_ADDR_W'(bank_addr[corr_bank]);
      if (range_bank < 16) event_next.range_addr = SPAD_WORD_ADDR_W'(bank_addr[range_bank]);
      if (event_next.corrected || event_next.uncorrectable || event_next.range_error) begin
        event_due[cycle+SPAD_CHECK_LATENCY] = event_next;
        count_due[cycle+SPAD_CHECK_LATENCY] = count_next;
      end

      // Note the last grant of each client group
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane_granted(lane)) last_grant[client_of(lane)] = cycle;
      end

      // Record the handshakes of this cycle
      for (int lane = 0; lane < LANES; lane++) begin
        if (valid[lane] && ready[lane]) begin
          pending_q[lane].push_back('{taken: cycle, req: req[lane]});
          fires_total++;
          if (lane >= ACT0 && lane < PWR0) feed_fires++;
          if (lane >= PWR0 && lane < PRD0) pwr_pushed[lane-PWR0]++;
          if (first_fire_cycle < 0) first_fire_cycle = cycle;
        end
      end
    end
  end

  // Random fields while a lane is idle
  function automatic spad_req_t idle_req();
    spad_req_t r;
    r.write = 1'($urandom);
    r.addr  = SPAD_WORD_ADDR_W'($urandom);
    r.mask  = 8'($urandom);
    r.wdata = {$urandom, $urandom};
    return r;
  endfunction

  // Bound the wait of every request under round robin
  // A lane's oldest request waits for at most every other lane once, and a partial write holds
  // its bank four cycles. A request can wait behind one older request of its own lane.
  int longest_wait = 0;

  always @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (rst_n && pending_q[lane].size() > 0) begin
        longint waited;
        waited = cycle - pending_q[lane][0].taken;
        if (waited > longest_wait) longest_wait = int'(waited);
        if (waited == 8 * LANES) check(1'b0, $sformatf("lane %0d starved", lane));
      end
    end
  end

  // Ready comes from registers: change every request in mid-cycle and watch ready
  int ready_probes = 0;

  always @(negedge clk) begin
    if (rst_n) begin
      logic      [LANES-1:0] ready_before;
      logic      [LANES-1:0] valid_saved;
      spad_req_t [LANES-1:0] req_saved;
      ready_before = ready;
      valid_saved  = valid;
      req_saved    = req;
      for (int lane = 0; lane < LANES; lane++) begin
        valid[lane] = 1'($urandom);
        req[lane]   = idle_req();
      end
      #1;
      check(ready === ready_before, $sformatf(
            "ready %h changed to %h with the requests of the cycle", ready_before, ready));
      ready_probes++;
      valid = valid_saved;
      req   = req_saved;
    end
  end

  // Check each sweep for its words and its length, and bound the wait of each scrub access
  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (scrub_wait[b]) scrub_wait[b] = 0;
      foreach (first_scrub_row[b]) first_scrub_row[b] = -1;
    end else begin
      for (int bank = 0; bank < 16; bank++) begin
        if (scrub_take[bank] === 1'b1 && first_scrub_row[bank] < 0) begin
          first_scrub_row[bank] = scrub_row[bank];
        end
        if (scrub_asked[bank] === 1'b1) begin
          if (scrub_wait[bank] > longest_scrub_wait) longest_scrub_wait = scrub_wait[bank];
          if (scrub_wait[bank] == SCRUB_WAIT_BOUND + 1) begin
            check(1'b0, $sformatf("scrub in bank %0d waits past %0d cycles", bank, SCRUB_WAIT_BOUND
                  ));
          end
          scrub_wait[bank] = (scrub_take[bank] === 1'b1) ? 0 : scrub_wait[bank] + 1;
        end else begin
          check(scrub_take[bank] !== 1'b1, $sformatf("scrub grant without request, bank %0d", bank
                ));
          scrub_wait[bank] = 0;
        end
      end
      if (scrub_sweep === 1'b1) begin
        check(scrubbed_count == WORDS, $sformatf(
              "sweep ended with %0d of %0d words scrubbed", scrubbed_count, WORDS));
        if (last_sweep_cycle >= 0 && interval_steady) begin
          longint length;
          longint bound;
          length = cycle - last_sweep_cycle;
          bound  = longint'(STEPS) * ((scrub_interval > STEP_BOUND) ? scrub_interval : STEP_BOUND);
          sweep_cycles.push_back(length);
          check(length <= bound, $sformatf("sweep took %0d cycles, bound %0d", length, bound));
          check(length >= longint'(STEPS - 1) * scrub_interval, $sformatf(
                "sweep took %0d cycles at interval %0d", length, scrub_interval));
        end
        sweeps_seen++;
        last_sweep_cycle = cycle;
        interval_steady  = 1'b1;
        clear_scrubbed();
      end
    end
  end

  // Check that the scrub started again at step 0 after a reset
  task automatic check_restart();
    foreach (first_scrub_row[b]) begin
      check(first_scrub_row[b] == 0, $sformatf(
            "bank %0d scrubbed row %0d first after reset", b, first_scrub_row[b]));
    end
  endtask

  // Set the scrub interval, which starts a new sweep length measurement
  task automatic set_interval(input int unsigned interval);
    @(negedge clk);
    scrub_interval  = interval;
    interval_steady = 1'b0;
  endtask

  // Count same-word meetings by kind: read, full write, partial write
  int meet_count[3][3];

  function automatic int kind_of(input int lane, input spad_req_t request);
    if (!lane_writes(lane, request)) return 0;
    return (request.mask == 8'hFF) ? 1 : 2;
  endfunction

  always @(posedge clk) begin
    if (rst_n && init_done) begin
      for (int first = 0; first < LANES; first++) begin
        for (int second = first + 1; second < LANES; second++) begin
          if (valid[first] && valid[second] && req[first].addr == req[second].addr
              && (ready[first] || ready[second])) begin
            int kind_first;
            int kind_second;
            kind_first  = kind_of(first, req[first]);
            kind_second = kind_of(second, req[second]);
            if (kind_first <= kind_second) meet_count[kind_first][kind_second]++;
            else meet_count[kind_second][kind_first]++;
          end
        end
      end
    end
  end

  // Lane drivers with a request queue each
  spad_req_t   drive_q         [LANES] [$];
  int          gap_percent = 0;
  bit          heavy = 1'b0;
  bit          pause = 1'b0;
  int unsigned heavy_hot       [    8];

  always @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (!rst_n) begin
        valid[lane] <= 1'b0;
      end else if (!valid[lane] || ready[lane]) begin
        // Keep every lane busy in heavy traffic
        if (heavy && !pause && drive_q[lane].size() == 0) drive_q[lane].push_back(heavy_req(lane));
        if (drive_q[lane].size() > 0 && ($urandom_range(99) >= gap_percent)) begin
          spad_req_t next;
          next = drive_q[lane].pop_front();
          // Scramble the write field where the lane's direction is fixed
          if (lane >= ACT0) next.write = 1'($urandom);
          req[lane]   <= next;
          valid[lane] <= 1'b1;
        end else begin
          valid[lane] <= 1'b0;
          req[lane]   <= idle_req();
        end
      end
    end
  end

  // Request builders
  function automatic spad_req_t read_req(input int unsigned word);
    spad_req_t r;
    r       = '0;
    r.addr  = SPAD_WORD_ADDR_W'(word);
    r.wdata = {$urandom, $urandom};
    r.mask  = 8'($urandom);
    return r;
  endfunction

  function automatic spad_req_t write_req(input int unsigned word, input logic [63:0] data,
                                          input logic [7:0] mask);
    spad_req_t r;
    r.write = 1'b1;
    r.addr  = SPAD_WORD_ADDR_W'(word);
    r.mask  = mask;
    r.wdata = data;
    return r;
  endfunction

  function automatic logic [63:0] random_data();
    return {$urandom, $urandom};
  endfunction

  function automatic logic [7:0] random_mask();
    int pick;
    pick = $urandom_range(9);
    if (pick < 5) return 8'hFF;
    if (pick == 5) return 8'h00;
    return 8'($urandom);
  endfunction

  // Request of heavy traffic: hot words, their banks, and any word
  function automatic spad_req_t heavy_req(input int lane);
    int unsigned word;
    int          pick;
    pick = $urandom_range(99);
    if (pick < 30) word = heavy_hot[$urandom_range(7)];
    else if (pick < 60)
      word = word_at(bank_of(heavy_hot[$urandom_range(7)]), $urandom_range(SPAD_ROWS - 1));
    else word = $urandom_range(WORDS - 1);
    if ((lane >= PWR0 && lane < PRD0) || (lane < ACT0 && $urandom_range(1) == 1)) begin
      return write_req(word, random_data(), random_mask());
    end
    return read_req(word);
  endfunction

  // Wait until every queue, lane and response has drained
  task automatic drain();
    bit busy;
    do begin
      @(posedge clk);
      busy = (valid !== '0);
      for (int lane = 0; lane < LANES; lane++) begin
        if (drive_q[lane].size() > 0 || expect_q[lane].size() > 0) busy = 1'b1;
        if (pending_q[lane].size() > 0) busy = 1'b1;
      end
    end while (busy);
    repeat (LATENCY + 2) @(posedge clk);
  endtask

  // Flip stored bits through the RAM model hierarchy
  for (genvar b = 0; b < 16; b++) begin : g_ram
    task automatic flip(input int unsigned row, input logic [71:0] bits);
`ifdef CHW_ASAP7_MACROS
      case (row / 2048)
        0: begin
          u_dut.g_bank[b].u_bank.u_ram.g_macro.g_row[0].g_col[0].g_2048x39.u_macro.mem_r[row%2048] ^= bits[38:0];
          u_dut.g_bank[b].u_bank.u_ram.g_macro.g_row[0].g_col[1].g_2048x39.u_macro.mem_r[row%2048] ^= {
            6'b0, bits[71:39]
          };
        end
        1: begin
          u_dut.g_bank[b].u_bank.u_ram.g_macro.g_row[1].g_col[0].g_2048x39.u_macro.mem_r[row%2048] ^= bits[38:0];
          u_dut.g_bank[b].u_bank.u_ram.g_macro.g_row[1].g_col[1].g_2048x39.u_macro.mem_r[row%2048] ^= {
            6'b0, bits[71:39]
          };
        end
        default: begin
          u_dut.g_bank[b].u_bank.u_ram.g_macro.g_row[2].g_col[0].g_2048x39.u_macro.mem_r[row%2048] ^= bits[38:0];
          u_dut.g_bank[b].u_bank.u_ram.g_macro.g_row[2].g_col[1].g_2048x39.u_macro.mem_r[row%2048] ^= {
            6'b0, bits[71:39]
          };
        end
      endcase
`else
      u_dut.g_bank[b].u_bank.u_ram.g_behavioural.mem_r[row] ^= bits;
`endif
    endtask
  end

  task automatic flip_word(input int unsigned word, input int count);
    logic        [71:0] bits;
    int unsigned        row;
    int                 first;
    int                 second;
    row = word >> 4;

    // Flip only while no earlier access is in flight on the word, so that the model and the RAM
    // see the same order
    @(negedge clk);
    while (word_busy(word)) @(negedge clk);
    first  = $urandom_range(71);
    second = (first + 1 + $urandom_range(70)) % 72;
    bits   = 72'(1) << first;
    if (count > 1) bits |= 72'(1) << second;
    case (bank_of(
        word
    ))
      0: g_ram[0].flip(row, bits);
      1: g_ram[1].flip(row, bits);
      2: g_ram[2].flip(row, bits);
      3: g_ram[3].flip(row, bits);
      4: g_ram[4].flip(row, bits);
      5: g_ram[5].flip(row, bits);
      6: g_ram[6].flip(row, bits);
      7: g_ram[7].flip(row, bits);
      8: g_ram[8].flip(row, bits);
      9: g_ram[9].flip(row, bits);
      10: g_ram[10].flip(row, bits);
      11: g_ram[11].flip(row, bits);
      12: g_ram[12].flip(row, bits);
      13: g_ram[13].flip(row, bits);
      14: g_ram[14].flip(row, bits);
      15: g_ram[15].flip(row, bits);
      default: ;
    endcase
    if (count > 1) ref_state[word] = POISONED;
    else if (ref_state[word] == CLEAN) ref_state[word] = SINGLE;
    else ref_state[word] = POISONED;
  endtask

  // Reset and wait for the sweep, with requests waiting on every lane
  task automatic reset_and_sweep(input int hold_cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (hold_cycles) @(posedge clk);
    clear_reference();
    for (int lane = 0; lane < LANES; lane++) begin
      drive_q[lane].delete();
      if (lane_reads(lane)) drive_q[lane].push_back(read_req($urandom_range(WORDS - 1)));
      else drive_q[lane].push_back(write_req($urandom_range(WORDS - 1), random_data(), 8'hFF));
    end
    init_done_cycle  = -1;
    first_fire_cycle = -1;
    @(negedge clk);
    rst_n = 1'b1;
    begin
      longint release_cycle;
      @(posedge clk);
      release_cycle = cycle;
      wait (init_done_cycle >= 0);
      check(init_done_cycle - release_cycle == SPAD_INIT_CYCLES, $sformatf(
            "init sweep took %0d cycles", init_done_cycle - release_cycle));
      @(posedge clk);
      check(first_fire_cycle == init_done_cycle, $sformatf(
            "first access at cycle %0d, sweep done at %0d", first_fire_cycle, init_done_cycle));
    end
    drain();
  endtask

  // Read every word through the read lanes
  task automatic scan_all();
    int lane_pick = 0;
    int read_lanes[$];
    for (int lane = 0; lane < LANES; lane++) if (lane_reads(lane)) read_lanes.push_back(lane);
    for (int w = 0; w < WORDS; w++) begin
      drive_q[read_lanes[lane_pick]].push_back(read_req(w));
      lane_pick = (lane_pick + 1) % read_lanes.size();
    end
    drain();
  endtask

  // Every lane hits one word, or one bank, in the same cycle
  task automatic same_word(input int rounds);
    for (int round = 0; round < rounds; round++) begin
      int unsigned word;
      int unsigned other_row;
      bit          one_bank;
      word     = $urandom_range(WORDS - 1);
      one_bank = 1'($urandom_range(1));
      for (int lane = 0; lane < LANES; lane++) begin
        int unsigned target;
        target = word;
        if (one_bank && $urandom_range(1) == 1) begin
          other_row = $urandom_range(SPAD_ROWS - 1);
          target    = word_at(bank_of(word), other_row);
        end
        if (lane < ACT0 && $urandom_range(1) == 1) begin
          drive_q[lane].push_back(write_req(target, random_data(), random_mask()));
        end else if (lane >= PWR0 && lane < PRD0) begin
          drive_q[lane].push_back(write_req(target, random_data(), random_mask()));
        end else begin
          drive_q[lane].push_back(read_req(target));
        end
      end
      if (round % 8 == 7) drain();
    end
    drain();
  endtask

  // Random traffic over a hot set, with flips and out-of-range words
  task automatic random_traffic(input int requests, input int flips);
    int unsigned hot[4];
    foreach (hot[i]) hot[i] = $urandom_range(WORDS - 1);

    // Inject the flips while the scratchpad is quiet
    for (int i = 0; i < flips; i++) begin
      int unsigned word;
      word = ($urandom_range(1) == 1) ? hot[$urandom_range(3)] : $urandom_range(WORDS - 1);
      if (ref_state[word] == CLEAN) flip_word(word, $urandom_range(3) == 0 ? 2 : 1);
    end

    for (int i = 0; i < requests; i++) begin
      int          lane;
      int unsigned word;
      int          pick;
      lane = $urandom_range(LANES - 1);
      pick = $urandom_range(99);
      if (pick < 30) begin
        word = hot[$urandom_range(3)];
      end else if (pick < 60) begin
        word = word_at(bank_of(hot[$urandom_range(3)]), $urandom_range(SPAD_ROWS - 1));
      end else if (pick < 95) begin
        word = $urandom_range(WORDS - 1);
      end else begin
        word = WORDS + $urandom_range((1 << SPAD_WORD_ADDR_W) - WORDS - 1);
      end
      if ((lane >= PWR0 && lane < PRD0) || (lane < ACT0 && $urandom_range(1) == 1)) begin
        drive_q[lane].push_back(write_req(word, random_data(), random_mask()));
      end else begin
        drive_q[lane].push_back(read_req(word));
      end
    end
  endtask

  // Double flip, then a partial write, then a read
  task automatic poison_survives(input int rounds);
    int start_poison;
    int reads;
    start_poison = poison_reads;
    reads        = 0;
    for (int round = 0; round < rounds; round++) begin
      int unsigned words[16];
      foreach (words[b]) words[b] = word_at(b, $urandom_range(SPAD_ROWS - 1));
      foreach (words[b]) drive_q[DMA0+b%4].push_back(write_req(words[b], random_data(), 8'hFF));
      drain();
      foreach (words[b]) flip_word(words[b], 2);
      foreach (words[b]) begin
        logic [7:0] mask;
        mask = 8'($urandom_range(254));
        drive_q[PWR0+b%4].push_back(write_req(words[b], random_data(), mask));
      end
      drain();
      foreach (words[b]) begin
        drive_q[ACT0+b%8].push_back(read_req(words[b]));
        reads++;
      end
      drain();
    end
    $display("  %0d of %0d reads after a partial write were poisoned", poison_reads - start_poison,
             reads);
    check(poison_reads - start_poison == reads, $sformatf(
          "poison survived %0d of %0d partial writes", poison_reads - start_poison, reads));
  endtask

  // Flipped words in many banks, read in one cycle
  // Round 0 flips one bit in every bank and round 1 two bits, for the largest counts. Later rounds
  // pick the kind of each bank at random and add out-of-range reads and partial writes.
  task automatic many_bank_events(input int rounds);
    for (int round = 0; round < rounds; round++) begin
      int unsigned words[16];
      int          kind [16];
      foreach (words[b]) begin
        words[b] = word_at(b, $urandom_range(SPAD_ROWS - 1));
        if (round < 2) kind[b] = round + 1;
        else if (round % 4 == 3) kind[b] = $urandom_range(3);
        else kind[b] = $urandom_range(2);
      end
      foreach (words[b]) drive_q[DMA0+b%4].push_back(write_req(words[b], random_data(), 8'hFF));
      drain();

      foreach (words[b]) begin
        if (kind[b] == 3) words[b] = word_at(b, $urandom_range(SPAD_ROWS, (1 << SPAD_ROW_W) - 1));
        else if (kind[b] > 0) flip_word(words[b], kind[b]);
      end

      // Read every bank from its own lane, with partial writes in some rounds
      foreach (words[b]) begin
        if (round % 3 == 2 && b < SPAD_DMA_LANES) begin
          drive_q[DMA0+b].push_back(write_req(words[b], random_data(), 8'($urandom_range(254))));
        end else begin
          drive_q[ACT0+b].push_back(read_req(words[b]));
        end
      end
      drain();
    end
  endtask

  // Feeder read rate over pixel pitches
  task automatic measure_feed(output real worst, output real mean, output int below_demand);
    int  pitches = 0;
    real total = 0.0;
    worst = 100.0;
    below_demand = 0;
    for (int pitch = 8; pitch <= 256; pitch++) begin
      int     step        [64];
      longint start_fires;
      int     cycles;
      real    rate;
      foreach (step[i]) step[i] = 0;
      cycles = 0;
      start_fires = feed_fires;
      while (cycles < 300) begin
        @(negedge clk);
        for (int lane = ACT0; lane < PWR0; lane++) begin
          while (drive_q[lane].size() < 2) begin
            int fetch;
            int unsigned base;
            int lane_index;
            lane_index = lane - ACT0;
            fetch = (lane_index % 8) * 4 + step[lane_index] % 4;
            base = (lane < WGT0) ? fetch * pitch : 16384 + fetch * pitch;
            drive_q[lane].push_back(read_req(base + (step[lane_index] / 4) % pitch));
            step[lane_index]++;
          end
        end
        @(posedge clk);
        cycles++;
      end
      rate = real'(feed_fires - start_fires) / real'(cycles);
      total += rate;
      pitches++;
      if (rate < worst) worst = rate;
      if (pitch % 16 == 0 || rate < 8.0) begin
        $display("  pitch %0d words: %0.2f words per cycle", pitch, rate);
      end
      if (rate < 8.0) below_demand++;
      for (int lane = ACT0; lane < PWR0; lane++) drive_q[lane].delete();
      drain();
    end
    mean = total / pitches;
  endtask

  // Wait for sweeps to end
  task automatic wait_sweeps(input int count);
    longint target;
    target = sweeps_seen + count;
    while (sweeps_seen < target) @(posedge clk);
  endtask

  // Read words back through random read lanes
  task automatic read_back(input int unsigned words[$]);
    int read_lanes[$];
    for (int lane = 0; lane < LANES; lane++) if (lane_reads(lane)) read_lanes.push_back(lane);
    foreach (words[i])
      drive_q[read_lanes[$urandom_range(read_lanes.size()-1)]].push_back(read_req(words[i]));
    drain();
  endtask

  // Plant flips, let the scrub sweep over them in a quiet scratchpad, then read them back
  task automatic scrub_clean_sweep(input int singles, input int doubles, input int interval);
    int unsigned planted          [$];
    longint      corrected_before;
    longint      poisoned_before;
    corrected_before = scrub_corrected;
    poisoned_before  = scrub_poisoned;
    for (int i = 0; i < singles + doubles; i++) begin
      int unsigned word;
      word = $urandom_range(WORDS - 1);
      if (ref_state[word] != CLEAN) continue;
      flip_word(word, (i < singles) ? 1 : 2);
      planted.push_back(word);
    end
    set_interval(interval);
    wait_sweeps(2);
    check(sweep_cycles.size() > 0 && sweep_cycles[$] == longint'(STEPS) * interval, $sformatf(
          "quiet sweep at interval %0d took %0d cycles", interval, sweep_cycles[$]));
    $display("  %0d words planted, %0d scrub reads corrected, %0d found poison, sweep %0d cycles",
             planted.size(), scrub_corrected - corrected_before, scrub_poisoned - poisoned_before,
             sweep_cycles[$]);
    foreach (planted[i]) begin
      check(ref_state[planted[i]] != SINGLE, $sformatf("word %0h not scrubbed", planted[i]));
    end

    // Read them back: a corrected word reads clean, a poisoned one stays poisoned
    read_back(planted);
    set_interval(0);
    repeat (SCRUB_WAIT_BOUND + 8) @(posedge clk);
  endtask

  // Scrub of one word against every client
  // Half of the rounds reach the word through the queue of corrected reads and half through the
  // sweep. Waves of reads and of writes to the word start at random offsets around the scrub request.
  int scrub_first[6];
  int lane_first [6];

  function automatic int group_of(input int lane);
    if (lane < ACT0) return 0;
    if (lane < WGT0) return 1;
    if (lane < PWR0) return 2;
    if (lane < PRD0) return 3;
    if (lane < DW0) return 4;
    return 5;
  endfunction

  task automatic scrub_race(input int rounds);
    foreach (scrub_first[g]) begin
      scrub_first[g] = 0;
      lane_first[g]  = 0;
    end
    for (int round = 0; round < rounds; round++) begin
      int unsigned word;
      int          bank;
      int          read_delay;
      int          write_delay;
      bit          by_sweep;
      int          read_lanes  [$];
      by_sweep = round % 2 == 1;
      for (int lane = 0; lane < LANES; lane++) if (lane_reads(lane)) read_lanes.push_back(lane);

      if (by_sweep) begin
        // Pick a word a few steps ahead of the sweep
        int unsigned now_row;
        set_interval(6);
        @(negedge clk);
        while (scrub_asked === '0) @(negedge clk);
        now_row = 0;
        for (int b = 0; b < 16; b++) if (scrub_asked[b]) now_row = scrub_row[b];
        word = word_at($urandom_range(15), (now_row + 12) % STEPS);
        for (int tries = 0; tries < 256 && ref_state[word] != CLEAN; tries++) begin
          word = word_at($urandom_range(15), (now_row + 12 + tries / 16) % STEPS);
        end
        flip_word(word, ($urandom_range(3) == 0) ? 2 : 1);
      end else begin
        // Queue the word through a corrected read
        set_interval(100000);
        word = $urandom_range(WORDS - 1);
        while (ref_state[word] != CLEAN) word = $urandom_range(WORDS - 1);
        flip_word(word, 1);
        drive_q[read_lanes[$urandom_range(read_lanes.size()-1)]].push_back(read_req(word));
      end
      bank = bank_of(word);

      // Wait for the scrub request of the word
      begin
        int waited = 0;
        @(negedge clk);
        while (!(scrub_asked[bank] === 1'b1 && scrub_row[bank] == (word >> 4)) && waited < 400) begin
          if (by_sweep && scrub_asked[bank] === 1'b1 && scrub_row[bank] == ((word >> 4) + STEPS - 1) % STEPS)
            break;
          @(negedge clk);
          waited++;
        end
        check(waited < 400, $sformatf("no scrub request for word %0h", word));
      end

      read_delay  = $urandom_range(0, 12);
      write_delay = $urandom_range(0, 30);
      fork
        begin
          repeat (read_delay) @(negedge clk);
          foreach (read_lanes[i]) begin
            drive_q[read_lanes[i]].push_back(read_req(word));
            if ($urandom_range(1) == 1) drive_q[read_lanes[i]].push_back(read_req(word));
          end
        end
        begin
          repeat (write_delay) @(negedge clk);
          for (int lane = DMA0; lane < ACT0; lane++) begin
            drive_q[lane].push_back(write_req(word, random_data(), random_mask()));
          end
          for (int lane = PWR0; lane < PRD0; lane++) begin
            drive_q[lane].push_back(write_req(word, random_data(), random_mask()));
          end
        end
        begin
          // Count who took the word first around the scrub
          repeat (120) begin
            @(negedge clk);
            for (int lane = 0; lane < LANES; lane++) begin
              if (valid[lane] && req[lane].addr == word) begin
                if (scrub_take[bank] === 1'b1 && scrub_row[bank] == (word >> 4)) begin
                  scrub_first[group_of(lane)]++;
                end
                if (ready[lane] && scrub_asked[bank] === 1'b1 && scrub_row[bank] == (word >> 4)) begin
                  lane_first[group_of(lane)]++;
                end
              end
            end
          end
        end
      join
      drain();
      read_back('{word});
    end
    set_interval(0);
    repeat (SCRUB_WAIT_BOUND + 8) @(posedge clk);
    $display(
        "  scrub ahead of a waiting lane: DMA %0d, act %0d, wgt %0d, post write %0d, post read %0d, dw %0d",
        scrub_first[0], scrub_first[1], scrub_first[2], scrub_first[3], scrub_first[4],
        scrub_first[5]);
    $display(
        "  lane ahead of a waiting scrub: DMA %0d, act %0d, wgt %0d, post write %0d, post read %0d, dw %0d",
        lane_first[0], lane_first[1], lane_first[2], lane_first[3], lane_first[4], lane_first[5]);
    foreach (scrub_first[g]) begin
      check(scrub_first[g] > 0, $sformatf("scrub never went ahead of client group %0d", g));
      check(lane_first[g] > 0, $sformatf("client group %0d never went ahead of the scrub", g));
    end
  endtask

  // Full sweeps under heavy traffic on every lane at interval 1, with flips planted in pauses
  task automatic heavy_sweep(input int sweeps);
    longint start_sweeps;
    foreach (heavy_hot[i]) heavy_hot[i] = $urandom_range(WORDS - 1);
    start_sweeps = sweeps_seen;
    set_interval(1);
    heavy = 1'b1;
    while (sweeps_seen < start_sweeps + sweeps + 1) begin
      repeat (4000) @(posedge clk);
      pause = 1'b1;
      while (valid !== '0) @(posedge clk);
      for (int i = 0; i < 8; i++) begin
        int unsigned word;
        word = ($urandom_range(1) == 1) ? heavy_hot[$urandom_range(7)] : $urandom_range(WORDS - 1);
        if (ref_state[word] == CLEAN) flip_word(word, ($urandom_range(7) == 0) ? 2 : 1);
      end
      pause = 1'b0;
    end
    heavy = 1'b0;
    drain();
    $display("  sweep under heavy traffic took %0d cycles, bound %0d", sweep_cycles[$],
             STEPS * STEP_BOUND);
    set_interval(0);
    repeat (SCRUB_WAIT_BOUND + 8) @(posedge clk);
  endtask

  // Stop the scrub with interval 0 in mid-sweep, check that it stays stopped, then resume it
  task automatic scrub_stop_start();
    longint stopped_total;
    longint stopped_sweeps;
    set_interval(2);
    repeat ($urandom_range(2000, 9000)) @(posedge clk);
    set_interval(0);
    repeat (SCRUB_WAIT_BOUND + 4) @(posedge clk);
    stopped_total  = scrub_total;
    stopped_sweeps = sweeps_seen;
    for (int phase = 0; phase < 3; phase++) begin
      random_traffic(1000, 8);
      drain();
    end
    repeat (2000) @(posedge clk);
    check(scrub_total == stopped_total, $sformatf(
          "%0d scrub accesses at interval 0", scrub_total - stopped_total));
    check(sweeps_seen == stopped_sweeps, "sweep ended at interval 0");
    set_interval(2);
    wait_sweeps(1);
    $display("  stopped for the traffic phases, then resumed and ended the sweep");
    set_interval(0);
    repeat (SCRUB_WAIT_BOUND + 8) @(posedge clk);
  endtask

  // Post write lanes behind blocked banks
  // Every other lane keeps the banks of a round busy, so that the write lane buffers fill. Each
  // write lane writes its own word in sequence while the read lanes poll it. Pattern 0 blocks one
  // bank, pattern 1 gives the four write lanes one shared word, pattern 2 gives each write lane its
  // own blocked bank, and pattern 3 blocks one bank with gaps on every lane.
  task automatic pwr_queue_round(input int pattern, ref int unsigned touched[$], ref int writes);
    int unsigned banks[SPAD_POST_WR_LANES];
    int unsigned own  [SPAD_POST_WR_LANES];
    banks[0] = $urandom_range(15);
    for (int k = 1; k < SPAD_POST_WR_LANES; k++) begin
      banks[k] = (pattern == 2) ? (banks[0] + k) % 16 : banks[0];
    end
    foreach (own[k]) own[k] = word_at(banks[k], $urandom_range(SPAD_ROWS - 1));
    if (pattern == 1) begin
      foreach (own[k]) own[k] = own[0];
    end
    foreach (own[k]) touched.push_back(own[k]);

    // Block the banks from every other lane
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane >= PWR0 && lane < PRD0) continue;
      for (int n = 0; n < 8; n++) begin
        int unsigned target;
        target = word_at(banks[$urandom_range(SPAD_POST_WR_LANES - 1)], $urandom_range(
                         SPAD_ROWS - 1));
        if (lane_reads(lane) && $urandom_range(2) == 0) begin
          target = own[$urandom_range(SPAD_POST_WR_LANES - 1)];
        end
        if (lane < ACT0 && $urandom_range(1) == 1) begin
          drive_q[lane].push_back(write_req(target, random_data(), 8'($urandom_range(1, 254))));
          touched.push_back(target);
        end else begin
          drive_q[lane].push_back(read_req(target));
        end
      end
    end

    // Write each lane's own word in sequence, with writes to other words of its bank between
    for (int k = 0; k < SPAD_POST_WR_LANES; k++) begin
      int count;
      count = $urandom_range(8, 14);
      for (int n = 0; n < count; n++) begin
        int unsigned target;
        logic [63:0] data;
        target = ($urandom_range(2) == 0) ? word_at(banks[k], $urandom_range(SPAD_ROWS - 1))
                                            : own[k];
        data   = {8'(k), 8'(n), 16'($urandom), $urandom};
        drive_q[PWR0+k].push_back(write_req(target, data, random_mask()));
        touched.push_back(target);
        writes++;
      end
    end
  endtask

  // Rounds of every pattern, each drained and read back, with the buffer fill and grant counts
  task automatic pwr_backpressure(input int rounds);
    longint full_before    [SPAD_POST_WR_LANES];
    longint pushed_before  [SPAD_POST_WR_LANES];
    longint granted_before [SPAD_POST_WR_LANES];
    longint all_full_before;
    int     writes;
    foreach (full_before[k]) begin
      full_before[k]    = pwr_full_cycles[k];
      pushed_before[k]  = pwr_pushed[k];
      granted_before[k] = pwr_granted[k];
    end
    all_full_before = pwr_all_full_cycles;
    writes = 0;
    for (int round = 0; round < rounds; round++) begin
      int unsigned touched[$];
      pwr_queue_round(round % 4, touched, writes);
      gap_percent = (round % 4 == 3) ? 30 : 0;
      drain();
      gap_percent = 0;
      read_back(touched);
    end
    $display("  %0d writes; cycles with a full buffer per write lane: %0d %0d %0d %0d, all four: %0d",
             writes, pwr_full_cycles[0] - full_before[0], pwr_full_cycles[1] - full_before[1],
             pwr_full_cycles[2] - full_before[2], pwr_full_cycles[3] - full_before[3],
             pwr_all_full_cycles - all_full_before);
    for (int k = 0; k < SPAD_POST_WR_LANES; k++) begin
      check(pwr_full_cycles[k] > full_before[k], $sformatf(
            "write lane %0d never filled its buffer", k));
      check(pwr_pushed[k] - pushed_before[k] == pwr_granted[k] - granted_before[k], $sformatf(
            "write lane %0d: %0d writes taken, %0d grants", k, pwr_pushed[k] - pushed_before[k],
            pwr_granted[k] - granted_before[k]));
    end
    check(pwr_all_full_cycles > all_full_before, "the four write lane buffers were never full together");
  endtask

  // Reset in mid-round once write lane 0's buffer is full, then rounds after the init sweep
  task automatic pwr_reset(input int rounds);
    for (int round = 0; round < rounds; round++) begin
      int unsigned touched[$];
      int          writes;
      int          guard;
      writes = 0;
      pwr_queue_round(round % 3, touched, writes);
      guard = 0;
      while (pending_q[PWR0].size() < 2 && guard < 2000) begin
        @(posedge clk);
        guard++;
      end
      check(guard < 2000, "write lane 0 buffer full before the reset");
      repeat ($urandom_range(0, 20)) @(posedge clk);
      reset_and_sweep($urandom_range(1, 5));
      pwr_backpressure(4);
    end
  endtask

  // Test sequence
  initial begin
    real worst;
    real mean;
    int  below_demand;
    int  seed;
    rst_n = 1'b0;
    valid = '0;
    req = '0;
    scrub_interval = 0;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));

    // Post write lanes alone, with resets while their buffers are full
    if ($test$plusargs("pwr_only")) begin
      $display("reset and init sweep");
      reset_and_sweep(4);
      $display("post write lanes behind blocked banks");
      pwr_backpressure(120);
      $display("reset in mid-round with a full write lane buffer");
      pwr_reset(6);
      $display("%0d passed, %0d failed", passed, failed);
      if (failed > 0) $error("scratchpad test failed");
      $finish;
    end

    $display("reset and init sweep");
    reset_and_sweep(4);
    $display("full scan after the sweep");
    scan_all();

    $display("same word and same bank from every lane");
    same_word(400);

    $display("random traffic with flips, no gaps");
    for (int phase = 0; phase < 20; phase++) begin
      random_traffic(2000, 16);
      drain();
    end

    $display("random traffic with gaps");
    gap_percent = 40;
    for (int phase = 0; phase < 10; phase++) begin
      random_traffic(2000, 16);
      drain();
    end
    gap_percent = 0;

    $display("double flip, partial write, read");
    poison_survives(40);

    $display("single and double flips in many banks, read in one cycle");
    many_bank_events(60);
    $display("  corrected words per event cycle: 1: %0d, 2 to 15: %0d, 16: %0d",
             count_histogram[0][1], middle_counts(0), count_histogram[0][16]);
    $display("  uncorrectable words per event cycle: 1: %0d, 2 to 15: %0d, 16: %0d",
             count_histogram[1][1], middle_counts(1), count_histogram[1][16]);
    for (int kind = 0; kind < 2; kind++) begin
      check(count_histogram[kind][16] > 0, $sformatf("no cycle with 16 events of kind %0d", kind));
      check(middle_counts(kind) > 0, $sformatf("no cycle with 2 to 15 events of kind %0d", kind));
    end

    $display("scrub off at interval 0 since reset");
    check(scrub_total == 0 && sweeps_seen == 0, $sformatf(
          "%0d scrub accesses and %0d sweeps at interval 0", scrub_total, sweeps_seen));

    $display("scrub sweep over planted single and double flips, quiet");
    scrub_clean_sweep(200, 40, 4);

    $display("scrub racing every client on one word");
    scrub_race(200);

    $display("scrub stopped in mid-sweep and resumed");
    scrub_stop_start();

    $display("full sweeps under heavy traffic");
    heavy_sweep(1);

    $display("reset in mid-traffic and mid-sweep");
    for (int round = 0; round < 3; round++) begin
      scrub_interval = 2;
      random_traffic(3000, 0);
      repeat ($urandom_range(50, 3000)) @(posedge clk);
      reset_and_sweep($urandom_range(1, 5));
      random_traffic(1000, 8);
      drain();
      check_restart();
    end
    scan_all();
    set_interval(0);
    repeat (SCRUB_WAIT_BOUND + 8) @(posedge clk);

    $display("feeder read rate, 16 read lanes, pixel pitch 8 to 256 words");
    measure_feed(worst, mean, below_demand);
    $display("feeder read rate: worst %0.2f, mean %0.2f words per cycle, %0d pitches below 8",
             worst, mean, below_demand);

    $display("post write lanes behind blocked banks");
    pwr_backpressure(40);

    $display("%0d reads clean, %0d reads poisoned, %0d accesses, longest wait %0d cycles",
             clean_reads, poison_reads, fires_total, longest_wait);
    $display("ready unchanged in %0d mid-cycle probes with every request changed", ready_probes);
    check(ready_probes > 100000, "too few ready probes");
    $display("%0d scrub accesses, %0d corrected, %0d poisoned, %0d sweeps, longest scrub wait %0d",
             scrub_total, scrub_corrected, scrub_poisoned, sweeps_seen, longest_scrub_wait);
    $display("same-word meetings with one taken: read-read %0d, read-write %0d, read-partial %0d",
             meet_count[0][0], meet_count[0][1], meet_count[0][2]);
    $display("  write-write %0d, write-partial %0d, partial-partial %0d", meet_count[1][1],
             meet_count[1][2], meet_count[2][2]);
    for (int first = 0; first < 3; first++) begin
      for (int second = first; second < 3; second++) begin
        check(meet_count[first][second] > 0, $sformatf(
              "no same-word meeting of kinds %0d and %0d", first, second));
      end
    end
    $display("%0d cycles with a DMA range check pending after the grants", pending_after_grant_cycles);
    check(pending_after_grant_cycles > 0, "range checks seen pending after their grants");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $error("scratchpad test failed");
    $finish;
  end

endmodule
