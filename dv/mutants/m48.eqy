# Equivalence of mutant 48 with the design. Run from the repository root after dv/mutants/run has made
# the mutant copy: eqy -f dv/mutants/m48.eqy -d build/eqy_m48
[gold]
read_slang -D SYNTHESIS --top chw_cmd_mode rtl/pkg/chw_pkg.sv rtl/cmd/chw_cmd_mode.sv
prep -top chw_cmd_mode
memory_map

[gate]
read_slang -D SYNTHESIS --top chw_cmd_mode rtl/pkg/chw_pkg.sv build/mutants/m48/rtl/cmd/chw_cmd_mode.sv
prep -top chw_cmd_mode
memory_map

[strategy sat]
use sat
depth 5
