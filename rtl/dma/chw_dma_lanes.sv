// DMA scratchpad lanes

module chw_dma_lanes
  import chw_pkg::*;
  import chw_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input logic i_abort,

    // Load data, one group of four words
    input  logic                  i_wr_valid,
    input  logic [AXI_DATA_W-1:0] i_wr_data,
    input  logic [BEAT_BYTES-1:0] i_wr_mask,
    input  logic [   GROUP_W-1:0] i_wr_group,
    output logic                  o_wr_ready,

    // Store runs and the groups read for them
    input  logic                             i_run_valid,
    input  spad_run_t                        i_run,
    output logic                             o_run_ready,
    output logic                             o_beat_valid,
    output run_beat_t                        o_beat,
    output logic                             o_beat_poison,
    output logic      [SPAD_BYTE_ADDR_W-1:0] o_beat_poison_addr,
    input  logic                             i_beat_ready,

    // Scratchpad lanes
    output logic      [SPAD_DMA_LANES-1:0] o_spad_req_valid,
    output spad_req_t [SPAD_DMA_LANES-1:0] o_spad_req,
    input  logic      [SPAD_DMA_LANES-1:0] i_spad_req_ready,
    input  logic      [SPAD_DMA_LANES-1:0] i_spad_rsp_valid,
    input  spad_rsp_t [SPAD_DMA_LANES-1:0] i_spad_rsp,
    input  logic                           i_spad_pending,

    output logic o_quiet,
    output logic o_idle
);

  localparam int LANES = SPAD_DMA_LANES;
  localparam int RSP_COUNT_W = $clog2(LANE_RSP_DEPTH + 1);

  typedef struct packed {
    logic [LANES-1:0]   lanes;
    logic [GROUP_W-1:0] group;
    logic               first;
    logic               last;
  } group_info_t;

  typedef struct packed {
    logic                   poison;
    logic [SPAD_DATA_W-1:0] rdata;
  } lane_rsp_t;

  // Request queues
  logic        [                LANES-1:0] req_push;
  spad_req_t   [                LANES-1:0] req_in;
  logic        [                LANES-1:0] req_room;
  logic        [                LANES-1:0] req_valid;
  logic        [                LANES-1:0] req_empty;

  // Store read generator
  logic                                    active_r;
  logic        [              GROUP_W-1:0] group_r;
  logic        [          RUN_BEATS_W-1:0] rem_m1_r;
  logic                                    first_r;
  logic        [               LANE_W-1:0] first_lane_r;
  logic        [               LANE_W-1:0] last_lane_r;
  logic                                    rd_last;
  logic        [                LANES-1:0] rd_lanes;
  logic        [                LANES-1:0] rd_room;
  logic                                    rd_issue;
  logic                                    run_load;
  group_info_t                             group_info_in;
  logic                                    group_info_room;
  logic                                    group_info_valid;
  group_info_t                             group_info;
  logic                                    group_info_empty;
  group_info_t                             group_head_r;
  logic                                    group_head_valid_r;
  logic                                    group_head_load;
  logic        [$clog2(GROUP_DEPTH+1)-1:0] group_count;

  // Responses
  logic        [          RSP_COUNT_W-1:0] reserved_r         [LANES];
  logic        [                LANES-1:0] rsp_valid;
  lane_rsp_t   [                LANES-1:0] rsp_in;
  lane_rsp_t   [                LANES-1:0] rsp;
  logic        [                LANES-1:0] rsp_pop;
  logic        [                LANES-1:0] rsp_ready_lanes;
  logic                                    group_ready;
  logic                                    group_pop;
  logic        [                LANES-1:0] poison_lanes;
  logic        [               LANE_W-1:0] poison_lane;
  logic        [                LANES-1:0] reserved_zero;
  logic        [                LANES-1:0] credit;

  // Push a load group into the lanes whose words it touches
  always_comb begin
    o_wr_ready = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (i_wr_mask[lane*WORD_BYTES+:WORD_BYTES] != '0 && !req_room[lane]) begin
        o_wr_ready = 1'b0;
      end
    end
  end

  // Read the words of one store group per cycle, within the response credit
  assign rd_last = (rem_m1_r == '0);

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      rd_lanes[lane] = (!first_r || LANE_W'(lane) >= first_lane_r) &&
                       (!rd_last || LANE_W'(lane) <= last_lane_r);
      credit[lane] = (reserved_r[lane] < RSP_COUNT_W'(LANE_RSP_DEPTH));
      rd_room[lane] = !rd_lanes[lane] || (req_room[lane] && credit[lane]);
    end
  end

  assign rd_issue    = active_r && !i_wr_valid && !i_abort && group_info_room && (&rd_room);
  assign o_run_ready = !active_r || (rd_issue && rd_last);
  assign run_load    = i_run_valid && o_run_ready && !i_abort;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      active_r <= 1'b0;
    end else if (run_load) begin
      active_r <= 1'b1;
    end else if ((rd_issue && rd_last) || i_abort) begin
      active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (run_load) begin
      group_r      <= i_run.group;
      rem_m1_r     <= i_run.groups_m1;
      first_r      <= 1'b1;
      first_lane_r <= i_run.first_lane;
      last_lane_r  <= i_run.last_lane;
    end else if (rd_issue) begin
      group_r  <= group_r + 1'b1;
      rem_m1_r <= rem_m1_r - 1'b1;
      first_r  <= 1'b0;
    end
  end

  // Build the lane requests, lane i taking word i of the group
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (i_wr_valid) begin
        req_push[lane]     = o_wr_ready && (i_wr_mask[lane*WORD_BYTES+:WORD_BYTES] != '0);
        req_in[lane].write = 1'b1;
        req_in[lane].addr  = {i_wr_group, LANE_W'(lane)};
        req_in[lane].mask  = i_wr_mask[lane*WORD_BYTES+:WORD_BYTES];
        req_in[lane].wdata = i_wr_data[lane*SPAD_DATA_W+:SPAD_DATA_W];
      end else begin
        req_push[lane]     = rd_issue && rd_lanes[lane];
        req_in[lane].write = 1'b0;
        req_in[lane].addr  = {group_r, LANE_W'(lane)};
        req_in[lane].mask  = '1;
        req_in[lane].wdata = '0;
      end
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [$clog2(LANE_REQ_DEPTH+1)-1:0] req_count;
    logic [             RSP_COUNT_W-1:0] rsp_count;
    logic                                rsp_room;

    chw_fifo #(
        .WIDTH($bits(spad_req_t)),
        .DEPTH(LANE_REQ_DEPTH)
    ) u_req (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_flush     (1'b0),
        .i_push_valid(req_push[lane]),
        .o_push_ready(req_room[lane]),
        .i_push_data (req_in[lane]),
        .o_pop_valid (req_valid[lane]),
        .i_pop_ready (i_spad_req_ready[lane]),
        .o_pop_data  (o_spad_req[lane]),
        .o_count     (req_count)
    );

    assign o_spad_req_valid[lane] = req_valid[lane] && i_rst_n;
    assign req_empty[lane]        = (req_count == '0);

    assign rsp_in[lane].poison    = i_spad_rsp[lane].poison;
    assign rsp_in[lane].rdata     = i_spad_rsp[lane].rdata;

    chw_fifo #(
        .WIDTH($bits(lane_rsp_t)),
        .DEPTH(LANE_RSP_DEPTH)
    ) u_rsp (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_flush     (1'b0),
        .i_push_valid(i_spad_rsp_valid[lane]),
        .o_push_ready(rsp_room),
        .i_push_data (rsp_in[lane]),
        .o_pop_valid (rsp_valid[lane]),
        .i_pop_ready (rsp_pop[lane]),
        .o_pop_data  (rsp[lane]),
        .o_count     (rsp_count)
    );

    // Count reads from issue until their response is consumed
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        reserved_r[lane] <= '0;
      end else begin
        reserved_r[lane] <= reserved_r[lane] + RSP_COUNT_W'(req_push[lane] && !req_in[lane].write)
                          - RSP_COUNT_W'(rsp_pop[lane]);
      end
    end

    assign reserved_zero[lane] = (reserved_r[lane] == '0);

`ifndef SYNTHESIS
    a_rsp_owed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_spad_rsp_valid[lane] |-> (reserved_r[lane] > rsp_count));
    a_rsp_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_spad_rsp_valid[lane] |-> rsp_room);
    a_req_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_spad_req_valid[lane] && !i_spad_req_ready[lane] |=> o_spad_req_valid[lane] && $stable(
        o_spad_req[lane]
    ));
    a_no_valid_in_reset :
    assert property (@(posedge i_clk) !i_rst_n |-> !o_spad_req_valid[lane]);
`endif
  end

  // Record each store group for reassembly
  assign group_info_in.lanes = rd_lanes;
  assign group_info_in.group = group_r;
  assign group_info_in.first = first_r;
  assign group_info_in.last  = rd_last;

  chw_fifo #(
      .WIDTH($bits(group_info_t)),
      .DEPTH(GROUP_DEPTH)
  ) u_group (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(rd_issue),
      .o_push_ready(group_info_room),
      .i_push_data (group_info_in),
      .o_pop_valid (group_info_valid),
      .i_pop_ready (group_head_load),
      .o_pop_data  (group_info),
      .o_count     (group_count)
  );

  // Hold the oldest group in a register, so that the join reads no queue pointer
  assign group_head_load = !group_head_valid_r || group_pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      group_head_valid_r <= 1'b0;
    end else if (group_head_load) begin
      group_head_valid_r <= group_info_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (group_head_load && group_info_valid) begin
      group_head_r <= group_info;
    end
  end

  assign group_info_empty = (group_count == '0) && !group_head_valid_r;

  // Join a group when every word it read has returned
  always_comb begin
    group_ready = group_head_valid_r;
    for (int lane = 0; lane < LANES; lane++) begin
      rsp_ready_lanes[lane] = !group_head_r.lanes[lane] || rsp_valid[lane];
      poison_lanes[lane]    = group_head_r.lanes[lane] && rsp[lane].poison;
      o_beat.data[lane*SPAD_DATA_W+:SPAD_DATA_W] = rsp[lane].rdata;
    end
    group_ready = group_ready && (&rsp_ready_lanes);
    poison_lane = '0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (poison_lanes[lane]) begin
        poison_lane = LANE_W'(lane);
      end
    end
  end

  assign o_beat_valid       = group_ready && !i_abort;
  assign o_beat.first       = group_head_r.first;
  assign o_beat.last        = group_head_r.last;
  assign o_beat_poison      = (poison_lanes != '0);
  assign o_beat_poison_addr = {group_head_r.group, poison_lane, 3'b000};
  assign group_pop          = group_ready && (i_beat_ready || i_abort);

  // Drop every returning word once the transfer is aborted
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      rsp_pop[lane] = i_abort ? rsp_valid[lane] : (group_pop && group_head_r.lanes[lane]);
    end
  end

  // Count a write as done only once the scratchpad has granted it and checked its range
  assign o_quiet = (&req_empty) && (&reserved_zero) && !i_spad_pending;
  assign o_idle  = o_quiet && !active_r && group_info_empty;

`ifndef SYNTHESIS
  a_one_direction :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_wr_valid && active_r));
`endif

endmodule
