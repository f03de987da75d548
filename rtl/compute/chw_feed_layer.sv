// Feeder layer constants

module chw_feed_layer
  import chw_pkg::*;
  import chw_feed_pkg::*;
#(
    parameter int N = ARRAY_DIM,
    parameter bit ENABLE_INT4 = 1'b1
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_start,
    // Only the input and weight geometry fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  layer_cfg_t                                i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output feed_layer_t                               o_layer,
    output logic        [N-1:0][SPAD_WORD_ADDR_W-1:0] o_wgt_offset,
    output logic                                      o_ready
);

  localparam int LANE_BITS = (N > 1) ? $clog2(N) : 1;
  localparam int PAIRS = (LANE_BITS + 1) / 2;
  localparam int K_W = KWORDS_W + 3;

  // Descriptor fields the feeder uses
  typedef struct packed {
    logic                        int4;
    logic [CH_W-1:0]             c_in;
    logic [2:0]                  kh;
    logic [2:0]                  kw;
    logic [DIM_W-1:0]            in_h;
    logic [DIM_W-1:0]            in_w;
    logic [SPAD_BYTE_ADDR_W-1:0] in_row_pitch;
    logic [15:0]                 in_pitch;
    logic [7:0]                  pad_value;
    logic [SPAD_BYTE_ADDR_W-1:0] wgt_pitch;
  } snap_t;

  typedef enum logic [2:0] {
    S_START,
    S_ROW,
    S_COL,
    S_FINISH,
    S_READY
  } state_e;

  snap_t                                                                          cfg_now;
  snap_t                                                                          snap_r;
  state_e                                                                         state_r;
  logic        [          KDIM_W-1:0]                                             count_r;
  logic        [            CH_W-1:0]                                             cbytes_r;
  logic        [             K_W-1:0]                                             row_bytes_r;
  logic        [             K_W-1:0]                                             k_bytes_r;
  feed_layer_t                                                                    layer_r;
  logic        [SPAD_WORD_ADDR_W-1:0]                                             pitch_w;
  logic        [               N-1:0][           PAIRS-1:0][SPAD_WORD_ADDR_W-1:0] pair_r;
  logic        [               N-1:0][SPAD_WORD_ADDR_W-1:0]                       offset_r;

  always_comb begin
    cfg_now              = '0;
    cfg_now.int4         = ENABLE_INT4 && i_cfg.int4;
    cfg_now.c_in         = i_cfg.c_in;
    cfg_now.kh           = i_cfg.kh;
    cfg_now.kw           = i_cfg.kw;
    cfg_now.in_h         = i_cfg.in_h;
    cfg_now.in_w         = i_cfg.in_w;
    cfg_now.in_row_pitch = i_cfg.in_row_pitch;
    cfg_now.in_pitch     = i_cfg.in_pitch;
    cfg_now.pad_value    = i_cfg.pad_value;
    cfg_now.wgt_pitch    = i_cfg.wgt_pitch;
  end

  // Recompute from the descriptor fields taken at the layer start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_r  <= '0;
      state_r <= S_START;
      count_r <= '0;
    end else if (i_start) begin
      snap_r  <= cfg_now;
      state_r <= S_START;
      count_r <= '0;
    end else begin
      case (state_r)
        S_START: begin
          state_r <= S_ROW;
          count_r <= '0;
        end
        S_ROW: begin
          count_r <= count_r + 1'b1;
          if (count_r == snap_r.kw - 1'b1) begin
            state_r <= S_COL;
            count_r <= '0;
          end
        end
        S_COL: begin
          count_r <= count_r + 1'b1;
          if (count_r == snap_r.kh - 1'b1) begin
            state_r <= S_FINISH;
          end
        end
        S_FINISH: state_r <= S_READY;
        default:  state_r <= S_READY;
      endcase
    end
  end

  // Sum the reduction length by stepping, kw then kh times
  always_ff @(posedge i_clk) begin
    case (state_r)
      S_START: begin
        cbytes_r    <= snap_r.int4 ? CH_W'(({1'b0, snap_r.c_in} + 1'b1) >> 1) : snap_r.c_in;
        row_bytes_r <= '0;
        k_bytes_r   <= '0;
      end
      S_ROW:   row_bytes_r <= row_bytes_r + K_W'(cbytes_r);
      S_COL:   k_bytes_r <= k_bytes_r + row_bytes_r;
      default: ;
    endcase
  end

  // Register the derived constants
  always_ff @(posedge i_clk) begin
    if (state_r == S_FINISH) begin
      layer_r.int4 <= snap_r.int4;
      layer_r.odd4 <= snap_r.int4 && snap_r.c_in[0];
      layer_r.cbytes_m1 <= cbytes_r - 1'b1;
      layer_r.wpp_m1 <= WPP_W'((cbytes_r - 1'b1) >> 3);
      layer_r.kh_m1 <= snap_r.kh - 1'b1;
      layer_r.kw_m1 <= snap_r.kw - 1'b1;
      layer_r.in_h <= snap_r.in_h;
      layer_r.in_w <= snap_r.in_w;
      layer_r.pitch_w <= SPAD_WORD_ADDR_W'(snap_r.in_pitch[15:3]);
      layer_r.row_pitch_w <= snap_r.in_row_pitch[SPAD_BYTE_ADDR_W-1:3];
      layer_r.pad <= with_parity(snap_r.int4 ? {2{snap_r.pad_value[3:0]}} : snap_r.pad_value);
      layer_r.pad_masked <= with_parity({4'b0, snap_r.pad_value[3:0]});
      layer_r.kwords_m1 <= KWORDS_W'((k_bytes_r - 1'b1) >> 3);
      layer_r.ops_m1 <= k_bytes_r - 1'b1;
    end
  end

  // Offset of weight lane c as c times the pitch, two bits of c per first-stage adder
  assign pitch_w = snap_r.wgt_pitch[SPAD_BYTE_ADDR_W-1:3];

  for (genvar c = 0; c < N; c++) begin : g_offset
    localparam logic [LANE_BITS:0] LANE = (LANE_BITS + 1)'(c);

    for (genvar p = 0; p < PAIRS; p++) begin : g_pair
      logic [SPAD_WORD_ADDR_W-1:0] low_term;
      logic [SPAD_WORD_ADDR_W-1:0] high_term;

      assign low_term  = LANE[2*p] ? (pitch_w << (2 * p)) : '0;
      assign high_term = (2 * p + 1 < LANE_BITS) && LANE[2*p+1] ? (pitch_w << (2 * p + 1)) : '0;

      always_ff @(posedge i_clk) begin
        pair_r[c][p] <= low_term + high_term;
      end
    end

    always_ff @(posedge i_clk) begin
      logic [SPAD_WORD_ADDR_W-1:0] sum;
      sum = '0;
      for (int p = 0; p < PAIRS; p++) begin
        sum = sum + pair_r[c][p];
      end
      offset_r[c] <= sum;
    end
  end

  assign o_layer      = layer_r;
  assign o_wgt_offset = offset_r;
  assign o_ready      = (state_r == S_READY) && !i_start;

`ifndef SYNTHESIS
  a_start_drops_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |=> !o_ready);
  a_ready_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_ready |=> (o_ready || i_start));
`endif

endmodule
