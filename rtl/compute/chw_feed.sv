// Activation and weight feeders with skew

module chw_feed
  import chw_pkg::*;
  import chw_feed_pkg::*;
#(
    parameter int N = ARRAY_DIM,
    parameter bit ENABLE_INT4 = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Layer control
    input  layer_cfg_t                  i_cfg,
    input  logic                        i_start,
    input  ctx_t                        i_start_ctx,
    input  logic                        i_abort,
    input  logic                        i_release,
    input  logic                        i_flush,
    output logic                        o_idle,
    output logic                        o_chain_empty,
    output logic                        o_poison,
    output logic       [LAYER_CTXS-1:0] o_poison_ctx,

    // Tile commands from the sequencer
    input  logic              i_tile_valid,
    input  tile_cmd_t         i_tile,
    input  row_base_t [N-1:0] i_tile_rows,
    output logic              o_tile_ready,

    // Scratchpad lanes
    output logic      [SPAD_ACT_LANES-1:0] o_act_req_valid,
    output spad_req_t [SPAD_ACT_LANES-1:0] o_act_req,
    input  logic      [SPAD_ACT_LANES-1:0] i_act_req_ready,
    input  logic      [SPAD_ACT_LANES-1:0] i_act_rsp_valid,
    input  spad_rsp_t [SPAD_ACT_LANES-1:0] i_act_rsp,
    output logic      [SPAD_WGT_LANES-1:0] o_wgt_req_valid,
    output spad_req_t [SPAD_WGT_LANES-1:0] o_wgt_req,
    input  logic      [SPAD_WGT_LANES-1:0] i_wgt_req_ready,
    input  logic      [SPAD_WGT_LANES-1:0] i_wgt_rsp_valid,
    input  spad_rsp_t [SPAD_WGT_LANES-1:0] i_wgt_rsp,

    // Map copy disagreement in the array, which marks the tiles in the chain lanes
    input logic i_map_corrected,

    // Skewed chain lanes into the array
    output act_lane_t [N-1:0][CHAIN_PAR-1:0]      o_act,
    output logic      [N-1:0][CHAIN_PAR-1:0][7:0] o_wgt,

    // Tag of each fed tile, to the drain checker
    output logic      o_tag_valid,
    output tile_tag_t o_tag
);

  localparam int READ_LANES = SPAD_ACT_LANES;
  localparam int PORT_LANES = (N + READ_LANES - 1) / READ_LANES;
  localparam int SLOT_W = $clog2(FETCH_DEPTH);
  localparam int TILE_QUEUE = 4;
  localparam int MIN_TILE = 32;
  localparam int SPAN_W = $clog2(MIN_TILE + 1);
  localparam int FEED_LEAD = 32;

  // Tile waiting to be fed, with its active lanes
  typedef struct packed {
    tile_tag_t    tag;
    logic [N-1:0] act_mask;
    logic [N-1:0] wgt_mask;
  } feed_tile_t;

  // Layer constants of both contexts, and of the tile being fed
  feed_layer_t [LAYER_CTXS-1:0] layers;
  logic [LAYER_CTXS-1:0][N-1:0][SPAD_WORD_ADDR_W-1:0] wgt_offset;
  logic [LAYER_CTXS-1:0] layer_ready;
  // The feed control reads only the counts, the pad and the format of the tile being fed
  /* verilator lint_off UNUSEDSIGNAL */
  feed_layer_t layer;
  /* verilator lint_on UNUSEDSIGNAL */
  ctx_t wgt_next_ctx_r;
  pbyte_t act_pad;

  // Tile intake
  logic tile_ready_r;
  logic accept;
  feed_tile_t accept_tile;
  logic queue_push_ready;
  logic queue_valid;
  feed_tile_t queue_head;
  logic [$clog2(TILE_QUEUE+1)-1:0] queue_count;
  logic all_next_free;
  logic [SPAD_WORD_ADDR_W-1:0] wgt_base_r;

  // Fetch lanes
  logic [N-1:0] act_next_free;
  logic [N-1:0] act_req_valid;
  logic [N-1:0][SPAD_WORD_ADDR_W-1:0] act_req_addr;
  logic [N-1:0][SLOT_W-1:0] act_req_slot;
  ctx_t [N-1:0] act_req_ctx;
  logic [N-1:0] act_grant;
  logic [N-1:0] act_fill;
  logic [N-1:0] act_has;
  pbyte_t [N-1:0] act_byte;
  logic [N-1:0] act_pop;
  logic [N-1:0] act_idle;
  logic [N-1:0] wgt_next_free;
  logic [N-1:0] wgt_req_valid;
  logic [N-1:0][SPAD_WORD_ADDR_W-1:0] wgt_req_addr;
  logic [N-1:0][SLOT_W-1:0] wgt_req_slot;
  ctx_t [N-1:0] wgt_req_ctx;
  logic [N-1:0] wgt_grant;
  logic [N-1:0] wgt_fill;
  logic [N-1:0] wgt_has;
  pbyte_t [N-1:0] wgt_byte;
  logic [N-1:0] wgt_pop;
  logic [N-1:0] wgt_idle;

  // Read lanes
  logic [READ_LANES-1:0][SLOT_W-1:0] act_fill_slot;
  logic [READ_LANES-1:0][SPAD_DATA_W-1:0] act_fill_data;
  logic [READ_LANES-1:0][7:0] act_fill_parity;
  logic [READ_LANES-1:0] act_port_poison;
  ctx_t [READ_LANES-1:0] act_port_poison_ctx;
  logic [READ_LANES-1:0] act_port_idle;
  logic [READ_LANES-1:0][SLOT_W-1:0] wgt_fill_slot;
  logic [READ_LANES-1:0][SPAD_DATA_W-1:0] wgt_fill_data;
  logic [READ_LANES-1:0][7:0] wgt_fill_parity;
  logic [READ_LANES-1:0] wgt_port_poison;
  ctx_t [READ_LANES-1:0] wgt_port_poison_ctx;
  logic [READ_LANES-1:0] wgt_port_idle;

  // Feed control
  logic cur_valid_r;
  feed_tile_t cur_r;
  logic [KDIM_W-1:0] feed_kh_r;
  logic [KDIM_W-1:0] feed_kw_r;
  logic [CH_W-1:0] feed_byte_r;
  logic [2:0] wgt_sel_r;
  logic first_r;
  logic [SPAN_W-1:0] holdoff_r;
  logic [SPAN_W-1:0] span_r;
  logic [SPAN_W-1:0] since_last_r;
  logic last_ok_r;
  logic pos_end;
  logic operand_last;
  logic go;
  logic act_word_end;
  logic wgt_word_end;
  logic mask_high;
  logic tile_end;
  logic load_cur;
  logic [OPS_W-1:0] ops_left_r;
  logic intake_open;

  // Operand stage
  logic op_valid_r;
  logic op_first_r;
  logic op_last_r;
  logic op_int4_r;
  mode_e op_mode_r;
  pbyte_t [N-1:0] op_act_r;
  pbyte_t [N-1:0] op_wgt_r;

  // Chain lanes
  act_chain_t [N-1:0][CHAIN_PAR-1:0] chain_act_in;
  pbyte_t [N-1:0][CHAIN_PAR-1:0] chain_wgt_in;
  act_chain_t [N-1:0][CHAIN_PAR-1:0] chain_act_out;
  pbyte_t [N-1:0][CHAIN_PAR-1:0] chain_wgt_out;
  logic [N-1:0][CHAIN_PAR-1:0] act_parity_error;
  logic [N-1:0][CHAIN_PAR-1:0] wgt_parity_error;

  // Tag return and status
  logic tag_push;
  logic tag_idle;
  logic poison_r;
  logic [LAYER_CTXS-1:0] poison_ctx_r;
  logic [LAYER_CTXS-1:0] poison_found;
  logic idle_r;
  logic idle_now;

  // Layer constants, one set per context
  for (genvar c = 0; c < LAYER_CTXS; c++) begin : g_layer
    chw_feed_layer #(
        .N          (N),
        .ENABLE_INT4(ENABLE_INT4)
    ) u_layer (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_start     (i_start && (i_start_ctx == ctx_t'(c))),
        .i_cfg       (i_cfg),
        .o_layer     (layers[c]),
        .o_wgt_offset(wgt_offset[c]),
        .o_ready     (layer_ready[c])
    );
  end

  // Read the constants of the tile being fed
  assign layer         = layers[cur_r.tag.ctx];
  assign act_pad       = mask_high ? layer.pad_masked : layer.pad;

  // Accept a tile when every lane has taken the previous one
  assign all_next_free = (&act_next_free) && (&wgt_next_free);
  assign o_tile_ready  = tile_ready_r && !i_abort;
  assign accept        = i_tile_valid && o_tile_ready;

  // Take a tile only near the end of the one being fed, with no other tile waiting
  // This bounds the old-mode work that a mode change must drain to the rest of one tile and one
  // further tile, while the lanes still fetch ahead across the tile boundary.
  assign intake_open   = (queue_count == '0) && (!cur_valid_r || (ops_left_r < OPS_W'(FEED_LEAD)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tile_ready_r <= 1'b0;
    end else begin
      // Both contexts must hold their constants, because the next tile's context is not known yet.
      // A layer's constants are ready within 20 cycles of its start, long before its first tile.
      tile_ready_r <= (&layer_ready) && !i_start && all_next_free && queue_push_ready && intake_open
                      && !accept && !i_abort;
    end
  end

  // Hold the band's weight address and context until every weight lane has taken the tile
  always_ff @(posedge i_clk) begin
    if (accept) begin
      wgt_base_r     <= i_tile.wgt_addr[SPAD_BYTE_ADDR_W-1:3];
      wgt_next_ctx_r <= i_tile.tag.ctx;
    end
  end

  // Mark the lanes that fetch for this tile
  always_comb begin
    accept_tile.tag = i_tile.tag;
    for (int r = 0; r < N; r++) begin
      accept_tile.act_mask[r] = (r < ((i_tile.tag.mode == MODE_TRIPLE) ? N / 2 : N))
                                && (r < int'(i_tile.tag.pixels));
      accept_tile.wgt_mask[r] = (r < ((i_tile.tag.mode == MODE_PERF) ? N : N / 2))
                                && (r < int'(i_tile.tag.channels));
    end
  end

  // Tiles waiting to be fed
  chw_fifo #(
      .WIDTH($bits(feed_tile_t)),
      .DEPTH(TILE_QUEUE)
  ) u_tile_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_abort),
      .i_push_valid(accept),
      .o_push_ready(queue_push_ready),
      .i_push_data (accept_tile),
      .o_pop_valid (queue_valid),
      .i_pop_ready (load_cur),
      .o_pop_data  (queue_head),
      .o_count     (queue_count)
  );

  // Activation fetch lanes
  for (genvar r = 0; r < N; r++) begin : g_act_lane
    chw_feed_act_lane #(
        .DEPTH(FETCH_DEPTH)
    ) u_lane (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_clear      (i_abort),
        .i_layer      (layers),
        .i_load       (accept),
        .i_load_ctx   (i_tile.tag.ctx),
        .i_load_active(accept_tile.act_mask[r]),
        .i_load_base  (i_tile_rows[r]),
        .o_next_free  (act_next_free[r]),
        .o_req_valid  (act_req_valid[r]),
        .o_req_addr   (act_req_addr[r]),
        .o_req_slot   (act_req_slot[r]),
        .o_req_ctx    (act_req_ctx[r]),
        .i_grant      (act_grant[r]),
        .i_fill       (act_fill[r]),
        .i_fill_slot  (act_fill_slot[r%READ_LANES]),
        .i_fill_data  (act_fill_data[r%READ_LANES]),
        .i_fill_parity(act_fill_parity[r%READ_LANES]),
        .i_active     (cur_r.act_mask[r]),
        .i_byte_sel   (feed_byte_r[2:0]),
        .i_mask_high  (mask_high),
        .i_pad        (act_pad),
        .i_pop        (act_pop[r]),
        .o_has        (act_has[r]),
        .o_byte       (act_byte[r]),
        .o_idle       (act_idle[r])
    );
  end

  // Weight fetch lanes
  for (genvar c = 0; c < N; c++) begin : g_wgt_lane
    chw_feed_wgt_lane #(
        .DEPTH(FETCH_DEPTH)
    ) u_lane (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_clear      (i_abort),
        .i_kwords_m1  (layers[wgt_next_ctx_r].kwords_m1),
        .i_load       (accept),
        .i_load_active(accept_tile.wgt_mask[c]),
        .i_next_base  (wgt_base_r),
        .i_offset     (wgt_offset[wgt_next_ctx_r][c]),
        .i_next_ctx   (wgt_next_ctx_r),
        .o_next_free  (wgt_next_free[c]),
        .o_req_valid  (wgt_req_valid[c]),
        .o_req_addr   (wgt_req_addr[c]),
        .o_req_slot   (wgt_req_slot[c]),
        .o_req_ctx    (wgt_req_ctx[c]),
        .i_grant      (wgt_grant[c]),
        .i_fill       (wgt_fill[c]),
        .i_fill_slot  (wgt_fill_slot[c%READ_LANES]),
        .i_fill_data  (wgt_fill_data[c%READ_LANES]),
        .i_fill_parity(wgt_fill_parity[c%READ_LANES]),
        .i_active     (cur_r.wgt_mask[c]),
        .i_byte_sel   (wgt_sel_r),
        .i_mask_high  (mask_high),
        .i_pop        (wgt_pop[c]),
        .o_has        (wgt_has[c]),
        .o_byte       (wgt_byte[c]),
        .o_idle       (wgt_idle[c])
    );
  end

  // Read lane p serves fetch lanes p, p + 8, p + 16 and so on
  for (genvar p = 0; p < READ_LANES; p++) begin : g_port
    logic [PORT_LANES-1:0]                       act_valid;
    logic [PORT_LANES-1:0][SPAD_WORD_ADDR_W-1:0] act_addr;
    logic [PORT_LANES-1:0][          SLOT_W-1:0] act_slot;
    ctx_t [PORT_LANES-1:0]                       act_ctx;
    logic [PORT_LANES-1:0]                       wgt_valid;
    logic [PORT_LANES-1:0][SPAD_WORD_ADDR_W-1:0] wgt_addr;
    logic [PORT_LANES-1:0][          SLOT_W-1:0] wgt_slot;
    ctx_t [PORT_LANES-1:0]                       wgt_ctx;

    // Members past N exist only in builds below eight fetch lanes per feeder
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PORT_LANES-1:0]                       act_grant_port;
    logic [PORT_LANES-1:0]                       act_fill_port;
    logic [PORT_LANES-1:0]                       wgt_grant_port;
    logic [PORT_LANES-1:0]                       wgt_fill_port;
    /* verilator lint_on UNUSEDSIGNAL */

    for (genvar k = 0; k < PORT_LANES; k++) begin : g_member
      if (p + READ_LANES * k < N) begin : g_used
        assign act_valid[k] = act_req_valid[p+READ_LANES*k];
        assign act_addr[k] = act_req_addr[p+READ_LANES*k];
        assign act_slot[k] = act_req_slot[p+READ_LANES*k];
        assign act_ctx[k] = act_req_ctx[p+READ_LANES*k];
        assign wgt_valid[k] = wgt_req_valid[p+READ_LANES*k];
        assign wgt_addr[k] = wgt_req_addr[p+READ_LANES*k];
        assign wgt_slot[k] = wgt_req_slot[p+READ_LANES*k];
        assign wgt_ctx[k] = wgt_req_ctx[p+READ_LANES*k];
        assign act_grant[p+READ_LANES*k] = act_grant_port[k];
        assign act_fill[p+READ_LANES*k] = act_fill_port[k];
        assign wgt_grant[p+READ_LANES*k] = wgt_grant_port[k];
        assign wgt_fill[p+READ_LANES*k] = wgt_fill_port[k];
      end else begin : g_unused
        assign act_valid[k] = 1'b0;
        assign act_addr[k]  = '0;
        assign act_slot[k]  = '0;
        assign act_ctx[k]   = '0;
        assign wgt_valid[k] = 1'b0;
        assign wgt_addr[k]  = '0;
        assign wgt_slot[k]  = '0;
        assign wgt_ctx[k]   = '0;
      end
    end

    chw_feed_port #(
        .LANES (PORT_LANES),
        .SLOT_W(SLOT_W)
    ) u_act_port (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_clear      (i_abort),
        .i_lane_valid (act_valid),
        .i_lane_addr  (act_addr),
        .i_lane_slot  (act_slot),
        .i_lane_ctx   (act_ctx),
        .o_grant      (act_grant_port),
        .o_req_valid  (o_act_req_valid[p]),
        .o_req        (o_act_req[p]),
        .i_req_ready  (i_act_req_ready[p]),
        .i_rsp_valid  (i_act_rsp_valid[p]),
        .i_rsp        (i_act_rsp[p]),
        .o_fill       (act_fill_port),
        .o_fill_slot  (act_fill_slot[p]),
        .o_fill_data  (act_fill_data[p]),
        .o_fill_parity(act_fill_parity[p]),
        .o_poison     (act_port_poison[p]),
        .o_poison_ctx (act_port_poison_ctx[p]),
        .o_idle       (act_port_idle[p])
    );

    chw_feed_port #(
        .LANES (PORT_LANES),
        .SLOT_W(SLOT_W)
    ) u_wgt_port (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_clear      (i_abort),
        .i_lane_valid (wgt_valid),
        .i_lane_addr  (wgt_addr),
        .i_lane_slot  (wgt_slot),
        .i_lane_ctx   (wgt_ctx),
        .o_grant      (wgt_grant_port),
        .o_req_valid  (o_wgt_req_valid[p]),
        .o_req        (o_wgt_req[p]),
        .i_req_ready  (i_wgt_req_ready[p]),
        .i_rsp_valid  (i_wgt_rsp_valid[p]),
        .i_rsp        (i_wgt_rsp[p]),
        .o_fill       (wgt_fill_port),
        .o_fill_slot  (wgt_fill_slot[p]),
        .o_fill_data  (wgt_fill_data[p]),
        .o_fill_parity(wgt_fill_parity[p]),
        .o_poison     (wgt_port_poison[p]),
        .o_poison_ctx (wgt_port_poison_ctx[p]),
        .o_idle       (wgt_port_idle[p])
    );
  end

  // Feed one operand index when every active lane holds its byte
  assign pos_end = (feed_byte_r == layer.cbytes_m1);
  assign operand_last = pos_end && (feed_kw_r == layer.kw_m1) && (feed_kh_r == layer.kh_m1);
  // Feed only while released, so that an older depthwise layer's results enter the checker first
  assign go = cur_valid_r && i_release && (holdoff_r == '0) && (&act_has) && (&wgt_has)
      && (last_ok_r || !operand_last);
  assign act_word_end = (feed_byte_r[2:0] == 3'd7) || pos_end;
  assign wgt_word_end = (wgt_sel_r == 3'd7) || operand_last;
  assign mask_high = layer.odd4 && pos_end;
  assign act_pop = {N{go && act_word_end}} & cur_r.act_mask;
  assign wgt_pop = {N{go && wgt_word_end}} & cur_r.wgt_mask;

  assign tile_end = go && operand_last;
  assign load_cur = queue_valid && (!cur_valid_r || tile_end);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      cur_valid_r <= 1'b0;
      first_r     <= 1'b0;
      span_r      <= '0;
      feed_kh_r   <= '0;
      feed_kw_r   <= '0;
      feed_byte_r <= '0;
      wgt_sel_r   <= '0;
    end else if (load_cur) begin
      cur_valid_r <= 1'b1;
      first_r     <= 1'b1;
      span_r      <= '0;
      feed_kh_r   <= '0;
      feed_kw_r   <= '0;
      feed_byte_r <= '0;
      wgt_sel_r   <= '0;
    end else if (tile_end) begin
      cur_valid_r <= 1'b0;
    end else if (go) begin
      first_r   <= 1'b0;
      wgt_sel_r <= wgt_sel_r + 1'b1;
      if (span_r != SPAN_W'(MIN_TILE)) begin
        span_r <= span_r + 1'b1;
      end
      if (!pos_end) begin
        feed_byte_r <= feed_byte_r + 1'b1;
      end else begin
        feed_byte_r <= '0;
        if (feed_kw_r != layer.kw_m1) begin
          feed_kw_r <= feed_kw_r + 1'b1;
        end else begin
          feed_kw_r <= '0;
          feed_kh_r <= feed_kh_r + 1'b1;
        end
      end
    end
  end

  // Pad a tile shorter than MIN_TILE with bubbles after its last operand, so that drains of
  // consecutive tiles stay MIN_TILE cycles apart. An abort keeps the count for the same reason.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      holdoff_r <= '0;
    end else if (tile_end) begin
      holdoff_r <= (span_r >= SPAN_W'(MIN_TILE - 1)) ? '0 : SPAN_W'(MIN_TILE - 1) - span_r;
    end else if (holdoff_r != '0) begin
      holdoff_r <= holdoff_r - 1'b1;
    end
  end

  // Hold a tile's last operand until MIN_TILE cycles after the previous tile's last operand. The
  // holdoff above spaces tile starts, which is not enough where a layer with a shorter reduction
  // follows a longer one without a gap.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_last_r <= SPAN_W'(MIN_TILE);
      last_ok_r    <= 1'b1;
    end else if (tile_end) begin
      since_last_r <= '0;
      last_ok_r    <= 1'b0;
    end else if (since_last_r != SPAN_W'(MIN_TILE)) begin
      since_last_r <= since_last_r + 1'b1;
      last_ok_r    <= (since_last_r >= SPAN_W'(MIN_TILE - 2));
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_cur) begin
      cur_r <= queue_head;
    end
  end

  // Count the operands left in the tile being fed
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ops_left_r <= '0;
    end else if (load_cur) begin
      ops_left_r <= layers[queue_head.tag.ctx].ops_m1;
    end else if (go && (ops_left_r != '0)) begin
      ops_left_r <= ops_left_r - 1'b1;
    end
  end

  // Register the operand before the fork
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_valid_r <= 1'b0;
    end else begin
      op_valid_r <= go && !i_abort;
    end
  end

  always_ff @(posedge i_clk) begin
    op_first_r <= first_r;
    op_last_r  <= operand_last;
    op_int4_r  <= layer.int4;
    op_mode_r  <= cur_r.tag.mode;
    op_act_r   <= act_byte;
    op_wgt_r   <= wgt_byte;
  end

  // Route copies by mode. Self-test patterns are to enter between this router and the chain lanes.
  chw_feed_route #(
      .N(N)
  ) u_route (
      .i_valid(op_valid_r),
      .i_first(op_first_r),
      .i_last (op_last_r),
      .i_int4 (op_int4_r),
      .i_mode (op_mode_r),
      .i_act  (op_act_r),
      .i_wgt  (op_wgt_r),
      .o_act  (chain_act_in),
      .o_wgt  (chain_wgt_in)
  );

  // Chain lanes, one register line each
  for (genvar i = 0; i < N; i++) begin : g_chain_row
    for (genvar p = 0; p < CHAIN_PAR; p++) begin : g_chain_par
      chw_feed_chain #(
          .WIDTH($bits(act_chain_t)),
          .DELAY(i / 2)
      ) u_act_chain (
          .i_clk         (i_clk),
          .i_rst_n       (i_rst_n),
          .i_flush       (i_flush),
          .i_lane        (chain_act_in[i][p]),
          .o_lane        (chain_act_out[i][p]),
          .o_parity_error(act_parity_error[i][p])
      );

      chw_feed_chain #(
          .WIDTH($bits(pbyte_t)),
          .DELAY(i / 2)
      ) u_wgt_chain (
          .i_clk         (i_clk),
          .i_rst_n       (i_rst_n),
          .i_flush       (i_flush),
          .i_lane        (chain_wgt_in[i][p]),
          .o_lane        (chain_wgt_out[i][p]),
          .o_parity_error(wgt_parity_error[i][p])
      );

      assign o_act[i][p].ctrl = chain_act_out[i][p].ctrl;
      assign o_act[i][p].data = chain_act_out[i][p].operand.data;
      assign o_wgt[i][p]      = chain_wgt_out[i][p].data;
    end
  end

  // Tag return
  assign tag_push = go && operand_last && !i_abort;

  chw_feed_tag #(
      .N(N)
  ) u_tag (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_flush           (i_flush),
      .i_operand_valid   (op_valid_r),
      .i_operand_last    (op_last_r),
      .i_push            (tag_push),
      .i_push_tag        (cur_r.tag),
      .i_act_parity_error(act_parity_error),
      .i_wgt_parity_error(wgt_parity_error),
      .i_map_corrected   (i_map_corrected),
      .o_tag_valid       (o_tag_valid),
      .o_tag             (o_tag),
      .o_idle            (tag_idle)
  );

  // Collect the contexts of this cycle's poisoned reads
  always_comb begin
    poison_found = '0;
    for (int p = 0; p < READ_LANES; p++) begin
      if (act_port_poison[p]) begin
        poison_found[act_port_poison_ctx[p]] = 1'b1;
      end
      if (wgt_port_poison[p]) begin
        poison_found[wgt_port_poison_ctx[p]] = 1'b1;
      end
    end
  end

  // Hold poison and its contexts until the layer is aborted
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      poison_r     <= 1'b0;
      poison_ctx_r <= '0;
    end else if (poison_found != '0) begin
      poison_r     <= 1'b1;
      poison_ctx_r <= poison_ctx_r | poison_found;
    end
  end

  assign o_poison = poison_r;
  assign o_poison_ctx = poison_ctx_r;

  // Report idle once no tile or operand is left
  assign idle_now = !cur_valid_r && !queue_valid && (&act_idle) && (&wgt_idle)
                  && (&act_port_idle) && (&wgt_port_idle) && !op_valid_r && tag_idle;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_r <= 1'b1;
    end else begin
      idle_r <= idle_now && !accept;
    end
  end

  // Chain empty is the same condition as idle, read by the mode state machine in DRAIN
  assign o_idle        = idle_r;
  assign o_chain_empty = idle_r;

`ifndef SYNTHESIS
  a_accept_layer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> layer_ready[i_tile.tag.ctx]);
  a_release_whole_tile :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $fell(i_release) |-> !cur_valid_r);
  a_accept_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept |-> (queue_push_ready && all_next_free));
  a_bubble_all_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !op_valid_r |-> (chain_act_in == '0 && chain_wgt_in == '0));
  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(queue_count) <= TILE_QUEUE);
  a_one_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(queue_count) <= 1);
  a_ops_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tile_end |-> ops_left_r == '0);
  a_last_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tile_end |=> !tile_end [* MIN_TILE - 1]);
  a_empty_after_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && accept |=> !o_chain_empty);
`endif

endmodule
