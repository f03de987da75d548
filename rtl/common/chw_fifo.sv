// Synchronous FIFO

module chw_fifo #(
  parameter int WIDTH = 8,
  parameter int DEPTH = 4,
  parameter bit REGISTERED_HEAD = 1'b0,
  localparam int COUNT_W = $clog2(DEPTH + 1),
  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic               i_clk,
  input  logic               i_rst_n,
  input  logic               i_flush,
  input  logic               i_push_valid,
  output logic               o_push_ready,
  input  logic [WIDTH-1:0]   i_push_data,
  output logic               o_pop_valid,
  input  logic               i_pop_ready,
  output logic [WIDTH-1:0]   o_pop_data,
  output logic [COUNT_W-1:0] o_count
);

  logic [WIDTH-1:0]   mem_r [DEPTH];
  logic [PTR_W-1:0]   wr_ptr_r;
  logic [PTR_W-1:0]   rd_ptr_r;
  logic [COUNT_W-1:0] count_r;
  logic               push;
  logic               pop;

  assign o_push_ready = (count_r != COUNT_W'(DEPTH));
  assign o_pop_valid  = (count_r != '0);
  assign o_count      = count_r;
  assign push         = i_push_valid && o_push_ready;
  assign pop          = o_pop_valid && i_pop_ready;

  // Advance a pointer with wrap at DEPTH
  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (push) begin
        wr_ptr_r <= next_ptr(wr_ptr_r);
      end
      if (pop) begin
        rd_ptr_r <= next_ptr(rd_ptr_r);
      end
      case ({push, pop})
        2'b10:   count_r <= count_r + 1'b1;
        2'b01:   count_r <= count_r - 1'b1;
        default: count_r <= count_r;
      endcase
    end
  end

  // Storage needs no reset
  always_ff @(posedge i_clk) begin
    if (push) begin
      mem_r[wr_ptr_r] <= i_push_data;
    end
  end

  // Read the head entry from storage, or from a copy of it
  // The copy takes the entry that the pointer reaches in the next cycle, including the one being
  // pushed there, so it always equals the storage entry and the output leaves a register. The
  // flush selects between two finished entries, so that it does not steer the entry select.
  if (REGISTERED_HEAD) begin : g_head
    logic [PTR_W-1:0] rd_ptr_next;
    logic [WIDTH-1:0] head_next;
    logic [WIDTH-1:0] head_first;
    logic [WIDTH-1:0] head_r;

    assign rd_ptr_next = pop ? next_ptr(rd_ptr_r) : rd_ptr_r;
    assign head_next   = (push && (wr_ptr_r == rd_ptr_next)) ? i_push_data : mem_r[rd_ptr_next];
    assign head_first  = (push && (wr_ptr_r == '0)) ? i_push_data : mem_r[0];

    always_ff @(posedge i_clk) begin
      head_r <= (!i_rst_n || i_flush) ? head_first : head_next;
    end

    assign o_pop_data = head_r;

`ifndef SYNTHESIS
    a_head_copy : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pop_valid |-> (head_r == mem_r[rd_ptr_r]));
`endif
  end else begin : g_storage
    assign o_pop_data = mem_r[rd_ptr_r];
  end

`ifndef SYNTHESIS
  a_count_range : assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH));
  a_count_ptrs : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (count_r == '0 || count_r == COUNT_W'(DEPTH)) ? (wr_ptr_r == rd_ptr_r) : (wr_ptr_r != rd_ptr_r));
`endif

endmodule
