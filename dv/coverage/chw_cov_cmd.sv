// Command processor cover points

module chw_cov_cmd
  import chw_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input mode_state_e i_mode_state,
    input logic        i_layer_replay,
    input logic        i_cpl_valid,
    input completion_t i_cpl,
    input logic        i_layer_start,
    input layer_cfg_t  i_layer_cfg
);

  logic conv_start;

  assign conv_start = i_layer_start && !i_layer_cfg.depthwise;

  // Mode state transitions
  c_mst_run_quiesce :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mode_state == MST_RUN ##1 i_mode_state == MST_QUIESCE);
  c_mst_quiesce_drain :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mode_state == MST_QUIESCE ##1 i_mode_state == MST_DRAIN);
  c_mst_quiesce_run :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mode_state == MST_QUIESCE ##1 i_mode_state == MST_RUN);
  c_mst_drain_regroup :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mode_state == MST_DRAIN && !i_layer_replay ##1 i_mode_state == MST_REGROUP);
  c_mst_drain_regroup_layer_replay :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mode_state == MST_DRAIN && i_layer_replay ##1 i_mode_state == MST_REGROUP);
  c_mst_drain_run :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mode_state == MST_DRAIN ##1 i_mode_state == MST_RUN);
  c_mst_regroup_run :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mode_state == MST_REGROUP ##1 i_mode_state == MST_RUN);
  c_mst_regroup_resume :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mode_state == MST_REGROUP ##1 i_mode_state == MST_RESUME);
  c_mst_resume_run :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mode_state == MST_RESUME ##1 i_mode_state == MST_RUN);
  c_mst_resume_quiesce :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mode_state == MST_RESUME ##1 i_mode_state == MST_QUIESCE);

  // Job outcomes and abort causes
  c_job_ok :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cpl_valid && i_cpl.status == STATUS_OK);
  c_abort_bus_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cpl_valid && i_cpl.status == STATUS_BUS_ERROR);
  c_abort_poison :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cpl_valid && i_cpl.status == STATUS_POISON);
  c_abort_desc_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cpl_valid && i_cpl.status == STATUS_DESC_ERROR);
  c_abort_mismatch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cpl_valid && i_cpl.status == STATUS_MISMATCH);
  c_abort_selftest :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cpl_valid && i_cpl.status == STATUS_SELFTEST);
  c_abort_range_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cpl_valid && i_cpl.status == STATUS_RANGE_ERROR);

  // INT4 layer with an odd input channel count
  c_int4_odd_channels :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    conv_start && i_layer_cfg.int4 && i_layer_cfg.c_in[0]);

  // Pooling kinds
  c_pool_max_2x2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_layer_start && i_layer_cfg.pool == POOL_MAX && !i_layer_cfg.pool3);
  c_pool_max_3x3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_layer_start && i_layer_cfg.pool == POOL_MAX && i_layer_cfg.pool3);
  c_pool_avg_2x2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_layer_start && i_layer_cfg.pool == POOL_AVG && !i_layer_cfg.pool3);
  c_pool_avg_3x3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_layer_start && i_layer_cfg.pool == POOL_AVG && i_layer_cfg.pool3);

  // Output formats
  c_out_int8 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_layer_start && i_layer_cfg.out_fmt == FMT_INT8);
  c_out_int4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_layer_start && i_layer_cfg.out_fmt == FMT_INT4);
  c_out_int32 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_layer_start && i_layer_cfg.out_fmt == FMT_INT32);

endmodule

bind chw_cmd chw_cov_cmd u_cov_cmd (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_mode_state  (o_mode_state),
    .i_layer_replay(i_layer_replay),
    .i_cpl_valid   (o_cpl_valid),
    .i_cpl         (o_cpl),
    .i_layer_start (o_layer_start),
    .i_layer_cfg   (o_layer_cfg)
);
