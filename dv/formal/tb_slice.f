rtl/pkg/chw_pkg.sv
rtl/compute/chw_feed_pkg.sv
rtl/compute/chw_drain_pkg.sv
rtl/common/chw_secded_pkg.sv
dv/formal/chw_fv_pkg.sv
rtl/common/chw_keep_reg.sv
rtl/common/chw_fifo.sv
rtl/common/chw_ram_1r1w.sv
rtl/common/chw_secded_enc.sv
rtl/common/chw_secded_dec.sv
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
rtl/compute/chw_drain_vote.sv
rtl/compute/chw_drain_judge.sv
rtl/compute/chw_drain_hold.sv
rtl/compute/chw_drain_fill.sv
rtl/compute/chw_drain_out.sv
rtl/compute/chw_drain.sv
dv/unit/feed/tb_feed_spad.sv
dv/formal/chw_fv_modes.sv
dv/formal/chw_fv_modes_array.sv
dv/formal/chw_fv_modes_drain.sv
dv/formal/chw_fv_modes_path.sv
dv/formal/chw_fv_slice_lemmas.sv
dv/formal/chw_fv_slice.sv
dv/formal/tb_tile_stimulus.sv
dv/formal/tb_slice.sv
