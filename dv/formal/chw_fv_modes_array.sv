// One mode per tile checker for the PE array

module chw_fv_modes_array
  import chw_pkg::*;
  import chw_fv_pkg::*;
#(
    parameter int N = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // Tile of the operand on each chain lane at the array input, with the bytes due there
    input fv_ghost_t [N-1:0][CHAIN_PAR-1:0]      i_lane,
    input logic      [N-1:0][CHAIN_PAR-1:0][7:0] i_act_byte,
    input logic      [N-1:0][CHAIN_PAR-1:0][7:0] i_wgt_byte,

    // Flags of every PE, indexed [row][column]
    input logic [N-1:0][N-1:0]      i_hop_valid,
    input logic [N-1:0][N-1:0][7:0] i_hop_act,
    input logic [N-1:0][N-1:0][7:0] i_hop_wgt,
    input logic [N-1:0][N-1:0]      i_prod_valid,
    input logic [N-1:0][N-1:0]      i_prod_first,
    input logic [N-1:0][N-1:0]      i_prod_last,
    input logic [N-1:0][N-1:0]      i_drain_valid,

    // Tile of the result on each drain lane, indexed [column][parity]
    output fv_ghost_t [N-1:0][CHAIN_PAR-1:0] o_drain
);

  fv_ghost_t [N-1:0][N-1:0]      act_r;
  fv_ghost_t [N-1:0][N-1:0]      wgt_r;
  logic      [N-1:0][N-1:0][7:0] act_byte_r;
  logic      [N-1:0][N-1:0][7:0] wgt_byte_r;
  fv_ghost_t [N-1:0][N-1:0]      prod_r;
  fv_ghost_t [N-1:0][N-1:0]      tile_r;
  fv_ghost_t [N-1:0][N-1:0]      drain_r;
  logic      [N-1:0][N-1:0]      hop_ok;
  logic      [N-1:0][N-1:0]      tile_ok;
  logic      [N-1:0][N-1:0]      drain_ok;
  logic                          array_ok;

  for (genvar i = 0; i < N; i++) begin : g_row
    for (genvar j = 0; j < N; j++) begin : g_col
      fv_ghost_t act_in;
      fv_ghost_t wgt_in;
      fv_ghost_t drain_in;
      logic [7:0] act_byte_in;
      logic [7:0] wgt_byte_in;
      logic pair_same;
      logic bytes_same;
      logic outside;
      logic tile_same;

      // Follow the activation, weight and drain chains of the array
      assign act_in = (j < CHAIN_PAR) ? i_lane[i][j] : act_r[i][(j+N-CHAIN_PAR)%N];
      assign wgt_in = (i < CHAIN_PAR) ? i_lane[j][i] : wgt_r[(i+N-CHAIN_PAR)%N][j];
      assign drain_in = (i + CHAIN_PAR < N) ? drain_r[(i+CHAIN_PAR)%N][j] : '0;
      assign act_byte_in = (j < CHAIN_PAR) ? i_act_byte[i][j] : act_byte_r[i][(j+N-CHAIN_PAR)%N];
      assign wgt_byte_in = (i < CHAIN_PAR) ? i_wgt_byte[j][i] : wgt_byte_r[(i+N-CHAIN_PAR)%N][j];

      always_ff @(posedge i_clk) begin
        act_byte_r[i][j] <= act_byte_in;
        wgt_byte_r[i][j] <= wgt_byte_in;
      end

      always_ff @(posedge i_clk) begin
        if (!i_rst_n || i_clear) begin
          act_r[i][j]  <= '0;
          wgt_r[i][j]  <= '0;
          prod_r[i][j] <= '0;
        end else begin
          act_r[i][j]  <= act_in;
          wgt_r[i][j]  <= wgt_in;
          prod_r[i][j] <= act_r[i][j];
        end
      end

      // Open a tile at its first product and close it after its last
      always_ff @(posedge i_clk) begin
        if (!i_rst_n || i_clear) begin
          tile_r[i][j] <= '0;
        end else if (i_prod_valid[i][j]) begin
          tile_r[i][j] <= '{
              valid: !i_prod_last[i][j],
              mode: prod_r[i][j].mode,
              id: prod_r[i][j].id
          };
        end
      end

      // Load the finished tile into the drain chain or shift it on
      always_ff @(posedge i_clk) begin
        if (!i_rst_n || i_clear) begin
          drain_r[i][j] <= '0;
        end else if (i_prod_valid[i][j] && i_prod_last[i][j]) begin
          drain_r[i][j] <= '{valid: 1'b1, mode: prod_r[i][j].mode, id: prod_r[i][j].id};
        end else begin
          drain_r[i][j] <= drain_in;
        end
      end

      // Pair the activation with a weight of the same tile, and carry flags only with operands
      // The bytes must be those that left the router in the cycle of the flags, so a byte that
      // slips a cycle against its flags is found even where both tiles have the same mode.
      assign pair_same = wgt_r[i][j].valid && fv_same(act_r[i][j], wgt_r[i][j]);
      assign bytes_same = (i_hop_act[i][j] == act_byte_r[i][j])
                       && (i_hop_wgt[i][j] == wgt_byte_r[i][j]);
      assign outside = !act_r[i][j].valid || (act_r[i][j].mode == FV_FOREIGN);
      assign hop_ok[i][j] = (i_hop_valid[i][j] == act_r[i][j].valid)
                         && (outside || (pair_same && bytes_same));

      // Accumulate into an open tile only products of that tile and mode
      assign tile_same = tile_r[i][j].valid && fv_same(tile_r[i][j], prod_r[i][j]);
      assign tile_ok[i][j] = !i_prod_valid[i][j] || i_prod_first[i][j] || tile_same;

      // Drain a result exactly where the checker follows one
      assign drain_ok[i][j] = (i_drain_valid[i][j] == drain_r[i][j].valid);
    end
  end

  // Leave at the PEs of rows 0 and 1
  for (genvar j = 0; j < N; j++) begin : g_drain_out
    for (genvar p = 0; p < CHAIN_PAR; p++) begin : g_par
      assign o_drain[j][p] = drain_r[p][j];
    end
  end

  assign array_ok = (&hop_ok) && (&tile_ok) && (&drain_ok);

`ifdef FORMAL
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (&hop_ok);
      assert (&tile_ok);
      assert (&drain_ok);
    end
  end
`else
  a_pe_operand_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &hop_ok)
  else $error("a PE took an activation and a weight of different tiles or modes");
  a_pe_one_tile_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &tile_ok)
  else $error("a PE accumulated an operand of another tile or mode");
  a_pe_drain_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &drain_ok)
  else $error("a PE drained a result where no finished tile was expected");
`endif

endmodule
