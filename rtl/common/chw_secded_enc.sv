// SECDED encoder

module chw_secded_enc #(
  parameter int DATA_W = 64,
  localparam int CHECK_W = chw_secded_pkg::check_bits(DATA_W)
) (
  input  logic [DATA_W-1:0]  i_data,
  output logic [CHECK_W-1:0] o_check
);

  localparam chw_secded_pkg::column_table_t COLUMN = chw_secded_pkg::column_table(CHECK_W);

  always_comb begin
    o_check = '0;
    for (int bit_idx = 0; bit_idx < DATA_W; bit_idx++) begin
      if (i_data[bit_idx]) begin
        o_check ^= COLUMN[bit_idx][CHECK_W-1:0];
      end
    end
  end

`ifndef SYNTHESIS
  a_table_width :
  assert final (DATA_W <= chw_secded_pkg::MAX_DATA_W);
`endif

endmodule
