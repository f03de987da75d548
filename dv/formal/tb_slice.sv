// Simulation of the one mode per tile checkers from the feeder to the drain checker

module tb;
  import chw_pkg::*;

  parameter int N = 4;

  logic                               clk;
  logic                               rst_n;
  layer_cfg_t                         cfg;
  logic                               start;
  logic                               abort;
  logic                               flush;
  logic                               idle;
  logic                               credit_ok;
  logic                               pix_ready;
  logic                               pix_valid;
  pix_hdr_t                           pix;
  logic                               retire;
  logic                               chain_empty;
  logic                               tile_valid;
  tile_cmd_t                          tile;
  row_base_t   [               N-1:0] tile_rows;
  logic                               tile_ready;
  logic        [2*SPAD_ACT_LANES-1:0] req_valid;
  spad_req_t   [2*SPAD_ACT_LANES-1:0] req;
  logic        [2*SPAD_ACT_LANES-1:0] req_ready;
  logic        [2*SPAD_ACT_LANES-1:0] rsp_valid;
  spad_rsp_t   [2*SPAD_ACT_LANES-1:0] rsp;
  logic                               tag_valid;
  tile_tag_t                          tag;
  logic                               done;

  int unsigned                        bad_cycles = 0;
  int unsigned                        tags = 0;
  int unsigned                        tags_by_mode   [3] = '{0, 0, 0};
  int unsigned                        retired_by_mode[3] = '{0, 0, 0};
  int unsigned                        pixels_out = 0;

  tb_tile_stimulus #(
      .N           (N),
      .NAME        ("slice"),
      .NARROW      (1'b1),
      .STALL_PIXELS(1'b1)
  ) u_stimulus (
      .o_clk        (clk),
      .o_rst_n      (rst_n),
      .o_cfg        (cfg),
      .o_start      (start),
      .o_abort      (abort),
      .o_flush      (flush),
      .i_idle       (idle),
      .i_chain_empty(chain_empty),
      .o_tile_valid (tile_valid),
      .o_tile       (tile),
      .o_tile_rows  (tile_rows),
      .i_tile_ready (tile_ready),
      .i_credit_ok  (credit_ok),
      .i_req_valid  (req_valid),
      .i_req        (req),
      .o_req_ready  (req_ready),
      .o_rsp_valid  (rsp_valid),
      .o_rsp        (rsp),
      .o_pix_ready  (pix_ready),
      .o_done       (done)
  );

  chw_fv_slice #(
      .N(N)
  ) u_slice (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .i_start        (start),
      .i_start_ctx    (1'b0),
      .i_abort        (abort),
      .i_flush        (flush),
      .o_chain_empty  (chain_empty),
      .o_idle         (idle),
      .i_tile_valid   (tile_valid),
      .i_tile         (tile),
      .i_tile_rows    (tile_rows),
      .o_tile_ready   (tile_ready),
      .o_credit_ok    (credit_ok),
      .o_act_req_valid(req_valid[SPAD_ACT_LANES-1:0]),
      .o_act_req      (req[SPAD_ACT_LANES-1:0]),
      .i_act_req_ready(req_ready[SPAD_ACT_LANES-1:0]),
      .i_act_rsp_valid(rsp_valid[SPAD_ACT_LANES-1:0]),
      .i_act_rsp      (rsp[SPAD_ACT_LANES-1:0]),
      .o_wgt_req_valid(req_valid[2*SPAD_ACT_LANES-1:SPAD_ACT_LANES]),
      .o_wgt_req      (req[2*SPAD_ACT_LANES-1:SPAD_ACT_LANES]),
      .i_wgt_req_ready(req_ready[2*SPAD_ACT_LANES-1:SPAD_ACT_LANES]),
      .i_wgt_rsp_valid(rsp_valid[2*SPAD_ACT_LANES-1:SPAD_ACT_LANES]),
      .i_wgt_rsp      (rsp[2*SPAD_ACT_LANES-1:SPAD_ACT_LANES]),
      .i_layer_id     ('0),
      .i_epoch_floor  ('0),
      .o_tag_valid    (tag_valid),
      .o_tag          (tag),
      .o_pix_valid    (pix_valid),
      .o_pix          (pix),
      .i_pix_ready    (pix_ready),
      .o_retire       (retire),
      .o_rewind       ()
  );

  // Count failed checks, tags, retired tiles and pixels
  always @(negedge clk) begin
    if (rst_n) begin
      if (!(u_slice.u_fv_modes.u_check_feed.lanes_ok && u_slice.u_fv_modes.u_check_feed.tag_ok
            && u_slice.u_fv_modes.u_check_array.array_ok
            && u_slice.u_fv_modes.u_check_drain.drain_ok
            && u_slice.u_fv_modes.tag_issued_ok)) begin
        bad_cycles++;
      end
      if (tag_valid) begin
        tags++;
        tags_by_mode[tag.mode]++;
      end
      if (u_slice.u_drain.commit) begin
        retired_by_mode[u_slice.u_drain.head_mode]++;
      end
      if (pix_valid && pix_ready) begin
        pixels_out++;
      end
    end
  end

  // Report once the last layer has drained
  initial begin
    wait (done);
    $display("slice: %0d tags (%0d PERF, %0d DUAL, %0d TRIPLE), %0d pixels out", tags,
             tags_by_mode[0], tags_by_mode[1], tags_by_mode[2], pixels_out);
    $display("slice: retired %0d PERF, %0d DUAL, %0d TRIPLE", retired_by_mode[0],
             retired_by_mode[1], retired_by_mode[2]);
    if (bad_cycles != 0) begin
      $error("slice: %0d cycles failed a check", bad_cycles);
    end
    if (retired_by_mode[0] == 0 || retired_by_mode[1] == 0 || retired_by_mode[2] == 0) begin
      $error("slice: a mode retired no tile");
      bad_cycles++;
    end
    $display("%0d passed, %0d failed", (bad_cycles == 0) ? 1 : 0, (bad_cycles == 0) ? 0 : 1);
    $finish;
  end

endmodule
