rtl/pkg/chw_pkg.sv
rtl/common/chw_keep_reg.sv
rtl/compute/chw_array_map.sv
dv/formal/chw_fv_map.sv
dv/formal/tb_map.sv
