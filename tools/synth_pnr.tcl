# Synthesis for layout at the ASAP7 slow corner: synth_pnr.tcl FILELIST SDC OUTDIR [TOP]
lassign $argv filelist sdc outdir top
if {$top eq ""} {
  set top chw_top
}
file mkdir $outdir
source [file join [file dirname [info script]] synth_inputs.tcl]
read_design_list $filelist sources parameter_args

# Reset gates let the netlist leave reset from unknown values in simulation
set_design_rules -same_polarity
set_reset_inputs i_rst_n
set_reset_gates -where_needed
read_liberty -dont_use $dont_use $libs
# Leave the sub-units named in PNR_BLACKBOXES as instances, for a unit laid out over hardened
# sub-units. A box with parameters gets one name for each set of values, in the netlist and in the
# reference alike, and the boxes file beside the reference lists the values of each name.
set blackbox_args {}
if {[info exists ::env(PNR_BLACKBOXES)] && $::env(PNR_BLACKBOXES) ne ""} {
  foreach module $::env(PNR_BLACKBOXES) {
    lappend blackbox_args -blackbox $module
  }
  lappend blackbox_args -boxes_by_parameters
}
read_rtl -top $top -define CHW_ASAP7_MACROS=1 {*}$parameter_args {*}$blackbox_args $sources
# The constraints leave the unbuffered reset to layout
set before_placement 1
read_sdc $sdc
set_threads ""
synthesize -effort medium -goal speed -stages $outdir/stages

write_netlist -flat -noattr $outdir/$top.v
write_reference -findings $outdir/ref.found $outdir/ref.v
report_checks -path_count 20 -group_path_count 20 > $outdir/timing.rpt
report_wns > $outdir/wns.rpt
report_design_area > $outdir/area.rpt
report_cell_usage > $outdir/cells.rpt
puts "synthesis: netlist and reference in $outdir"
