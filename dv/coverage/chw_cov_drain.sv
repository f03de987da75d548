// Drain checker cover points

module chw_cov_drain
  import chw_pkg::*;
(
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic                         i_tag_valid,
    input tile_tag_t                    i_tag,
    input logic                         i_replay,
    input logic                         i_escalate,
    input mode_e                        i_escalate_mode,
    input logic                         i_uncorrectable,
    input logic      [VOTE_COUNT_W-1:0] i_vote_corrected
);

  // Tiles checked in each mode
  c_tile_perf :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_tag_valid && i_tag.mode == MODE_PERF);
  c_tile_dual :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_tag_valid && i_tag.mode == MODE_DUAL);
  c_tile_triple :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_tag_valid && i_tag.mode == MODE_TRIPLE);

  // Replay, a mismatch on the replay and escalation
  c_replay :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_replay);
  c_replay_mismatch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_escalate);
  c_escalate_dual :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_escalate && i_escalate_mode == MODE_DUAL);
  c_escalate_triple :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_escalate && i_escalate_mode == MODE_TRIPLE);
  c_replay_uncorrectable :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_uncorrectable);

  // Minority outvoted
  c_vote_corrected :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_vote_corrected != '0);

endmodule

bind chw_drain chw_cov_drain u_cov_drain (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_tag_valid     (i_tag_valid),
    .i_tag           (i_tag),
    .i_replay        (o_replay),
    .i_escalate      (o_escalate),
    .i_escalate_mode (o_escalate_mode),
    .i_uncorrectable (o_uncorrectable),
    .i_vote_corrected(o_vote_corrected)
);
