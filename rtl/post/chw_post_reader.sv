// Parameter, header and residual reader

module chw_post_reader
  import chw_pkg::*;
#(
    parameter int N = ARRAY_DIM,
    localparam int LANES = SPAD_POST_RD_LANES,
    localparam int RES_WORDS = (N + 7) / 8,
    localparam int ENTRY_W = (N > 1) ? $clog2(N) : 1,
    localparam int LEFT_W = $clog2(N / 2 + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,
    input logic i_start,

    // Layer constants
    input logic [SPAD_WORD_ADDR_W-1:0] i_param_word,
    input logic [            CH_W-1:0] i_c_out,

    // Residual header
    input  logic                        i_header_load,
    output logic                        o_header_valid,
    output logic [                31:0] o_res_mult,
    output logic [                 5:0] o_res_shift,
    output logic [                 7:0] o_res_zp,
    output logic [SPAD_BYTE_ADDR_W-1:0] o_res_base,
    output logic [                15:0] o_res_pitch,
    output logic [SPAD_BYTE_ADDR_W-1:0] o_res_row_pitch,

    // Parameter slots
    input  logic                      i_load,
    input  logic                      i_load_slot,
    input  logic [CH_W-1:0]           i_load_block,
    output logic                      o_load_busy,
    output logic [     1:0]           o_slot_valid,
    output logic [     1:0][CH_W-1:0] o_slot_block,
    input  logic                      i_bias_slot,
    output logic [   N-1:0][    31:0] o_bias,
    output logic [   N-1:0][    31:0] o_mult,
    input  logic                      i_shift_slot,
    output logic [   N-1:0][     5:0] o_shift,

    // Residual words
    input  logic                             i_res_push,
    input  logic [       RES_WORDS-1:0]      i_res_push_words,
    input  logic [SPAD_WORD_ADDR_W-1:0]      i_res_addr,
    output logic                             o_res_push_ready,
    input  logic                             i_res_pop,
    input  logic [       RES_WORDS-1:0]      i_res_pop_words,
    output logic                             o_res_pop_ready,
    output logic [       RES_WORDS-1:0]      o_res_room_nxt,
    output logic [       RES_WORDS-1:0]      o_res_data_nxt,
    input  logic [                 2:0]      i_res_lead,
    output logic [               N-1:0][7:0] o_res_bytes,

    // Scratchpad read lanes
    output logic      [LANES-1:0] o_rd_req_valid,
    output spad_req_t [LANES-1:0] o_rd_req,
    input  logic      [LANES-1:0] i_rd_req_ready,
    input  logic      [LANES-1:0] i_rd_rsp_valid,
    input  spad_rsp_t [LANES-1:0] i_rd_rsp,

    output logic o_busy,
    output logic o_poison
);

  localparam int PEND_DEPTH = 8;
  localparam int RES_Q_DEPTH = 4;
  localparam int RES_DATA_DEPTH = 12;
  localparam int RES_DATA_CNT_W = $clog2(RES_DATA_DEPTH + 1);
  localparam int RES_Q_CNT_W = $clog2(RES_Q_DEPTH + 1);
  localparam int PEND_CNT_W = $clog2(PEND_DEPTH + 1);
  localparam int OUTSTANDING_W = $clog2(N * 2 + 1);

  typedef enum logic [1:0] {
    KIND_HEADER = 2'd0,
    KIND_PARAM  = 2'd1,
    KIND_RES    = 2'd2
  } kind_e;

  typedef struct packed {
    logic [1:0]         gen;
    kind_e              kind;
    logic               slot;
    logic [ENTRY_W-1:0] entry;
    logic               word;
  } read_tag_t;

  localparam int TAG_W = $bits(read_tag_t);

  // Parameter storage, no reset needed
  logic      [                 1:0][               N-1:0][31:0] bias_r;
  logic      [                 1:0][               N-1:0][31:0] mult_r;
  logic      [                 1:0][               N-1:0][ 5:0] shift_r;

  // Slot and loader state
  logic      [                 1:0]                             slot_valid_r;
  logic      [                 1:0][            CH_W-1:0]       slot_block_r;
  logic                                                         loading_r;
  logic                                                         load_slot_r;
  logic      [           LANES-1:0][          LEFT_W-1:0]       load_left_r;
  logic      [           LANES-1:0][SPAD_WORD_ADDR_W-1:0]       load_addr_r;
  logic      [           LANES-1:0][         ENTRY_W-1:0]       load_entry_r;
  logic      [           LANES-1:0]                             load_word_r;
  logic      [   OUTSTANDING_W-1:0]                             param_outstanding_r;

  // Header state
  logic      [           LANES-1:0]                             header_req_r;
  logic      [                 1:0]                             header_outstanding_r;
  logic                                                         header_valid_r;
  logic      [                31:0]                             res_mult_r;
  logic      [                 5:0]                             res_shift_r;
  logic      [                 7:0]                             res_zp_r;
  logic      [SPAD_BYTE_ADDR_W-1:0]                             res_base_r;
  logic      [                15:0]                             res_pitch_r;
  logic      [SPAD_BYTE_ADDR_W-1:0]                             res_row_pitch_r;

  // Lane state
  logic      [                 1:0]                             gen_r;
  logic      [           LANES-1:0]                             req_valid_r;
  spad_req_t [           LANES-1:0]                             req_r;
  read_tag_t [           LANES-1:0]                             req_tag_r;
  logic      [           LANES-1:0][  RES_DATA_CNT_W-1:0]       res_inflight_r;

  logic      [           LANES-1:0]                             lane_free;
  logic      [           LANES-1:0]                             take_header;
  logic      [           LANES-1:0]                             take_param;
  logic      [           LANES-1:0]                             take_res;
  logic      [           LANES-1:0]                             handshake;
  logic      [           LANES-1:0]                             pend_valid;
  read_tag_t [           LANES-1:0]                             pend_tag;
  logic      [           LANES-1:0]                             pend_push_ready;
  logic      [           LANES-1:0]                             rsp_live;
  logic      [           LANES-1:0]                             rsp_header;
  logic      [           LANES-1:0]                             rsp_param;
  logic      [           LANES-1:0]                             rsp_res;

  logic      [       RES_WORDS-1:0]                             resq_push;
  logic      [           LANES-1:0]                             resq_push_ready;
  logic      [           LANES-1:0]                             resq_valid;
  logic      [           LANES-1:0]                             resq_held;
  logic      [           LANES-1:0][SPAD_WORD_ADDR_W-1:0]       resq_addr;
  logic      [       RES_WORDS-1:0]                             resd_pop;
  logic      [           LANES-1:0]                             resd_push_ready;
  logic      [           LANES-1:0]                             resd_valid;
  logic      [       RES_WORDS-1:0][                63:0]       resd_data;
  logic      [           LANES-1:0][  RES_DATA_CNT_W-1:0]       resd_count;
  logic      [           LANES-1:0][     RES_Q_CNT_W-1:0]       resq_count;
  logic      [           LANES-1:0][  RES_DATA_CNT_W-1:0]       resd_count_nxt;
  logic      [           LANES-1:0][     RES_Q_CNT_W-1:0]       resq_count_nxt;
  logic      [           LANES-1:0][      PEND_CNT_W-1:0]       pend_count;

  // Entries of the block present in the layer
  logic      [            CH_W-1:0]                             block_entries;
  always_comb begin
    block_entries = i_c_out - i_load_block;
    if (block_entries > CH_W'(N)) begin
      block_entries = CH_W'(N);
    end
  end

  // Choose the next request of each lane: header, then parameters, then residuals
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      lane_free[l] = !req_valid_r[l] || i_rd_req_ready[l];
      take_header[l] = lane_free[l] && header_req_r[l];
      take_param[l] = lane_free[l] && !header_req_r[l] && (load_left_r[l] != '0);
      take_res[l]    = lane_free[l] && !header_req_r[l] && (load_left_r[l] == '0) && resq_valid[l] &&
                       (32'(resd_count[l]) + 32'(res_inflight_r[l]) < RES_DATA_DEPTH);
      handshake[l] = req_valid_r[l] && i_rd_req_ready[l];
    end
  end

  // Lane request registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        if (lane_free[l]) begin
          req_valid_r[l] <= take_header[l] || take_param[l] || take_res[l];
        end
      end
    end
  end

  logic [SPAD_WORD_ADDR_W-1:0] param_word_base;
  logic [SPAD_WORD_ADDR_W-1:0] header_word_base;
  assign header_word_base = i_param_word;
  assign param_word_base  = header_word_base + SPAD_WORD_ADDR_W'(PARAM_HEADER_BYTES / 8) +
                            SPAD_WORD_ADDR_W'({i_load_block, 1'b0});

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      if (lane_free[l]) begin
        req_r[l].write     <= 1'b0;
        req_r[l].mask      <= 8'hff;
        req_r[l].wdata     <= '0;
        req_tag_r[l].gen   <= gen_r;
        req_tag_r[l].slot  <= load_slot_r;
        req_tag_r[l].entry <= load_entry_r[l];
        req_tag_r[l].word  <= load_word_r[l];
        if (take_header[l]) begin
          req_r[l].addr     <= header_word_base + SPAD_WORD_ADDR_W'(l);
          req_tag_r[l].kind <= KIND_HEADER;
        end else if (take_param[l]) begin
          req_r[l].addr     <= load_addr_r[l];
          req_tag_r[l].kind <= KIND_PARAM;
        end else begin
          req_r[l].addr     <= resq_addr[l];
          req_tag_r[l].kind <= KIND_RES;
        end
      end
    end
  end

  // Parameter loader, whose slots are forgotten at each layer start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort || i_start) begin
      slot_valid_r        <= '0;
      loading_r           <= 1'b0;
      load_slot_r         <= 1'b0;
      load_left_r         <= '0;
      param_outstanding_r <= '0;
    end else begin
      param_outstanding_r <= param_outstanding_r + OUTSTANDING_W'($countones(
          take_param
      )) - OUTSTANDING_W'($countones(
          rsp_param
      ));
      for (int l = 0; l < LANES; l++) begin
        if (take_param[l]) begin
          load_left_r[l] <= load_left_r[l] - 1'b1;
        end
      end
      if (i_load) begin
        loading_r                 <= 1'b1;
        load_slot_r               <= i_load_slot;
        slot_valid_r[i_load_slot] <= 1'b0;
        for (int l = 0; l < LANES; l++) begin
          if (block_entries > CH_W'(l)) begin
            load_left_r[l] <=
                LEFT_W'(((block_entries - CH_W'(l) + CH_W'(LANES - 1)) >> $clog2(LANES)) << 1);
          end else begin
            load_left_r[l] <= '0;
          end
        end
      end else if (loading_r && (load_left_r == '0) && (param_outstanding_r == '0)) begin
        loading_r                 <= 1'b0;
        slot_valid_r[load_slot_r] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      slot_block_r[i_load_slot] <= i_load_block;
    end
  end

  // Step each lane through its entries, two words per entry
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      if (i_load) begin
        load_addr_r[l]  <= param_word_base + SPAD_WORD_ADDR_W'(2 * l);
        load_entry_r[l] <= ENTRY_W'(l);
        load_word_r[l]  <= 1'b0;
      end else if (take_param[l]) begin
        load_word_r[l] <= !load_word_r[l];
        if (load_word_r[l]) begin
          load_addr_r[l]  <= load_addr_r[l] + SPAD_WORD_ADDR_W'(2 * LANES - 1);
          load_entry_r[l] <= load_entry_r[l] + ENTRY_W'(LANES);
        end else begin
          load_addr_r[l] <= load_addr_r[l] + 1'b1;
        end
      end
    end
  end

  // Header requests on lanes 0 to 2
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      header_req_r         <= '0;
      header_outstanding_r <= '0;
      header_valid_r       <= 1'b0;
    end else begin
      header_outstanding_r <= header_outstanding_r + 2'($countones(
          take_header
      )) - 2'($countones(
          rsp_header
      ));
      for (int l = 0; l < LANES; l++) begin
        if (take_header[l]) begin
          header_req_r[l] <= 1'b0;
        end
      end
      if (i_header_load) begin
        header_req_r   <= LANES'(3'b111);
        header_valid_r <= 1'b0;
      end else if ((header_req_r == '0) && (header_outstanding_r == '0) && !header_valid_r &&
                   (rsp_header == '0)) begin
        header_valid_r <= 1'b1;
      end
    end
  end

  // Pending tags, one queue per lane
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    chw_fifo #(
        .WIDTH(TAG_W),
        .DEPTH(PEND_DEPTH)
    ) u_pending (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_flush     (1'b0),
        .i_push_valid(handshake[l]),
        .o_push_ready(pend_push_ready[l]),
        .i_push_data (req_tag_r[l]),
        .o_pop_valid (pend_valid[l]),
        .i_pop_ready (i_rd_rsp_valid[l]),
        .o_pop_data  (pend_tag[l]),
        .o_count     (pend_count[l])
    );

    // Residual queues exist only on the lanes that carry band words
    if (l < RES_WORDS) begin : g_res
      assign resq_push[l%RES_WORDS] = i_res_push && i_res_push_words[l%RES_WORDS];
      assign resd_pop[l%RES_WORDS]  = i_res_pop && i_res_pop_words[l%RES_WORDS];

      logic                        queue_valid;
      logic [SPAD_WORD_ADDR_W-1:0] queue_addr;
      logic [SPAD_WORD_ADDR_W-1:0] push_addr;
      logic                        queue_push;
      logic                        queue_pop;
      logic                        data_pop;

      // Let a pushed address pass an empty queue
      // The residual must be read within the lead of the pipeline, and a queue cycle on top of
      // the scratchpad's read latency would cost a stall at every start of a burst.
      assign push_addr     = i_res_addr + SPAD_WORD_ADDR_W'(l);
      assign resq_valid[l] = queue_valid || resq_push[l%RES_WORDS];
      assign resq_held[l]  = queue_valid;
      assign resq_addr[l]  = queue_valid ? queue_addr : push_addr;
      assign queue_push    = resq_push[l%RES_WORDS] && !(take_res[l] && !queue_valid);
      assign queue_pop     = take_res[l] && queue_valid;
      assign data_pop      = resd_pop[l%RES_WORDS] && resd_valid[l];

      chw_fifo #(
          .WIDTH(SPAD_WORD_ADDR_W),
          .DEPTH(RES_Q_DEPTH)
      ) u_res_queue (
          .i_clk       (i_clk),
          .i_rst_n     (i_rst_n),
          .i_flush     (i_abort),
          .i_push_valid(queue_push),
          .o_push_ready(resq_push_ready[l]),
          .i_push_data (push_addr),
          .o_pop_valid (queue_valid),
          .i_pop_ready (queue_pop),
          .o_pop_data  (queue_addr),
          .o_count     (resq_count[l])
      );

      // Give the residual bytes from a register, since they cross the die to every lane
      chw_fifo #(
          .WIDTH          (64),
          .DEPTH          (RES_DATA_DEPTH),
          .REGISTERED_HEAD(1'b1)
      ) u_res_data (
          .i_clk       (i_clk),
          .i_rst_n     (i_rst_n),
          .i_flush     (i_abort),
          .i_push_valid(rsp_res[l]),
          .o_push_ready(resd_push_ready[l]),
          .i_push_data (i_rd_rsp[l].rdata),
          .o_pop_valid (resd_valid[l]),
          .i_pop_ready (resd_pop[l%RES_WORDS]),
          .o_pop_data  (resd_data[l%RES_WORDS]),
          .o_count     (resd_count[l])
      );

      // Give the pipeline's hold each queue's state in the next cycle. An abort empties the
      // queues and clears the hold on its own.
      assign resq_count_nxt[l] = resq_count[l] + RES_Q_CNT_W'(queue_push && resq_push_ready[l])
                               - RES_Q_CNT_W'(queue_pop);
      assign resd_count_nxt[l] = resd_count[l] + RES_DATA_CNT_W'(rsp_res[l] && resd_push_ready[l])
                               - RES_DATA_CNT_W'(data_pop);
      assign o_res_room_nxt[l%RES_WORDS] = (resq_count_nxt[l] != RES_Q_CNT_W'(RES_Q_DEPTH));
      assign o_res_data_nxt[l%RES_WORDS] = (resd_count_nxt[l] != '0);
    end else begin : g_no_res
      assign resq_push_ready[l] = 1'b1;
      assign resq_valid[l]      = 1'b0;
      assign resq_held[l]       = 1'b0;
      assign resq_addr[l]       = '0;
      assign resq_count[l]      = '0;
      assign resq_count_nxt[l]  = '0;
      assign resd_push_ready[l] = 1'b1;
      assign resd_valid[l]      = 1'b0;
      assign resd_count[l]      = '0;
      assign resd_count_nxt[l]  = '0;
    end

  end

  // Classify responses, dropping those of an aborted layer
  // A response in the abort cycle still carries the current generation, so the abort itself drops
  // it too. Its poison would otherwise be flagged after the abort and outlive the job.
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      rsp_live[l]   = i_rd_rsp_valid[l] && (pend_tag[l].gen == gen_r) && !i_abort;
      rsp_header[l] = rsp_live[l] && (pend_tag[l].kind == KIND_HEADER);
      rsp_param[l]  = rsp_live[l] && (pend_tag[l].kind == KIND_PARAM);
      rsp_res[l]    = rsp_live[l] && (pend_tag[l].kind == KIND_RES);
    end
  end

  // Count residual reads in flight per lane
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      res_inflight_r <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        res_inflight_r[l] <= res_inflight_r[l] + RES_DATA_CNT_W'(take_res[l]) -
                             RES_DATA_CNT_W'(rsp_res[l]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      gen_r <= (!i_rst_n) ? 2'd0 : gen_r + 2'd1;
    end
  end

  // Store header and parameter words, with the residual base and pitches cleared to whole words
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      if (rsp_header[l]) begin
        case (l)
          0: begin
            res_mult_r  <= i_rd_rsp[l].rdata[31:0];
            res_shift_r <= i_rd_rsp[l].rdata[37:32];
            res_zp_r    <= i_rd_rsp[l].rdata[47:40];
          end
          1: begin
            res_base_r  <= {i_rd_rsp[l].rdata[SPAD_BYTE_ADDR_W-1:3], 3'b000};
            res_pitch_r <= {i_rd_rsp[l].rdata[47:35], 3'b000};
          end
          default: begin
            res_row_pitch_r <= {i_rd_rsp[l].rdata[SPAD_BYTE_ADDR_W-1:3], 3'b000};
          end
        endcase
      end
      if (rsp_param[l]) begin
        if (!pend_tag[l].word) begin
          bias_r[pend_tag[l].slot][pend_tag[l].entry] <= i_rd_rsp[l].rdata[31:0];
          mult_r[pend_tag[l].slot][pend_tag[l].entry] <= i_rd_rsp[l].rdata[63:32];
        end else begin
          shift_r[pend_tag[l].slot][pend_tag[l].entry] <= i_rd_rsp[l].rdata[5:0];
        end
      end
    end
  end

  // Poisoned responses
  logic poison_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      poison_r <= 1'b0;
    end else begin
      poison_r <= 1'b0;
      for (int l = 0; l < LANES; l++) begin
        if (rsp_live[l] && i_rd_rsp[l].poison) begin
          poison_r <= 1'b1;
        end
      end
    end
  end

  // Residual handshakes toward the pipeline
  always_comb begin
    o_res_push_ready = 1'b1;
    o_res_pop_ready  = 1'b1;
    for (int w = 0; w < RES_WORDS; w++) begin
      if (i_res_push_words[w] && !resq_push_ready[w]) begin
        o_res_push_ready = 1'b0;
      end
      if (i_res_pop_words[w] && !resd_valid[w]) begin
        o_res_pop_ready = 1'b0;
      end
    end
  end

  // Pick each position's residual byte. Below 8 positions a band fills part of its word, and
  // i_res_lead gives the byte of its first position.
  if (N < 8) begin : g_res_lead
    always_comb begin
      for (int p = 0; p < N; p++) begin
        o_res_bytes[p] = resd_data[0][8*p+:8];
        for (int k = 1; k < 8 / N; k++) begin
          if (i_res_lead == 3'(k * N)) begin
            o_res_bytes[p] = resd_data[0][8*(k*N+p)+:8];
          end
        end
      end
    end
  end else begin : g_res_word
    logic unused_lead;
    assign unused_lead = ^i_res_lead;
    for (genvar p = 0; p < N; p++) begin : g_byte
      assign o_res_bytes[p] = resd_data[p/8][(p%8)*8+:8];
    end
  end

  for (genvar p = 0; p < N; p++) begin : g_pos
    assign o_bias[p]  = bias_r[i_bias_slot][p];
    assign o_mult[p]  = mult_r[i_bias_slot][p];
    assign o_shift[p] = shift_r[i_shift_slot][p];
  end

  // Outputs
  assign o_rd_req_valid = req_valid_r;
  assign o_rd_req = req_r;
  assign o_header_valid = header_valid_r;
  assign o_res_mult = res_mult_r;
  assign o_res_shift = res_shift_r;
  assign o_res_zp = res_zp_r;
  assign o_res_base = res_base_r;
  assign o_res_pitch = res_pitch_r;
  assign o_res_row_pitch = res_row_pitch_r;
  assign o_load_busy = loading_r;
  assign o_slot_valid = slot_valid_r;
  assign o_slot_block = slot_block_r;
  assign o_poison = poison_r;

  // Report busy from registers alone
  // An address pushed in this cycle is left out, because the pipeline pushes only from a valid
  // stage and is not idle then, and the path through the push crossed the die twice.
  assign o_busy          = (req_valid_r != '0) || (pend_valid != '0) || loading_r ||
                           (header_req_r != '0) || (resq_held != '0) || (resd_valid != '0);

`ifndef SYNTHESIS
  for (genvar l = 0; l < LANES; l++) begin : g_assert
    a_req_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_rd_req_valid[l] && !i_rd_req_ready[l] |=> o_rd_req_valid[l] && $stable(
        o_rd_req[l]
    ));
    a_rsp_expected :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_rsp_valid[l] |-> pend_valid[l]);
    a_pending_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) handshake[l] |-> pend_push_ready[l]);
    a_res_data_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(resd_count[l]) + 32'(res_inflight_r[l]) <= RES_DATA_DEPTH);
    a_res_data_push :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_res[l] |-> resd_push_ready[l]);
    a_res_queue_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(resq_count[l]) <= RES_Q_DEPTH);
    a_res_queue_next :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && !i_abort |=> resq_count[l] == $past(
        resq_count_nxt[l]
    ));
    a_res_data_next :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && !i_abort |=> resd_count[l] == $past(
        resd_count_nxt[l]
    ));
    a_pending_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(pend_count[l]) <= PEND_DEPTH);
  end
  a_load_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> !loading_r);
`endif

endmodule
