# Tool commands for the Makefile. Only this folder names the team tools.

# Synthesis front end: refuse latches, loops, undriven and multiply driven nets
ELAB_CHECK = gatesyn lint --rules chip --no-latches --top $(1) -f $(2)

# Synthesis of the full design at the slow corner
SYNTH_RUN = gatesyn tools/synth.tcl $(1) $(2) $(3) $(4)

# Synthesis of one small module into a flat netlist: SYNTH_SMALL TOP FILELIST OUTFILE
SYNTH_SMALL = TMPDIR=/tmp gatesyn tools/synth_small.tcl $(1) $(2) $(3)

# Synthesis of one build for layout, with stages for the equivalence check: PNR_SYNTH FILELIST SDC OUTDIR TOP
PNR_SYNTH = TMPDIR=/tmp gatesyn tools/synth_pnr.tcl $(1) $(2) $(3) $(4)

# Place and route of one synthesized build under the stock flow, paths absolute:
# PNR_FLOW CONFIG WORKDIR NETLIST MAKE_ARGS
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(1) SYN_DIR=$(dir $(1)) \
  WORK_HOME=$(2) PNR_NETLIST=$(3) OPENROAD_EXE=$(shell command -v laypnr) $(4)

# Equivalence of a netlist to its reference: EQUIV REFERENCE NETLIST STAGES WORKDIR TOP
EQUIV = tools/equiv $(1) $(2) $(3) $(4) $(5)
