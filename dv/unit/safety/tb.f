rtl/pkg/chw_pkg.sv
rtl/common/chw_secded_pkg.sv
rtl/safety/chw_safety_pkg.sv
rtl/safety/chw_selftest_sig_pkg.sv
rtl/common/chw_secded_enc.sv
rtl/common/chw_secded_dec.sv
rtl/common/chw_ram_1r1w.sv
rtl/common/chw_keep_reg.sv
rtl/compute/chw_drain_pkg.sv
rtl/compute/chw_drain_fill.sv
rtl/compute/chw_drain_judge.sv
rtl/compute/chw_drain_hold.sv
rtl/compute/chw_drain_vote.sv
rtl/compute/chw_drain_out.sv
rtl/compute/chw_drain.sv
rtl/compute/chw_pe.sv
rtl/compute/chw_array_map.sv
rtl/compute/chw_array.sv
rtl/safety/chw_safety_gen.sv
rtl/safety/chw_safety_misr.sv
rtl/safety/chw_safety_diag.sv
rtl/safety/chw_safety_repair.sv
rtl/safety/chw_safety_rate.sv
rtl/safety/chw_safety_steer.sv
rtl/safety/chw_safety.sv
dv/unit/safety/tb.sv
