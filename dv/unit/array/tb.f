rtl/pkg/chw_pkg.sv
rtl/common/chw_keep_reg.sv
rtl/compute/chw_pe.sv
rtl/compute/chw_array_map.sv
rtl/compute/chw_array.sv
dv/unit/array/chw_tb_keep_count.sv
dv/unit/array/tb.sv
