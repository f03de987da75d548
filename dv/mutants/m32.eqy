# Equivalence of mutant 32 with the design: eqy -f dv/mutants/m32.eqy, from the repository root after make mutants
[gold]
read_slang rtl/pkg/chw_pkg.sv rtl/spad/chw_spad_pkg.sv rtl/spad/chw_spad_scrub.sv --top chw_spad_scrub
prep -top chw_spad_scrub
memory_map
opt_clean

[gate]
read_slang rtl/pkg/chw_pkg.sv rtl/spad/chw_spad_pkg.sv build/mutants/m32/rtl/spad/chw_spad_scrub.sv --top chw_spad_scrub
prep -top chw_spad_scrub
memory_map
opt_clean

[collect *]
group *

[strategy simple]
use sat
depth 2
