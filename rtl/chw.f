rtl/pkg/chw_pkg.sv
rtl/common/chw_secded_pkg.sv
rtl/safety/chw_safety_pkg.sv
rtl/safety/chw_selftest_sig_pkg.sv
rtl/common/chw_sync2.sv
rtl/common/chw_keep_reg.sv
rtl/common/chw_fifo.sv
rtl/common/chw_skid.sv
rtl/common/chw_ram_sp.sv
rtl/common/chw_ram_1r1w.sv
rtl/common/chw_ram_bank.sv
rtl/common/chw_secded_enc.sv
rtl/common/chw_secded_dec.sv
rtl/ctrl/chw_ctrl_pkg.sv
rtl/ctrl/chw_ctrl_queue.sv
rtl/ctrl/chw_ctrl_count.sv
rtl/ctrl/chw_ctrl_repair.sv
rtl/ctrl/chw_ctrl_safety.sv
rtl/ctrl/chw_ctrl.sv
rtl/cmd/chw_cmd_decode.sv
rtl/cmd/chw_cmd_fetch.sv
rtl/cmd/chw_cmd_mode.sv
rtl/cmd/chw_cmd.sv
rtl/dma/chw_dma_pkg.sv
rtl/dma/chw_dma_burst.sv
rtl/dma/chw_dma_rd.sv
rtl/dma/chw_dma_wr.sv
rtl/dma/chw_dma_funnel.sv
rtl/dma/chw_dma_lanes.sv
rtl/dma/chw_dma.sv
rtl/spad/chw_spad_pkg.sv
rtl/spad/chw_spad_arb.sv
rtl/spad/chw_spad_init.sv
rtl/spad/chw_spad_bank.sv
rtl/spad/chw_spad_scrub.sv
rtl/spad/chw_spad.sv
rtl/compute/chw_layer_span.sv
rtl/compute/chw_layer_ctl.sv
rtl/compute/chw_tileseq.sv
rtl/compute/chw_feed_pkg.sv
rtl/compute/chw_feed_layer.sv
rtl/compute/chw_feed_buf.sv
rtl/compute/chw_feed_act_lane.sv
rtl/compute/chw_feed_wgt_lane.sv
rtl/compute/chw_feed_port.sv
rtl/compute/chw_feed_route.sv
rtl/compute/chw_feed_chain.sv
rtl/compute/chw_feed_tag.sv
rtl/compute/chw_feed.sv
rtl/compute/chw_pe.sv
rtl/compute/chw_array_map.sv
rtl/compute/chw_array.sv
rtl/compute/chw_drain_pkg.sv
rtl/compute/chw_drain_fill.sv
rtl/compute/chw_drain_judge.sv
rtl/compute/chw_drain_hold.sv
rtl/compute/chw_drain_vote.sv
rtl/compute/chw_drain_out.sv
rtl/compute/chw_drain.sv
rtl/post/chw_post_mulseq.sv
rtl/post/chw_post_lane.sv
rtl/post/chw_post_pool.sv
rtl/post/chw_post_reader.sv
rtl/post/chw_post_writer.sv
rtl/post/chw_post_slots.sv
rtl/post/chw_post_line.sv
rtl/post/chw_post_lanes.sv
rtl/post/chw_post_track.sv
rtl/post/chw_post_step.sv
rtl/post/chw_post_tap.sv
rtl/post/chw_post_ctx.sv
rtl/post/chw_post_input.sv
rtl/post/chw_post.sv
rtl/dw/chw_dw_pkg.sv
rtl/dw/chw_dw_seq.sv
rtl/dw/chw_dw_fetch.sv
rtl/dw/chw_dw_stream.sv
rtl/dw/chw_dw_lane.sv
rtl/dw/chw_dw_line.sv
rtl/dw/chw_dw.sv
rtl/safety/chw_safety_gen.sv
rtl/safety/chw_safety_misr.sv
rtl/safety/chw_safety_diag.sv
rtl/safety/chw_safety_repair.sv
rtl/safety/chw_safety_rate.sv
rtl/safety/chw_safety_steer.sv
rtl/safety/chw_safety.sv
rtl/top/chw_top.sv
