rtl/pkg/chw_pkg.sv
rtl/compute/chw_tileseq.sv
dv/unit/tileseq/tb.sv
