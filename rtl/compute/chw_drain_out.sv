// Drain pixel readout

module chw_drain_out
  import chw_pkg::*;
  import chw_drain_pkg::*;
#(
    parameter int N = ARRAY_DIM,
    parameter bit ENABLE_TRIPLE = 1'b1,
    localparam int GROUPS = N / 2,
    localparam int ROW_W = (GROUPS > 1) ? $clog2(GROUPS) : 1,
    localparam int ADDR_W = SLOT_W + ROW_W,
    localparam int RD_COPIES = N / 4
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_abort,
    output logic o_empty,

    // Oldest committed tile not yet read
    input  logic               i_tile_valid,
    input  logic  [SLOT_W-1:0] i_tile_slot,
    input  mode_e              i_tile_mode,
    input  logic  [       5:0] i_tile_pixels,
    input  logic  [   ROW_W:0] i_tile_rows,
    output logic               o_tile_done,

    // Tags of all slots
    input tile_tag_t [HOLD_SLOTS-1:0] i_slot_tag,

    // Hold buffer reads
    output logic [RD_COPIES-1:0]                           o_rd_en,
    output logic [RD_COPIES-1:0][   ADDR_W-1:0]            o_rd_addr,
    input  logic [        N-1:0][CHAIN_PAR-1:0][ACC_W-1:0] i_rd_data,
    input  logic [        N-1:0]                           i_rd_corrected,
    input  logic [        N-1:0]                           i_rd_uncorrectable,

    // Hold buffer error events
    output logic o_ecc_corrected,
    output logic o_ecc_uncorrectable,

    // Pixels to post-processing
    output logic                        o_pix_valid,
    output pix_hdr_t                    o_pix,
    output logic     [N-1:0][ACC_W-1:0] o_pix_acc,
    input  logic                        i_pix_ready,

    // Last pixel of a tile accepted
    output logic              o_sent,
    output logic [SLOT_W-1:0] o_sent_slot
);

  // Read cursor
  logic     [       4:0]                           pixel_r;
  logic     [       4:0]                           step;
  logic                                            last;
  logic                                            advance;
  logic                                            issue;

  // Request stage
  logic                                            req_valid_r;
  logic     [SLOT_W-1:0]                           req_slot_r;
  logic     [       4:0]                           req_pixel_r;
  logic                                            req_last_r;
  mode_e                                           req_mode_r;

  // Read stage
  logic                                            read_valid_r;
  logic     [SLOT_W-1:0]                           read_slot_r;
  logic     [       4:0]                           read_pixel_r;
  logic                                            read_last_r;
  mode_e                                           read_mode_r;
  logic                                            held_r;
  logic     [     N-1:0][CHAIN_PAR-1:0][ACC_W-1:0] held_data_r;
  logic     [     N-1:0]                           held_corrected_r;
  logic     [     N-1:0]                           held_uncorrectable_r;
  logic     [     N-1:0][CHAIN_PAR-1:0][ACC_W-1:0] read_data;
  logic     [     N-1:0]                           read_corrected;
  logic     [     N-1:0]                           read_uncorrectable;

  // Decode stage
  logic                                            dec_valid_r;
  logic     [SLOT_W-1:0]                           dec_slot_r;
  logic     [       4:0]                           dec_pixel_r;
  logic                                            dec_last_r;
  mode_e                                           dec_mode_r;
  logic     [     N-1:0][CHAIN_PAR-1:0][ACC_W-1:0] dec_data_r;
  logic     [     N-1:0][    ACC_W-1:0]            pick;

  // Output stage
  logic                                            out_valid_r;
  logic     [SLOT_W-1:0]                           out_slot_r;
  pix_hdr_t                                        out_hdr_r;
  logic     [     N-1:0][    ACC_W-1:0]            out_acc_r;
  logic                                            corrected_r;
  logic                                            uncorrectable_r;

  // Move the whole pipeline unless the output is held
  assign advance = !out_valid_r || i_pix_ready;

  // Read a row step once every column has written it
  // TRIPLE keeps one pixel per row step, PERF and DUAL keep two.
  assign step = (ENABLE_TRIPLE && i_tile_mode == MODE_TRIPLE) ? pixel_r : (pixel_r >> 1);
  assign last = ({1'b0, pixel_r} + 1'b1 >= i_tile_pixels);
  assign issue = i_tile_valid && !i_abort && advance && (6'(i_tile_rows) > 6'(step));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pixel_r <= '0;
    end else if (i_abort) begin
      pixel_r <= '0;
    end else if (issue) begin
      pixel_r <= last ? '0 : pixel_r + 1'b1;
    end
  end

  assign o_tile_done = issue && last;

  // Read the hold buffer from registered requests, one copy per hold buffer RAM
  // The address and enable drive macro pins, so no logic may sit behind their registers, not even
  // the stall, and each copy drives the macros of one RAM only. Synthesis must keep the copies
  // apart. A request held by a stall reads its word again, so the word of the read stage is kept
  // aside while the stall lasts.
  for (genvar b = 0; b < RD_COPIES; b++) begin : g_rd_copy
    chw_keep_reg #(
        .WIDTH(1 + ADDR_W)
    ) u_req (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (advance || i_abort),
        .i_d    ({issue, i_tile_slot, step[ROW_W-1:0]}),
        .o_q    ({o_rd_en[b], o_rd_addr[b]})
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r  <= 1'b0;
      read_valid_r <= 1'b0;
      dec_valid_r  <= 1'b0;
      out_valid_r  <= 1'b0;
    end else if (i_abort) begin
      req_valid_r  <= 1'b0;
      read_valid_r <= 1'b0;
      dec_valid_r  <= 1'b0;
      out_valid_r  <= 1'b0;
    end else if (advance) begin
      req_valid_r  <= issue;
      read_valid_r <= req_valid_r;
      dec_valid_r  <= read_valid_r;
      out_valid_r  <= dec_valid_r;
    end
  end

  // Carry the pixel position with the read
  always_ff @(posedge i_clk) begin
    if (advance) begin
      req_slot_r   <= i_tile_slot;
      req_pixel_r  <= pixel_r;
      req_last_r   <= last;
      req_mode_r   <= i_tile_mode;
      read_slot_r  <= req_slot_r;
      read_pixel_r <= req_pixel_r;
      read_last_r  <= req_last_r;
      read_mode_r  <= req_mode_r;
      dec_slot_r   <= read_slot_r;
      dec_pixel_r  <= read_pixel_r;
      dec_last_r   <= read_last_r;
      dec_mode_r   <= read_mode_r;
      dec_data_r   <= read_data;
    end
  end

  // Keep the read stage's word while the pipeline stalls
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort || advance) begin
      held_r <= 1'b0;
    end else if (read_valid_r) begin
      held_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_valid_r && !advance && !held_r) begin
      held_data_r          <= i_rd_data;
      held_corrected_r     <= i_rd_corrected;
      held_uncorrectable_r <= i_rd_uncorrectable;
    end
  end

  assign read_data          = held_r ? held_data_r : i_rd_data;
  assign read_corrected     = held_r ? held_corrected_r : i_rd_corrected;
  assign read_uncorrectable = held_r ? held_uncorrectable_r : i_rd_uncorrectable;

  // Count hold buffer errors of real reads
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      corrected_r     <= 1'b0;
      uncorrectable_r <= 1'b0;
    end else begin
      corrected_r     <= advance && read_valid_r && (|read_corrected);
      uncorrectable_r <= advance && read_valid_r && (|read_uncorrectable);
    end
  end

  assign o_ecc_corrected     = corrected_r;
  assign o_ecc_uncorrectable = uncorrectable_r;

  // Vote the three copies of each TRIPLE channel
  logic [GROUPS-1:0][ACC_W-1:0] vote;

  for (genvar m = 0; m < GROUPS; m++) begin : g_vote
    if (ENABLE_TRIPLE) begin : g_voter
      chw_drain_vote u_vote (
          .i_copy_a(dec_data_r[2*m][0]),
          .i_copy_b(dec_data_r[2*m][1]),
          .i_copy_c(dec_data_r[2*m+1][0]),
          .o_vote  (vote[m])
      );
    end else begin : g_no_voter
      assign vote[m] = '0;
    end
  end

  // Select copies by mode
  always_comb begin
    pick = '0;
    for (int m = 0; m < N; m++) begin
      if (dec_mode_r == MODE_PERF) begin
        pick[m] = dec_data_r[m][dec_pixel_r[0]];
      end else if (m < GROUPS) begin
        if (ENABLE_TRIPLE && dec_mode_r == MODE_TRIPLE) begin
          pick[m] = vote[m];
        end else begin
          pick[m] = dec_data_r[2*m][dec_pixel_r[0]];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      out_slot_r          <= dec_slot_r;
      out_hdr_r.tag       <= i_slot_tag[dec_slot_r];
      out_hdr_r.index     <= dec_pixel_r;
      out_hdr_r.tile_last <= dec_last_r;
      out_acc_r           <= pick;
    end
  end

  assign o_pix_valid = out_valid_r;
  assign o_pix       = out_hdr_r;
  assign o_pix_acc   = out_acc_r;
  assign o_sent      = out_valid_r && i_pix_ready && out_hdr_r.tile_last;
  assign o_sent_slot = out_slot_r;
  assign o_empty     = !req_valid_r && !read_valid_r && !dec_valid_r && !out_valid_r;

`ifndef SYNTHESIS
  a_pix_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
    i_rst_n && !i_abort && o_pix_valid && !i_pix_ready |=> (o_pix_valid && $stable(
      o_pix
  ) && $stable(
      o_pix_acc
  )));
  a_pixels_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tile_valid |-> (i_tile_pixels != '0));
`endif

endmodule
