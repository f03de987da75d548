// Post-processing entry steppers

module chw_post_step
  import chw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Head pixel and its acceptance
    input logic                        i_accept,
    input logic                        i_first,
    input logic [                 4:0] i_index,
    input logic [           PIX_W-1:0] i_pixel_base,
    input logic [           DIM_W-1:0] i_oy,
    input logic [           DIM_W-1:0] i_ox,
    input logic [SPAD_BYTE_ADDR_W-1:0] i_out_addr,

    // Active layer's output and residual geometry
    input logic [           DIM_W-1:0] i_out_w_m1,
    input logic [                15:0] i_out_pitch,
    input logic                        i_res_en,
    input logic [SPAD_BYTE_ADDR_W-1:0] i_res_base,
    input logic [                15:0] i_res_pitch,

    // Row steps and residual repositions from the multiplier
    input logic                        i_row_step_load,
    input logic                        i_res_row_step_load,
    input logic                        i_reposition,
    input logic [           DIM_W-1:0] i_reposition_ox,
    input logic [SPAD_BYTE_ADDR_W-1:0] i_product,

    // Head pixel's positions
    output logic [           DIM_W-1:0] o_oy,
    output logic [           DIM_W-1:0] o_ox,
    output logic [SPAD_BYTE_ADDR_W-1:0] o_addr,
    output logic [SPAD_BYTE_ADDR_W-1:0] o_res,
    output logic                        o_ox_last,
    output logic                        o_jump
);

  localparam int AW = SPAD_BYTE_ADDR_W;

  logic [   AW-1:0] row_step_r;
  logic [   AW-1:0] res_row_step_r;

  // Entry steppers
  logic [DIM_W-1:0] step_oy_r;
  logic [DIM_W-1:0] step_ox_r;
  logic [   AW-1:0] step_addr_r;
  logic [PIX_W-1:0] next_pix_r;
  logic [   AW-1:0] res_next_r;

  // Select the head pixel's positions
  logic [DIM_W-1:0] cur_oy;
  logic [DIM_W-1:0] cur_ox;
  logic [   AW-1:0] cur_addr;
  logic [PIX_W-1:0] cur_pix;
  logic             ox_last;
  logic [   AW-1:0] cur_res;

  assign cur_oy    = i_first ? i_oy : step_oy_r;
  assign cur_ox    = i_first ? i_ox : step_ox_r;
  assign cur_addr  = i_first ? i_out_addr : step_addr_r;
  assign cur_pix   = i_first ? i_pixel_base : next_pix_r;
  assign ox_last   = (cur_ox == i_out_w_m1);
  assign cur_res   = (i_first && (i_pixel_base == '0)) ? i_res_base : res_next_r;

  assign o_oy      = cur_oy;
  assign o_ox      = cur_ox;
  assign o_addr    = cur_addr;
  assign o_res     = cur_res;
  assign o_ox_last = ox_last;
  assign o_jump    = i_res_en && i_first && (i_pixel_base != '0) && (i_pixel_base != next_pix_r);

  // Keep the row steps of the active layer
  always_ff @(posedge i_clk) begin
    if (i_row_step_load) begin
      row_step_r <= i_product;
    end
    if (i_res_row_step_load) begin
      res_row_step_r <= i_product;
    end
  end

  // Form the stepped positions ahead of the head pixel's selects
  // Each sum has its own adder with registered or input operands, so that the head pixel's index
  // and column only choose among finished sums.
  logic [PIX_W-1:0] pix_from_tag;
  logic [PIX_W-1:0] pix_from_step;
  logic [   AW-1:0] addr_tag_row;
  logic [   AW-1:0] addr_tag_col;
  logic [   AW-1:0] addr_step_row;
  logic [   AW-1:0] addr_step_col;
  logic [   AW-1:0] res_base_row;
  logic [   AW-1:0] res_base_col;
  logic [   AW-1:0] res_step_row;
  logic [   AW-1:0] res_step_col;
  logic             res_from_base;
  assign pix_from_tag  = i_pixel_base + 1'b1;
  assign pix_from_step = next_pix_r + 1'b1;
  assign addr_tag_row  = i_out_addr + row_step_r;
  assign addr_tag_col  = i_out_addr + AW'(i_out_pitch);
  assign addr_step_row = step_addr_r + row_step_r;
  assign addr_step_col = step_addr_r + AW'(i_out_pitch);
  assign res_base_row  = i_res_base + res_row_step_r;
  assign res_base_col  = i_res_base + AW'(i_res_pitch);
  assign res_step_row  = res_next_r + res_row_step_r;
  assign res_step_col  = res_next_r + AW'(i_res_pitch);
  assign res_from_base = i_first && (i_pixel_base == '0);

  // Form the next residual position apart from the accept. Synthesis otherwise shares one adder
  // between a step and a reposition behind the accept select, which puts the pipeline stall in
  // front of the carry chain.
  (* keep = "true" *)
  logic [AW-1:0] res_step_next;
  (* keep = "true" *)
  logic [AW-1:0] res_reposition_next;
  assign res_step_next = ox_last ? (res_from_base ? res_base_row : res_step_row)
                                 : (res_from_base ? res_base_col : res_step_col);
  assign res_reposition_next = (i_reposition_ox == i_out_w_m1) ? i_product + res_row_step_r
                                                               : i_product + AW'(i_res_pitch);

  // Step the output and residual positions at entry
  always_ff @(posedge i_clk) begin
    if (i_accept) begin
      next_pix_r <= i_first ? pix_from_tag : pix_from_step;
      if (ox_last) begin
        step_ox_r   <= '0;
        step_oy_r   <= cur_oy + 1'b1;
        step_addr_r <= i_first ? addr_tag_row : addr_step_row;
      end else begin
        step_ox_r   <= cur_ox + 1'b1;
        step_oy_r   <= cur_oy;
        step_addr_r <= i_first ? addr_tag_col : addr_step_col;
      end
      res_next_r <= res_step_next;
    end else if (i_reposition) begin
      res_next_r <= res_reposition_next;
    end
  end

`ifndef SYNTHESIS
  a_row_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_accept && !i_first |-> cur_pix == i_pixel_base + PIX_W'(i_index));
  a_step_load_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_row_step_load && i_res_row_step_load));
`endif

endmodule
