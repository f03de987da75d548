// Depthwise MAC lane

module chw_dw_lane
  import chw_pkg::*;
  import chw_dw_pkg::*;
#(
    parameter int N = ARRAY_DIM,
    parameter int LANE = 0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // Step control and line buffer bytes of this lane, one byte per slot
    input dw_ctl_t                   i_ctl,
    input logic [DW_SLOTS-1:0][7:0]  i_even,
    input logic [DW_SLOTS-1:0][7:0]  i_odd,
    input logic [71:0]               i_wgt,

    // Results at the drain taps of the three modes, and the TRIPLE timing at the PERF and DUAL taps
    output dw_pair_t [DW_TAPS-1:0] o_tap,
    output logic                   o_fill,
    output logic                   o_fill_dual
);

  localparam int TAP_PERF = LANE / 2;
  localparam int TAP_DUAL = LANE % (N / 2);
  localparam int TAP_TRIPLE = LANE % (N / 4);
  localparam int DEPTH = (LANE < N / 2) ? LANE : LANE / 2;
  localparam bit TRIPLE_ODD = (LANE / (N / 4)) == 2;
  localparam int PSUM_W = 18;

  // Line entry, each pixel with its own tile mode
  typedef struct packed {
    mode_e    mode0;
    mode_e    mode1;
    dw_pair_t pair;
  } entry_t;

  logic     [2:0][7:0]         col_a;
  logic     [2:0][7:0]         col_b;
  logic     [71:0]             win_nxt;

  // Keep each lane's window, weights, products and result apart, because copies of one output
  // run on different lanes with the same data and a merged register would be shared
  (* keep = "true", dont_touch = "true" *) logic [71:0]       win_r;
  (* keep = "true", dont_touch = "true" *) logic [71:0]       wgt_r;
  (* keep = "true", dont_touch = "true" *) logic [143:0]      prod_r;
  (* keep = "true", dont_touch = "true" *) logic [ACC_W-1:0]  acc_r;
  logic     [2:0][PSUM_W-1:0]  psum_r;
  logic                        win_v_r;
  logic                        win_odd_r;
  mode_e                       win_mode_r;
  logic                        prod_v_r;
  logic                        prod_odd_r;
  mode_e                       prod_mode_r;
  logic                        psum_v_r;
  logic                        psum_odd_r;
  mode_e                       psum_mode_r;
  logic                        acc_v_r;
  logic                        acc_odd_r;
  mode_e                       acc_mode_r;
  logic                        hold_v_r;
  mode_e                       hold_mode_r;
  logic     [ACC_W-1:0]        hold_r;
  entry_t                      push;
  entry_t                      line_r [DEPTH+1];

  // Pick one byte per kernel row for each new column
  always_comb begin
    for (int r = 0; r < 3; r++) begin
      logic [7:0] byte_a;
      logic [7:0] byte_b;
      byte_a = i_ctl.bank_a ? i_odd[i_ctl.slot[r]] : i_even[i_ctl.slot[r]];
      byte_b = i_ctl.bank_b ? i_odd[i_ctl.slot[r]] : i_even[i_ctl.slot[r]];
      col_a[r] = (i_ctl.pad_a || i_ctl.pad_row[r]) ? i_ctl.pad_value : byte_a;
      col_b[r] = (i_ctl.pad_b || i_ctl.pad_row[r]) ? i_ctl.pad_value : byte_b;
    end
  end

  // Shift one or two columns into the window
  always_comb begin
    win_nxt = win_r;
    for (int r = 0; r < 3; r++) begin
      if (i_ctl.two) begin
        win_nxt[8*(3*r)+:8]   = win_r[8*(3*r+2)+:8];
        win_nxt[8*(3*r+1)+:8] = col_a[r];
        win_nxt[8*(3*r+2)+:8] = col_b[r];
      end else begin
        win_nxt[8*(3*r)+:8]   = win_r[8*(3*r+1)+:8];
        win_nxt[8*(3*r+1)+:8] = win_r[8*(3*r+2)+:8];
        win_nxt[8*(3*r+2)+:8] = col_a[r];
      end
    end
    if (i_ctl.clear) begin
      win_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      win_r      <= '0;
      win_v_r    <= 1'b0;
      win_odd_r  <= 1'b0;
      win_mode_r <= MODE_PERF;
    end else begin
      if (i_ctl.step) begin
        win_r <= win_nxt;
      end
      win_v_r    <= i_ctl.produce;
      win_odd_r  <= i_ctl.odd;
      win_mode_r <= i_ctl.mode;
    end
  end

  // Load the tile's weights with its first columns
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wgt_r <= '0;
    end else if (i_ctl.load_wgt) begin
      wgt_r <= i_wgt;
    end
  end

  // Multiply the nine taps
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      prod_r      <= '0;
      prod_v_r    <= 1'b0;
      prod_odd_r  <= 1'b0;
      prod_mode_r <= MODE_PERF;
    end else begin
      for (int k = 0; k < 9; k++) begin
        prod_r[16*k+:16] <= 16'($signed(win_r[8*k+:8]) * $signed(wgt_r[8*k+:8]));
      end
      prod_v_r    <= win_v_r;
      prod_odd_r  <= win_odd_r;
      prod_mode_r <= win_mode_r;
    end
  end

  // Add the products of each kernel row
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      psum_r      <= '0;
      psum_v_r    <= 1'b0;
      psum_odd_r  <= 1'b0;
      psum_mode_r <= MODE_PERF;
    end else begin
      for (int r = 0; r < 3; r++) begin
        psum_r[r] <= PSUM_W'($signed(prod_r[16*(3*r)+:16])) + PSUM_W'($signed(prod_r[16*(3*r+1)+:16]))
            + PSUM_W'($signed(prod_r[16*(3*r+2)+:16]));
      end
      psum_v_r    <= prod_v_r;
      psum_odd_r  <= prod_odd_r;
      psum_mode_r <= prod_mode_r;
    end
  end

  // Add the rows into the result
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      acc_r      <= '0;
      acc_v_r    <= 1'b0;
      acc_odd_r  <= 1'b0;
      acc_mode_r <= MODE_PERF;
    end else begin
      acc_r <= ACC_W'($signed(psum_r[0])) + ACC_W'($signed(psum_r[1])) + ACC_W'($signed(psum_r[2]));
      acc_v_r    <= psum_v_r;
      acc_odd_r  <= psum_odd_r;
      acc_mode_r <= psum_mode_r;
    end
  end

  // Hold an even pixel for the one cycle until its odd partner
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      hold_v_r    <= 1'b0;
      hold_mode_r <= MODE_PERF;
      hold_r      <= '0;
    end else if (acc_v_r && !acc_odd_r && acc_mode_r != MODE_TRIPLE) begin
      hold_v_r    <= 1'b1;
      hold_mode_r <= acc_mode_r;
      hold_r      <= acc_r;
    end else begin
      hold_v_r    <= 1'b0;
      hold_mode_r <= MODE_PERF;
      hold_r      <= '0;
    end
  end

  // Push the even pixel from the hold and the odd pixel or TRIPLE copy from the result.
  // The two pixels of a pair keep separate valid and mode bits, because in PERF and DUAL
  // they are two of the three drain lanes that find a tile.
  always_comb begin
    push = '0;
    if (hold_v_r) begin
      push.mode0   = hold_mode_r;
      push.pair.v0 = 1'b1;
      push.pair.d0 = hold_r;
    end
    if (acc_v_r && acc_mode_r == MODE_TRIPLE) begin
      if (TRIPLE_ODD) begin
        push.mode1   = MODE_TRIPLE;
        push.pair.v1 = 1'b1;
        push.pair.d1 = acc_r;
      end else begin
        push.mode0   = MODE_TRIPLE;
        push.pair.v0 = 1'b1;
        push.pair.d0 = acc_r;
      end
    end else if (acc_v_r && acc_odd_r) begin
      push.mode1   = acc_mode_r;
      push.pair.v1 = 1'b1;
      push.pair.d1 = acc_r;
    end
  end

  // Delay the pairs to the drain cycle of each mode
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k <= DEPTH; k++) begin
        line_r[k] <= '0;
      end
    end else begin
      line_r[0] <= push;
      for (int k = 1; k <= DEPTH; k++) begin
        line_r[k] <= line_r[k-1];
      end
    end
  end

  // Keep each pixel of a line stage whose mode matches the tap
  function automatic dw_pair_t tap_pixels(entry_t stage, mode_e mode);
    tap_pixels = '0;
    if (stage.mode0 == mode) begin
      tap_pixels.v0 = stage.pair.v0;
      tap_pixels.d0 = stage.pair.d0;
    end
    if (stage.mode1 == mode) begin
      tap_pixels.v1 = stage.pair.v1;
      tap_pixels.d1 = stage.pair.d1;
    end
  endfunction

  assign o_tap[MODE_PERF]   = tap_pixels(line_r[TAP_PERF], MODE_PERF);
  assign o_tap[MODE_DUAL]   = tap_pixels(line_r[TAP_DUAL], MODE_DUAL);
  assign o_tap[MODE_TRIPLE] = tap_pixels(line_r[TAP_TRIPLE], MODE_TRIPLE);
  assign o_fill = (line_r[TAP_PERF].mode0 == MODE_TRIPLE && line_r[TAP_PERF].pair.v0)
      || (line_r[TAP_PERF].mode1 == MODE_TRIPLE && line_r[TAP_PERF].pair.v1);
  assign o_fill_dual = (line_r[TAP_DUAL].mode0 == MODE_TRIPLE && line_r[TAP_DUAL].pair.v0)
      || (line_r[TAP_DUAL].mode1 == MODE_TRIPLE && line_r[TAP_DUAL].pair.v1);

`ifndef SYNTHESIS
  // Pixels of a pair come one cycle apart
  a_pair_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && acc_v_r && !acc_odd_r && acc_mode_r != MODE_TRIPLE && !i_flush
        |=> acc_v_r && acc_odd_r);

  // Taps stay inside the line
  initial begin
    assert (TAP_PERF <= DEPTH && TAP_DUAL <= DEPTH && TAP_TRIPLE <= DEPTH)
    else $fatal(1, "chw_dw_lane: tap beyond the line");
  end
`endif

endmodule
