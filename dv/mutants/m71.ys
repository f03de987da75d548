# Equivalence of mutant 71 with the design
# Run from the repository root after dv/mutants/run has made the mutant copy: yosys -s dv/mutants/m71.ys
# The eqy job gave no answer after ten minutes, so this runs the equivalence passes of yosys, which pair
# the registers by name, with unknown values modelled. The module instantiates no other module, so
# nothing is a black box.

# Read the design
read_slang -D SYNTHESIS --top chw_safety_diag rtl/pkg/chw_pkg.sv rtl/safety/chw_safety_pkg.sv rtl/safety/chw_selftest_sig_pkg.sv rtl/safety/chw_safety_diag.sv
prep -top chw_safety_diag -flatten
memory_map
opt_clean
rename chw_safety_diag gold
design -stash gold

# Read the mutant copy
read_slang -D SYNTHESIS --top chw_safety_diag rtl/pkg/chw_pkg.sv rtl/safety/chw_safety_pkg.sv rtl/safety/chw_selftest_sig_pkg.sv build/mutants/m71/rtl/safety/chw_safety_diag.sv
prep -top chw_safety_diag -flatten
memory_map
opt_clean
rename chw_safety_diag gate
design -stash gate

# Prove every output and register equal
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple -undef -seq 2
equiv_induct -undef -seq 2
equiv_status -assert
