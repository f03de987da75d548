rtl/pkg/chw_pkg.sv
rtl/common/chw_fifo.sv
rtl/common/chw_keep_reg.sv
rtl/common/chw_ram_1r1w.sv
rtl/common/chw_ram_sp.sv
rtl/common/chw_ram_bank.sv
dv/models/chw_regfile_model.sv
dv/models/fakeregfile_32x46.sv
dv/models/fakeregfile_64x64.sv
dv/models/fakeregfile_128x64.sv
-f dv/models/fakeram7.f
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
dv/unit/post/tb.sv
