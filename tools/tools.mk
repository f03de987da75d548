# Tool commands for the Makefile. Only this folder names the team tools.

# Synthesis front end: refuse latches, loops, undriven and multiply driven nets
ELAB_CHECK = gatesyn lint --rules chip --no-latches --top $(1) -f $(2)

# Synthesis of the full design at the slow corner
SYNTH_RUN = gatesyn tools/synth.tcl $(1) $(2) $(3) $(4)

# Synthesis of one small module into a flat netlist: SYNTH_SMALL TOP FILELIST OUTFILE
SYNTH_SMALL = TMPDIR=/tmp gatesyn tools/synth_small.tcl $(1) $(2) $(3)
