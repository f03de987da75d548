// Depthwise window stream

module chw_dw_stream
  import chw_pkg::*;
  import chw_dw_pkg::*;
#(
    parameter int N = ARRAY_DIM
) (
    input logic i_clk,
    input logic i_rst_n,

    // Layer control
    input  layer_cfg_t i_cfg,
    input  logic       i_start,
    input  ctx_t       i_start_ctx,
    input  logic       i_abort,
    input  logic       i_release,
    input  logic       i_drop,
    output logic       o_busy,

    // Fetched tiles
    input  logic                i_entry_valid,
    input  dw_entry_t           i_entry,
    output logic                o_entry_pop,
    output logic [DW_SLOTS-1:0] o_slots,
    output logic [1:0]          o_pass,

    // Line buffer reads, even and odd columns, and the reads that reach the RAM next cycle
    output logic [1:0]                   o_lb_re,
    output logic [1:0][DW_LB_ADDR_W-1:0] o_lb_raddr,
    output logic [DW_SLOTS-1:0]          o_lb_slots,
    output logic [1:0]                   o_next_re,
    output logic [1:0][DW_LB_ADDR_W-1:0] o_next_raddr,

    // Lane control copies, aligned with the read data
    output dw_ctl_t [DW_CTL_COPIES-1:0] o_ctl,

    // Tile tags to the drain checker
    output logic      o_tag_valid,
    output tile_tag_t o_tag
);

  localparam int STEP_W = $clog2(N + 1);
  localparam int CTL_W = $bits(dw_ctl_t);

  // Layer constants of each context, and those of the tile being streamed
  logic signed [  DW_POS_W-1:0] in_w_r      [LAYER_CTXS];
  logic        [LAYER_CTXS-1:0] stride2_r;
  logic        [           7:0] pad_value_r [LAYER_CTXS];
  logic signed [  DW_POS_W-1:0] in_w;
  logic                         stride2;
  logic                         entry_stride2;

  // Tile being streamed
  logic                       active_r;
  dw_entry_t                  tile_r;
  logic        [  STEP_W-1:0] step_r;
  logic        [  STEP_W-1:0] last_step;
  logic                       tick_r;
  logic signed [DW_POS_W-1:0] col_r;

  // Step decode
  logic                       tick;
  logic                       finish;
  logic                       load;
  logic                       two;
  logic                       produce;
  logic                       clear;
  logic signed [DW_POS_W-1:0] col_b;
  logic                       pad_a;
  logic                       pad_b;
  logic        [  STEP_W-1:0] pixel;
  logic        [         1:0] lb_re;
  logic        [         1:0][DW_LB_ADDR_W-1:0] lb_raddr;
  logic        [         1:0] lb_re_r;
  logic        [DW_SLOTS-1:0] lb_slots_r;
  logic        [         1:0][DW_LB_ADDR_W-1:0] lb_raddr_r;
  dw_ctl_t                    ctl;
  dw_ctl_t     [DW_CTL_COPIES-1:0] ctl_read;
  logic        [         2:0] tail_r;
  logic                       tag_valid_r;
  tile_tag_t                  tag_r;

  // Capture layer constants at start
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      in_w_r[i_start_ctx]      <= DW_POS_W'(i_cfg.in_w);
      stride2_r[i_start_ctx]   <= i_cfg.stride2;
      pad_value_r[i_start_ctx] <= i_cfg.pad_value;
    end
  end

  assign in_w          = in_w_r[tile_r.tag.ctx];
  assign stride2       = stride2_r[tile_r.tag.ctx];
  assign entry_stride2 = stride2_r[i_entry.tag.ctx];

  // Decode the step of this cycle
  assign last_step = (tile_r.tag.mode == MODE_TRIPLE) ? STEP_W'(N / 2) : STEP_W'(N);
  assign tick      = active_r && ((tile_r.tag.mode != MODE_TRIPLE) || !tick_r);
  // A TRIPLE tile ends one cycle after its last step, so that the next tile keeps the two-cycle step
  assign finish    = (tile_r.tag.mode == MODE_TRIPLE) ? active_r && (step_r == last_step + 1'b1)
                                                      : tick && (step_r == last_step);
  assign load      = i_entry_valid && (!active_r || finish) && i_release && !i_drop && !i_abort;
  assign pixel     = step_r - 1'b1;
  assign produce   = (step_r != '0);
  assign clear     = produce && (pixel >= tile_r.tag.pixels);
  assign two       = stride2 ? produce : !produce;
  assign col_b     = col_r + 1'b1;
  assign pad_a     = (col_r < 0) || (col_r >= in_w);
  assign pad_b     = (col_b < 0) || (col_b >= in_w);

  // Read the new columns of this step
  always_comb begin
    lb_re    = '0;
    lb_raddr = '0;
    if (tick && !clear) begin
      if (!pad_a) begin
        lb_re[col_r[0]]    = 1'b1;
        lb_raddr[col_r[0]] = col_r[DW_COL_W-1:1];
      end
      if (two && !pad_b) begin
        lb_re[col_b[0]]    = 1'b1;
        lb_raddr[col_b[0]] = col_b[DW_COL_W-1:1];
      end
    end
  end

  // Register the read port in front of the macros, because its pins are not buffered
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      lb_re_r    <= '0;
      lb_slots_r <= '0;
    end else begin
      lb_re_r    <= lb_re;
      lb_slots_r <= tile_r.read_slots;
    end
  end

  always_ff @(posedge i_clk) begin
    lb_raddr_r <= lb_raddr;
  end

  assign o_lb_re      = lb_re_r;
  assign o_lb_raddr   = lb_raddr_r;
  assign o_lb_slots   = lb_slots_r;
  assign o_next_re    = lb_re;
  assign o_next_raddr = lb_raddr;

  // Describe the step for the lanes
  always_comb begin
    ctl           = '0;
    ctl.mode      = tile_r.tag.mode;
    ctl.step      = tick;
    ctl.two       = two;
    ctl.bank_a    = col_r[0];
    ctl.bank_b    = col_b[0];
    ctl.pad_a     = pad_a;
    ctl.pad_b     = pad_b;
    ctl.pad_row   = ~tile_r.row_in;
    ctl.pad_value = pad_value_r[tile_r.tag.ctx];
    ctl.produce   = tick && produce;
    ctl.clear     = clear;
    ctl.odd       = pixel[0];
    ctl.load_wgt  = tick && !produce;
    for (int r = 0; r < 3; r++) begin
      ctl.slot[r] = DW_SLOT_W'(tile_r.y0) + DW_SLOT_W'(r);
    end
  end

  // Walk the steps of a tile
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      active_r <= 1'b0;
      tick_r   <= 1'b0;
      step_r   <= '0;
    end else if (load) begin
      active_r <= 1'b1;
      tick_r   <= 1'b0;
      step_r   <= i_entry.cont ? STEP_W'(1) : '0;
    end else if (finish) begin
      active_r <= 1'b0;
    end else if (active_r) begin
      tick_r <= !tick_r;
      if (tick) begin
        step_r <= step_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    // Start a continuing tile at its first pixel, because the window already holds its first columns
    if (load) begin
      tile_r <= i_entry;
      if (!i_entry.cont) begin
        col_r <= i_entry.xs;
      end else if (entry_stride2) begin
        col_r <= i_entry.xs + DW_POS_W'(1);
      end else begin
        col_r <= i_entry.xs + DW_POS_W'(2);
      end
    end else if (tick) begin
      col_r <= two ? col_r + DW_POS_W'(2) : col_r + DW_POS_W'(1);
    end
  end

  // Delay the lane control to the read data, one stage at the RAM port and one in the RAM.
  // Each copy group of lanes takes its own two stages from the fork, so that one upset of a
  // produce, mode or step bit reaches one copy of an output only.
  for (genvar k = 0; k < DW_CTL_COPIES; k++) begin : g_ctl_copy
    chw_keep_reg #(
        .WIDTH(CTL_W)
    ) u_ctl_read (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (1'b1),
        .i_d    (i_abort ? '0 : ctl),
        .o_q    (ctl_read[k])
    );

    chw_keep_reg #(
        .WIDTH(CTL_W)
    ) u_ctl_lane (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (1'b1),
        .i_d    (i_abort ? '0 : ctl_read[k]),
        .o_q    (o_ctl[k])
    );
  end

  // Count the steps still ahead of the lanes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      tail_r <= '0;
    end else begin
      if (tick) begin
        tail_r <= 3'd5;
      end else if (tail_r != '0) begin
        tail_r <= tail_r - 1'b1;
      end
    end
  end

  assign o_entry_pop = load;
  assign o_slots     = active_r ? tile_r.read_slots : '0;
  assign o_pass      = tile_r.pass;
  assign o_busy      = active_r || (tail_r != '0);

  // Send the tag as the tile enters the lanes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_valid_r <= 1'b0;
      o_tag_valid <= 1'b0;
    end else begin
      tag_valid_r <= load;
      o_tag_valid <= tag_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      tag_r <= i_entry.tag;
    end
    if (tag_valid_r) begin
      o_tag <= tag_r;
    end
  end

  // Fields the stream does not use
  logic unused;
  assign unused = ^{i_cfg, pixel[STEP_W-1], tile_r};

`ifndef SYNTHESIS
  // Tiles leave the lanes at least 32 cycles apart
  a_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && load |=> !load [* N-1]);


  // Two reads of one step fall in different banks
  a_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tick && two && !clear && !pad_a && !pad_b |-> col_r[0] != col_b[0]);

  // The stream takes only tiles that are fetched
  a_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_entry_pop |-> i_entry_valid);
`endif

endmodule
