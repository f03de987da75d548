rtl/pkg/chw_pkg.sv
rtl/common/chw_fifo.sv
rtl/common/chw_ram_sp.sv
rtl/common/chw_ram_bank.sv
rtl/common/chw_keep_reg.sv
-f dv/models/fakeram7.f
rtl/dw/chw_dw_pkg.sv
rtl/dw/chw_dw_seq.sv
rtl/dw/chw_dw_fetch.sv
rtl/dw/chw_dw_stream.sv
rtl/dw/chw_dw_lane.sv
rtl/dw/chw_dw_line.sv
rtl/dw/chw_dw.sv
dv/unit/dw/tb.sv
