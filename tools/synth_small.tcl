# Synthesis of one small module at the ASAP7 slow corner into a flat netlist: synth_small.tcl TOP FILELIST OUTFILE
lassign $argv top filelist outfile
file mkdir [file dirname $outfile]

set libdir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set libs [list \
  $libdir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $libdir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $libdir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $libdir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $libdir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]

set sources {}
set handle [open $filelist]
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "#*" $line]} {
    lappend sources $line
  }
}
close $handle

set_design_rules -same_polarity
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $libs
read_rtl -top $top $sources
set_thread_count 8
synthesize -effort medium -period 1667
write_verilog -flat -noattr $outfile
report_cell_usage > $outfile.cells.rpt
puts "synthesis: $top written to $outfile"
