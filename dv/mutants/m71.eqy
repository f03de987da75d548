# Equivalence of mutant 71 with the design: eqy -f dv/mutants/m71.eqy, from the repository root after make mutants
[gold]
read_slang rtl/pkg/chw_pkg.sv rtl/safety/chw_safety_pkg.sv rtl/safety/chw_selftest_sig_pkg.sv rtl/safety/chw_safety_diag.sv --top chw_safety_diag
prep -top chw_safety_diag
memory_map
opt_clean

[gate]
read_slang rtl/pkg/chw_pkg.sv rtl/safety/chw_safety_pkg.sv rtl/safety/chw_selftest_sig_pkg.sv build/mutants/m71/rtl/safety/chw_safety_diag.sv --top chw_safety_diag
prep -top chw_safety_diag
memory_map
opt_clean

[collect *]
group *

[strategy simple]
use sat
depth 2
