// SECDED decoder and corrector

module chw_secded_dec #(
  parameter int DATA_W = 64,
  localparam int CHECK_W = chw_secded_pkg::check_bits(DATA_W)
) (
  input  logic [DATA_W-1:0]  i_data,
  input  logic [CHECK_W-1:0] i_check,
  output logic [DATA_W-1:0]  o_data,
  output logic               o_corrected,
  output logic               o_uncorrectable
);

  localparam chw_secded_pkg::column_table_t COLUMN = chw_secded_pkg::column_table(CHECK_W);

  logic [CHECK_W-1:0] syndrome;
  logic [DATA_W-1:0]  flip;
  logic               check_hit;

  // Recompute the check bits and compare
  always_comb begin
    syndrome = i_check;
    for (int bit_idx = 0; bit_idx < DATA_W; bit_idx++) begin
      if (i_data[bit_idx]) begin
        syndrome ^= COLUMN[bit_idx][CHECK_W-1:0];
      end
    end
  end

  // Locate a single-bit error
  always_comb begin
    flip = '0;
    for (int bit_idx = 0; bit_idx < DATA_W; bit_idx++) begin
      flip[bit_idx] = (syndrome == COLUMN[bit_idx][CHECK_W-1:0]);
    end
    check_hit = ($countones(syndrome) == 1);
  end

  assign o_data          = i_data ^ flip;
  assign o_corrected     = (|flip) || check_hit;
  assign o_uncorrectable = (syndrome != '0) && !(|flip) && !check_hit;

`ifndef SYNTHESIS
  a_table_width :
  assert final (DATA_W <= chw_secded_pkg::MAX_DATA_W);
`endif

endmodule
