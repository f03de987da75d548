// Depthwise fetch and line buffer fill

module chw_dw_fetch
  import chw_pkg::*;
  import chw_dw_pkg::*;
#(
    parameter int N = ARRAY_DIM
) (
    input logic i_clk,
    input logic i_rst_n,

    // Layer control
    input  layer_cfg_t i_cfg,
    input  logic       i_start,
    input  ctx_t       i_start_ctx,
    input  logic       i_abort,
    input  logic       i_flush,
    input  logic       i_drop,
    output logic       o_empty,
    output logic       o_idle,
    output logic       o_poison,
    output logic [LAYER_CTXS-1:0] o_poison_ctx,

    // Tiles from the sequencer
    input  logic     i_tile_valid,
    input  dw_tile_t i_tile,
    output logic     o_tile_ready,

    // Fetched tiles to the stream
    output logic      o_entry_valid,
    output dw_entry_t o_entry,
    output logic [DW_QUEUE_W-1:0] o_queued,
    input  logic      i_entry_pop,
    input  logic [DW_SLOTS-1:0] i_stream_slots,
    input  logic [1:0]          i_stream_pass,

    // Line buffer write port, its address, slot and data one cycle ahead of the enable, and the
    // stream's reads that reach the RAM next cycle
    output logic [1:0]                        o_lb_we,
    output logic [DW_LB_ADDR_W-1:0]           o_lb_waddr,
    output logic [DW_SLOT_W-1:0]              o_lb_wslot,
    output logic [N*8-1:0]                    o_lb_wdata,
    input  logic [1:0]                        i_next_re,
    input  logic [1:0][DW_LB_ADDR_W-1:0]      i_next_raddr,

    // Weights of the tile's channels
    output logic [N-1:0][71:0] o_wgt,

    // Scratchpad lanes
    output logic      [SPAD_DW_LANES-1:0] o_req_valid,
    output spad_req_t [SPAD_DW_LANES-1:0] o_req,
    input  logic      [SPAD_DW_LANES-1:0] i_req_ready,
    input  logic      [SPAD_DW_LANES-1:0] i_rsp_valid,
    input  spad_rsp_t [SPAD_DW_LANES-1:0] i_rsp
);

  localparam int LANES = SPAD_DW_LANES;
  localparam int ADDR_W = SPAD_BYTE_ADDR_W;
  localparam int QUEUE = DW_QUEUE;
  localparam int INFO_DEPTH = DW_OUTSTANDING + 4;
  localparam int OUT_W = $clog2(DW_OUTSTANDING + 1);
  localparam int PEND_W = 5;
  localparam int PAIR_W = $clog2(N / 2);
  localparam int RSP_W = 1 + SPAD_DATA_W;

  typedef enum logic [1:0] {
    BEAT_ACT = 2'd0,
    BEAT_WGT = 2'd1,
    BEAT_END = 2'd2
  } beat_kind_e;

  typedef enum logic [1:0] {
    FETCH_IDLE = 2'd0,
    FETCH_WGT  = 2'd1,
    FETCH_ACT  = 2'd2,
    FETCH_END  = 2'd3
  } fetch_state_e;

  // Scratchpad beat on its way back
  typedef struct packed {
    beat_kind_e           kind;
    logic [LANES-1:0]     lanes;
    logic [DW_COL_W-1:0]  col;
    logic [DW_SLOT_W-1:0] slot;
    mode_e                mode;
    logic [2:0]           words;
    logic [PAIR_W-1:0]    pair;
    ctx_t                 ctx;
  } beat_t;

  // Accept plan of the offered tile
  typedef struct packed {
    logic                       cont;
    logic                       warm;
    logic [2:0]                 row_in;
    logic [2:0]                 fetch_rows;
    logic signed [DW_POS_W-1:0] span_end;
    logic [DW_COL_W-1:0]        col_first;
    logic [DW_COL_W-1:0]        col_last;
    logic [1:0]                 col_offset;
    logic                       has_beats;
    logic [DW_SLOTS-1:0]        read_slots;
    logic [DW_SLOTS-1:0]        write_slots;
    logic [1:0]                 new_pass;
    logic                       need_wgt;
    logic [2:0]                 words;
    logic                       pass_ok;
  } plan_t;

  // Layer constants of each context, and those of the arriving tile
  logic signed [  DW_POS_W-1:0] in_h_r       [LAYER_CTXS];
  logic signed [  DW_POS_W-1:0] in_w_r       [LAYER_CTXS];
  logic        [LAYER_CTXS-1:0] stride2_r;
  logic        [    ADDR_W-1:0] pitch_r      [LAYER_CTXS];
  logic        [    ADDR_W-1:0] pitch3_r     [LAYER_CTXS];
  logic        [    ADDR_W-1:0] row_pitch_r  [LAYER_CTXS];
  logic        [    ADDR_W-1:0] wgt_pitch2_r [LAYER_CTXS];
  ctx_t                         tile_ctx;
  logic                         tile_stride2;

  // Accept decision
  logic                       same_block;
  logic                       cont;
  logic                       warm;
  logic        [         2:0] row_in;
  logic        [         2:0] fetch_rows;
  logic signed [DW_POS_W-1:0] span_end;
  logic signed [DW_POS_W-1:0] col_first;
  logic signed [DW_POS_W-1:0] col_last;
  logic        [         1:0] col_offset;
  logic                       has_beats;
  logic        [DW_SLOTS-1:0] read_slots;
  logic        [DW_SLOTS-1:0] write_slots;
  logic        [         1:0] new_pass;
  logic                       conflict;
  logic                       need_wgt;
  logic        [         2:0] words;
  plan_t                      plan;
  plan_t                      plan_r;
  logic                       plan_ok_r;
  logic                       accept;

  // Previous tile and line buffer state
  logic                       prev_valid_r;
  ctx_t                       prev_ctx_r;
  logic        [    CH_W-1:0] prev_base_r;
  mode_e                      prev_mode_r;
  logic        [   DIM_W-1:0] prev_oy_r;
  logic        [   DIM_W-1:0] prev_ox_end_r;
  logic                       prev_row_end_r;
  logic signed [DW_POS_W-1:0] prev_span_end_r;
  logic        [         2:0] pass_rows_r;
  logic        [         1:0] pass_r;
  logic                       pass_ok_r;
  logic                       pass_ok;
  logic                       lb_ok_r;
  ctx_t                       lb_ctx_r;
  logic        [    CH_W-1:0] lb_base_r;
  mode_e                      lb_mode_r;
  logic signed [DW_POS_W-1:0] lb_y0_r;
  logic                       wgt_ok_r;
  ctx_t                       wgt_ctx_r;
  logic        [    CH_W-1:0] wgt_base_r;
  logic        [         5:0] wgt_channels_r;

  // Tile queue
  dw_entry_t                  queue_r      [QUEUE];
  logic        [         1:0] queue_count_r;
  logic        [         1:0] ready_count_r;

  // Beat generator
  fetch_state_e               state_r;
  logic                       beat_ok;
  logic                       beat_push;
  beat_t                      beat;
  logic        [LANES-1:0]    beat_lanes;
  logic        [LANES-1:0][SPAD_WORD_ADDR_W-1:0] beat_addr;
  mode_e                      f_mode_r;
  ctx_t                       f_ctx_r;
  logic        [         2:0] f_words_r;
  logic        [  ADDR_W-1:0] f_wgt_addr_r;
  logic        [  PAIR_W-1:0] f_pair_r;
  logic        [  PAIR_W-1:0] f_pair_last_r;
  logic                       f_pair_odd_r;
  logic                       f_has_act_r;
  logic        [  ADDR_W-1:0] f_col_addr_r;
  logic        [  ADDR_W-1:0] f_pitch_r;
  logic        [  ADDR_W-1:0] f_row_pitch_r;
  logic        [  ADDR_W-1:0] f_wgt_pitch2_r;
  logic        [DW_COL_W-1:0] f_col_r;
  logic        [DW_COL_W-1:0] f_col_last_r;
  logic        [         1:0] f_row_r;
  logic        [         2:0] f_rows_r;
  logic        [DW_SLOT_W-1:0] f_slot0_r;
  logic        [         1:0] f_row_first;
  logic        [         1:0] f_row_next;
  logic                       f_row_more;
  logic        [  ADDR_W-1:0] f_row_addr;
  logic        [   OUT_W-1:0] outstanding_r;

  // Lane request and response buffers
  logic        [LANES-1:0]    req_push_ready;
  logic        [LANES-1:0]    rsp_valid;
  logic        [LANES-1:0][RSP_W-1:0] rsp_data;
  logic        [LANES-1:0]    rsp_push;
  logic        [LANES-1:0]    rsp_pop;
  logic        [PEND_W-1:0]   pending_r    [LANES];
  logic        [PEND_W-1:0]   discard_r    [LANES];
  logic                       clear;
  logic        [$clog2(INFO_DEPTH+1)-1:0] info_count;
  logic        [LANES-1:0][1:0] req_count;
  logic        [LANES-1:0][$clog2(DW_OUTSTANDING+1)-1:0] rsp_count;
  logic        [LANES-1:0]    rsp_room;

  // Beat-info queue and its head register
  logic                       info_push_ready;
  logic                       queue_valid;
  beat_t                      queue_head;
  logic                       queue_pop;
  logic                       info_valid_r;
  beat_t                      info_r;

  // Consumer
  logic                       info_valid;
  beat_t                      info;
  logic                       info_pop;
  logic                       lanes_ready;
  logic                       write_clash;
  logic        [N-1:0][7:0]   route;
  logic        [1:0]          lb_we_r;
  logic        [N-1:0][71:0]  wgt_r;
  logic                       poison_r;
  logic        [LAYER_CTXS-1:0] poison_ctx_r;
  logic                       poison_found;

  // Return the input row mask of a tile
  function automatic logic [2:0] rows_inside(input logic signed [DW_POS_W-1:0] y0,
                                             input logic signed [DW_POS_W-1:0] in_h);
    logic [2:0] rows;
    for (int r = 0; r < 3; r++) begin
      rows[r] = (y0 + DW_POS_W'(r) >= 0) && (y0 + DW_POS_W'(r) < in_h);
    end
    return rows;
  endfunction

  // Return the line buffer slots of the rows in a mask
  function automatic logic [DW_SLOTS-1:0] row_slots(input logic [DW_SLOT_W-1:0] y0,
                                                    input logic [2:0] rows);
    logic [DW_SLOTS-1:0] slots;
    logic [DW_SLOT_W-1:0] slot;
    slots = '0;
    for (int r = 0; r < 3; r++) begin
      slot = y0 + DW_SLOT_W'(r);
      if (rows[r]) begin
        slots[slot] = 1'b1;
      end
    end
    return slots;
  endfunction

  // Drop the tiles not streamed on abort, on a cancel, rewind or restart
  assign clear = i_abort || i_drop;

  // Capture layer constants at start
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      in_h_r[i_start_ctx]       <= DW_POS_W'(i_cfg.in_h);
      in_w_r[i_start_ctx]       <= DW_POS_W'(i_cfg.in_w);
      stride2_r[i_start_ctx]    <= i_cfg.stride2;
      pitch_r[i_start_ctx]      <= ADDR_W'(i_cfg.in_pitch);
      pitch3_r[i_start_ctx]     <= ADDR_W'(i_cfg.in_pitch) + ADDR_W'({i_cfg.in_pitch, 1'b0});
      row_pitch_r[i_start_ctx]  <= i_cfg.in_row_pitch;
      wgt_pitch2_r[i_start_ctx] <= i_cfg.wgt_pitch << 1;
    end
  end

  assign tile_ctx     = i_tile.tag.ctx;
  assign tile_stride2 = stride2_r[tile_ctx];

  // Decide how a tile is fetched
  always_comb begin
    same_block = prev_valid_r && (tile_ctx == prev_ctx_r) && (i_tile.tag.band_base == prev_base_r)
        && (i_tile.tag.mode == prev_mode_r);
    cont = same_block && !i_tile.cold && !prev_row_end_r && (i_tile.tag.pos.oy == prev_oy_r)
        && (i_tile.tag.pos.ox == prev_ox_end_r);
    warm = !i_tile.cold && (i_tile.tag.pos.ox == '0) && lb_ok_r && (tile_ctx == lb_ctx_r)
        && (i_tile.tag.band_base == lb_base_r) && (i_tile.tag.mode == lb_mode_r)
        && (i_tile.y0 == lb_y0_r + (tile_stride2 ? DW_POS_W'(2) : DW_POS_W'(1)));
    row_in = rows_inside(i_tile.y0, in_h_r[tile_ctx]);
    if (cont) begin
      fetch_rows = pass_rows_r;
    end else if (warm) begin
      fetch_rows = (tile_stride2 ? 3'b110 : 3'b100) & row_in;
    end else begin
      fetch_rows = row_in;
    end
    span_end = i_tile.xs + (DW_POS_W'(i_tile.tag.pixels - 1'b1) << tile_stride2) + DW_POS_W'(2);
    if (cont) begin
      col_first = prev_span_end_r + 1'b1;
    end else if (i_tile.xs < 0) begin
      col_first = '0;
    end else begin
      col_first = i_tile.xs;
    end
    col_last   = (span_end < in_w_r[tile_ctx]) ? span_end : in_w_r[tile_ctx] - 1'b1;
    col_offset = 2'(col_first - i_tile.xs);
    has_beats  = (col_first <= col_last) && (fetch_rows != '0);
    read_slots = row_slots(DW_SLOT_W'(i_tile.y0), row_in);
    write_slots = has_beats ? row_slots(DW_SLOT_W'(i_tile.y0), fetch_rows) : '0;
    new_pass   = cont ? pass_r : pass_r + 1'b1;
    need_wgt = !wgt_ok_r || (wgt_ctx_r != tile_ctx) || (wgt_base_r != i_tile.tag.band_base)
        || (wgt_channels_r != i_tile.tag.channels);
    words = 3'((i_tile.tag.channels + 6'd7) >> 3);
    pass_ok = cont ? pass_ok_r : (i_tile.tag.pos.ox == '0);

    plan.cont        = cont;
    plan.warm        = warm;
    plan.row_in      = row_in;
    plan.fetch_rows  = fetch_rows;
    plan.span_end    = span_end;
    plan.col_first   = DW_COL_W'(col_first);
    plan.col_last    = DW_COL_W'(col_last);
    plan.col_offset  = col_offset;
    plan.has_beats   = has_beats;
    plan.read_slots  = read_slots;
    plan.write_slots = write_slots;
    plan.new_pass    = new_pass;
    plan.need_wgt    = need_wgt;
    plan.words       = words;
    plan.pass_ok     = pass_ok;
  end

  // Register the plan one cycle ahead of the accept, so that the sequencer's credit take and layer
  // control's records do not wait for the span arithmetic. The plan holds where the sequencer kept
  // its tile for a cycle, which its settle cycles after a load ensure, and where nothing that the
  // plan reads changed. Ready waits one cycle after an accept, clear, flush or start.
  always_ff @(posedge i_clk) begin
    plan_r <= plan;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      plan_ok_r <= 1'b0;
    end else begin
      plan_ok_r <= !(accept || clear || i_flush || i_start);
    end
  end

  // Check the planned writes against the slots still to be read
  always_comb begin
    conflict = ((i_stream_slots & plan_r.write_slots) != '0) && (i_stream_pass != plan_r.new_pass);
    for (int q = 0; q < QUEUE; q++) begin
      if ((2'(q) < queue_count_r) && ((queue_r[q].read_slots & plan_r.write_slots) != '0)
          && (queue_r[q].pass != plan_r.new_pass)) begin
        conflict = 1'b1;
      end
    end
  end

  // Stage new weights only with an empty queue. The streaming tile loaded its weights one cycle
  // after it left the queue, long before the first weight of the next tile can return.
  // Ready leaves out the clear of this cycle, which the engine applies to it on its own side, so
  // that no path runs from the abort and drop inputs through this block and back out.
  assign o_tile_ready = plan_ok_r && (state_r == FETCH_IDLE) && (queue_count_r != 2'(QUEUE))
      && !conflict && (!plan_r.need_wgt || (queue_count_r == '0));
  assign accept = i_tile_valid && o_tile_ready && !clear;

  // Track the previous tile, the line buffer rows and the staged weights, and trust none of them
  // for the first tile of a new layer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear || i_flush || i_start) begin
      prev_valid_r <= 1'b0;
      lb_ok_r      <= 1'b0;
      wgt_ok_r     <= 1'b0;
      pass_ok_r    <= 1'b0;
    end else if (accept) begin
      prev_valid_r <= 1'b1;
      pass_ok_r    <= plan_r.pass_ok;
      wgt_ok_r     <= 1'b1;
      if (i_tile.row_end && plan_r.pass_ok) begin
        lb_ok_r <= 1'b1;
      end else if (!(plan_r.cont || plan_r.warm)) begin
        lb_ok_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_r <= '0;
    end else if (accept) begin
      pass_r <= plan_r.new_pass;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      prev_ctx_r      <= tile_ctx;
      prev_base_r     <= i_tile.tag.band_base;
      prev_mode_r     <= i_tile.tag.mode;
      prev_oy_r       <= i_tile.tag.pos.oy;
      prev_ox_end_r   <= i_tile.tag.pos.ox + DIM_W'(i_tile.tag.pixels);
      prev_row_end_r  <= i_tile.row_end;
      prev_span_end_r <= plan_r.span_end;
      pass_rows_r     <= plan_r.fetch_rows;
      wgt_ctx_r       <= tile_ctx;
      wgt_base_r      <= i_tile.tag.band_base;
      wgt_channels_r  <= i_tile.tag.channels;
      if (i_tile.row_end && plan_r.pass_ok) begin
        lb_ctx_r  <= tile_ctx;
        lb_base_r <= i_tile.tag.band_base;
        lb_mode_r <= i_tile.tag.mode;
        lb_y0_r   <= i_tile.y0;
      end
    end
  end

  // Queue of tiles for the stream
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      queue_count_r <= '0;
      ready_count_r <= '0;
    end else begin
      queue_count_r <= queue_count_r + 2'(accept) - 2'(i_entry_pop);
      ready_count_r <= ready_count_r + 2'(info_pop && (info.kind == BEAT_END)) - 2'(i_entry_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_entry_pop) begin
      queue_r[0] <= queue_r[1];
    end
    if (accept) begin
      if (queue_count_r == 2'd0 || (queue_count_r == 2'd1 && i_entry_pop)) begin
        queue_r[0].tag        <= i_tile.tag;
        queue_r[0].y0         <= i_tile.y0;
        queue_r[0].xs         <= i_tile.xs;
        queue_r[0].row_in     <= plan_r.row_in;
        queue_r[0].read_slots <= plan_r.read_slots;
        queue_r[0].pass       <= plan_r.new_pass;
        queue_r[0].cont       <= plan_r.cont;
      end else begin
        queue_r[1].tag        <= i_tile.tag;
        queue_r[1].y0         <= i_tile.y0;
        queue_r[1].xs         <= i_tile.xs;
        queue_r[1].row_in     <= plan_r.row_in;
        queue_r[1].read_slots <= plan_r.read_slots;
        queue_r[1].pass       <= plan_r.new_pass;
        queue_r[1].cont       <= plan_r.cont;
      end
    end
  end

  assign o_entry_valid = (queue_count_r != '0) && (ready_count_r != '0);
  assign o_entry       = queue_r[0];
  assign o_queued      = queue_count_r;

  // Walk the rows of one column
  always_comb begin
    f_row_first = f_rows_r[0] ? 2'd0 : (f_rows_r[1] ? 2'd1 : 2'd2);
    f_row_more  = 1'b0;
    f_row_next  = f_row_r;
    if (f_row_r == 2'd0 && f_rows_r[1]) begin
      f_row_more = 1'b1;
      f_row_next = 2'd1;
    end else if (f_row_r != 2'd2 && f_rows_r[2]) begin
      f_row_more = 1'b1;
      f_row_next = 2'd2;
    end
    case (f_row_r)
      2'd0:    f_row_addr = f_col_addr_r;
      2'd1:    f_row_addr = f_col_addr_r + f_row_pitch_r;
      default: f_row_addr = f_col_addr_r + (f_row_pitch_r << 1);
    endcase
  end

  // Form the beat of this cycle
  always_comb begin
    beat       = '0;
    beat.mode  = f_mode_r;
    beat.words = f_words_r;
    beat.col   = f_col_r;
    beat.slot  = f_slot0_r + f_row_r;
    beat.pair  = f_pair_r;
    beat.ctx   = f_ctx_r;
    beat_lanes = '0;
    beat_addr  = '0;
    case (state_r)
      FETCH_WGT: begin
        beat.kind  = BEAT_WGT;
        beat_lanes = (f_pair_r == f_pair_last_r && f_pair_odd_r) ? 4'b0011 : 4'b1111;
        beat_addr[0] = f_wgt_addr_r[ADDR_W-1:3];
        beat_addr[1] = f_wgt_addr_r[ADDR_W-1:3] + 1'b1;
        beat_addr[2] = f_wgt_addr_r[ADDR_W-1:3] + f_wgt_pitch2_r[ADDR_W-1:4];
        beat_addr[3] = f_wgt_addr_r[ADDR_W-1:3] + f_wgt_pitch2_r[ADDR_W-1:4] + 1'b1;
      end
      FETCH_ACT: begin
        beat.kind = BEAT_ACT;
        for (int w = 0; w < LANES; w++) begin
          beat_lanes[w] = (3'(w) < f_words_r);
          beat_addr[w]  = f_row_addr[ADDR_W-1:3] + SPAD_WORD_ADDR_W'(w);
        end
      end
      default: begin
        beat.kind = BEAT_END;
      end
    endcase
    beat.lanes = beat_lanes;
  end

  assign beat_ok = info_push_ready && ((state_r == FETCH_END)
      || ((&req_push_ready) && (outstanding_r != OUT_W'(DW_OUTSTANDING))));
  assign beat_push = (state_r != FETCH_IDLE) && beat_ok && !clear;

  // Step the generator through weights, columns and rows
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      state_r <= FETCH_IDLE;
    end else if (accept) begin
      if (plan_r.need_wgt) begin
        state_r <= FETCH_WGT;
      end else if (plan_r.has_beats) begin
        state_r <= FETCH_ACT;
      end else begin
        state_r <= FETCH_END;
      end
    end else if (beat_push) begin
      case (state_r)
        FETCH_WGT: begin
          if (f_pair_r == f_pair_last_r) begin
            state_r <= f_has_act_r ? FETCH_ACT : FETCH_END;
          end
        end
        FETCH_ACT: begin
          if (!f_row_more && f_col_r == f_col_last_r) begin
            state_r <= FETCH_END;
          end
        end
        default: begin
          state_r <= FETCH_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      f_mode_r      <= i_tile.tag.mode;
      f_ctx_r       <= tile_ctx;
      f_words_r     <= plan_r.words;
      f_wgt_addr_r  <= i_tile.wgt_addr;
      f_pair_r      <= '0;
      f_pair_last_r <= PAIR_W'((i_tile.tag.channels - 1'b1) >> 1);
      f_pair_odd_r  <= i_tile.tag.channels[0];
      f_has_act_r   <= plan_r.has_beats;
      f_col_r       <= plan_r.col_first;
      f_col_last_r  <= plan_r.col_last;
      f_rows_r      <= plan_r.fetch_rows;
      f_row_r       <= plan_r.fetch_rows[0] ? 2'd0 : (plan_r.fetch_rows[1] ? 2'd1 : 2'd2);
      f_slot0_r     <= DW_SLOT_W'(i_tile.y0);
      f_pitch_r      <= pitch_r[tile_ctx];
      f_row_pitch_r  <= row_pitch_r[tile_ctx];
      f_wgt_pitch2_r <= wgt_pitch2_r[tile_ctx];
      case (plan_r.col_offset)
        2'd0:    f_col_addr_r <= i_tile.act_addr;
        2'd1:    f_col_addr_r <= i_tile.act_addr + pitch_r[tile_ctx];
        2'd2:    f_col_addr_r <= i_tile.act_addr + (pitch_r[tile_ctx] << 1);
        default: f_col_addr_r <= i_tile.act_addr + pitch3_r[tile_ctx];
      endcase
    end else if (beat_push) begin
      if (state_r == FETCH_WGT) begin
        f_pair_r     <= f_pair_r + 1'b1;
        f_wgt_addr_r <= f_wgt_addr_r + f_wgt_pitch2_r;
      end
      if (state_r == FETCH_ACT) begin
        if (f_row_more) begin
          f_row_r <= f_row_next;
        end else begin
          f_row_r      <= f_row_first;
          f_col_r      <= f_col_r + 1'b1;
          f_col_addr_r <= f_col_addr_r + f_pitch_r;
        end
      end
    end
  end

  // Count beats whose words are not yet consumed
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      outstanding_r <= '0;
    end else begin
      outstanding_r <= outstanding_r + OUT_W'(beat_push && (state_r != FETCH_END))
          - OUT_W'(info_pop && (info.kind != BEAT_END));
    end
  end

  // Beat order for the consumer
  chw_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(INFO_DEPTH)
  ) u_info (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (clear),
      .i_push_valid(beat_push),
      .o_push_ready(info_push_ready),
      .i_push_data (beat),
      .o_pop_valid (queue_valid),
      .i_pop_ready (queue_pop),
      .o_pop_data  (queue_head),
      .o_count     (info_count)
  );

  // Keep the head beat in a register, so that the pop decision starts at flops
  assign queue_pop = queue_valid && (!info_valid_r || info_pop) && !clear;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      info_valid_r <= 1'b0;
    end else if (queue_pop) begin
      info_valid_r <= 1'b1;
    end else if (info_pop) begin
      info_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (queue_pop) begin
      info_r <= queue_head;
    end
  end

  assign info_valid = info_valid_r;
  assign info       = info_r;

  // Request and response buffers per scratchpad lane
  for (genvar l = 0; l < LANES; l++) begin : g_port
    spad_req_t req;

    always_comb begin
      req       = '0;
      req.write = 1'b0;
      req.addr  = beat_addr[l];
      req.mask  = 8'hFF;
    end

    // Requests already queued go out after a clear, and their data is dropped
    chw_fifo #(
        .WIDTH($bits(spad_req_t)),
        .DEPTH(2)
    ) u_req (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_flush     (1'b0),
        .i_push_valid(beat_push && beat_lanes[l]),
        .o_push_ready(req_push_ready[l]),
        .i_push_data (req),
        .o_pop_valid (o_req_valid[l]),
        .i_pop_ready (i_req_ready[l]),
        .o_pop_data  (o_req[l]),
        .o_count     (req_count[l])
    );

    assign rsp_push[l] = i_rsp_valid[l] && (discard_r[l] == '0);

    chw_fifo #(
        .WIDTH(RSP_W),
        .DEPTH(DW_OUTSTANDING)
    ) u_rsp (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_flush     (clear),
        .i_push_valid(rsp_push[l]),
        .o_push_ready(rsp_room[l]),
        .i_push_data ({i_rsp[l].poison, i_rsp[l].rdata}),
        .o_pop_valid (rsp_valid[l]),
        .i_pop_ready (rsp_pop[l]),
        .o_pop_data  (rsp_data[l]),
        .o_count     (rsp_count[l])
    );

    // Count reads in flight and drop those of a cleared layer
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pending_r[l] <= '0;
        discard_r[l] <= '0;
      end else begin
        pending_r[l] <= pending_r[l] + PEND_W'(beat_push && beat_lanes[l]) - PEND_W'(i_rsp_valid[l]);
        if (clear) begin
          discard_r[l] <= pending_r[l] - PEND_W'(i_rsp_valid[l]);
        end else if (i_rsp_valid[l] && discard_r[l] != '0) begin
          discard_r[l] <= discard_r[l] - 1'b1;
        end
      end
    end

    assign rsp_pop[l] = info_pop && info.lanes[l];
  end

  // Consume a beat once its words are all back
  assign lanes_ready = ((rsp_valid & info.lanes) == info.lanes);
  // Compare with the read that meets this write at the RAM, both one stage later
  assign write_clash = (info.kind == BEAT_ACT) && i_next_re[info.col[0]]
      && (i_next_raddr[info.col[0]] == info.col[DW_COL_W-1:1]);
  assign info_pop = info_valid && lanes_ready && !write_clash && !clear;

  // Route the pixel's words to the lanes of the mode
  always_comb begin
    for (int l = 0; l < N; l++) begin
      int  channel;
      logic idle;
      idle = 1'b0;
      case (info.mode)
        MODE_PERF: channel = l;
        MODE_DUAL: channel = l % (N / 2);
        default: begin
          channel = l % (N / 4);
          idle    = (l >= 3 * N / 4);
        end
      endcase
      route[l] = '0;
      if (!idle && 3'(channel / 8) < info.words) begin
        route[l] = rsp_data[channel/8][8*(channel%8)+:8];
      end
    end
  end

  // Write one row of one column into the line buffer. The line buffer registers the address, slot
  // and data of every cycle in front of its RAMs, and the enable is registered here.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lb_we_r <= '0;
    end else begin
      lb_we_r <= '0;
      if (info_pop && info.kind == BEAT_ACT) begin
        lb_we_r[info.col[0]] <= 1'b1;
      end
    end
  end

  assign o_lb_we    = lb_we_r;
  assign o_lb_waddr = info.col[DW_COL_W-1:1];
  assign o_lb_wslot = info.slot;
  assign o_lb_wdata = route;

  // Stage the weights of a channel pair
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wgt_r <= '0;
    end else if (info_pop && info.kind == BEAT_WGT) begin
      wgt_r[2*info.pair] <= {rsp_data[1][7:0], rsp_data[0][SPAD_DATA_W-1:0]};
      if (info.lanes[2]) begin
        wgt_r[2*info.pair+1] <= {rsp_data[3][7:0], rsp_data[2][SPAD_DATA_W-1:0]};
      end
    end
  end

  assign o_wgt = wgt_r;

  // Find a poisoned word in the beat being consumed
  always_comb begin
    poison_found = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      if (info_pop && info.lanes[l] && rsp_data[l][RSP_W-1]) begin
        poison_found = 1'b1;
      end
    end
  end

  // Hold poison and the context of its beat until the layer is aborted or dropped
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      poison_r     <= 1'b0;
      poison_ctx_r <= '0;
    end else if (poison_found) begin
      poison_r     <= 1'b1;
      poison_ctx_r <= poison_ctx_r | (LAYER_CTXS'(1) << info.ctx);
    end
  end

  assign o_poison     = poison_r;
  assign o_poison_ctx = poison_ctx_r;

  assign o_empty = (state_r == FETCH_IDLE) && (queue_count_r == '0) && !info_valid && !queue_valid
      && (outstanding_r == '0) && (lb_we_r == '0);

  always_comb begin
    o_idle = o_empty;
    for (int l = 0; l < LANES; l++) begin
      if (pending_r[l] != '0 || o_req_valid[l]) begin
        o_idle = 1'b0;
      end
    end
  end

  // Fields the fetch unit does not use
  logic unused;
  assign unused = ^{i_cfg, i_rsp[0].parity, i_rsp[1].parity, i_rsp[2].parity, i_rsp[3].parity,
                    f_row_addr[2:0], info_count, req_count, rsp_count, rsp_room};

  // Refuse any other size in every tool, synthesis included
  if (N != 4 * 8 || LANES != 4) begin : g_size_check
    $error(
        "chw_dw_fetch: built for N = 32 only, a build with N = %0d needs ENABLE_DEPTHWISE = 0", N
    );
  end

`ifndef SYNTHESIS
  // Every beat fits the response buffers
  a_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) outstanding_r <= OUT_W'(DW_OUTSTANDING));

  // A response never finds its buffer full
  for (genvar l = 0; l < LANES; l++) begin : g_rsp_check
    a_rsp_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsp_push[l] |-> rsp_room[l]);
  end

  // The stream takes only fetched tiles
  a_pop_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_entry_pop |-> o_entry_valid);

  // A write leaves no read of the same word behind it
  a_no_clash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    info_pop && info.kind == BEAT_ACT |-> !(i_next_re[info.col[0]]
        && i_next_raddr[info.col[0]] == info.col[DW_COL_W-1:1]));

  // The head beat stays until it is consumed
  a_head_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && info_valid_r && !info_pop && !clear |=> info_valid_r && $stable(info_r));

  // A tile is taken only on the plan of its own fields and of the state it meets
  a_plan_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> plan_r == plan);

  // Tiles fetched never outnumber tiles queued
  a_ready_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ready_count_r <= queue_count_r);
`endif

endmodule
