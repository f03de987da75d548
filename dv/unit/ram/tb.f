rtl/common/chw_ram_sp.sv
rtl/common/chw_ram_bank.sv
-f dv/models/fakeram7.f
dv/unit/ram/tb.sv
