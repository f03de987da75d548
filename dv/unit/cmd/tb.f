rtl/pkg/chw_pkg.sv
rtl/common/chw_keep_reg.sv
rtl/common/chw_fifo.sv
rtl/cmd/chw_cmd_decode.sv
rtl/cmd/chw_cmd_fetch.sv
rtl/cmd/chw_cmd_mode.sv
rtl/cmd/chw_cmd.sv
dv/unit/cmd/tb.sv
