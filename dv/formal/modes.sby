# One mode per tile and the spacing of tile ends on the feeder at N = 4, an unbounded proof by abc pdr
# The fetch lanes, read ports and layer constants are cut free, so any behaviour of theirs is covered
# The mode state machine drives the flush and the issue hold, with its mode sources left free
[tasks]
feed

[options]
feed: mode prove

[engines]
feed: abc pdr

[script]
read_slang -DFORMAL -G N=4 --top chw_fv_modes_feed chw_pkg.sv chw_feed_pkg.sv chw_fv_pkg.sv chw_keep_reg.sv chw_fifo.sv chw_feed_layer.sv chw_feed_buf.sv chw_feed_act_lane.sv chw_feed_wgt_lane.sv chw_feed_port.sv chw_feed_route.sv chw_feed_chain.sv chw_feed_tag.sv chw_feed.sv chw_cmd_mode.sv chw_fv_modes.sv chw_fv_modes_control.sv chw_fv_feed.sv chw_fv_modes_feed.sv
prep -top chw_fv_modes_feed
setattr -unset keep
setattr -unset dont_touch
flatten
cutpoint w:u_slice.u_feed.layer w:u_slice.u_feed.layer_ready w:u_slice.u_feed.wgt_offset
cutpoint w:u_slice.u_feed.act_next_free w:u_slice.u_feed.act_has w:u_slice.u_feed.act_idle w:u_slice.u_feed.act_port_idle
cutpoint w:u_slice.u_feed.wgt_next_free w:u_slice.u_feed.wgt_has w:u_slice.u_feed.wgt_idle w:u_slice.u_feed.wgt_port_idle
opt -full
opt_clean
stat

[files]
../../rtl/pkg/chw_pkg.sv
../../rtl/compute/chw_feed_pkg.sv
chw_fv_pkg.sv
../../rtl/common/chw_keep_reg.sv
../../rtl/common/chw_fifo.sv
../../rtl/compute/chw_feed_layer.sv
../../rtl/compute/chw_feed_buf.sv
../../rtl/compute/chw_feed_act_lane.sv
../../rtl/compute/chw_feed_wgt_lane.sv
../../rtl/compute/chw_feed_port.sv
../../rtl/compute/chw_feed_route.sv
../../rtl/compute/chw_feed_chain.sv
../../rtl/compute/chw_feed_tag.sv
../../rtl/compute/chw_feed.sv
../../rtl/cmd/chw_cmd_mode.sv
chw_fv_modes.sv
chw_fv_modes_control.sv
chw_fv_feed.sv
chw_fv_modes_feed.sv
