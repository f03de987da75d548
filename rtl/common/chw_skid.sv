// Skid buffer with registered ready

module chw_skid #(
    parameter int WIDTH = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Input side, ready from a register
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,

    // Output register
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data,

    // Skid entry control
    input  logic             i_park,
    input  logic             i_drop,
    output logic             o_skid_valid,
    output logic [WIDTH-1:0] o_skid_data,
    output logic             o_load
);

  logic             valid_r;
  logic [WIDTH-1:0] data_r;
  logic             skid_valid_r;
  logic [WIDTH-1:0] skid_data_r;
  logic             out_free;
  logic             take;
  logic             skid_drop;
  logic             skid_go;
  logic             out_load;

  // Take an input only while the skid entry is empty
  assign o_ready   = !skid_valid_r;
  assign take      = i_valid && !skid_valid_r;

  // Park or drop the skid entry on request
  assign skid_drop = skid_valid_r && i_drop;
  assign skid_go   = skid_valid_r && !i_drop && !i_park;

  // Refill the output register from the skid entry first
  assign out_free  = !valid_r || i_ready;
  assign out_load  = out_free && (skid_valid_r ? skid_go : take);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r      <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      if (out_free) begin
        valid_r <= out_load;
      end
      if (take && !out_free) begin
        skid_valid_r <= 1'b1;
      end else if (skid_drop || (skid_go && out_free)) begin
        skid_valid_r <= 1'b0;
      end
    end
  end

  // Payload registers need no reset
  always_ff @(posedge i_clk) begin
    if (take) begin
      skid_data_r <= i_data;
    end
    if (out_free) begin
      data_r <= skid_valid_r ? skid_data_r : i_data;
    end
  end

  assign o_valid      = valid_r;
  assign o_data       = data_r;
  assign o_skid_valid = skid_valid_r;
  assign o_skid_data  = skid_data_r;
  assign o_load       = out_load;

`ifndef SYNTHESIS
  // Hold the output until it is taken
  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rst_n && o_valid && !i_ready) |=> (o_valid && $stable(
      o_data
  )));

  // Keep the skid entry until it moves or is dropped
  a_skid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rst_n && skid_valid_r && !skid_drop && !(skid_go && out_free)) |=> (skid_valid_r && $stable(
      skid_data_r
  )));

  // Leave the output register empty behind a full skid entry only while parked
  a_skid_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (skid_valid_r && !valid_r) |-> $past(
      skid_valid_r && i_park
  ));
`endif

endmodule
