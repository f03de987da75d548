rtl/pkg/chw_pkg.sv
rtl/compute/chw_feed_pkg.sv
dv/formal/chw_fv_pkg.sv
rtl/common/chw_keep_reg.sv
rtl/common/chw_fifo.sv
rtl/compute/chw_feed_layer.sv
rtl/compute/chw_feed_buf.sv
rtl/compute/chw_feed_act_lane.sv
rtl/compute/chw_feed_wgt_lane.sv
rtl/compute/chw_feed_port.sv
rtl/compute/chw_feed_route.sv
rtl/compute/chw_feed_chain.sv
rtl/compute/chw_feed_tag.sv
rtl/compute/chw_feed.sv
dv/unit/feed/tb_feed_spad.sv
dv/formal/chw_fv_modes.sv
dv/formal/chw_fv_feed.sv
dv/formal/tb_tile_stimulus.sv
dv/formal/tb_modes.sv
