rtl/pkg/chw_pkg.sv
rtl/common/chw_keep_reg.sv
rtl/compute/chw_pe.sv
dv/stuck/chw_st_pe_tail.sv
