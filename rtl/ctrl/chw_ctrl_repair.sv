// Spare-column repair registers

module chw_ctrl_repair
  import chw_pkg::*;
  import chw_safety_pkg::*;
  import chw_ctrl_pkg::*;
#(
    parameter int N = ARRAY_DIM
) (
    input logic i_clk,
    input logic i_rst_n,

    // REPAIR_CTRL write, in the cycle it takes effect
    input  logic        i_wr,
    input  logic [31:0] i_wr_data,
    input  logic [ 3:0] i_wr_strb,
    output logic        o_wr_refused,

    // Safety unit and array
    output repair_cfg_t    o_repair_cfg,
    input  repair_status_t i_repair_status,
    input  repair_event_t  i_repair_event,
    input  logic           i_map_corrected,
    input  logic           i_map_error,

    // Floor kept across an automatic repair
    input  logic  i_selftest_fail,
    input  logic  i_floor_write,
    input  mode_e i_floor_mode,
    output logic  o_floor_restore,
    output mode_e o_floor_saved,

    // Events for the counters, interrupts and error pulses
    output logic o_repair_done,
    output logic o_repair_fail,
    output logic o_cnt_repair,
    output logic o_cnt_map_corr,
    output logic o_err_corr,
    output logic o_err_uncorr,

    // Read words
    output logic [31:0] o_ctrl_word,
    output logic [31:0] o_status_word,
    output logic [31:0] o_fail_map_word
);

  localparam int PAIRS = N / 2;
  localparam logic [MAP_PAIR_W-1:0] PAIR_MAX = MAP_PAIR_W'(PAIRS);
  localparam int FAIL_MAP_BITS = PAIRS + SPARE_PAIRS;
  localparam logic [PHYS_PAIRS_MAX-1:0] FAIL_MAP_MASK = PHYS_PAIRS_MAX'((1 << FAIL_MAP_BITS) - 1);

  // Stored fields and pulses to the safety unit
  logic                   auto_r;
  logic                   skip_r;
  logic  [MAP_PAIR_W-1:0] pair_r;

  // Floor kept from the last failed pass
  mode_e                  floor_saved_r;
  logic                   floor_valid_r;

  // Map error edge
  logic                   map_error_r;
  logic                   map_error_rise;

  // Write decode
  logic  [          31:0] byte_mask;
  logic  [          31:0] merged;
  logic                   write_req;
  logic                   clear_req;
  logic                   pair_bad;
  logic                   wr_take;

  // Merge the write under its strobes
  always_comb begin
    for (int b = 0; b < 4; b++) begin
      byte_mask[8*b+:8] = {8{i_wr_strb[b]}};
    end
  end

  assign merged = (o_ctrl_word & ~byte_mask) | (i_wr_data & byte_mask);
  assign write_req = i_wr && merged[REPAIR_WRITE_BIT];
  assign clear_req = i_wr && merged[REPAIR_CLEAR_BIT];

  // Refuse a map write during a confirm pass or with a skipped pair beyond the spare
  assign pair_bad = merged[REPAIR_SKIP_BIT] && (merged[REPAIR_PAIR_LSB+:MAP_PAIR_W] > PAIR_MAX);
  assign o_wr_refused = write_req && (i_repair_status.confirming || pair_bad);
  assign wr_take = i_wr && !o_wr_refused;

  // Control fields
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      auto_r <= 1'b0;
      skip_r <= 1'b0;
      pair_r <= '0;
    end else if (wr_take) begin
      auto_r <= merged[REPAIR_AUTO_BIT];
      skip_r <= merged[REPAIR_SKIP_BIT];
      pair_r <= merged[REPAIR_PAIR_LSB+:MAP_PAIR_W];
    end
  end

  // Pulse MAP_WRITE and CLEAR in the cycle the write takes effect
  // The safety unit then sees the write together with the CONFIRMING state that decided its
  // refusal, so it orders the write against a confirm pass that starts in the same cycle. AUTO
  // reaches the unit one cycle later, after any pass that ends in the write's cycle.
  assign o_repair_cfg.auto_en  = auto_r;
  assign o_repair_cfg.write    = write_req && wr_take;
  assign o_repair_cfg.map.skip = wr_take ? merged[REPAIR_SKIP_BIT] : skip_r;
  assign o_repair_cfg.map.pair = wr_take ? merged[REPAIR_PAIR_LSB+:MAP_PAIR_W] : pair_r;
  assign o_repair_cfg.clear    = clear_req && wr_take;

  // Keep the floor from before a failed pass until a write replaces it
  // The floor returns only on the commit of an automatic change, and only once per failed pass.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      floor_saved_r <= MODE_PERF;
      floor_valid_r <= 1'b0;
    end else begin
      if (i_selftest_fail) begin
        floor_saved_r <= i_floor_mode;
        floor_valid_r <= 1'b1;
      end else if (i_floor_write || o_floor_restore) begin
        floor_valid_r <= 1'b0;
      end
    end
  end

  assign o_floor_restore = i_repair_event.commit_auto && floor_valid_r;
  assign o_floor_saved   = floor_saved_r;

  // Find the rise of the map error
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      map_error_r <= 1'b0;
    end else begin
      map_error_r <= i_map_error;
    end
  end

  assign map_error_rise = i_map_error && !map_error_r;

  // Events
  assign o_repair_done  = i_repair_event.commit;
  assign o_repair_fail  = i_repair_event.fail || map_error_rise;
  assign o_cnt_repair   = i_repair_event.commit;
  assign o_cnt_map_corr = i_map_corrected;
  assign o_err_corr     = i_map_corrected || i_repair_event.correctable || i_repair_event.commit;
  assign o_err_uncorr   = map_error_rise || i_repair_event.uncorrectable;

  // Read words
  always_comb begin
    o_ctrl_word                              = '0;
    o_ctrl_word[REPAIR_AUTO_BIT]             = auto_r;
    o_ctrl_word[REPAIR_SKIP_BIT]             = skip_r;
    o_ctrl_word[REPAIR_PAIR_LSB+:MAP_PAIR_W] = pair_r;

    o_status_word                            = '0;
    o_status_word[0]                         = i_repair_status.in_use;
    o_status_word[2:1]                       = i_repair_status.source;
    o_status_word[3]                         = i_repair_status.pending;
    o_status_word[4]                         = i_repair_status.confirming;
    o_status_word[5]                         = i_repair_status.spare_bad;
    o_status_word[6]                         = i_repair_status.failed;
    o_status_word[7]                         = i_repair_status.dropped;
    o_status_word[8+:MAP_PAIR_W]             = i_repair_status.pair;
    o_status_word[13]                        = i_repair_status.pending_skip;
    o_status_word[15:14]                     = i_repair_status.pending_source;
    o_status_word[16+:MAP_PAIR_W]            = i_repair_status.pending_pair;
    o_status_word[24+:MAP_PAIR_W]            = i_repair_status.trial_pair;
    o_status_word[29]                        = i_repair_status.trial_ran;
    o_status_word[30]                        = i_repair_status.map_error;

    o_fail_map_word                          = '0;
    o_fail_map_word[PHYS_PAIRS_MAX-1:0]      = i_repair_status.fail_map & FAIL_MAP_MASK;
    o_fail_map_word[31]                      = i_repair_status.trial_fail;
  end

`ifndef SYNTHESIS
  // A map write reaches the safety unit only in range and outside a confirm pass
  a_write_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_repair_cfg.write |-> !i_repair_status.confirming
        && (!o_repair_cfg.map.skip || (o_repair_cfg.map.pair <= PAIR_MAX)));
  a_write_map_stored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_repair_cfg.write |=> (skip_r == $past(
      o_repair_cfg.map.skip
  )) && (pair_r == $past(
      o_repair_cfg.map.pair
  )));

  // A refused write pulses nothing and changes nothing
  a_refused_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_refused |-> !o_repair_cfg.write && !o_repair_cfg.clear);
  a_refused_keeps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_refused |=> $stable(
      auto_r
  ) && $stable(
      skip_r
  ) && $stable(
      pair_r
  ));

  // A restore follows a failed pass
  a_restore_saved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_floor_restore |-> floor_valid_r);
`endif

endmodule
