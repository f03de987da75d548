// Self-test stimulus capture

module chw_st_capture;
  import chw_pkg::*;

  localparam int PES = 8;
  localparam int ROW[PES] = '{0, 0, 1, 1, 14, 17, 30, 31};
  localparam int COL[PES] = '{0, 1, 0, 1, 15, 2, 30, 31};

  act_lane_t   [PES-1:0]      act;
  logic        [PES-1:0][7:0] wgt;
  drain_lane_t [PES-1:0]      drain;
  int                         handle;
  bit                         done;
  string                      path;

  // Tap the inputs of the sampled PEs
  for (genvar k = 0; k < PES; k++) begin : g_tap
    assign act[k]   = tb.u_array.g_row[ROW[k]].g_col[COL[k]].u_pe.i_act;
    assign wgt[k]   = tb.u_array.g_row[ROW[k]].g_col[COL[k]].u_pe.i_wgt;
    assign drain[k] = tb.u_array.g_row[ROW[k]].g_col[COL[k]].u_pe.i_drain;
  end

  initial begin
    handle = 0;
    done   = 1'b0;
    if ($value$plusargs("capture=%s", path)) begin
      handle = $fopen(path, "w");
      $fdisplay(handle, "# PE inputs per cycle of the first self-test pass: reset, then per PE act wgt drain");
      $fwrite(handle, "# PEs");
      for (int k = 0; k < PES; k++) $fwrite(handle, " %0d,%0d", ROW[k], COL[k]);
      $fdisplay(handle, "");
      $display("capture: PE inputs to %s", path);
    end
  end

  // Write one line per cycle until the first pass has ended
  always @(posedge tb.clk) begin
    if (handle != 0 && !done) begin
      $fwrite(handle, "%0d", tb.rst_n);
      for (int k = 0; k < PES; k++) begin
        $fwrite(handle, " %03h %02h %09h", act[k], wgt[k], drain[k]);
      end
      $fdisplay(handle, "");
      if (tb.dut.status_r.passes != 0) begin
        done = 1'b1;
        $fclose(handle);
        $display("capture: closed after the first pass");
      end
    end
  end

endmodule

bind tb chw_st_capture u_capture ();
