rtl/pkg/chw_pkg.sv
rtl/common/chw_secded_pkg.sv
rtl/common/chw_keep_reg.sv
rtl/common/chw_skid.sv
rtl/common/chw_ram_sp.sv
rtl/common/chw_secded_enc.sv
rtl/common/chw_secded_dec.sv
rtl/spad/chw_spad_pkg.sv
rtl/spad/chw_spad_arb.sv
rtl/spad/chw_spad_init.sv
rtl/spad/chw_spad_bank.sv
rtl/spad/chw_spad_scrub.sv
rtl/spad/chw_spad.sv
-f dv/models/fakeram7.f
dv/unit/spad/tb.sv
