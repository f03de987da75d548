// Top-level cover points

module chw_cov_top
  import chw_pkg::*;
#(
    parameter int N = ARRAY_DIM
) (
    input logic                                            i_clk,
    input logic                                            i_rst_n,
    input logic                                            i_rad_alert,
    input layer_cfg_t                                      i_layer_cfg,
    input logic                                            i_layer_start,
    input logic                                            i_compute_idle,
    input logic                                            i_tile_valid,
    input logic                                            i_tile_ready,
    input tile_cmd_t                                       i_tile,
    input logic                                            i_dw_tag_valid,
    input tile_tag_t                                       i_dw_tag,
    input drain_lane_t [             N-1:0][CHAIN_PAR-1:0] i_drain,
    input logic        [SPAD_WGT_LANES-1:0]                i_wgt_rsp_valid,
    input spad_rsp_t   [SPAD_WGT_LANES-1:0]                i_wgt_rsp
);

  logic drain_any;
  logic padded_s2;
  logic wgt_poison;

  // Reduce the drain lanes and weight responses
  always_comb begin
    drain_any = 1'b0;
    for (int row = 0; row < N; row++) begin
      for (int lane = 0; lane < CHAIN_PAR; lane++) begin
        drain_any = drain_any || i_drain[row][lane].valid;
      end
    end
    wgt_poison = 1'b0;
    for (int lane = 0; lane < SPAD_WGT_LANES; lane++) begin
      wgt_poison = wgt_poison || (i_wgt_rsp_valid[lane] && i_wgt_rsp[lane].poison);
    end
  end

  assign padded_s2 = i_layer_cfg.stride2 && ((i_layer_cfg.pad_top != '0) || (i_layer_cfg.pad_bottom != '0)
                     || (i_layer_cfg.pad_left != '0) || (i_layer_cfg.pad_right != '0));

  // Padded stride-2 last tile in each narrowed geometry
  c_padded_s2_last_tile_dual :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tile_valid && i_tile_ready && i_tile.tag.layer_last && padded_s2 && i_tile.tag.mode == MODE_DUAL);
  c_padded_s2_last_tile_triple :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tile_valid && i_tile_ready && i_tile.tag.layer_last && padded_s2 && i_tile.tag.mode == MODE_TRIPLE);
  c_dw_padded_s2_last_tile_dual :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dw_tag_valid && i_dw_tag.layer_last && padded_s2 && i_dw_tag.mode == MODE_DUAL);
  c_dw_padded_s2_last_tile_triple :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dw_tag_valid && i_dw_tag.layer_last && padded_s2 && i_dw_tag.mode == MODE_TRIPLE);

  // Alert rising in the last drain cycle of a tile
  c_alert_last_drain :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      i_rad_alert
  ) && drain_any ##1 !drain_any);

  // Double-bit error in weights, which every copy shares
  c_weight_double_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) wgt_poison);

  // A compute layer starting while the previous one still has tiles in flight
  c_two_layers_in_flight :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_layer_start && !i_compute_idle);

endmodule

bind chw_top chw_cov_top #(
    .N(N)
) u_cov_top (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_rad_alert    (i_rad_alert),
    .i_layer_cfg    (layer_cfg),
    .i_layer_start  (layer_start),
    .i_compute_idle (compute_idle),
    .i_tile_valid   (tile_valid),
    .i_tile_ready   (tile_ready),
    .i_tile         (tile),
    .i_dw_tag_valid (dw_tag_valid),
    .i_dw_tag       (dw_tag),
    .i_drain        (check_drain),
    .i_wgt_rsp_valid(wgt_rsp_valid),
    .i_wgt_rsp      (wgt_rsp)
);
