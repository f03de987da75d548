// SECDED code tables

package chw_secded_pkg;

  // Check bits needed for a data width
  function automatic int check_bits(input int data_w);
    int r;
    r = 2;
    while ((1 << r) < data_w + r + 1) begin
      r++;
    end
    return r + 1;
  endfunction

  // Return the column of data bit idx in a Hsiao code with r check bits
  // Columns are the odd-weight vectors of weight three or more, in increasing weight and value.
  function automatic logic [15:0] column(input int r, input int idx);
    int found;
    found = 0;
    for (int weight = 3; weight <= r; weight += 2) begin
      for (int v = 0; v < (1 << r); v++) begin
        if ($countones(v) == weight) begin
          if (found == idx) begin
            return 16'(v);
          end
          found++;
        end
      end
    end
    return '0;
  endfunction

  // Widest data word that the column table holds
  localparam int MAX_DATA_W = 64;

  typedef logic [MAX_DATA_W-1:0][15:0] column_table_t;

  // Return the columns of data bits 0 to MAX_DATA_W-1, in the order of column()
  // Encoders and decoders read this table as a constant. Calling column() inside their bit loops
  // leaves a simulator that does not fold it with the whole search in every evaluation.
  function automatic column_table_t column_table(input int r);
    int found;
    column_table = '0;
    found = 0;
    for (int weight = 3; weight <= r; weight += 2) begin
      for (int v = 0; v < (1 << r); v++) begin
        if ($countones(v) == weight && found < MAX_DATA_W) begin
          column_table[found] = 16'(v);
          found++;
        end
      end
    end
  endfunction

endpackage
