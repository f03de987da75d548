// Scratchpad scrub engine

module chw_spad_scrub
  import chw_pkg::*;
  import chw_spad_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_init_done,
    input  logic [31:0] i_interval,
    output logic        o_sweep,

    // Corrected lane reads
    input logic [SPAD_BANKS-1:0]                 i_corr_valid,
    input logic [SPAD_BANKS-1:0][SPAD_ROW_W-1:0] i_corr_row,

    // Scrub port of each bank
    output logic [SPAD_BANKS-1:0]                 o_req,
    output logic [SPAD_BANKS-1:0][SPAD_ROW_W-1:0] o_row,
    output logic [SPAD_BANKS-1:0]                 o_urgent,
    input  logic [SPAD_BANKS-1:0]                 i_grant
);

  localparam int BANKS = SPAD_BANKS;
  localparam int DEPTH = SCRUB_QUEUE_DEPTH;
  localparam int WAIT_W = $clog2(SCRUB_GRANT_BOUND + 2);
  localparam logic [WAIT_W-1:0] WAIT_MAX = '1;
  localparam logic [WAIT_W-1:0] WAIT_URGENT = WAIT_W'(SCRUB_WAIT_LIMIT - 1);
  localparam logic [SPAD_ROW_W-1:0] LAST_ROW = SPAD_ROW_W'(SPAD_ROWS - 1);
  localparam logic [31:0] ELAPSED_MAX = '1;

  // Step timer
  logic [          31:0]                                 interval_r;
  logic [          31:0]                                 elapsed_r;
  logic [          31:0]                                 elapsed_nxt;
  logic                                                  due_r;
  logic                                                  enable;
  logic                                                  start;
  logic [SPAD_ROW_W-1:0]                                 row_r;
  logic [     BANKS-1:0]                                 pending_r;
  logic [     BANKS-1:0]                                 pending_nxt;
  logic                                                  sweep_nxt;
  logic                                                  sweep_r;

  // Queue of corrected words
  logic [     BANKS-1:0][     DEPTH-1:0]                 queue_valid_r;
  logic [     BANKS-1:0][     DEPTH-1:0]                 queue_valid_nxt;
  logic [     BANKS-1:0][     DEPTH-1:0][SPAD_ROW_W-1:0] queue_row_r;
  logic [     BANKS-1:0][     DEPTH-1:0][SPAD_ROW_W-1:0] queue_row_nxt;
  logic [     BANKS-1:0]                                 queue_dup;
  logic [     BANKS-1:0]                                 queue_pop;
  logic [     BANKS-1:0]                                 queue_push;

  // Requests
  logic [     BANKS-1:0]                                 req_r;
  logic [     BANKS-1:0]                                 req_nxt;
  logic [     BANKS-1:0][SPAD_ROW_W-1:0]                 req_row_r;
  logic [     BANKS-1:0][SPAD_ROW_W-1:0]                 req_row_nxt;
  logic [     BANKS-1:0]                                 req_queued_r;
  logic [     BANKS-1:0]                                 req_queued_nxt;
  logic [     BANKS-1:0]                                 after_queue_r;
  logic [     BANKS-1:0]                                 after_queue_nxt;
  logic [     BANKS-1:0]                                 take_queue;
  logic [     BANKS-1:0]                                 take_sweep;
  logic [     BANKS-1:0]                                 granted;
  logic [     BANKS-1:0][    WAIT_W-1:0]                 wait_r;
  logic [     BANKS-1:0][    WAIT_W-1:0]                 wait_nxt;
  logic [     BANKS-1:0]                                 urgent_r;
  logic [     BANKS-1:0]                                 urgent_nxt;

  // Start a step once the interval has passed and every bank is done
  assign enable = i_init_done && (interval_r != '0);
  assign start  = enable && due_r && (pending_r == '0);

  // Count from 2 at a start, so that due_r, one cycle late, rises I cycles after it
  always_comb begin
    if (start) begin
      elapsed_nxt = 32'd2;
    end else if (i_init_done && (elapsed_r != ELAPSED_MAX)) begin
      elapsed_nxt = elapsed_r + 1'b1;
    end else begin
      elapsed_nxt = elapsed_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      interval_r <= '0;
      elapsed_r  <= '0;
      due_r      <= 1'b0;
      row_r      <= LAST_ROW;
    end else begin
      interval_r <= i_interval;
      elapsed_r  <= elapsed_nxt;
      due_r      <= (elapsed_r >= interval_r);
      if (start) begin
        row_r <= (row_r == LAST_ROW) ? '0 : row_r + 1'b1;
      end
    end
  end

  // Queue, request and step state of each bank
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      granted[bank]   = req_r[bank] && i_grant[bank];

      // Skip a word that is queued or requested already
      queue_dup[bank] = req_r[bank] && (req_row_r[bank] == i_corr_row[bank]);
      for (int slot = 0; slot < DEPTH; slot++) begin
        queue_dup[bank] = queue_dup[bank]
                        || (queue_valid_r[bank][slot] && (queue_row_r[bank][slot] == i_corr_row[bank]));
      end
      queue_pop[bank]  = granted[bank] && req_queued_r[bank];
      queue_push[bank] = i_corr_valid[bank] && !queue_dup[bank] && !queue_valid_r[bank][DEPTH-1];

      // Shift out the head on a pop
      for (int slot = 0; slot < DEPTH; slot++) begin
        if (queue_pop[bank] && (slot < DEPTH - 1)) begin
          queue_valid_nxt[bank][slot] = queue_valid_r[bank][slot+1];
          queue_row_nxt[bank][slot]   = queue_row_r[bank][slot+1];
        end else begin
          queue_valid_nxt[bank][slot] = queue_valid_r[bank][slot] && !queue_pop[bank];
          queue_row_nxt[bank][slot]   = queue_row_r[bank][slot];
        end
      end

      // Append behind the last valid entry
      if (queue_push[bank]) begin
        for (int slot = DEPTH - 1; slot >= 0; slot--) begin
          if (!queue_valid_nxt[bank][slot] && (slot == 0 || queue_valid_nxt[bank][slot-1])) begin
            queue_valid_nxt[bank][slot] = 1'b1;
            queue_row_nxt[bank][slot]   = i_corr_row[bank];
          end
        end
      end

      // Take a queued word first, but never two in a row while a step waits
      take_queue[bank]     = queue_valid_r[bank][0] && !(pending_r[bank] && after_queue_r[bank]);
      take_sweep[bank]     = pending_r[bank] && !take_queue[bank];

      req_nxt[bank]        = req_r[bank];
      req_row_nxt[bank]    = req_row_r[bank];
      req_queued_nxt[bank] = req_queued_r[bank];
      if (granted[bank]) begin
        req_nxt[bank] = 1'b0;
      end else if (!req_r[bank] && enable) begin
        req_nxt[bank]        = take_queue[bank] || take_sweep[bank];
        req_row_nxt[bank]    = take_queue[bank] ? queue_row_r[bank][0] : row_r;
        req_queued_nxt[bank] = take_queue[bank];
      end
      after_queue_nxt[bank] = granted[bank] ? req_queued_r[bank] : after_queue_r[bank];

      // Clear the step of a bank when its sweep access is granted
      pending_nxt[bank]     = start || (pending_r[bank] && !(granted[bank] && !req_queued_r[bank]));

      // Shut out the lanes once the request has waited too long
      if (req_r[bank] && !i_grant[bank]) begin
        wait_nxt[bank] = (wait_r[bank] == WAIT_MAX) ? wait_r[bank] : wait_r[bank] + 1'b1;
      end else begin
        wait_nxt[bank] = '0;
      end
      urgent_nxt[bank] = req_r[bank] && !i_grant[bank] && (wait_r[bank] >= WAIT_URGENT);
    end
  end

  // End the sweep with its last step
  assign sweep_nxt = (pending_r != '0) && (pending_nxt == '0) && (row_r == LAST_ROW);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_valid_r <= '0;
      pending_r     <= '0;
      req_r         <= '0;
      req_queued_r  <= '0;
      after_queue_r <= '0;
      wait_r        <= '0;
      urgent_r      <= '0;
      sweep_r       <= 1'b0;
    end else begin
      queue_valid_r <= queue_valid_nxt;
      pending_r     <= pending_nxt;
      req_r         <= req_nxt;
      req_queued_r  <= req_queued_nxt;
      after_queue_r <= after_queue_nxt;
      wait_r        <= wait_nxt;
      urgent_r      <= urgent_nxt;
      sweep_r       <= sweep_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    queue_row_r <= queue_row_nxt;
    req_row_r   <= req_row_nxt;
  end

  assign o_req    = req_r;
  assign o_row    = req_row_r;
  assign o_urgent = urgent_r;
  assign o_sweep  = sweep_r;

`ifndef SYNTHESIS
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_check
    // Hold a request and its row until granted
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && req_r[bank] && !i_grant[bank] |=> req_r[bank] && $stable(
        req_row_r[bank]
    ));

    // Grant only a request
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant[bank] |-> req_r[bank]);

    // Grant within the stated wait
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req_r[bank] |-> (wait_r[bank] <= WAIT_W'(SCRUB_GRANT_BOUND)));

    // Keep the queue packed and never push into a full one
    for (genvar slot = 1; slot < DEPTH; slot++) begin : g_slot
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        queue_valid_r[bank][slot] |-> queue_valid_r[bank][slot-1]);
    end
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      queue_push[bank] |-> !queue_valid_r[bank][DEPTH-1]);

    // Request only after the init sweep, and only rows that exist
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req_r[bank] |-> i_init_done && (req_row_r[bank] <= LAST_ROW));
  end

  // Step only with every bank done, and end a sweep only at the last row
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> (pending_r == '0));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_r |-> (row_r == LAST_ROW));
`endif

endmodule
