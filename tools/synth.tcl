# Synthesis of a file list at the ASAP7 slow corner: synth.tcl FILELIST SDC OUTDIR [TOP]
lassign $argv filelist sdc outdir top
if {$top eq ""} {
  set top chw_top
}
file mkdir $outdir
source [file join [file dirname [info script]] synth_inputs.tcl]
read_design_list $filelist sources parameter_args

set_design_rules -same_polarity
read_liberty -dont_use $dont_use $libs
read_rtl -top $top -define CHW_ASAP7_MACROS=1 {*}$parameter_args $sources
# The constraints leave the unbuffered reset to layout
set before_placement 1
read_sdc $sdc
set_threads 8
synthesize -effort medium -goal speed

write_verilog $outdir/$top.v
# Time every report at the period of the constraints, also in modules built apart
report_checks -path_count 20 -group_path_count 20 -as_given > $outdir/timing.rpt
report_checks -path_count 1000000 -slack_max 167 -format end -as_given > $outdir/thin.rpt
report_worst_slack -as_given > $outdir/worst.rpt
report_wns -as_given > $outdir/wns.rpt
report_tns -as_given > $outdir/tns.rpt
report_design_area > $outdir/area.rpt
report_cell_usage > $outdir/cells.rpt
puts "synthesis: reports in $outdir"
