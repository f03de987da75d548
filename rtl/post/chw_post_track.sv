// Post-processing write tracking

module chw_post_track
  import chw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    // Layer starts
    input logic i_start,
    input ctx_t i_start_ctx,

    // New and held layer settings, of which only the output and pooling fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input layer_cfg_t                  i_cfg,
    input layer_cfg_t [LAYER_CTXS-1:0] i_ctx_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Accepted head pixel and the active layer's channel count
    input logic             i_pix_accept,
    input logic             i_pix_tile_last,
    input logic             i_pix_first_tile,
    input ctx_t             i_pix_ctx,
    input logic             i_pix_layer_last,
    input logic [ CH_W-1:0] i_pix_band_base,
    input logic [      5:0] i_pix_band_width,
    input logic [DIM_W-1:0] i_pix_oy,
    input logic             i_pix_ox_last,
    input logic [ CH_W-1:0] i_c_out,

    // Last pixel of a tile leaving the pipeline, writer pushes and scratchpad grants
    input  logic                          i_tile_exit,
    input  logic [SPAD_POST_WR_LANES-1:0] i_writer_push,
    input  logic                          i_writer_busy,
    input  logic                          i_wr_lanes_empty,
    input  logic [SPAD_POST_WR_LANES-1:0] i_wr_grant,
    output logic                          o_record_room,
    output logic                          o_resync,
    output logic                          o_busy,

    // Written tiles and layers, and pooled rows still to write, per context
    output logic                                        o_tile_written,
    output ctx_t                                        o_tile_written_ctx,
    output logic                                        o_layer_done,
    output ctx_t                                        o_layer_done_ctx,
    output logic [LAYER_CTXS-1:0]                       o_pool_pending_valid,
    output logic [LAYER_CTXS-1:0][SPAD_BYTE_ADDR_W-1:0] o_pool_pending_lo
);

  localparam int WR_LANES = SPAD_POST_WR_LANES;
  localparam int AW = SPAD_BYTE_ADDR_W;
  localparam int RECORD_DEPTH = 8;
  localparam int ROWS_W = DIM_W + 1;
  localparam int WORD_CNT_W = 5;

  // Tile whose last pixel has entered, until its writes are granted
  typedef struct packed {
    ctx_t              ctx;
    logic              layer_last;
    logic              last_band;
    logic [ROWS_W-1:0] rows_done;
  } tile_record_t;

  localparam int RECORD_W = $bits(tile_record_t);
  localparam int MARK_W = WR_LANES * WORD_CNT_W;

  // Tile records
  tile_record_t                                              record_in;
  tile_record_t                                              record_head;
  logic                                                      record_push;
  logic                                                      record_pop;
  logic                                                      record_valid;
  logic         [$clog2(RECORD_DEPTH+1)-1:0]                 record_count;
  logic         [$clog2(RECORD_DEPTH+1)-1:0]                 mark_count;
  logic                                                      mark_valid;
  logic                                                      mark_room;
  logic         [              WR_LANES-1:0][WORD_CNT_W-1:0] mark_in;
  logic         [              WR_LANES-1:0][WORD_CNT_W-1:0] mark_head;
  logic         [              WR_LANES-1:0][WORD_CNT_W-1:0] push_count_r;
  logic         [              WR_LANES-1:0][WORD_CNT_W-1:0] grant_count_r;
  logic         [              WR_LANES-1:0]                 lane_granted;
  logic                                                      resync_r;
  logic                                                      tile_written_r;
  logic                                                      layer_done_r;
  ctx_t                                                      written_ctx_r;
  logic         [            LAYER_CTXS-1:0]                 open_r;

  // Record each tile as its last pixel enters
  assign record_push = i_pix_accept && i_pix_tile_last;
  assign record_in.ctx = i_pix_ctx;
  assign record_in.layer_last = i_pix_layer_last;
  assign record_in.last_band   = ({1'b0, i_pix_band_base} + (CH_W + 1)'(i_pix_band_width))
                              >= {1'b0, i_c_out};
  assign record_in.rows_done = ROWS_W'(i_pix_oy) + ROWS_W'(i_pix_ox_last);

  chw_fifo #(
      .WIDTH(RECORD_W),
      .DEPTH(RECORD_DEPTH)
  ) u_records (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_abort),
      .i_push_valid(record_push),
      .o_push_ready(o_record_room),
      .i_push_data (record_in),
      .o_pop_valid (record_valid),
      .i_pop_ready (record_pop),
      .o_pop_data  (record_head),
      .o_count     (record_count)
  );

  // Count the words pushed into the writer and granted by the scratchpad, per lane
  // Both stay in order on a lane, so a tile is written once every lane has granted as many words
  // as had been pushed when its last pixel left the pipeline. After an abort the writer drops
  // words it has not presented, so the push counts take the grant counts until it is empty.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_count_r  <= '0;
      grant_count_r <= '0;
      resync_r      <= 1'b0;
    end else begin
      for (int l = 0; l < WR_LANES; l++) begin
        grant_count_r[l] <= grant_count_r[l] + WORD_CNT_W'(i_wr_grant[l]);
        if (i_abort || resync_r) begin
          push_count_r[l] <= grant_count_r[l] + WORD_CNT_W'(i_wr_grant[l]);
        end else begin
          push_count_r[l] <= push_count_r[l] + WORD_CNT_W'(i_writer_push[l]);
        end
      end
      if (i_abort) begin
        resync_r <= 1'b1;
      end else if (!i_writer_busy && i_wr_lanes_empty) begin
        resync_r <= 1'b0;
      end
    end
  end

  assign o_resync = resync_r;

  // Mark each tile with the push counts after its last pixel, which leaves the pipeline into the
  // writer in the cycle of its last push
  always_comb begin
    for (int l = 0; l < WR_LANES; l++) begin
      mark_in[l] = push_count_r[l] + WORD_CNT_W'(i_writer_push[l]);
    end
  end

  chw_fifo #(
      .WIDTH(MARK_W),
      .DEPTH(RECORD_DEPTH)
  ) u_marks (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_abort),
      .i_push_valid(i_tile_exit),
      .o_push_ready(mark_room),
      .i_push_data (mark_in),
      .o_pop_valid (mark_valid),
      .i_pop_ready (record_pop),
      .o_pop_data  (mark_head),
      .o_count     (mark_count)
  );

  // Compare within half the count range, which exceeds the words a lane can hold in flight
  always_comb begin
    for (int l = 0; l < WR_LANES; l++) begin
      lane_granted[l] = !((grant_count_r[l] - mark_head[l]) >= WORD_CNT_W'(1 << (WORD_CNT_W - 1)));
    end
  end

  assign record_pop = mark_valid && (&lane_granted) && !i_abort;

  // Report written tiles and layers in tile order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      tile_written_r <= 1'b0;
      layer_done_r   <= 1'b0;
      written_ctx_r  <= '0;
    end else begin
      tile_written_r <= record_pop;
      layer_done_r   <= record_pop && record_head.layer_last;
      written_ctx_r  <= record_head.ctx;
    end
  end

  assign o_tile_written     = tile_written_r;
  assign o_tile_written_ctx = written_ctx_r;
  assign o_layer_done       = layer_done_r;
  assign o_layer_done_ctx   = written_ctx_r;
  assign o_busy             = record_valid || tile_written_r;

  // Keep each context open from its start to its last written tile
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      open_r <= '0;
    end else begin
      if (record_pop && record_head.layer_last) begin
        open_r[record_head.ctx] <= 1'b0;
      end
      if (i_start) begin
        open_r[i_start_ctx] <= 1'b1;
      end
    end
  end

  // Step the first pooled row not yet written, per context
  // A tile outside the last channel band leaves every pooled row open in its later bands, so the
  // pending rows start again at row 0. In the last band, each written tile completes the output
  // rows before its last pixel, and each completed window row completes a pooled row.
  logic [LAYER_CTXS-1:0][    AW-1:0] pend_lo_r;
  logic [LAYER_CTXS-1:0][ROWS_W-1:0] pend_fire_r;
  logic [LAYER_CTXS-1:0][ROWS_W-1:0] pend_rows_r;
  logic [LAYER_CTXS-1:0]             pooled_r;
  logic                              first_tile;
  assign first_tile = i_pix_accept && i_pix_first_tile;

  for (genvar c = 0; c < LAYER_CTXS; c++) begin : g_pending
    logic [ROWS_W-1:0] window;
    logic [ROWS_W-1:0] stride;
    assign window = i_ctx_cfg[c].pool3 ? ROWS_W'(3) : ROWS_W'(2);
    assign stride = i_ctx_cfg[c].pool_stride2 ? ROWS_W'(2) : ROWS_W'(1);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pooled_r[c] <= 1'b0;
      end else if (i_start && (i_start_ctx == ctx_t'(c))) begin
        pooled_r[c] <= (i_cfg.pool != POOL_NONE);
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_start && (i_start_ctx == ctx_t'(c))) begin
        pend_lo_r[c]   <= i_cfg.out_base;
        pend_fire_r[c] <= i_cfg.pool3 ? ROWS_W'(3) : ROWS_W'(2);
        pend_rows_r[c] <= '0;
      end else if ((first_tile && (i_pix_ctx == ctx_t'(c)))
                || (record_pop && (record_head.ctx == ctx_t'(c)) && !record_head.last_band)) begin
        pend_lo_r[c]   <= i_ctx_cfg[c].out_base;
        pend_fire_r[c] <= window;
        pend_rows_r[c] <= '0;
      end else begin
        if (record_pop && (record_head.ctx == ctx_t'(c))) begin
          pend_rows_r[c] <= record_head.rows_done;
        end
        if (pend_fire_r[c] <= pend_rows_r[c]) begin
          pend_lo_r[c]   <= pend_lo_r[c] + i_ctx_cfg[c].out_row_pitch;
          pend_fire_r[c] <= pend_fire_r[c] + stride;
        end
      end
    end
  end

  assign o_pool_pending_valid = open_r & pooled_r;
  assign o_pool_pending_lo    = pend_lo_r;

`ifndef SYNTHESIS
  a_start_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !open_r[i_start_ctx])
  else $error("layer started into a context still in flight");
  a_pixel_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pix_accept |-> open_r[i_pix_ctx]);
  a_mark_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tile_exit |-> mark_room);
  a_mark_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mark_count <= record_count);
  a_written_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) record_pop |-> open_r[record_head.ctx]);
  a_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && o_layer_done |=> !o_layer_done);
`endif

endmodule
