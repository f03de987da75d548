rtl/pkg/chw_pkg.sv
rtl/common/chw_keep_reg.sv
rtl/compute/chw_pe.sv
rtl/compute/chw_array_map.sv
rtl/compute/chw_array.sv
dv/formal/chw_fv_copies.sv
dv/formal/tb_copies.sv
