// Random layers and tiles for the one mode per tile simulations

module tb_tile_stimulus
  import chw_pkg::*;
#(
    parameter int    N            = 4,
    parameter string NAME         = "tiles",
    // Size each tile to the effective array of its mode
    parameter bit    NARROW       = 1'b0,
    // Stall the pixel output at a rate chosen per layer
    parameter bit    STALL_PIXELS = 1'b0,
    parameter int    LAYERS       = 24,
    parameter int    WATCHDOG     = 400_000
) (
    output logic o_clk,
    output logic o_rst_n,

    // Layer control
    output layer_cfg_t o_cfg,
    output logic       o_start,
    output logic       o_abort,
    output logic       o_flush,
    input  logic       i_idle,
    input  logic       i_chain_empty,

    // Tile stream, offered only while i_credit_ok is high
    output logic              o_tile_valid,
    output tile_cmd_t         o_tile,
    output row_base_t [N-1:0] o_tile_rows,
    input  logic              i_tile_ready,
    input  logic              i_credit_ok,

    // Scratchpad lanes, activation lanes below weight lanes
    input  logic      [2*SPAD_ACT_LANES-1:0] i_req_valid,
    input  spad_req_t [2*SPAD_ACT_LANES-1:0] i_req,
    output logic      [2*SPAD_ACT_LANES-1:0] o_req_ready,
    output logic      [2*SPAD_ACT_LANES-1:0] o_rsp_valid,
    output spad_rsp_t [2*SPAD_ACT_LANES-1:0] o_rsp,

    // Pixel output ready, and the end of the last layer
    output logic o_pix_ready,
    output logic o_done
);

  logic            clk = 1'b0;
  longint unsigned cycle = 0;
  int unsigned     pix_ready_percent = 70;
  int              seq = 0;

  always #1 clk = ~clk;

  assign o_clk = clk;

  tb_feed_spad #(
      .LANES(SPAD_ACT_LANES)
  ) u_spad (
      .i_clk      (clk),
      .i_rst_n    (o_rst_n),
      .i_req_valid(i_req_valid),
      .i_req      (i_req),
      .o_req_ready(o_req_ready),
      .o_rsp_valid(o_rsp_valid),
      .o_rsp      (o_rsp)
  );

  // Stall the pixel output at random, at a rate chosen per layer
  always @(negedge clk) begin
    o_pix_ready <= !STALL_PIXELS || ($urandom_range(0, 99) < pix_ready_percent);
  end

  // End a run that hangs
  always @(negedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) begin
      $error("%s: watchdog expired", NAME);
      $finish;
    end
  end

  // Load a small layer with every row at the image origin
  task automatic set_layer(input int k, input int c_in, input bit int4);
    @(negedge clk);
    o_cfg              = '0;
    o_cfg.int4         = int4;
    o_cfg.c_in         = CH_W'(c_in);
    o_cfg.kh           = 3'(k);
    o_cfg.kw           = 3'(k);
    o_cfg.in_h         = DIM_W'(k + 2);
    o_cfg.in_w         = DIM_W'(k + 2);
    o_cfg.in_pitch     = 16'(8 * ((c_in + 7) / 8));
    o_cfg.in_row_pitch = SPAD_BYTE_ADDR_W'(int'(o_cfg.in_pitch) * (k + 2));
    o_cfg.in_base      = SPAD_BYTE_ADDR_W'(8 * $urandom_range(1000));
    o_cfg.wgt_base     = SPAD_BYTE_ADDR_W'(8 * $urandom_range(2000, 4000));
    o_cfg.wgt_pitch    = SPAD_BYTE_ADDR_W'(8 * ((k * k * c_in + 7) / 8));
    o_start            = 1'b1;
    @(negedge clk);
    o_start = 1'b0;
    repeat (20) @(posedge clk);
  endtask

  // Hand over one tile in the given mode
  task automatic issue_tile(input mode_e mode);
    int pixels_max;
    int channels_max;
    pixels_max   = (NARROW && (mode == MODE_TRIPLE)) ? N / 2 : N;
    channels_max = (NARROW && (mode != MODE_PERF)) ? N / 2 : N;
    @(negedge clk);
    o_tile              = '0;
    o_tile.tag.mode     = mode;
    o_tile.tag.seq      = SEQ_W'(seq);
    o_tile.tag.pixels   = 6'($urandom_range(1, pixels_max));
    o_tile.tag.channels = 6'($urandom_range(1, channels_max));
    o_tile.wgt_addr     = o_cfg.wgt_base;
    for (int r = 0; r < N; r++) begin
      o_tile_rows[r]      = '0;
      o_tile_rows[r].addr = o_cfg.in_base;
    end
    while (!i_credit_ok) @(negedge clk);
    o_tile_valid = 1'b1;
    @(posedge clk);
    while (!i_tile_ready) @(posedge clk);
    @(negedge clk);
    o_tile_valid = 1'b0;
    seq++;
  endtask

  // Wait for empty chain lanes, then pulse the flush as a regroup does
  task automatic regroup();
    while (!i_chain_empty) @(posedge clk);
    @(negedge clk);
    o_flush = 1'b1;
    @(negedge clk);
    o_flush = 1'b0;
  endtask

  initial begin
    o_rst_n      = 1'b0;
    o_cfg        = '0;
    o_start      = 1'b0;
    o_abort      = 1'b0;
    o_flush      = 1'b0;
    o_tile_valid = 1'b0;
    o_tile       = '0;
    o_tile_rows  = '0;
    o_done       = 1'b0;
    u_spad.randomize_image();
    u_spad.ready_mode    = 1;
    u_spad.ready_percent = 70;
    repeat (4) @(posedge clk);
    o_rst_n = 1'b1;
    for (int layer = 0; layer < LAYERS; layer++) begin
      int    k;
      int    tiles;
      mode_e mode;
      k     = $urandom_range(1, 3);
      tiles = $urandom_range(3, 8);
      set_layer(k, $urandom_range(1, 12), 1'($urandom_range(0, 1)));
      u_spad.extra_max = $urandom_range(0, 3);
      if (STALL_PIXELS) begin
        pix_ready_percent = ($urandom_range(0, 2) == 0) ? 4 : 70;
      end
      mode = mode_e'($urandom_range(0, 2));
      $display("%s: layer %0d, %0dx%0d kernel, %0d tiles", NAME, layer, k, k, tiles);
      for (int t = 0; t < tiles; t++) begin
        case ($urandom_range(
            0, 3
        ))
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
        o_abort = 1'b1;
        @(negedge clk);
        o_abort = 1'b0;
      end
      while (!i_idle) @(posedge clk);
      regroup();
    end
    repeat (10) @(posedge clk);
    o_done = 1'b1;
  end

endmodule
