rtl/pkg/chw_pkg.sv
rtl/safety/chw_safety_pkg.sv
rtl/common/chw_fifo.sv
rtl/common/chw_sync2.sv
rtl/ctrl/chw_ctrl_pkg.sv
rtl/ctrl/chw_ctrl_queue.sv
rtl/ctrl/chw_ctrl_count.sv
rtl/ctrl/chw_ctrl_repair.sv
rtl/ctrl/chw_ctrl_safety.sv
rtl/ctrl/chw_ctrl.sv
dv/unit/ctrl/tb.sv
