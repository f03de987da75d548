# Equivalence of mutant 36 with the design. Run from the repository root after dv/mutants/run has made
# the mutant copy: eqy -f dv/mutants/m36.eqy -d build/eqy_m36
[gold]
read_slang -D SYNTHESIS --top chw_dw_seq rtl/pkg/chw_pkg.sv rtl/dw/chw_dw_pkg.sv rtl/dw/chw_dw_seq.sv
prep -top chw_dw_seq
memory_map

[gate]
read_slang -D SYNTHESIS --top chw_dw_seq rtl/pkg/chw_pkg.sv rtl/dw/chw_dw_pkg.sv build/mutants/m36/rtl/dw/chw_dw_seq.sv
prep -top chw_dw_seq
memory_map

[strategy sat]
use sat
depth 5
