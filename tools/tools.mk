# Tool commands for the Makefile. Only this folder names the team tools.

# Synthesis front end: refuse latches, loops, undriven and multiply driven nets
ELAB_CHECK = gatesyn lint --rules chip --no-latches --top $(1) -f $(2)

# Synthesis of the full design at the slow corner
SYNTH_RUN = gatesyn tools/synth.tcl $(1) $(2) $(3) $(4)
