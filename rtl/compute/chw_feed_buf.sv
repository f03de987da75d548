// Fetch lane word buffer

module chw_feed_buf
  import chw_pkg::*;
  import chw_feed_pkg::*;
#(
    parameter  int DEPTH   = FETCH_DEPTH,
    localparam int SLOT_W  = $clog2(DEPTH),
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // Slot allocation in fetch order
    input  logic              i_alloc,
    input  logic              i_alloc_pad,
    output logic [SLOT_W-1:0] o_alloc_slot,
    output logic              o_space,
    output logic              o_space_next,

    // Read data into an allocated slot
    input logic                   i_fill,
    input logic [     SLOT_W-1:0] i_fill_slot,
    input logic [SPAD_DATA_W-1:0] i_fill_data,
    input logic [            7:0] i_fill_parity,

    // Operand byte at the head
    input  logic         i_active,
    input  logic   [2:0] i_byte_sel,
    input  logic         i_mask_high,
    input  pbyte_t       i_pad,
    input  logic         i_pop,
    output logic         o_has,
    output pbyte_t       o_byte,
    output logic         o_empty
);

  logic   [SPAD_DATA_W-1:0] data_r      [DEPTH];
  logic   [            7:0] parity_r    [DEPTH];
  logic   [      DEPTH-1:0] filled_r;
  logic   [      DEPTH-1:0] pad_r;
  logic   [     SLOT_W-1:0] wr_ptr_r;
  logic   [     SLOT_W-1:0] rd_ptr_r;
  logic   [    COUNT_W-1:0] count_r;
  logic                     space_r;
  logic                     space_nxt;
  logic   [            7:0] head_data;
  logic                     head_parity;
  pbyte_t                   fetched;

  assign o_alloc_slot = wr_ptr_r;
  assign o_space      = space_r;
  assign o_empty      = (count_r == '0);

  // Pointers and occupancy
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
      filled_r <= '0;
    end else begin
      if (i_alloc) begin
        wr_ptr_r           <= wr_ptr_r + 1'b1;
        filled_r[wr_ptr_r] <= i_alloc_pad;
      end
      if (i_fill) begin
        filled_r[i_fill_slot] <= 1'b1;
      end
      if (i_pop) begin
        rd_ptr_r           <= rd_ptr_r + 1'b1;
        filled_r[rd_ptr_r] <= 1'b0;
      end
      case ({
        i_alloc, i_pop
      })
        2'b10:   count_r <= count_r + 1'b1;
        2'b01:   count_r <= count_r - 1'b1;
        default: count_r <= count_r;
      endcase
    end
  end

  // Keep the free-slot flag in a register of its own, because it gates the address walk.
  always_comb begin
    case ({
      i_alloc, i_pop
    })
      2'b10:   space_nxt = (count_r != COUNT_W'(DEPTH - 1));
      2'b01:   space_nxt = 1'b1;
      default: space_nxt = space_r;
    endcase
    if (!i_rst_n || i_clear) begin
      space_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    space_r <= space_nxt;
  end

  assign o_space_next = space_nxt;

  // Slot contents need no reset
  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      pad_r[wr_ptr_r] <= i_alloc_pad;
    end
    if (i_fill) begin
      data_r[i_fill_slot]   <= i_fill_data;
      parity_r[i_fill_slot] <= i_fill_parity;
    end
  end

  // Select the operand byte of the head word
  assign head_data   = data_r[rd_ptr_r][8*i_byte_sel+:8];
  assign head_parity = parity_r[rd_ptr_r][i_byte_sel];

  // Zero the unused high nibble and keep the parity of the remaining bits
  always_comb begin
    fetched.data   = head_data;
    fetched.parity = head_parity;
    if (i_mask_high) begin
      fetched.data   = {4'b0, head_data[3:0]};
      fetched.parity = head_parity ^ (^head_data[7:4]);
    end
  end

  // Drive pad, fetched or zero
  assign o_has = !i_active || filled_r[rd_ptr_r];

  always_comb begin
    if (!i_active) begin
      o_byte = '0;
    end else if (pad_r[rd_ptr_r]) begin
      o_byte = i_pad;
    end else begin
      o_byte = fetched;
    end
  end

`ifndef SYNTHESIS
  a_alloc_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_alloc |-> o_space);
  a_pop_filled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_pop |-> (i_active && filled_r[rd_ptr_r] && !o_empty));
  a_fill_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_fill |-> !filled_r[i_fill_slot]);
  a_space_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    space_r == (count_r != COUNT_W'(DEPTH)));
  a_depth_pow2 :
  assert property (@(posedge i_clk) (DEPTH & (DEPTH - 1)) == 0);
`endif

endmodule
