// Simulation of the one mode per tile checker on the feeder

module tb;
  import chw_pkg::*;

  parameter int N = 4;

  localparam int LAYERS = 24;
  localparam int WATCHDOG = 400_000;

  logic                                         clk = 1'b0;
  logic                                         rst_n;
  layer_cfg_t                                   cfg;
  logic                                         start;
  logic                                         abort;
  logic                                         flush;
  logic                                         idle;
  logic                                         chain_empty;
  logic                                         tile_valid;
  tile_cmd_t                                    tile;
  row_base_t       [               N-1:0]       tile_rows;
  logic                                         tile_ready;
  logic            [2*SPAD_ACT_LANES-1:0]       req_valid;
  spad_req_t       [2*SPAD_ACT_LANES-1:0]       req;
  logic            [2*SPAD_ACT_LANES-1:0]       req_ready;
  logic            [2*SPAD_ACT_LANES-1:0]       rsp_valid;
  spad_rsp_t       [2*SPAD_ACT_LANES-1:0]       rsp;
  act_lane_t       [               N-1:0][CHAIN_PAR-1:0] act_out;
  logic                                         tag_valid;
  tile_tag_t                                    tag;

  longint unsigned                              cycle = 0;
  int unsigned                                  bad_cycles = 0;
  int unsigned                                  tags = 0;
  int unsigned                                  tags_by_mode[3] = '{0, 0, 0};
  int unsigned                                  firsts = 0;
  int                                           seq = 0;

  always #1 clk = ~clk;

  chw_feed #(
      .N(N)
  ) u_feed (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .i_start        (start),
      .i_start_ctx    (1'b0),
      .i_abort        (abort),
      .i_release      (1'b1),
      .i_flush        (flush),
      .o_idle         (idle),
      .o_chain_empty  (chain_empty),
      .o_poison       (),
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
      .o_wgt          (),
      .o_tag_valid    (tag_valid),
      .o_tag          (tag)
  );

  tb_feed_spad #(
      .LANES(SPAD_ACT_LANES)
  ) u_spad (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_req_valid(req_valid),
      .i_req      (req),
      .o_req_ready(req_ready),
      .o_rsp_valid(rsp_valid),
      .o_rsp      (rsp)
  );

  // Observe the router stage by hierarchical reference, as the proof does
  chw_fv_modes #(
      .N(N)
  ) u_check (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_flush    (flush),
      .i_cur_seq  (u_feed.cur_r.tag.seq),
      .i_op_valid (u_feed.op_valid_r),
      .i_op_mode  (u_feed.op_mode_r),
      .i_act      (act_out),
      .i_tag_valid(tag_valid),
      .i_tag      (tag),
      .i_wgt_route('0),
      .o_lane     (),
      .o_wgt      ()
  );

  // Count failed checks, tags and tile starts
  always @(negedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) begin
      $error("modes: watchdog expired");
      $finish;
    end
    if (rst_n) begin
      if (!(u_check.lanes_ok && u_check.tag_ok)) begin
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

  // Load a small layer with every row at the image origin
  task automatic set_layer(input int k, input int c_in, input bit int4);
    @(negedge clk);
    cfg              = '0;
    cfg.int4         = int4;
    cfg.c_in         = CH_W'(c_in);
    cfg.kh           = 3'(k);
    cfg.kw           = 3'(k);
    cfg.in_h         = DIM_W'(k + 2);
    cfg.in_w         = DIM_W'(k + 2);
    cfg.in_pitch     = 16'(8 * ((c_in + 7) / 8));
    cfg.in_row_pitch = SPAD_BYTE_ADDR_W'(int'(cfg.in_pitch) * (k + 2));
    cfg.in_base      = SPAD_BYTE_ADDR_W'(8 * $urandom_range(1000));
    cfg.wgt_base     = SPAD_BYTE_ADDR_W'(8 * $urandom_range(2000, 4000));
    cfg.wgt_pitch    = SPAD_BYTE_ADDR_W'(8 * ((k * k * c_in + 7) / 8));
    start            = 1'b1;
    @(negedge clk);
    start = 1'b0;
    repeat (20) @(posedge clk);
  endtask

  // Hand over one tile in the given mode
  task automatic issue_tile(input mode_e mode);
    @(negedge clk);
    tile                 = '0;
    tile.tag.mode        = mode;
    tile.tag.seq         = SEQ_W'(seq);
    tile.tag.pixels      = 6'($urandom_range(1, N));
    tile.tag.channels    = 6'($urandom_range(1, N));
    tile.wgt_addr        = cfg.wgt_base;
    for (int r = 0; r < N; r++) begin
      tile_rows[r]      = '0;
      tile_rows[r].addr = cfg.in_base;
    end
    tile_valid = 1'b1;
    @(posedge clk);
    while (!tile_ready) @(posedge clk);
    @(negedge clk);
    tile_valid = 1'b0;
    seq++;
  endtask

  // Wait for empty chain lanes, then pulse the flush as a regroup does
  task automatic regroup();
    while (!chain_empty) @(posedge clk);
    @(negedge clk);
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
  endtask

  initial begin
    rst_n      = 1'b0;
    cfg        = '0;
    start      = 1'b0;
    abort      = 1'b0;
    flush      = 1'b0;
    tile_valid = 1'b0;
    tile       = '0;
    tile_rows  = '0;
    u_spad.randomize_image();
    u_spad.ready_mode    = 1;
    u_spad.ready_percent = 70;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    for (int layer = 0; layer < LAYERS; layer++) begin
      int    k;
      int    tiles;
      mode_e mode;
      k     = $urandom_range(1, 3);
      tiles = $urandom_range(3, 8);
      set_layer(k, $urandom_range(1, 12), 1'($urandom_range(0, 1)));
      u_spad.extra_max = $urandom_range(0, 3);
      mode = mode_e'($urandom_range(0, 2));
      $display("modes: layer %0d, %0dx%0d kernel, %0d tiles", layer, k, k, tiles);
      for (int t = 0; t < tiles; t++) begin
        case ($urandom_range(0, 3))
          0: mode = mode_e'($urandom_range(0, 2));
          1: begin
            regroup();
            mode = mode_e'($urandom_range(0, 2));
          end
          default: ;
        endcase
        repeat ($urandom_range(0, 30)) @(posedge clk);
        issue_tile(mode);
      end

      // Abort a third of the layers in mid-feed
      if (layer % 3 == 2) begin
        repeat ($urandom_range(1, 60)) @(posedge clk);
        @(negedge clk);
        abort = 1'b1;
        @(negedge clk);
        abort = 1'b0;
      end
      while (!idle) @(posedge clk);
      regroup();
    end
    repeat (10) @(posedge clk);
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
