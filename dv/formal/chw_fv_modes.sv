// One mode per tile checker for the feeder

module chw_fv_modes
  import chw_pkg::*;
  import chw_fv_pkg::*;
#(
    parameter int N = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // Tile being fed and the operand at the router
    input logic  [SEQ_W-1:0] i_cur_seq,
    input logic              i_op_valid,
    input mode_e             i_op_mode,

    // Chain lanes at the array input and the returned tag
    input act_lane_t [N-1:0][CHAIN_PAR-1:0] i_act,
    input logic                             i_tag_valid,
    input tile_tag_t                        i_tag,

    // Weight bytes leaving the router
    input logic [N-1:0][CHAIN_PAR-1:0][7:0] i_wgt_route,

    // Tile and mode of each chain lane's operand and its weight byte, for the array checker
    output fv_ghost_t [N-1:0][CHAIN_PAR-1:0]      o_lane,
    output logic      [N-1:0][CHAIN_PAR-1:0][7:0] o_wgt
);

  localparam int SKEW_MAX = (N - 1) / 2;
  localparam int LONG_ROW = N - 1;
  localparam int DONE_DEPTH = 4;
  localparam int COUNT_W = $clog2(DONE_DEPTH + 1);

  // Operand as the router saw it
  typedef struct packed {
    logic             valid;
    mode_e            mode;
    logic [SEQ_W-1:0] seq;
  } shadow_t;

  // Tile seen on one chain lane
  typedef struct packed {
    logic             open;
    mode_e            mode;
    logic [SEQ_W-1:0] seq;
  } lane_tile_t;

  logic       [     SEQ_W-1:0]                op_seq_r;
  shadow_t    [    SKEW_MAX:0]                line_r;
  lane_tile_t [         N-1:0][CHAIN_PAR-1:0] lane_r;
  shadow_t    [DONE_DEPTH-1:0]                done_r;
  logic       [   COUNT_W-1:0]                done_count_r;
  logic                                       done_push;
  logic                                       done_pop;
  shadow_t                                    done_entry;
  logic       [         N-1:0][CHAIN_PAR-1:0] flags_ok;
  logic       [         N-1:0][CHAIN_PAR-1:0] tile_ok;
  logic                                       tag_ok;
  logic                                       lanes_ok;

  // Take the tile number of the operand in the router stage
  always_ff @(posedge i_clk) begin
    op_seq_r <= i_cur_seq;
  end

  // Carry the router's mode and tile number beside the skew lines, cleared like them
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      line_r <= '0;
    end else begin
      line_r[0] <= '{valid: i_op_valid, mode: i_op_mode, seq: op_seq_r};
      for (int d = 1; d <= SKEW_MAX; d++) begin
        line_r[d] <= line_r[d-1];
      end
    end
  end

  // Check every lane against its shadow and the tile it is in
  for (genvar i = 0; i < N; i++) begin : g_row
    for (genvar p = 0; p < CHAIN_PAR; p++) begin : g_par
      localparam bit TRIPLE_IDLE = (i % 2 == 1) && (p == 1);
      localparam int DEPTH = i / 2;

      shadow_t       shadow;
      operand_ctrl_t ctrl;
      operand_ctrl_t lead;
      logic          carries;

      assign shadow  = line_r[DEPTH];
      assign ctrl    = i_act[i][p].ctrl;
      assign lead    = i_act[2*DEPTH][0].ctrl;
      assign carries = shadow.valid && !(TRIPLE_IDLE && (shadow.mode == MODE_TRIPLE));
      assign o_lane[i][p] = '{valid: carries, mode: shadow.mode, id: shadow.seq[FV_ID_W-1:0]};

      // Delay the routed weight byte as far as its chain lane's skew, cleared like the lane
      logic [DEPTH:0][7:0] wgt_line_r;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n || i_flush) begin
          wgt_line_r <= '0;
        end else begin
          wgt_line_r[0] <= i_wgt_route[i][p];
          for (int d = 1; d <= DEPTH; d++) begin
            wgt_line_r[d] <= wgt_line_r[d-1];
          end
        end
      end

      assign o_wgt[i][p] = wgt_line_r[DEPTH];

      // Match the flags of the lead lane of the same skew depth, or carry nothing
      assign flags_ok[i][p] = carries ? (ctrl == lead) && ctrl.valid : (ctrl == '0);

      // Keep one tile number and one mode from first to last
      assign tile_ok[i][p] = !ctrl.valid || ctrl.first
                           || (lane_r[i][p].open && (shadow.seq == lane_r[i][p].seq)
                               && (shadow.mode == lane_r[i][p].mode));

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          lane_r[i][p] <= '0;
        end else if (ctrl.valid) begin
          lane_r[i][p] <= '{open: !ctrl.last, mode: shadow.mode, seq: shadow.seq};
        end
      end
    end
  end

  // Queue the tiles whose last operand left the longest skew line, in order
  assign done_push  = i_act[LONG_ROW][0].ctrl.valid && i_act[LONG_ROW][0].ctrl.last;
  assign done_entry = line_r[LONG_ROW/2];
  assign done_pop   = i_tag_valid && (done_count_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_count_r <= '0;
    end else begin
      done_count_r <= done_count_r + COUNT_W'(done_push) - COUNT_W'(done_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (done_pop) begin
      for (int k = 0; k < DONE_DEPTH - 1; k++) begin
        done_r[k] <= done_r[k+1];
      end
    end
    if (done_push) begin
      done_r[int'(done_count_r)-int'(done_pop)] <= done_entry;
    end
  end

  // Return each tag for the oldest such tile, with the mode its operands were routed in
  assign tag_ok   = (!i_tag_valid
                     || ((done_count_r != '0) && (i_tag.mode == done_r[0].mode)
                         && (i_tag.seq == done_r[0].seq)))
                  && !(done_push && !done_pop && (int'(done_count_r) == DONE_DEPTH));
  assign lanes_ok = (&flags_ok) && (&tile_ok);

`ifdef FORMAL
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (lanes_ok);
      assert (tag_ok);
    end
  end
`else
  a_lane_one_tile_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &tile_ok)
  else $error("a chain lane carried one tile in two modes or two tiles between first and last");
  a_copy_lanes_same_tile :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &flags_ok)
  else $error("chain lanes of one skew depth carried different operands");
  a_tag_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_ok)
  else $error("a tile tag disagrees with the mode its operands were routed in");
`endif

endmodule
