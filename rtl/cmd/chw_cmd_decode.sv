// Descriptor decode and validation

module chw_cmd_decode
  import chw_pkg::*;
#(
    parameter bit ENABLE_TRIPLE = 1'b1,
    parameter bit ENABLE_INT4 = 1'b1,
    parameter bit ENABLE_DEPTHWISE = 1'b1
) (
    input  logic       [DESC_BYTES*8-1:0] i_desc,
    output logic                          o_is_layer,
    output logic                          o_wait,
    output xfer_t                         o_xfer,
    output layer_cfg_t                    o_layer,
    output logic                          o_error
);

  // Refuse DWCONV in a build without the depthwise engine
  localparam bit DW_ACCEPTED = ENABLE_DEPTHWISE;
  localparam int DW_MAX_IN_W = 256;

  localparam int SUM_W = DIM_W + 1;
  localparam int POOL_W_MAX = 256;

  logic       [     31:0] word         [DESC_WORDS];
  logic       [      3:0] opcode;
  logic       [      1:0] min_mode_raw;
  logic                   int4;
  logic                   is_xfer;
  logic                   is_conv;
  logic                   is_dw;
  logic       [SUM_W-1:0] span_h;
  logic       [SUM_W-1:0] span_w;
  logic       [SUM_W-1:0] reach_h;
  logic       [SUM_W-1:0] reach_w;
  logic       [SUM_W-1:0] expect_h;
  logic       [SUM_W-1:0] expect_w;
  logic       [SUM_W-1:0] pool_size;
  logic                   err_common;
  logic                   err_xfer;
  logic                   err_shape;
  logic                   err_align;
  logic                   err_format;
  logic                   err_pool;
  logic                   err_dw;
  layer_cfg_t             layer;

  // Split the descriptor into little-endian words
  always_comb begin
    for (int i = 0; i < DESC_WORDS; i++) begin
      word[i] = i_desc[32*i+:32];
    end
  end

  assign opcode              = word[0][3:0];
  assign min_mode_raw        = word[0][6:5];
  assign int4                = word[0][7];
  assign is_xfer             = (opcode == OP_LOAD) || (opcode == OP_STORE);
  assign is_conv             = (opcode == OP_CONV);
  assign is_dw               = (opcode == OP_DWCONV);

  // Transfer fields
  assign o_xfer.store        = (opcode == OP_STORE);
  assign o_xfer.mem_addr     = {word[2][7:0], word[1]};
  assign o_xfer.spad_addr    = word[3][19:0];
  assign o_xfer.run_bytes    = word[4][19:0];
  assign o_xfer.count1       = word[5][15:0];
  assign o_xfer.count2       = word[5][31:16];
  assign o_xfer.mem_stride1  = word[6];
  assign o_xfer.mem_stride2  = word[7];
  assign o_xfer.spad_stride1 = word[8][19:0];
  assign o_xfer.spad_stride2 = word[9][19:0];

  // Compute layer fields
  always_comb begin
    layer = '0;
    layer.depthwise = is_dw;
    layer.int4 = int4;
    layer.min_mode      = (min_mode_raw >= 2'd2) ? (ENABLE_TRIPLE ? MODE_TRIPLE : MODE_DUAL)
                                                 : mode_e'(min_mode_raw);
    layer.layer_id = word[0][31:16];
    layer.in_base = word[1][19:0];
    layer.in_h = word[2][9:0];
    layer.in_w = word[2][25:16];
    layer.in_row_pitch = word[3][19:0];
    layer.in_pitch = word[4][15:0];
    layer.c_in = word[4][27:16];
    layer.kh = word[5][2:0];
    layer.kw = word[5][5:3];
    layer.stride2 = word[5][6];
    layer.pad_top = word[5][9:8];
    layer.pad_bottom = word[5][11:10];
    layer.pad_left = word[5][13:12];
    layer.pad_right = word[5][15:14];
    layer.pad_value = word[5][23:16];
    layer.out_h = word[6][9:0];
    layer.out_w = word[6][25:16];
    layer.c_out = word[7][11:0];
    layer.wgt_base = word[8][19:0];
    layer.wgt_pitch = word[9][19:0];
    layer.out_base = word[10][19:0];
    layer.out_pitch = word[11][15:0];
    layer.out_row_pitch = word[12][19:0];
    layer.param_base = word[13][19:0];
    layer.out_zp = word[14][7:0];
    layer.clamp_lo = word[14][15:8];
    layer.clamp_hi = word[14][23:16];
    layer.out_fmt = out_fmt_e'(word[14][25:24]);
    layer.pool = pool_e'(word[14][27:26]);
    layer.pool3 = word[14][28];
    layer.pool_stride2 = word[14][29];
    layer.res_en = word[14][30];
  end

  assign o_layer = layer;

  // Check opcode, mode and build options
  assign err_common = !(is_xfer || is_conv || is_dw) || (min_mode_raw == 2'd3)
                      || (int4 && !is_xfer && !ENABLE_INT4) || (is_dw && !DW_ACCEPTED);

  // Check transfer counts
  assign err_xfer = (o_xfer.run_bytes == '0) || (o_xfer.count1 == '0) || (o_xfer.count2 == '0);

  // Check the kernel, sizes and the output size formula
  assign span_h = SUM_W'(layer.in_h) + SUM_W'(layer.pad_top) + SUM_W'(layer.pad_bottom);
  assign span_w = SUM_W'(layer.in_w) + SUM_W'(layer.pad_left) + SUM_W'(layer.pad_right);
  assign reach_h = span_h - SUM_W'(layer.kh);
  assign reach_w = span_w - SUM_W'(layer.kw);
  assign expect_h = (layer.stride2 ? (reach_h >> 1) : reach_h) + 1'b1;
  assign expect_w = (layer.stride2 ? (reach_w >> 1) : reach_w) + 1'b1;

  assign err_shape = (layer.kh == 3'd0) || (layer.kw == 3'd0) || (layer.in_h == '0)
                     || (layer.in_w == '0) || (layer.c_in == '0) || (layer.c_out == '0)
                     || (layer.out_h == '0) || (layer.out_w == '0)
                     || (span_h < SUM_W'(layer.kh)) || (span_w < SUM_W'(layer.kw))
                     || (expect_h != SUM_W'(layer.out_h)) || (expect_w != SUM_W'(layer.out_w));

  // Check 8-byte alignment of bases and pitches
  assign err_align = (layer.in_base[2:0] != '0) || (layer.in_pitch[2:0] != '0)
                     || (layer.in_row_pitch[2:0] != '0) || (layer.wgt_base[2:0] != '0)
                     || (layer.wgt_pitch[2:0] != '0) || (layer.out_base[2:0] != '0)
                     || (layer.out_pitch[2:0] != '0) || (layer.out_row_pitch[2:0] != '0)
                     || (layer.param_base[2:0] != '0);

  // Check output format and pooling
  assign err_format = (word[14][25:24] == 2'd3) || (word[14][27:26] == 2'd3)
                      || ((layer.out_fmt == FMT_INT32) && ((layer.pool != POOL_NONE) || layer.res_en));

  assign pool_size = layer.pool3 ? SUM_W'(3) : SUM_W'(2);
  assign err_pool  = (layer.pool != POOL_NONE)
                     && ((SUM_W'(layer.out_h) < pool_size) || (SUM_W'(layer.out_w) < pool_size)
                         || (SUM_W'(layer.out_w) > SUM_W'(POOL_W_MAX)));

  // Check the depthwise restrictions
  assign err_dw = is_dw && ((layer.kh != 3'd3) || (layer.kw != 3'd3) || int4 || (layer.c_out != layer.c_in)
                            || (SUM_W'(layer.in_w) > SUM_W'(DW_MAX_IN_W)));

  assign o_is_layer = is_conv || is_dw;
  assign o_wait = word[0][4];
  assign o_error    = err_common || (is_xfer && err_xfer)
                      || ((is_conv || is_dw) && (err_shape || err_align || err_format || err_pool || err_dw));

endmodule
