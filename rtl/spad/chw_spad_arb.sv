// Scratchpad bank arbiter

module chw_spad_arb #(
    parameter int LANES = 32
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [LANES-1:0] i_req,
    input  logic             i_scrub_req,
    input  logic             i_hold,
    output logic [LANES-1:0] o_grant,
    output logic             o_scrub_grant
);

  logic [LANES-1:0] above_r;
  logic [LANES-1:0] above_nxt;
  logic [LANES-1:0] masked_req;
  logic [LANES-1:0] masked_from;
  logic [LANES-1:0] any_from;
  logic [LANES-1:0] first_masked;
  logic [LANES-1:0] first_any;
  logic [LANES-1:0] grant;

  // Set every bit at and above the lowest set bit, in log depth
  function automatic logic [LANES-1:0] prefix_or(input logic [LANES-1:0] value);
    logic [LANES-1:0] result;
    result = value;
    for (int shift = 1; shift < LANES; shift = shift * 2) begin
      result = result | (result << shift);
    end
    return result;
  endfunction

  // Pick the first requester above the last grant, else the first overall
  assign masked_req    = i_req & above_r;
  assign masked_from   = prefix_or(masked_req);
  assign any_from      = prefix_or(i_req);
  assign first_masked  = masked_req & ~(masked_from << 1);
  assign first_any     = i_req & ~(any_from << 1);
  assign grant         = (|masked_req) ? first_masked : first_any;

  assign o_grant       = i_hold ? '0 : grant;
  assign o_scrub_grant = i_scrub_req && !i_hold && !(|i_req);

  // Move priority past the granted lane, reusing the prefix of the winning set
  assign above_nxt     = ((|masked_req) ? masked_from : any_from) << 1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      above_r <= '0;
    end else if ((|i_req) && !i_hold) begin
      above_r <= above_nxt;
    end
  end

`ifndef SYNTHESIS
  // One grant per cycle, only to a requester
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({o_grant, o_scrub_grant}));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0);

  // Never leave the bank idle while a lane waits
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|i_req && !i_hold) |-> |o_grant);
`endif

endmodule
