[tasks]
class0
class1
class2
class3

[options]
mode prove

[engines]
abc pdr

[script]
class0: read_slang -DFORMAL -G N=4 -G CLASS=0 --top chw_fv_copies chw_pkg.sv chw_keep_reg.sv chw_pe.sv chw_array_map.sv chw_array.sv chw_fv_copies.sv
class1: read_slang -DFORMAL -G N=4 -G CLASS=1 --top chw_fv_copies chw_pkg.sv chw_keep_reg.sv chw_pe.sv chw_array_map.sv chw_array.sv chw_fv_copies.sv
class2: read_slang -DFORMAL -G N=4 -G CLASS=2 --top chw_fv_copies chw_pkg.sv chw_keep_reg.sv chw_pe.sv chw_array_map.sv chw_array.sv chw_fv_copies.sv
class3: read_slang -DFORMAL -G N=4 -G CLASS=3 --top chw_fv_copies chw_pkg.sv chw_keep_reg.sv chw_pe.sv chw_array_map.sv chw_array.sv chw_fv_copies.sv
prep -top chw_fv_copies
flatten
class0: cutpoint w:u_ref.u_map.g_class?1?.u_map_copy.q_r w:u_mixed.u_map.g_class?1?.u_map_copy.q_r w:u_ref.u_map.g_class?2?.u_map_copy.q_r w:u_mixed.u_map.g_class?2?.u_map_copy.q_r w:u_ref.u_map.g_class?3?.u_map_copy.q_r w:u_mixed.u_map.g_class?3?.u_map_copy.q_r
class1: cutpoint w:u_ref.u_map.g_class?0?.u_map_copy.q_r w:u_mixed.u_map.g_class?0?.u_map_copy.q_r w:u_ref.u_map.g_class?2?.u_map_copy.q_r w:u_mixed.u_map.g_class?2?.u_map_copy.q_r w:u_ref.u_map.g_class?3?.u_map_copy.q_r w:u_mixed.u_map.g_class?3?.u_map_copy.q_r
class2: cutpoint w:u_ref.u_map.g_class?0?.u_map_copy.q_r w:u_mixed.u_map.g_class?0?.u_map_copy.q_r w:u_ref.u_map.g_class?1?.u_map_copy.q_r w:u_mixed.u_map.g_class?1?.u_map_copy.q_r w:u_ref.u_map.g_class?3?.u_map_copy.q_r w:u_mixed.u_map.g_class?3?.u_map_copy.q_r
class3: cutpoint w:u_ref.u_map.g_class?0?.u_map_copy.q_r w:u_mixed.u_map.g_class?0?.u_map_copy.q_r w:u_ref.u_map.g_class?1?.u_map_copy.q_r w:u_mixed.u_map.g_class?1?.u_map_copy.q_r w:u_ref.u_map.g_class?2?.u_map_copy.q_r w:u_mixed.u_map.g_class?2?.u_map_copy.q_r
zinit -all
setattr -unset keep
setattr -unset dont_touch
setattr -set keep 1 t:$anyseq
class0: cutpoint w:u_ref.u_map.g_class?0?.u_map_copy.q_r w:u_mixed.u_map.g_class?0?.u_map_copy.q_r
class1: cutpoint w:u_ref.u_map.g_class?1?.u_map_copy.q_r w:u_mixed.u_map.g_class?1?.u_map_copy.q_r
class2: cutpoint w:u_ref.u_map.g_class?2?.u_map_copy.q_r w:u_mixed.u_map.g_class?2?.u_map_copy.q_r
class3: cutpoint w:u_ref.u_map.g_class?3?.u_map_copy.q_r w:u_mixed.u_map.g_class?3?.u_map_copy.q_r
flatten
opt -full
opt_merge -share_all
opt_clean
stat

[files]
../../rtl/pkg/chw_pkg.sv
../../rtl/common/chw_keep_reg.sv
../../rtl/compute/chw_pe.sv
../../rtl/compute/chw_array_map.sv
../../rtl/compute/chw_array.sv
chw_fv_copies.sv
