// Scratchpad init sweep

module chw_spad_init
  import chw_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    output logic                  o_valid,
    output logic [SPAD_ROW_W-1:0] o_row,
    output logic                  o_done
);

  localparam logic [SPAD_ROW_W-1:0] LAST_ROW = SPAD_ROW_W'(SPAD_INIT_CYCLES - 1);

  logic                  active_r;
  logic [SPAD_ROW_W-1:0] row_r;
  logic                  done_r;
  logic                  last;

  // Step through every row once after reset
  assign last = (row_r == LAST_ROW);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b1;
      row_r    <= '0;
      done_r   <= 1'b0;
    end else if (active_r) begin
      active_r <= !last;
      row_r    <= row_r + 1'b1;
      done_r   <= last;
    end
  end

  assign o_valid = active_r;
  assign o_row   = row_r;
  assign o_done  = done_r;

`ifndef SYNTHESIS
  // Sweep and done never overlap
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(active_r && done_r));
`endif

endmodule
