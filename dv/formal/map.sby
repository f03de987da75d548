# One map copy or load register of one class cut free, every other class and the map in use kept, N = 4
[tasks]
copy0
copy1
copy2
copy3
load0
load1
load2
load3

[options]
mode prove

[engines]
abc pdr

[script]
copy0: read_slang -DFORMAL -G CUT_CLASS=0 --top chw_fv_map chw_pkg.sv chw_keep_reg.sv chw_array_map.sv chw_fv_map.sv
copy1: read_slang -DFORMAL -G CUT_CLASS=1 --top chw_fv_map chw_pkg.sv chw_keep_reg.sv chw_array_map.sv chw_fv_map.sv
copy2: read_slang -DFORMAL -G CUT_CLASS=2 --top chw_fv_map chw_pkg.sv chw_keep_reg.sv chw_array_map.sv chw_fv_map.sv
copy3: read_slang -DFORMAL -G CUT_CLASS=3 --top chw_fv_map chw_pkg.sv chw_keep_reg.sv chw_array_map.sv chw_fv_map.sv
load0: read_slang -DFORMAL -G CUT_CLASS=0 --top chw_fv_map chw_pkg.sv chw_keep_reg.sv chw_array_map.sv chw_fv_map.sv
load1: read_slang -DFORMAL -G CUT_CLASS=1 --top chw_fv_map chw_pkg.sv chw_keep_reg.sv chw_array_map.sv chw_fv_map.sv
load2: read_slang -DFORMAL -G CUT_CLASS=2 --top chw_fv_map chw_pkg.sv chw_keep_reg.sv chw_array_map.sv chw_fv_map.sv
load3: read_slang -DFORMAL -G CUT_CLASS=3 --top chw_fv_map chw_pkg.sv chw_keep_reg.sv chw_array_map.sv chw_fv_map.sv
prep -top chw_fv_map
flatten
copy0: cutpoint w:u_hit.g_class?0?.u_map_copy.q_r
copy1: cutpoint w:u_hit.g_class?1?.u_map_copy.q_r
copy2: cutpoint w:u_hit.g_class?2?.u_map_copy.q_r
copy3: cutpoint w:u_hit.g_class?3?.u_map_copy.q_r
load0: cutpoint w:u_hit.g_class?0?.u_map_load.q_r
load1: cutpoint w:u_hit.g_class?1?.u_map_load.q_r
load2: cutpoint w:u_hit.g_class?2?.u_map_load.q_r
load3: cutpoint w:u_hit.g_class?3?.u_map_load.q_r
setattr -unset keep
setattr -unset dont_touch
zinit -all
opt_clean
stat

[files]
../../rtl/pkg/chw_pkg.sv
../../rtl/common/chw_keep_reg.sv
../../rtl/compute/chw_array_map.sv
chw_fv_map.sv
