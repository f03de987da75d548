// Safety unit registers

module chw_ctrl_safety
  import chw_pkg::*;
  import chw_safety_pkg::*;
  import chw_ctrl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Held write, in the cycle it takes effect
    input logic                   i_wr_en,
    input logic [      REG_W-1:0] i_wr_word,
    input logic [AXIL_DATA_W-1:0] i_wr_data,
    input logic [            3:0] i_wr_strb,

    // Safety unit
    output safety_cfg_t o_safety_cfg,
    output logic        o_selftest_start,
    output logic        o_rate_restart
);

  safety_cfg_t        safety_cfg_r;
  logic               selftest_start_r;
  logic               rate_restart_r;

  logic               wr_selftest_ctrl;
  logic               wr_selftest_interval;
  logic               wr_scrub_interval;
  logic               wr_scrub_interval_alert;
  logic               wr_fault_window;
  logic               wr_fault_threshold;
  logic        [31:0] wr_byte_mask;

  // Merge written bytes under the strobes
  function automatic logic [31:0] merge_bytes(input logic [31:0] old_value, input logic [31:0] data,
                                              input logic [31:0] mask);
    return (old_value & ~mask) | (data & mask);
  endfunction

  // Decode the write
  assign wr_selftest_ctrl = i_wr_en && (i_wr_word == REG_SELFTEST_CTRL) && i_wr_strb[0];
  assign wr_selftest_interval = i_wr_en && (i_wr_word == REG_SELFTEST_INTERVAL);
  assign wr_scrub_interval = i_wr_en && (i_wr_word == REG_SCRUB_INTERVAL);
  assign wr_scrub_interval_alert = i_wr_en && (i_wr_word == REG_SCRUB_INTERVAL_ALERT);
  assign wr_fault_window = i_wr_en && (i_wr_word == REG_FAULT_WINDOW);
  assign wr_fault_threshold = i_wr_en && (i_wr_word == REG_FAULT_THRESHOLD);

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      wr_byte_mask[8*b+:8] = {8{i_wr_strb[b]}};
    end
  end

  // Self-test, scrub and fault-rate registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      safety_cfg_r.selftest_periodic    <= 1'b0;
      safety_cfg_r.selftest_interval    <= SELFTEST_INTERVAL_RESET;
      safety_cfg_r.scrub_interval       <= SCRUB_INTERVAL_RESET;
      safety_cfg_r.scrub_interval_alert <= SCRUB_INTERVAL_ALERT_RESET;
      safety_cfg_r.fault_window         <= FAULT_WINDOW_RESET;
      safety_cfg_r.fault_threshold      <= FAULT_THRESHOLD_RESET;
      selftest_start_r                  <= 1'b0;
      rate_restart_r                    <= 1'b0;
    end else begin
      selftest_start_r <= wr_selftest_ctrl && i_wr_data[0];
      rate_restart_r   <= wr_fault_window || wr_fault_threshold;
      if (wr_selftest_ctrl) begin
        safety_cfg_r.selftest_periodic <= i_wr_data[1];
      end
      if (wr_selftest_interval) begin
        safety_cfg_r.selftest_interval <=
            merge_bytes(safety_cfg_r.selftest_interval, i_wr_data, wr_byte_mask);
      end
      if (wr_scrub_interval) begin
        safety_cfg_r.scrub_interval <=
            merge_bytes(safety_cfg_r.scrub_interval, i_wr_data, wr_byte_mask);
      end
      if (wr_scrub_interval_alert) begin
        safety_cfg_r.scrub_interval_alert <=
            merge_bytes(safety_cfg_r.scrub_interval_alert, i_wr_data, wr_byte_mask);
      end
      if (wr_fault_window) begin
        safety_cfg_r.fault_window <=
            merge_bytes(safety_cfg_r.fault_window, i_wr_data, wr_byte_mask);
      end
      if (wr_fault_threshold) begin
        safety_cfg_r.fault_threshold <= merge_bytes({16'd0, safety_cfg_r.fault_threshold},
                                                    i_wr_data, wr_byte_mask & 32'h0000_FFFF) [15:0];
      end
    end
  end

  assign o_safety_cfg     = safety_cfg_r;
  assign o_selftest_start = selftest_start_r;
  assign o_rate_restart   = rate_restart_r;

`ifndef SYNTHESIS
  // Start and restart pulses last one cycle
  a_start_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) selftest_start_r |=> !selftest_start_r);
  a_restart_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rate_restart_r |=> !rate_restart_r);
`endif

endmodule
