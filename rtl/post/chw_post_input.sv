// Post-processing input buffer

module chw_post_input
  import chw_pkg::*;
#(
    parameter int N = ARRAY_DIM
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_abort,
    output logic o_empty,

    // Pixels from the drain checker
    input  logic                        i_pix_valid,
    input  pix_hdr_t                    i_pix,
    input  logic     [N-1:0][ACC_W-1:0] i_pix_acc,
    output logic                        o_pix_ready,

    // Head pixel
    output logic                        o_head_valid,
    output pix_hdr_t                    o_head,
    output logic     [N-1:0][ACC_W-1:0] o_head_acc,
    input  logic                        i_head_take
);

  localparam int ENTRIES = 2;

  logic                                     ready_r;
  logic                                     head_valid_r;
  logic                                     spare_valid_r;
  pix_hdr_t                                 head_hdr_r;
  pix_hdr_t                                 spare_hdr_r;
  logic                                     write_ptr_r;
  logic                                     read_ptr_r;
  logic     [ENTRIES-1:0][N-1:0][ACC_W-1:0] entry_acc_r;
  logic                                     push;
  logic                                     pop;
  logic                                     head_load;
  logic                                     spare_valid_nxt;

  // Take a pixel while the spare entry is free
  // The ready is a register of its own, so nothing of post-processing's stall reaches the drain
  // checker's pipeline enable.
  assign o_pix_ready = ready_r && !i_abort;
  assign push        = i_pix_valid && o_pix_ready;
  assign pop         = head_valid_r && i_head_take;

  // Fill the spare entry when a pixel arrives behind a head that stays
  always_comb begin
    spare_valid_nxt = spare_valid_r;
    if (spare_valid_r && pop) begin
      spare_valid_nxt = 1'b0;
    end else if (push && head_valid_r && !pop) begin
      spare_valid_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r       <= 1'b0;
      head_valid_r  <= 1'b0;
      spare_valid_r <= 1'b0;
      write_ptr_r   <= 1'b0;
      read_ptr_r    <= 1'b0;
    end else if (i_abort) begin
      ready_r       <= 1'b1;
      head_valid_r  <= 1'b0;
      spare_valid_r <= 1'b0;
      write_ptr_r   <= 1'b0;
      read_ptr_r    <= 1'b0;
    end else begin
      ready_r       <= !spare_valid_nxt;
      head_valid_r  <= spare_valid_r || push || (head_valid_r && !pop);
      spare_valid_r <= spare_valid_nxt;
      if (push) begin
        write_ptr_r <= !write_ptr_r;
      end
      if (pop) begin
        read_ptr_r <= !read_ptr_r;
      end
    end
  end

  // Keep the head's header in a register, as it steers post-processing's control
  assign head_load = !head_valid_r || pop;

  always_ff @(posedge i_clk) begin
    if (head_load) begin
      head_hdr_r <= spare_valid_r ? spare_hdr_r : i_pix;
    end
    if (push && head_valid_r && !pop) begin
      spare_hdr_r <= i_pix;
    end
  end

  // Write accumulators in place and read the head's entry by pointer
  // Only the drain checker's valid and this buffer's own registers enable these writes, so the
  // take of the head pixel drives the pointers alone.
  always_ff @(posedge i_clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (push && (write_ptr_r == 1'(e))) begin
        entry_acc_r[e] <= i_pix_acc;
      end
    end
  end

  assign o_head_valid = head_valid_r;
  assign o_head       = head_hdr_r;
  assign o_head_acc   = entry_acc_r[read_ptr_r];
  assign o_empty      = !head_valid_r;

`ifndef SYNTHESIS
  // Drain checker holds an offered pixel
  a_pix_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
    i_rst_n && !i_abort && i_pix_valid && !o_pix_ready |=> i_pix_valid);

  // Never take a pixel without room
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !spare_valid_r);

  // Ready follows the spare entry
  a_ready_spare :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> (ready_r == !spare_valid_r));

  // Keep a spare only behind a head
  a_spare_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) spare_valid_r |-> head_valid_r);

  // Pointers differ while one entry is full
  a_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (write_ptr_r != read_ptr_r) == (head_valid_r && !spare_valid_r));

  // Hold the head until it is taken
  a_head_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
    i_rst_n && !i_abort && o_head_valid && !i_head_take |=> o_head_valid && $stable(
      o_head
  ) && $stable(
      o_head_acc
  ));
`endif

endmodule
