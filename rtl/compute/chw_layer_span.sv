// Layer address spans

module chw_layer_span
  import chw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Layer start
    input logic       i_start,
    // Only the address and shape fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input layer_cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Byte spans of the layer, valid while o_done is high
    output logic                        o_done,
    output logic [SPAD_BYTE_ADDR_W-1:0] o_out_lo,
    output logic [SPAD_BYTE_ADDR_W-1:0] o_out_hi,
    output logic [SPAD_BYTE_ADDR_W-1:0] o_wgt_lo,
    output logic [SPAD_BYTE_ADDR_W-1:0] o_wgt_hi,
    output logic [SPAD_BYTE_ADDR_W-1:0] o_param_lo,
    output logic [SPAD_BYTE_ADDR_W-1:0] o_param_hi
);

  localparam int ADDR_W = SPAD_BYTE_ADDR_W;
  localparam int PROD_W = 32;
  localparam int SUM_W = PROD_W + 2;
  localparam int STEPS = CH_W;
  localparam int STEP_W = $clog2(STEPS + 1);
  localparam int PRODUCTS = 3;

  typedef enum logic [1:0] {
    S_IDLE,
    S_MULTIPLY,
    S_SUM,
    S_DONE
  } state_e;

  // Products: output rows, output columns, weight vectors
  localparam int P_OUT_ROWS = 0;
  localparam int P_OUT_COLS = 1;
  localparam int P_WGT = 2;

  state_e                            state_r;
  logic   [  STEP_W-1:0]             step_r;
  logic   [PRODUCTS-1:0][PROD_W-1:0] mcand_r;
  logic   [PRODUCTS-1:0][  CH_W-1:0] mplier_r;
  logic   [PRODUCTS-1:0][PROD_W-1:0] acc_r;

  // Fields kept for the sums
  logic   [  ADDR_W-1:0]             out_base_r;
  logic   [  ADDR_W-1:0]             wgt_base_r;
  logic   [  ADDR_W-1:0]             param_base_r;
  logic   [    CH_W+2:0]             pix_bytes_r;
  logic   [    CH_W+4:0]             param_bytes_r;
  logic   [   SUM_W-1:0]             out_part_r;
  logic   [   SUM_W-1:0]             out_end_r;
  logic   [   SUM_W-1:0]             wgt_end_r;
  logic   [   SUM_W-1:0]             param_end_r;

  // Clamp a sum past the address space to its top byte
  function automatic logic [ADDR_W-1:0] clamp(input logic [SUM_W-1:0] sum);
    return (sum[SUM_W-1:ADDR_W] != '0) ? '1 : sum[ADDR_W-1:0];
  endfunction

  // Step the state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_IDLE;
      step_r  <= '0;
    end else if (i_start) begin
      state_r <= S_MULTIPLY;
      step_r  <= STEP_W'(STEPS);
    end else begin
      case (state_r)
        S_MULTIPLY: begin
          step_r <= step_r - 1'b1;
          if (step_r == STEP_W'(1)) begin
            state_r <= S_SUM;
          end
        end
        S_SUM:   state_r <= S_DONE;
        default: ;
      endcase
    end
  end

  // Multiply by shift and add, one multiplier bit per cycle
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      mcand_r[P_OUT_ROWS]  <= PROD_W'(i_cfg.out_row_pitch);
      mplier_r[P_OUT_ROWS] <= CH_W'(i_cfg.out_h - 1'b1);
      mcand_r[P_OUT_COLS]  <= PROD_W'(i_cfg.out_pitch);
      mplier_r[P_OUT_COLS] <= CH_W'(i_cfg.out_w - 1'b1);
      mcand_r[P_WGT]       <= PROD_W'(i_cfg.wgt_pitch);
      mplier_r[P_WGT]      <= i_cfg.c_out;
      acc_r                <= '0;
    end else if (state_r == S_MULTIPLY) begin
      for (int p = 0; p < PRODUCTS; p++) begin
        if (mplier_r[p][0]) begin
          acc_r[p] <= acc_r[p] + mcand_r[p];
        end
        mcand_r[p]  <= mcand_r[p] << 1;
        mplier_r[p] <= mplier_r[p] >> 1;
      end
    end
  end

  // Capture the bases and byte counts
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      out_base_r    <= i_cfg.out_base;
      wgt_base_r    <= i_cfg.wgt_base;
      param_base_r  <= i_cfg.param_base;
      param_bytes_r <= (CH_W + 5)'(PARAM_HEADER_BYTES) + ((CH_W + 5)'(i_cfg.c_out) << 4);
      case (i_cfg.out_fmt)
        FMT_INT32: pix_bytes_r <= (CH_W + 3)'(i_cfg.c_out) << 2;
        FMT_INT4:  pix_bytes_r <= (CH_W + 3)'(i_cfg.c_out[CH_W-1:1]) + (CH_W + 3)'(i_cfg.c_out[0]);
        default:   pix_bytes_r <= (CH_W + 3)'(i_cfg.c_out);
      endcase
    end
  end

  // Add the products to the bases in two stages
  always_ff @(posedge i_clk) begin
    if ((state_r == S_MULTIPLY) && (step_r == STEP_W'(1))) begin
      out_part_r <= SUM_W'(out_base_r) + SUM_W'(pix_bytes_r) - 1'b1;
    end
    if (state_r == S_SUM) begin
      out_end_r   <= out_part_r + SUM_W'(acc_r[P_OUT_ROWS]) + SUM_W'(acc_r[P_OUT_COLS]);
      wgt_end_r   <= SUM_W'(wgt_base_r) + SUM_W'(acc_r[P_WGT]) - 1'b1;
      param_end_r <= SUM_W'(param_base_r) + SUM_W'(param_bytes_r) - 1'b1;
    end
  end

  assign o_done     = (state_r == S_DONE);
  assign o_out_lo   = out_base_r;
  assign o_out_hi   = clamp(out_end_r);
  assign o_wgt_lo   = wgt_base_r;
  assign o_wgt_hi   = clamp(wgt_end_r);
  assign o_param_lo = param_base_r;
  assign o_param_hi = clamp(param_end_r);

`ifndef SYNTHESIS
  // Spans stay valid until the next start
  a_done_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_done && !i_start |=> o_done);
`endif

endmodule
