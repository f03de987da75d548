// Mode routing from fetch lanes to chain lanes

module chw_feed_route
  import chw_pkg::*;
  import chw_feed_pkg::*;
#(
    parameter int N = ARRAY_DIM
) (
    input  logic                              i_valid,
    input  logic                              i_first,
    input  logic                              i_last,
    input  logic                              i_int4,
    input  mode_e                             i_mode,
    input  pbyte_t     [N-1:0]                i_act,
    input  pbyte_t     [N-1:0]                i_wgt,
    output act_chain_t [N-1:0][CHAIN_PAR-1:0] o_act,
    output pbyte_t     [N-1:0][CHAIN_PAR-1:0] o_wgt
);

  operand_ctrl_t ctrl;
  logic          mode_bad;

  always_comb begin
    ctrl.valid = i_valid;
    ctrl.first = i_first;
    ctrl.last  = i_last;
    ctrl.int4  = i_int4;
  end

  // Spoil the parity of every lane under an unused mode code. An upset of the mode register
  // from TRIPLE to that code would otherwise route the activations as in PERF and the weights
  // as in TRIPLE, so that two copies of each output see the same wrong operand and win the vote.
  assign mode_bad = !(i_mode inside {MODE_PERF, MODE_DUAL, MODE_TRIPLE});

  for (genvar i = 0; i < N; i++) begin : g_row
    for (genvar p = 0; p < CHAIN_PAR; p++) begin : g_par
      // Lane (odd, 1) reaches only the idle PEs of TRIPLE quads
      localparam bit TRIPLE_IDLE = (i % 2 == 1) && (p == 1);

      // Activation chain (i, p)
      always_comb begin
        o_act[i][p] = '0;
        if (i_valid) begin
          case (i_mode)
            MODE_TRIPLE: begin
              if (!TRIPLE_IDLE) begin
                o_act[i][p].ctrl    = ctrl;
                o_act[i][p].operand = i_act[i/2];
              end
            end
            default: begin
              o_act[i][p].ctrl    = ctrl;
              o_act[i][p].operand = i_act[i];
            end
          endcase
          o_act[i][p].operand.parity = o_act[i][p].operand.parity ^ mode_bad;
        end
      end

      // Weight chain (i, p), column i
      always_comb begin
        o_wgt[i][p] = '0;
        if (i_valid) begin
          case (i_mode)
            MODE_PERF: o_wgt[i][p] = i_wgt[i];
            MODE_DUAL: o_wgt[i][p] = i_wgt[i/2];
            default: begin
              if (!TRIPLE_IDLE) begin
                o_wgt[i][p] = i_wgt[i/2];
              end
            end
          endcase
          o_wgt[i][p].parity = o_wgt[i][p].parity ^ mode_bad;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Check the quad lanes that only reach idle PEs in TRIPLE
  always_comb begin
    if (i_mode == MODE_TRIPLE) begin
      for (int i = 1; i < N; i += 2) begin
        a_triple_idle : assert (o_act[i][1] == '0 && o_wgt[i][1] == '0);
      end
    end
  end
`endif

endmodule
