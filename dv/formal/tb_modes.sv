// Simulation of the one mode per tile checker on the feeder

module tb;
  import chw_pkg::*;

  parameter int N = 4;

  logic                                              clk;
  logic                                              rst_n;
  layer_cfg_t                                        cfg;
  logic                                              start;
  logic                                              abort;
  logic                                              flush;
  logic                                              idle;
  logic                                              chain_empty;
  logic                                              tile_valid;
  tile_cmd_t                                         tile;
  row_base_t   [               N-1:0]                tile_rows;
  logic                                              tile_ready;
  logic        [2*SPAD_ACT_LANES-1:0]                req_valid;
  spad_req_t   [2*SPAD_ACT_LANES-1:0]                req;
  logic        [2*SPAD_ACT_LANES-1:0]                req_ready;
  logic        [2*SPAD_ACT_LANES-1:0]                rsp_valid;
  spad_rsp_t   [2*SPAD_ACT_LANES-1:0]                rsp;
  act_lane_t   [               N-1:0][CHAIN_PAR-1:0] act_out;
  logic                                              tag_valid;
  tile_tag_t                                         tag;
  logic                                              done;

  int unsigned                                       bad_cycles = 0;
  int unsigned                                       tags = 0;
  int unsigned                                       tags_by_mode   [3] = '{0, 0, 0};
  int unsigned                                       firsts = 0;

  tb_tile_stimulus #(
      .N   (N),
      .NAME("modes")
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
      .i_credit_ok  (1'b1),
      .i_req_valid  (req_valid),
      .i_req        (req),
      .o_req_ready  (req_ready),
      .o_rsp_valid  (rsp_valid),
      .o_rsp        (rsp),
      .o_pix_ready  (),
      .o_done       (done)
  );

  chw_fv_feed #(
      .N(N)
  ) u_slice (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .i_start        (start),
      .i_start_ctx    (1'b0),
      .i_abort        (abort),
      .i_flush        (flush),
      .o_idle         (idle),
      .o_chain_empty  (chain_empty),
      .i_tile_valid   (tile_valid),
      .i_tile         (tile),
      .i_tile_rows    (tile_rows),
      .o_tile_ready   (tile_ready),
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
      .o_act          (act_out),
      .o_tag_valid    (tag_valid),
      .o_tag          (tag)
  );

  // Count failed checks, tags and tile starts
  always @(negedge clk) begin
    if (rst_n) begin
      if (!(u_slice.u_check.lanes_ok && u_slice.u_check.tag_ok)) begin
        bad_cycles++;
      end
      if (tag_valid) begin
        tags++;
        tags_by_mode[tag.mode]++;
      end
      if (act_out[0][0].ctrl.valid && act_out[0][0].ctrl.first) begin
        firsts++;
      end
    end
  end

  // Report once the last layer has drained
  initial begin
    wait (done);
    $display("modes: %0d tiles started on lane 0, %0d tags (%0d PERF, %0d DUAL, %0d TRIPLE)",
             firsts, tags, tags_by_mode[0], tags_by_mode[1], tags_by_mode[2]);
    if (bad_cycles != 0) begin
      $error("modes: %0d cycles failed a check", bad_cycles);
    end
    if (tags == 0) begin
      $error("modes: no tile came back");
    end
    $display("%0d passed, %0d failed", (bad_cycles == 0 && tags != 0) ? 1 : 0,
             (bad_cycles == 0 && tags != 0) ? 0 : 1);
    $finish;
  end

endmodule
