+incdir+dv/tb
+incdir+dv/tests
dv/model/chw_model_pkg.sv
dv/model/chw_repair_model_pkg.sv
dv/tb/chw_tb_if.sv
dv/tb/chw_tb_ram_probe.sv
dv/formal/chw_fv_pkg.sv
dv/formal/chw_fv_modes.sv
dv/formal/chw_fv_modes_array.sv
dv/formal/chw_fv_modes_drain.sv
dv/formal/chw_fv_modes_path.sv
dv/formal/chw_fv_modes_top.sv
dv/tb/chw_tb_pkg.sv
dv/tests/chw_tests_pkg.sv
dv/tb/tb.sv
