rtl/pkg/chw_pkg.sv
rtl/common/chw_secded_pkg.sv
rtl/common/chw_secded_enc.sv
rtl/common/chw_secded_dec.sv
rtl/common/chw_ram_1r1w.sv
dv/models/chw_regfile_model.sv
dv/models/fakeregfile_32x46.sv
dv/models/fakeregfile_64x64.sv
dv/models/fakeregfile_128x64.sv
rtl/compute/chw_drain_pkg.sv
rtl/compute/chw_drain_fill.sv
rtl/compute/chw_drain_judge.sv
rtl/compute/chw_drain_hold.sv
rtl/compute/chw_drain_vote.sv
rtl/compute/chw_drain_out.sv
rtl/compute/chw_drain.sv
rtl/common/chw_keep_reg.sv
rtl/compute/chw_pe.sv
rtl/compute/chw_array_map.sv
rtl/compute/chw_array.sv
dv/unit/drain/tb_array.sv
