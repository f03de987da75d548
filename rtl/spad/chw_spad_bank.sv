// Scratchpad bank

module chw_spad_bank
  import chw_pkg::*;
  import chw_spad_pkg::*;
#(
    parameter int BANK = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Init sweep
    input logic                  i_init_valid,
    input logic [SPAD_ROW_W-1:0] i_init_row,

    // Granted access from the crossbar
    input  logic      i_req_valid,
    input  bank_req_t i_req,
    output logic      o_hold,

    // Scrub access, granted when no lane is
    input logic                  i_scrub_valid,
    input logic [SPAD_ROW_W-1:0] i_scrub_row,

    // Read response and event
    output logic                    o_rsp_valid,
    output logic       [LANE_W-1:0] o_rsp_lane,
    output spad_rsp_t               o_rsp,
    output ecc_event_t              o_event,
    output logic                    o_read_corrected
);

  localparam logic [SPAD_BANK_W-1:0] BANK_ID = SPAD_BANK_W'(BANK);

  // Init sweep, registered in the bank
  logic                          init_valid;
  logic       [  SPAD_ROW_W-1:0] init_row;

  // Stage 1, RAM access
  logic                          s1_valid_r;
  logic                          s1_scrub_r;
  bank_req_t                     s1_req_r;
  logic                          s1_range;
  logic                          s1_full;
  logic                          s1_rmw;
  logic                          s1_read;

  // Stage 2, RAM output
  logic                          s2_valid_r;
  logic       [      LANE_W-1:0] s2_lane_r;
  logic                          s2_read_r;
  logic                          s2_rmw_r;
  logic                          s2_scrub_r;
  logic                          s2_range_r;
  logic       [  SPAD_ROW_W-1:0] s2_row_r;
  logic       [             7:0] s2_mask_r;
  logic       [ SPAD_DATA_W-1:0] s2_wdata_r;

  // Stage 3, decode and merge
  logic                          s3_valid_r;
  logic       [      LANE_W-1:0] s3_lane_r;
  logic                          s3_read_r;
  logic                          s3_rmw_r;
  logic                          s3_scrub_r;
  logic                          s3_range_r;
  logic       [  SPAD_ROW_W-1:0] s3_row_r;
  logic       [             7:0] s3_mask_r;
  logic       [ SPAD_DATA_W-1:0] s3_wdata_r;
  logic       [ SPAD_CODE_W-1:0] s3_code_r;
  logic       [ SPAD_DATA_W-1:0] s3_corrected;
  logic                          s3_corr;
  logic                          s3_uncorr;
  logic       [ SPAD_DATA_W-1:0] s3_data;
  logic       [SPAD_CHECK_W-1:0] s3_data_check;
  logic       [SPAD_CHECK_W-1:0] s3_check;
  logic                          s3_write;

  // Stage 4, write-back, parity and event
  logic                          s4_valid_r;
  logic       [      LANE_W-1:0] s4_lane_r;
  logic                          s4_read_r;
  logic                          s4_rmw_r;
  logic                          s4_scrub_r;
  logic                          s4_range_r;
  logic       [  SPAD_ROW_W-1:0] s4_row_r;
  logic       [ SPAD_DATA_W-1:0] s4_data_r;
  logic       [SPAD_CHECK_W-1:0] s4_check_r;
  logic                          s4_write_r;
  logic                          s4_corr_r;
  logic                          s4_uncorr_r;
  logic       [             7:0] s4_parity;

  // Stage 5, bank output
  logic                          s5_rsp_valid_r;
  logic       [      LANE_W-1:0] s5_lane_r;
  spad_rsp_t                     s5_rsp_r;
  ecc_event_t                    s5_event_r;
  logic                          s5_read_corr_r;

  // RAM port
  logic                          ram_ce;
  logic                          ram_we;
  logic       [  SPAD_ROW_W-1:0] ram_addr;
  logic       [ SPAD_CODE_W-1:0] ram_wdata;
  logic       [ SPAD_CODE_W-1:0] ram_rdata;

  // Copy the sweep into the bank
  // Every bank keeps its own copy, so that no one flip-flop drives the write pins of all
  // macros. The copy runs one cycle behind the sweep, and the first lane or scrub access
  // reaches the RAM two cycles after the sweep's last row.
  chw_keep_reg #(
      .WIDTH(1 + SPAD_ROW_W)
  ) u_init_copy (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .i_d    ({i_init_valid, i_init_row}),
      .o_q    ({init_valid, init_row})
  );

  // Classify the registered access
  assign s1_range = row_out_of_range(s1_req_r.row);
  assign s1_full  = s1_valid_r && s1_req_r.write && (&s1_req_r.mask) && !s1_range;
  assign s1_rmw   = s1_valid_r && s1_req_r.write && !(&s1_req_r.mask) && !s1_range;
  assign s1_read  = s1_valid_r && !s1_req_r.write && !s1_range;

  // Hold the bank from the read of a read-modify-write to its write
  assign o_hold   = s1_rmw || (s2_valid_r && s2_rmw_r) || (s3_valid_r && s3_rmw_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_scrub_r <= 1'b0;
    end else begin
      s1_valid_r <= i_req_valid || i_scrub_valid;
      s1_scrub_r <= i_scrub_valid;
    end
  end

  // Take a scrub as a partial write with an empty byte mask
  always_ff @(posedge i_clk) begin
    if (i_scrub_valid) begin
      s1_req_r.lane  <= '0;
      s1_req_r.write <= 1'b1;
      s1_req_r.row   <= i_scrub_row;
      s1_req_r.mask  <= '0;
    end else if (i_req_valid) begin
      s1_req_r <= i_req;
    end
  end

  // Select the RAM access
  // The sweep, a merged write and a lane access never meet, because the arbiter
  // grants nothing during the sweep or while a read-modify-write holds the bank.
  // Every input of the RAM comes from a register through this select alone.
  assign ram_ce = init_valid || s1_full || s1_rmw || s1_read || s4_write_r;
  assign ram_we = init_valid || s1_full || s4_write_r;

  always_comb begin
    if (init_valid) begin
      ram_addr  = init_row;
      ram_wdata = '0;
    end else if (s4_write_r) begin
      ram_addr  = s4_row_r;
      ram_wdata = {s4_check_r, s4_data_r};
    end else begin
      ram_addr  = s1_req_r.row;
      ram_wdata = {s1_req_r.check, s1_req_r.wdata};
    end
  end

  chw_ram_sp #(
      .WIDTH(SPAD_CODE_W),
      .DEPTH(SPAD_ROWS)
  ) u_ram (
      .i_clk  (i_clk),
      .i_ce   (ram_ce),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  // Carry reads, merges and range errors past the RAM
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
      s4_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r && (!s1_req_r.write || s1_rmw || s1_range);
      s3_valid_r <= s2_valid_r;
      s4_valid_r <= s3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_lane_r  <= s1_req_r.lane;
    s2_read_r  <= !s1_req_r.write;
    s2_rmw_r   <= s1_rmw;
    s2_scrub_r <= s1_scrub_r;
    s2_range_r <= s1_range;
    s2_row_r   <= s1_req_r.row;
    s2_mask_r  <= s1_req_r.mask;
    s2_wdata_r <= s1_req_r.wdata;
  end

  // Register the RAM word ahead of the decoder
  always_ff @(posedge i_clk) begin
    s3_lane_r  <= s2_lane_r;
    s3_read_r  <= s2_read_r;
    s3_rmw_r   <= s2_rmw_r;
    s3_scrub_r <= s2_scrub_r;
    s3_range_r <= s2_range_r;
    s3_row_r   <= s2_row_r;
    s3_mask_r  <= s2_mask_r;
    s3_wdata_r <= s2_wdata_r;
    s3_code_r  <= ram_rdata;
  end

  // Decode and correct
  chw_secded_dec #(
      .DATA_W(SPAD_DATA_W)
  ) u_dec (
      .i_data         (s3_code_r[SPAD_DATA_W-1:0]),
      .i_check        (s3_code_r[SPAD_CODE_W-1:SPAD_DATA_W]),
      .o_data         (s3_corrected),
      .o_corrected    (s3_corr),
      .o_uncorrectable(s3_uncorr)
  );

  // Merge the written bytes, or zero an out-of-range read
  always_comb begin
    for (int byte_idx = 0; byte_idx < 8; byte_idx++) begin
      if (s3_range_r) begin
        s3_data[byte_idx*8+:8] = '0;
      end else if (s3_rmw_r && s3_mask_r[byte_idx]) begin
        s3_data[byte_idx*8+:8] = s3_wdata_r[byte_idx*8+:8];
      end else begin
        s3_data[byte_idx*8+:8] = s3_corrected[byte_idx*8+:8];
      end
    end
  end

  // Encode the merged word, and keep a poisoned word poisoned
  chw_secded_enc #(
      .DATA_W(SPAD_DATA_W)
  ) u_enc (
      .i_data (s3_data),
      .o_check(s3_data_check)
  );

  assign s3_check = s3_uncorr ? (s3_data_check ^ POISON_SYNDROME) : s3_data_check;

  // Write back a merge, and a scrub word only where its read found an error
  assign s3_write = s3_valid_r && s3_rmw_r && (!s3_scrub_r || s3_corr || s3_uncorr);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_write_r <= 1'b0;
    end else begin
      s4_write_r <= s3_write;
    end
  end

  always_ff @(posedge i_clk) begin
    s4_lane_r   <= s3_lane_r;
    s4_read_r   <= s3_read_r;
    s4_rmw_r    <= s3_rmw_r;
    s4_scrub_r  <= s3_scrub_r;
    s4_range_r  <= s3_range_r;
    s4_row_r    <= s3_row_r;
    s4_data_r   <= s3_data;
    s4_check_r  <= s3_check;
    s4_corr_r   <= s3_corr && !s3_range_r;
    s4_uncorr_r <= s3_uncorr && !s3_range_r;
  end

  // Generate byte parity on the corrected data
  always_comb begin
    for (int byte_idx = 0; byte_idx < 8; byte_idx++) begin
      s4_parity[byte_idx] = ^s4_data_r[byte_idx*8+:8];
    end
  end

  // Register the response and the event
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s5_rsp_valid_r <= 1'b0;
      s5_event_r     <= '0;
      s5_read_corr_r <= 1'b0;
    end else begin
      s5_rsp_valid_r                <= s4_valid_r && s4_read_r;
      s5_read_corr_r                <= s4_valid_r && s4_read_r && s4_corr_r;
      s5_event_r.corrected          <= s4_valid_r && s4_corr_r;
      s5_event_r.uncorrectable      <= s4_valid_r && s4_uncorr_r;
      s5_event_r.lane_uncorrectable <= s4_valid_r && s4_uncorr_r && s4_read_r && !s4_scrub_r;
      s5_event_r.range_error        <= s4_valid_r && s4_range_r;
      s5_event_r.addr               <= word_of(BANK_ID, s4_row_r);
      s5_event_r.range_addr         <= word_of(BANK_ID, s4_row_r);
    end
  end

  always_ff @(posedge i_clk) begin
    s5_lane_r       <= s4_lane_r;
    s5_rsp_r.poison <= s4_uncorr_r || s4_range_r;
    s5_rsp_r.parity <= s4_parity;
    s5_rsp_r.rdata  <= s4_data_r;
  end

  assign o_rsp_valid      = s5_rsp_valid_r;
  assign o_rsp_lane       = s5_lane_r;
  assign o_rsp            = s5_rsp_r;
  assign o_event          = s5_event_r;

  // Queue a corrected lane read for the scrub
  assign o_read_corrected = s5_read_corr_r;

`ifndef SYNTHESIS
  // One RAM access per cycle
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {init_valid, s1_full || s1_rmw || s1_read, s4_write_r}
  ));

  // Nothing granted while held or sweeping
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_hold || i_init_valid || init_valid) |-> !i_req_valid && !i_scrub_valid);

  // Never grant a lane and the scrub together
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_req_valid && i_scrub_valid));

  // Hold the bank from a scrub read to its write-back
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && s1_valid_r && s1_scrub_r |-> o_hold ##1 o_hold ##1 o_hold);

  // Scrub only rows that exist
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (s1_valid_r && s1_scrub_r) |-> s1_rmw);

  // Write back only the word a scrub read three cycles before
  logic [SPAD_ROW_W:0] s1_scrub_read;

  assign s1_scrub_read = {s1_valid_r && s1_scrub_r, s1_req_r.row};

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (s4_write_r && s4_scrub_r) |-> ($past(
      s1_scrub_read, 3
  ) == {1'b1, s4_row_r}));

  // A merge writes exactly three cycles after its read
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && s1_rmw && !s1_scrub_r |-> ##3 s4_write_r);

  // Write back exactly the merges and the scrub words found in error
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s4_write_r == (s4_valid_r && s4_rmw_r && (!s4_scrub_r || s4_corr_r || s4_uncorr_r)));
`endif

endmodule
