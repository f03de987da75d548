// Post-processing layer contexts

module chw_post_ctx
  import chw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    // Layer starts, with the configuration valid in the start cycle only
    input logic       i_start,
    input ctx_t       i_start_ctx,
    input layer_cfg_t i_cfg,

    // Pipeline switches to the head pixel's context
    input logic i_switch,
    input ctx_t i_switch_ctx,

    // Held contexts and the one that owns the pipeline
    output layer_cfg_t [LAYER_CTXS-1:0] o_ctx_cfg,
    output layer_cfg_t                  o_cfg,
    output ctx_t                        o_active_ctx,
    output logic       [LAYER_CTXS-1:0] o_fresh,

    // Poisoned reads and the contexts that were active for them
    input  logic                  i_poison,
    output logic                  o_poison,
    output logic [LAYER_CTXS-1:0] o_poison_ctx,

    // Constants of the active layer
    output logic                        o_int4,
    output logic                        o_int32,
    output logic                        o_pool_en,
    output logic                        o_average,
    output logic                        o_res_en,
    output logic                        o_pool3,
    output logic                        o_pool_stride2,
    output logic [                 7:0] o_out_zp,
    output logic [           DIM_W-1:0] o_out_w_m1,
    output logic [SPAD_BYTE_ADDR_W-1:0] o_pool_origin,
    output logic [                 7:0] o_clamp_lo,
    output logic [                 7:0] o_clamp_hi
);

  localparam int AW = SPAD_BYTE_ADDR_W;

  layer_cfg_t [LAYER_CTXS-1:0] ctx_cfg_r;
  layer_cfg_t                  cfg;
  logic       [LAYER_CTXS-1:0] fresh_r;
  ctx_t                        active_ctx_r;

  // Load a context on its layer start
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      ctx_cfg_r[i_start_ctx] <= i_cfg;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r <= '0;
    end else begin
      if (i_switch) begin
        fresh_r[i_switch_ctx] <= 1'b0;
      end
      if (i_start) begin
        fresh_r[i_start_ctx] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_ctx_r <= '0;
    end else if (i_switch) begin
      active_ctx_r <= i_switch_ctx;
    end
  end

  // Delay the active context to the reader's poison flag
  // The reader flags a response one cycle after it arrives, and a switch in that cycle has already
  // moved the active context on.
  ctx_t                  read_ctx_r;
  logic                  poison_r;
  logic [LAYER_CTXS-1:0] poison_ctx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_ctx_r <= '0;
    end else begin
      read_ctx_r <= active_ctx_r;
    end
  end

  // Hold poison and its context until the next layer's first pixel or an abort
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      poison_r     <= 1'b0;
      poison_ctx_r <= '0;
    end else if (i_poison) begin
      poison_r     <= 1'b1;
      poison_ctx_r <= poison_ctx_r | (LAYER_CTXS'(1) << read_ctx_r);
    end else if (i_switch) begin
      poison_r     <= 1'b0;
      poison_ctx_r <= '0;
    end
  end
  assign o_poison     = poison_r;
  assign o_poison_ctx = poison_ctx_r;

  // Read the settings of the context that owns the pipeline
  // The pipeline holds pixels of one context at a time, so every stage reads the same settings.
  assign cfg          = ctx_cfg_r[active_ctx_r];

  // Layer constants
  logic             int4_r;
  logic             int32_r;
  logic             pool_en_r;
  logic             average_r;
  logic             res_en_r;
  logic             pool3_r;
  logic             pool_stride2_r;
  logic [      7:0] out_zp_r;
  logic [DIM_W-1:0] out_w_m1_r;
  logic [   AW-1:0] pitch_sum_r;
  logic [   AW-1:0] pool_origin_r;
  logic [      7:0] clamp_lo_r;
  logic [      7:0] clamp_hi_r;

  // Register the format and option bits, which fan out to every lane
  // The active context changes only with the pipeline empty, and no pixel enters before the setup
  // steps have ended.
  always_ff @(posedge i_clk) begin
    int4_r         <= (cfg.out_fmt == FMT_INT4);
    int32_r        <= (cfg.out_fmt == FMT_INT32);
    pool_en_r      <= (cfg.pool != POOL_NONE);
    average_r      <= (cfg.pool == POOL_AVG);
    res_en_r       <= cfg.res_en;
    pool3_r        <= cfg.pool3;
    pool_stride2_r <= cfg.pool_stride2;
    out_zp_r       <= cfg.out_zp;
  end

  // Fold the clamp bounds and the format range into one pair
  logic signed [7:0] fmt_lo;
  logic signed [7:0] fmt_hi;
  logic signed [7:0] lo_fold;
  logic signed [7:0] hi_fold;
  logic signed [7:0] hi_floor;
  always_comb begin
    fmt_lo   = int4_r ? -8'sd8 : -8'sd128;
    fmt_hi   = int4_r ? 8'sd7 : 8'sd127;
    lo_fold  = ($signed(cfg.clamp_lo) > fmt_lo) ? $signed(cfg.clamp_lo) : fmt_lo;
    hi_floor = ($signed(cfg.clamp_hi) > fmt_lo) ? $signed(cfg.clamp_hi) : fmt_lo;
    hi_fold  = (hi_floor < fmt_hi) ? hi_floor : fmt_hi;
    if (lo_fold > hi_fold) begin
      lo_fold = hi_fold;
    end
  end

  always_ff @(posedge i_clk) begin
    out_w_m1_r    <= cfg.out_w - 1'b1;
    pitch_sum_r   <= cfg.out_row_pitch + AW'(cfg.out_pitch);
    pool_origin_r <= cfg.out_base + (pool3_r ? {pitch_sum_r[AW-2:0], 1'b0} : pitch_sum_r);
    clamp_lo_r    <= lo_fold;
    clamp_hi_r    <= hi_fold;
  end

  assign o_ctx_cfg      = ctx_cfg_r;
  assign o_cfg          = cfg;
  assign o_active_ctx   = active_ctx_r;
  assign o_fresh        = fresh_r;
  assign o_int4         = int4_r;
  assign o_int32        = int32_r;
  assign o_pool_en      = pool_en_r;
  assign o_average      = average_r;
  assign o_res_en       = res_en_r;
  assign o_pool3        = pool3_r;
  assign o_pool_stride2 = pool_stride2_r;
  assign o_out_zp       = out_zp_r;
  assign o_out_w_m1     = out_w_m1_r;
  assign o_pool_origin  = pool_origin_r;
  assign o_clamp_lo     = clamp_lo_r;
  assign o_clamp_hi     = clamp_hi_r;

`ifndef SYNTHESIS
  a_active_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_switch && !i_start |=> !fresh_r[active_ctx_r]);
`endif

endmodule
