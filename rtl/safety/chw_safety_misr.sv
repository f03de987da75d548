// Self-test signature registers

module chw_safety_misr
  import chw_pkg::*;
  import chw_safety_pkg::*;
#(
    parameter int N = ARRAY_DIM,
    parameter bit ENABLE_TRIPLE = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // Pixels from the drain checker
    input logic                        i_pix_valid,
    input pix_hdr_t                    i_pix,
    input logic     [N-1:0][ACC_W-1:0] i_pix_acc,

    // Verdicts from the drain checker
    input logic                            i_retire,
    input logic         [VOTE_COUNT_W-1:0] i_vote_corrected,
    input logic                            i_fault_valid,
    // The layer id of a fault event is left out of the signature
    /* verilator lint_off UNUSEDSIGNAL */
    input fault_event_t                    i_fault,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                            i_rewind,
    input logic                            i_escalate,
    input logic                            i_uncorrectable,

    // Signatures and stream checks
    output logic [ST_SUBPASSES-1:0][SIG_W-1:0] o_sig,
    output logic [       SIG_W-1:0]            o_trial_sig,
    output logic [   ST_TILE_W-1:0]            o_verdicts,
    output logic                               o_stray,
    output logic                               o_busy
);

  localparam int TILES = ENABLE_TRIPLE ? ST_TILES : ST_TILES / 2;
  localparam int WORDS = N + 1;
  localparam int GROUPS = 4;
  localparam int GROUP_WORDS = (WORDS + GROUPS - 1) / GROUPS;

  // Pixel words and their group sums
  logic [       WORDS-1:0][SIG_W-1:0] pix_words;
  logic [      GROUPS-1:0][SIG_W-1:0] group_sum;
  logic                               group_valid_r;
  logic [      GROUPS-1:0][SIG_W-1:0] group_sum_r;
  logic [ST_SUBPASS_W-1:0]            group_slot_r;
  logic [       SIG_W-1:0]            pix_contrib;

  // Signature state, the sub-passes and then the trial part
  logic [ST_SIG_SLOTS-1:0][SIG_W-1:0] pix_sig_r;
  logic [ST_SIG_SLOTS-1:0][SIG_W-1:0] verdict_sig_r;
  logic [   ST_TILE_W-1:0]            verdicts_r;
  logic                               stray_r;
  logic [ST_SUBPASS_W-1:0]            pix_slot;
  logic [ST_SUBPASS_W-1:0]            verdict_slot;
  logic [       SIG_W-1:0]            retire_word;
  logic [       SIG_W-1:0]            fault_word;
  logic [       SIG_W-1:0]            seq_word;
  logic [       SIG_W-1:0]            pix_picked;
  logic [       SIG_W-1:0]            pix_next;
  logic [       SIG_W-1:0]            verdict_picked;
  logic [       SIG_W-1:0]            verdict_next;
  logic                               verdict_take;

  // Apply the register's step matrix a fixed number of times
  function automatic logic [SIG_W-1:0] advance(input logic [SIG_W-1:0] state, input int steps);
    logic [SIG_W-1:0] value;
    value = state;
    for (int k = 0; k < steps; k++) begin
      value = sig_step(value, '0);
    end
    return value;
  endfunction

  // Form the words of one pixel
  always_comb begin
    pix_words[0] = {
      i_pix.tag.seq, i_pix.tag.epoch, 2'b00, i_pix.tag.mode, 2'b00, i_pix.tile_last, i_pix.index
    };
    for (int c = 0; c < N; c++) begin
      pix_words[c+1] = (6'(c) < i_pix.tag.channels) ? i_pix_acc[c] : '0;
    end
  end

  // Compact each group of words from a zero state
  // The 33 steps of a pixel are linear, so each group is summed apart and the groups are joined
  // in the next cycle. This keeps the XOR depth of one cycle short.
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_sum[g] = '0;
      for (int k = g * GROUP_WORDS; k < (g + 1) * GROUP_WORDS; k++) begin
        if (k < WORDS) begin
          group_sum[g] = sig_step(group_sum[g], pix_words[k]);
        end
      end
    end
  end

  // Send the trial tiles to their own registers
  assign pix_slot = in_trial(
      ST_TILE_W'(i_pix.tag.seq)
  ) && (i_pix.tag.seq < SEQ_W'(TILES)) ? ST_SUBPASS_W'(ST_TRIAL_SLOT) : i_pix.tag.seq[6:4];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      group_valid_r <= 1'b0;
    end else begin
      group_valid_r <= i_pix_valid && (i_pix.tag.seq < SEQ_W'(TILES));
    end
  end

  always_ff @(posedge i_clk) begin
    group_sum_r  <= group_sum;
    group_slot_r <= pix_slot;
  end

  // Join the groups, each moved on by the steps of the words after it
  always_comb begin
    pix_contrib = '0;
    for (int g = 0; g < GROUPS; g++) begin
      int last_word;
      last_word   = ((g + 1) * GROUP_WORDS < WORDS) ? (g + 1) * GROUP_WORDS - 1 : WORDS - 1;
      pix_contrib = pix_contrib ^ advance(group_sum_r[g], WORDS - 1 - last_word);
    end
  end

  // Form the verdict words
  assign verdict_slot = in_trial(verdicts_r) ? ST_SUBPASS_W'(ST_TRIAL_SLOT) : verdicts_r[6:4];
  assign retire_word = {4'h1, 28'(i_vote_corrected)};
  assign fault_word = {
    4'h2,
    i_rewind,
    i_escalate,
    i_uncorrectable,
    7'd0,
    i_fault.mode,
    i_fault.row,
    i_fault.col,
    i_fault.extra
  };
  assign seq_word = {16'd0, i_fault.seq};

  // Pick the register of each stream's sub-pass and step it
  // The sub-pass index can reach 7, so the registers are picked by comparison, not by index.
  always_comb begin
    pix_picked     = '0;
    verdict_picked = '0;
    for (int s = 0; s < ST_SIG_SLOTS; s++) begin
      if (group_slot_r == ST_SUBPASS_W'(s)) begin
        pix_picked = pix_sig_r[s];
      end
      if (verdict_slot == ST_SUBPASS_W'(s)) begin
        verdict_picked = verdict_sig_r[s];
      end
    end
    pix_next = advance(pix_picked, WORDS) ^ pix_contrib;
    verdict_next = i_fault_valid ? sig_step(sig_step(verdict_picked, fault_word), seq_word) :
        sig_step(verdict_picked, retire_word);
  end

  assign verdict_take = (i_retire || i_fault_valid) && (verdicts_r < ST_TILE_W'(TILES));

  // Step the signature registers of the sub-pass of each word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      pix_sig_r     <= {ST_SIG_SLOTS{MISR_SEED}};
      verdict_sig_r <= {ST_SIG_SLOTS{MISR_SEED}};
      verdicts_r    <= '0;
      stray_r       <= 1'b0;
    end else begin
      for (int s = 0; s < ST_SIG_SLOTS; s++) begin
        if (group_valid_r && group_slot_r == ST_SUBPASS_W'(s)) begin
          pix_sig_r[s] <= pix_next;
        end
        if (verdict_take && verdict_slot == ST_SUBPASS_W'(s)) begin
          verdict_sig_r[s] <= verdict_next;
        end
      end
      if (verdict_take) begin
        verdicts_r <= verdicts_r + 1'b1;
      end
      if ((i_retire || i_fault_valid) && (verdicts_r >= ST_TILE_W'(TILES))) begin
        stray_r <= 1'b1;
      end
      if (i_pix_valid && (i_pix.tag.seq >= SEQ_W'(TILES))) begin
        stray_r <= 1'b1;
      end
    end
  end

  // Sub-pass signatures
  for (genvar s = 0; s < ST_SUBPASSES; s++) begin : g_sig
    assign o_sig[s] = pix_sig_r[s] ^ verdict_sig_r[s];
  end

  assign o_trial_sig = pix_sig_r[ST_TRIAL_SLOT] ^ verdict_sig_r[ST_TRIAL_SLOT];
  assign o_verdicts = verdicts_r;
  assign o_stray = stray_r;
  assign o_busy = group_valid_r;

`ifndef SYNTHESIS
  a_verdicts_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_retire && i_fault_valid));
  a_pixel_subpass_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    group_valid_r |-> group_slot_r < ST_SUBPASS_W'(ST_SIG_SLOTS));
  a_verdict_subpass_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) verdicts_r <= ST_TILE_W'(TILES));
`endif

endmodule
