// Repair map copies

module chw_array_map
  import chw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Load path, which acts only while apply and grant agree
    input logic        i_map_apply,
    input logic        i_map_grant,
    input repair_map_t i_map_new,

    // Drain checker holds a judged tile whose results are still in flight
    input logic i_judged_live,

    // Copy of each PE class, indexed [row parity][column parity]
    output repair_map_t [CHAIN_PAR-1:0][CHAIN_PAR-1:0] o_class_map,

    output repair_map_t o_map,
    output logic        o_map_corrected,
    output logic        o_map_event,
    output logic        o_map_error
);

  localparam int COPIES = CHAIN_PAR * CHAIN_PAR;
  localparam int MAP_W = $bits(repair_map_t);

  repair_map_t [COPIES-1:0] copy;
  repair_map_t [COPIES-1:0] copy_nxt;
  repair_map_t [COPIES-1:0] load_map;
  logic        [COPIES-1:0] load;
  logic        [COPIES-1:0] others_agree;
  logic                     all_same;
  logic                     has_majority;
  repair_map_t              majority;
  repair_map_t              map_r;
  logic                     corrected_r;
  logic                     event_r;
  logic                     error_r;
  logic                     loaded_r;

  for (genvar x = 0; x < COPIES; x++) begin : g_class
    // Register the agreement of apply and grant for this class
    // Each class has its own load register, so one upset loads one copy, which the majority
    // then restores.
    chw_keep_reg #(
        .WIDTH(1 + MAP_W)
    ) u_map_load (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (1'b1),
        .i_d    ({i_map_apply && i_map_grant, i_map_new}),
        .o_q    ({load[x], load_map[x]})
    );

    // Reload from the other three where they agree
    // If they agree, they are the majority whatever this copy holds. Otherwise this copy is
    // either in a majority of three or there is none, and it keeps its own value.
    assign others_agree[x] = (copy[(x+1)%COPIES] == copy[(x+2)%COPIES])
                          && (copy[(x+1)%COPIES] == copy[(x+3)%COPIES]);

    assign copy_nxt[x] = load[x] ? load_map[x] : others_agree[x] ? copy[(x+1)%COPIES] : copy[x];

    chw_keep_reg #(
        .WIDTH(MAP_W)
    ) u_map_copy (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (1'b1),
        .i_d    (copy_nxt[x]),
        .o_q    (copy[x])
    );

    assign o_class_map[x/CHAIN_PAR][x%CHAIN_PAR] = copy[x];
  end

  // Find the majority of the four copies
  assign all_same = (copy[0] == copy[1]) && (copy[0] == copy[2]) && (copy[0] == copy[3]);
  assign has_majority = |others_agree;
  assign majority = others_agree[0] ? copy[1] : copy[0];

  // Report the map in use, a corrected copy and the loss of a majority
  // The corrected pulse marks the tiles in flight. One cycle later the correction is reported
  // either as a corrected event or, where a judged tile still had results in flight, as a map
  // error. The error holds until a load has rewritten every copy, because a later upset could
  // otherwise form a majority around a wrong value.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      map_r       <= '0;
      corrected_r <= 1'b0;
      event_r     <= 1'b0;
      error_r     <= 1'b0;
      loaded_r    <= 1'b0;
    end else begin
      if (has_majority) begin
        map_r <= majority;
      end
      corrected_r <= has_majority && !all_same;
      event_r     <= corrected_r && !i_judged_live;
      loaded_r    <= |load;
      if (!has_majority || (corrected_r && i_judged_live)) begin
        error_r <= 1'b1;
      end else if (loaded_r) begin
        error_r <= 1'b0;
      end
    end
  end

  assign o_map           = map_r;
  assign o_map_corrected = corrected_r;
  assign o_map_event     = event_r;
  assign o_map_error     = error_r;

`ifndef SYNTHESIS
  // Move the majority only by a load
  logic        load_seen_r;
  logic        majority_seen_r;
  repair_map_t majority_past_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_seen_r     <= 1'b0;
      majority_seen_r <= 1'b0;
      majority_past_r <= '0;
    end else begin
      load_seen_r     <= |load;
      majority_seen_r <= has_majority;
      majority_past_r <= majority;
    end
  end

  a_majority_moves_by_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    has_majority && majority_seen_r && majority != majority_past_r |-> load_seen_r)
  else $error("map copies changed their majority without a load");

  a_event_or_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_map_corrected |=> o_map_event || o_map_error)
  else $error("map copy correction reported neither as an event nor as an error");

  a_error_without_majority :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !has_majority |=> o_map_error)
  else $error("map copies without a majority were not reported");
`endif

endmodule
