# Equivalence of mutant 92 with the design
# Run from the repository root after dv/mutants/run has made the mutant copy: yosys -s dv/mutants/m92.ys
# eqy splits the scratchpad into partitions too large for its SAT strategy, so this runs the equivalence
# passes of yosys, which pair the registers by name, with unknown values modelled. The banks, arbiters,
# init, scrub and encoders are black boxes, since the mutant changes only the scratchpad's own registers.

# Read the design
read_slang -D SYNTHESIS --top chw_spad --blackboxed-module chw_spad_bank --blackboxed-module chw_spad_arb --blackboxed-module chw_spad_init --blackboxed-module chw_spad_scrub --blackboxed-module chw_secded_enc rtl/pkg/chw_pkg.sv rtl/common/chw_secded_pkg.sv rtl/common/chw_keep_reg.sv rtl/common/chw_skid.sv rtl/common/chw_ram_sp.sv rtl/common/chw_secded_enc.sv rtl/common/chw_secded_dec.sv rtl/spad/chw_spad_pkg.sv rtl/spad/chw_spad_arb.sv rtl/spad/chw_spad_init.sv rtl/spad/chw_spad_bank.sv rtl/spad/chw_spad_scrub.sv rtl/spad/chw_spad.sv
prep -top chw_spad -flatten
memory_map
opt_clean
rename chw_spad gold
design -stash gold

# Read the mutant copy
read_slang -D SYNTHESIS --top chw_spad --blackboxed-module chw_spad_bank --blackboxed-module chw_spad_arb --blackboxed-module chw_spad_init --blackboxed-module chw_spad_scrub --blackboxed-module chw_secded_enc rtl/pkg/chw_pkg.sv rtl/common/chw_secded_pkg.sv rtl/common/chw_keep_reg.sv rtl/common/chw_skid.sv rtl/common/chw_ram_sp.sv rtl/common/chw_secded_enc.sv rtl/common/chw_secded_dec.sv rtl/spad/chw_spad_pkg.sv rtl/spad/chw_spad_arb.sv rtl/spad/chw_spad_init.sv rtl/spad/chw_spad_bank.sv rtl/spad/chw_spad_scrub.sv build/mutants/m92/rtl/spad/chw_spad.sv
prep -top chw_spad -flatten
memory_map
opt_clean
rename chw_spad gate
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
