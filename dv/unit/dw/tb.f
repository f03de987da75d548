rtl/pkg/chw_pkg.sv
rtl/common/chw_fifo.sv
rtl/common/chw_ram_1r1w.sv
rtl/common/chw_keep_reg.sv
rtl/dw/chw_dw_pkg.sv
rtl/dw/chw_dw_seq.sv
rtl/dw/chw_dw_fetch.sv
rtl/dw/chw_dw_stream.sv
rtl/dw/chw_dw_lane.sv
rtl/dw/chw_dw.sv
dv/unit/dw/tb.sv
