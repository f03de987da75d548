// Self-test stimulus capture

module chw_st_capture;
  import chw_pkg::*;

  localparam int PES = 6;
  localparam int ROW[PES] = '{0, 0, 14, 14, 15, 15};
  localparam int COL[PES] = '{0, 31, 16, 17, 16, 17};
  localparam int TAILS = 2;
  localparam int TAIL_ROW[TAILS] = '{31, 31};
  localparam int TAIL_COL[TAILS] = '{0, 31};
  localparam int VOTERS = ARRAY_DIM / 2;

  logic        [   PES-1:0]            clear;
  logic        [   PES-1:0]            test;
  act_lane_t   [   PES-1:0]            act;
  logic        [   PES-1:0][      7:0] wgt;
  drain_lane_t [   PES-1:0]            drain;
  logic        [ TAILS-1:0]            tail_clear;
  logic        [ TAILS-1:0]            tail_test;
  act_lane_t   [ TAILS-1:0]            tail_act;
  logic        [ TAILS-1:0][      7:0] tail_wgt;
  int                                  tail_handle;
  logic        [VOTERS-1:0][ACC_W-1:0] copy_a;
  logic        [VOTERS-1:0][ACC_W-1:0] copy_b;
  logic        [VOTERS-1:0][ACC_W-1:0] copy_c;
  logic                                vote_taken;
  int                                  pe_handle;
  int                                  vote_handle;
  int                                  votes;
  bit                                  done;
  string                               path;

  // Tap the inputs of the sampled PEs
  for (genvar k = 0; k < PES; k++) begin : g_tap
    assign clear[k] = tb.u_array.g_row[ROW[k]].g_col[COL[k]].u_pe.i_clear;
    assign test[k]  = tb.u_array.g_row[ROW[k]].g_col[COL[k]].u_pe.i_test;
    assign act[k]   = tb.u_array.g_row[ROW[k]].g_col[COL[k]].u_pe.i_act;
    assign wgt[k]   = tb.u_array.g_row[ROW[k]].g_col[COL[k]].u_pe.i_wgt;
    assign drain[k] = tb.u_array.g_row[ROW[k]].g_col[COL[k]].u_pe.i_drain;
  end

  // Tap the inputs of the sampled tail PEs, which take no drain input
  for (genvar k = 0; k < TAILS; k++) begin : g_tail_tap
    assign tail_clear[k] = tb.u_array.g_row[TAIL_ROW[k]].g_col[TAIL_COL[k]].u_pe.i_clear;
    assign tail_test[k]  = tb.u_array.g_row[TAIL_ROW[k]].g_col[TAIL_COL[k]].u_pe.i_test;
    assign tail_act[k]   = tb.u_array.g_row[TAIL_ROW[k]].g_col[TAIL_COL[k]].u_pe.i_act;
    assign tail_wgt[k]   = tb.u_array.g_row[TAIL_ROW[k]].g_col[TAIL_COL[k]].u_pe.i_wgt;
  end

  // Tap the inputs of every voter
  for (genvar m = 0; m < VOTERS; m++) begin : g_vote_tap
    assign copy_a[m] = tb.u_drain.u_out.g_vote[m].g_voter.u_vote.i_copy_a;
    assign copy_b[m] = tb.u_drain.u_out.g_vote[m].g_voter.u_vote.i_copy_b;
    assign copy_c[m] = tb.u_drain.u_out.g_vote[m].g_voter.u_vote.i_copy_c;
  end

  // Take the vote only where it enters a pixel
  assign vote_taken = tb.u_drain.u_out.dec_valid_r && tb.u_drain.u_out.advance &&
      (tb.u_drain.u_out.dec_mode_r == MODE_TRIPLE);

  initial begin
    pe_handle   = 0;
    tail_handle = 0;
    vote_handle = 0;
    votes       = 0;
    done        = 1'b0;
    if ($value$plusargs("capture_pe=%s", path)) begin
      pe_handle = $fopen(path, "w");
      $fdisplay(pe_handle, "# PE inputs in every cycle of the first self-test pass");
      $fdisplay(pe_handle, "# ports i_rst_n:1 i_clear:1 i_test:1 i_act:12 i_wgt:8 i_drain:33");
      $fwrite(pe_handle, "# instances");
      for (int k = 0; k < PES; k++) $fwrite(pe_handle, " pe_%0d_%0d", ROW[k], COL[k]);
      $fdisplay(pe_handle, "");
      $display("capture: PE inputs to %s", path);
    end
    if ($value$plusargs("capture_tail=%s", path)) begin
      tail_handle = $fopen(path, "w");
      $fdisplay(tail_handle,
                "# Drain chain tail PE inputs in every cycle of the first self-test pass");
      $fdisplay(tail_handle, "# ports i_rst_n:1 i_clear:1 i_test:1 i_act:12 i_wgt:8");
      $fwrite(tail_handle, "# instances");
      for (int k = 0; k < TAILS; k++) $fwrite(tail_handle, " pe_%0d_%0d", TAIL_ROW[k], TAIL_COL[k]);
      $fdisplay(tail_handle, "");
      $display("capture: tail PE inputs to %s", path);
    end
    if ($value$plusargs("capture_vote=%s", path)) begin
      vote_handle = $fopen(path, "w");
      $fdisplay(
          vote_handle,
          "# Voter inputs in the cycles of the first self-test pass whose vote enters a pixel");
      $fdisplay(vote_handle, "# ports i_copy_a:32 i_copy_b:32 i_copy_c:32");
      $fwrite(vote_handle, "# instances");
      for (int m = 0; m < VOTERS; m++) $fwrite(vote_handle, " vote_%0d", m);
      $fdisplay(vote_handle, "");
      $display("capture: voter inputs to %s", path);
    end
  end

  // Write one line per cycle until the first pass has ended
  always @(posedge tb.clk) begin
    if (!done) begin
      if (pe_handle != 0) begin
        for (int k = 0; k < PES; k++) begin
          $fwrite(pe_handle, "%s%0d %0d %0d %03h %02h %09h", (k == 0) ? "" : " ", tb.rst_n,
                  clear[k], test[k], act[k], wgt[k], drain[k]);
        end
        $fdisplay(pe_handle, "");
      end

      if (tail_handle != 0) begin
        for (int k = 0; k < TAILS; k++) begin
          $fwrite(tail_handle, "%s%0d %0d %0d %03h %02h", (k == 0) ? "" : " ", tb.rst_n,
                  tail_clear[k], tail_test[k], tail_act[k], tail_wgt[k]);
        end
        $fdisplay(tail_handle, "");
      end

      if (vote_handle != 0 && vote_taken) begin
        votes++;
        for (int m = 0; m < VOTERS; m++) begin
          $fwrite(vote_handle, "%s%08h %08h %08h", (m == 0) ? "" : " ", copy_a[m], copy_b[m],
                  copy_c[m]);
        end
        $fdisplay(vote_handle, "");
      end

      if (tb.dut.status_r.passes != 0) begin
        done = 1'b1;
        if (pe_handle != 0) $fclose(pe_handle);
        if (tail_handle != 0) $fclose(tail_handle);
        if (vote_handle != 0) $fclose(vote_handle);
        $display("capture: closed after the first pass, %0d voted pixels", votes);

        // Stop here, since the later tests of the testbench add nothing to the capture
        $finish;
      end
    end
  end

endmodule

bind tb chw_st_capture u_capture ();
