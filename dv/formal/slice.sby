# One mode per tile from the feeder through the PE array to the drain checker's grouping, N = 4
# The mode state machine drives the flush and the issue hold, with its mode sources left free
# The fetch lanes, read lanes and layer constants are cut free, and so are the lane parity checks
# and the drain checker's compare verdict, which only the operand and result bytes decide
# The drain task proves the drain checker's grouping by k-induction with the helper invariants,
# assuming the feeder's and the array's assertions that the prove task proves
# The harness ties the map load path low, so the array's map copies hold no skip from reset, and
# the script sets them to that value, which leaves the spare pair out of the model
# The reach task shows that a TRIPLE tile can retire after a PERF tile under these assumptions
[tasks]
prove
drain
reach

[options]
prove: mode prove
drain: mode prove
drain: depth 14
reach: mode cover
reach: depth 40

[engines]
prove: abc pdr
drain: smtbmc yices
reach: smtbmc yices

[script]
read_slang -DFORMAL -G N=4 --top chw_fv_modes_slice chw_pkg.sv chw_feed_pkg.sv chw_drain_pkg.sv chw_secded_pkg.sv chw_fv_pkg.sv chw_keep_reg.sv chw_fifo.sv chw_ram_1r1w.sv chw_secded_enc.sv chw_secded_dec.sv chw_feed_layer.sv chw_feed_buf.sv chw_feed_act_lane.sv chw_feed_wgt_lane.sv chw_feed_port.sv chw_feed_route.sv chw_feed_chain.sv chw_feed_tag.sv chw_feed.sv chw_pe.sv chw_array_map.sv chw_array.sv chw_drain_vote.sv chw_drain_judge.sv chw_drain_hold.sv chw_drain_fill.sv chw_drain_out.sv chw_drain.sv chw_cmd_mode.sv chw_fv_modes.sv chw_fv_modes_array.sv chw_fv_modes_drain.sv chw_fv_modes_path.sv chw_fv_slice_lemmas.sv chw_fv_slice.sv chw_fv_modes_control.sv chw_fv_modes_slice.sv
prep -top chw_fv_modes_slice
setattr -unset keep
setattr -unset dont_touch
flatten
delete c:$driver$u_slice.u_array.u_map.g_class*.u_map_copy.q_r
connect -set u_slice.u_array.u_map.g_class[0].u_map_copy.q_r 6'b000000
connect -set u_slice.u_array.u_map.g_class[1].u_map_copy.q_r 6'b000000
connect -set u_slice.u_array.u_map.g_class[2].u_map_copy.q_r 6'b000000
connect -set u_slice.u_array.u_map.g_class[3].u_map_copy.q_r 6'b000000
cutpoint w:u_slice.u_feed.layer w:u_slice.u_feed.layers w:u_slice.u_feed.layer_ready w:u_slice.u_feed.wgt_offset
cutpoint w:u_slice.u_feed.ops_left_r w:u_slice.u_feed.holdoff_r w:u_slice.u_feed.since_last_r w:u_slice.u_feed.last_ok_r
cutpoint w:u_slice.u_feed.act_next_free w:u_slice.u_feed.act_has w:u_slice.u_feed.act_idle w:u_slice.u_feed.act_port_idle
cutpoint w:u_slice.u_feed.wgt_next_free w:u_slice.u_feed.wgt_has w:u_slice.u_feed.wgt_idle w:u_slice.u_feed.wgt_port_idle
cutpoint w:u_slice.u_feed.act_parity_error w:u_slice.u_feed.wgt_parity_error
cutpoint w:u_slice.u_feed.act_byte w:u_slice.u_feed.wgt_byte
cutpoint w:u_slice.u_drain.head_miss w:u_slice.u_drain.head_corrected
prove: select -set grouping t:$check a:src=chw_fv_modes_drain.sv* a:src=chw_fv_modes_path.sv* a:src=chw_fv_slice_lemmas.sv* a:src=chw_fv_modes_slice.sv* %u %u %u %i
prove: chformal -assert -remove @grouping
drain: select -set lanes t:$check a:src=chw_fv_modes.sv* a:src=chw_fv_modes_array.sv* %u %i
drain: chformal -assert2assume @lanes
opt -full
opt_clean
memory_map
opt -full
opt_clean
stat

[files]
../../rtl/pkg/chw_pkg.sv
../../rtl/compute/chw_feed_pkg.sv
../../rtl/compute/chw_drain_pkg.sv
../../rtl/common/chw_secded_pkg.sv
chw_fv_pkg.sv
../../rtl/common/chw_keep_reg.sv
../../rtl/common/chw_fifo.sv
../../rtl/common/chw_ram_1r1w.sv
../../rtl/common/chw_secded_enc.sv
../../rtl/common/chw_secded_dec.sv
../../rtl/compute/chw_feed_layer.sv
../../rtl/compute/chw_feed_buf.sv
../../rtl/compute/chw_feed_act_lane.sv
../../rtl/compute/chw_feed_wgt_lane.sv
../../rtl/compute/chw_feed_port.sv
../../rtl/compute/chw_feed_route.sv
../../rtl/compute/chw_feed_chain.sv
../../rtl/compute/chw_feed_tag.sv
../../rtl/compute/chw_feed.sv
../../rtl/compute/chw_pe.sv
../../rtl/compute/chw_array_map.sv
../../rtl/compute/chw_array.sv
../../rtl/compute/chw_drain_vote.sv
../../rtl/compute/chw_drain_judge.sv
../../rtl/compute/chw_drain_hold.sv
../../rtl/compute/chw_drain_fill.sv
../../rtl/compute/chw_drain_out.sv
../../rtl/compute/chw_drain.sv
../../rtl/cmd/chw_cmd_mode.sv
chw_fv_modes.sv
chw_fv_modes_array.sv
chw_fv_modes_drain.sv
chw_fv_modes_path.sv
chw_fv_slice_lemmas.sv
chw_fv_slice.sv
chw_fv_modes_control.sv
chw_fv_modes_slice.sv
