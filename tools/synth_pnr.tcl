# Synthesis for layout at the ASAP7 slow corner: synth_pnr.tcl FILELIST SDC OUTDIR [TOP]
lassign $argv filelist sdc outdir top
if {$top eq ""} {
  set top chw_top
}
file mkdir $outdir

set libdir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set libs [list \
  $libdir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $libdir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $libdir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $libdir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $libdir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $libdir/fakeram7_2048x39.lib \
  $libdir/fakeregfile_64x64.lib \
  $libdir/fakeregfile_128x64.lib \
  $libdir/fakeregfile_32x46.lib]

# Read the file list, following nested lists and parameters
proc read_list {path sources_var params_var} {
  upvar $sources_var sources
  upvar $params_var params
  set handle [open $path]
  foreach line [split [read $handle] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
      continue
    }
    if {[string match "-f *" $line]} {
      read_list [string trim [string range $line 3 end]] sources params
    } elseif {[string match "-G*" $line]} {
      lappend params [string range $line 2 end]
    } else {
      lappend sources $line
    }
  }
  close $handle
}
set sources {}
set params {}
read_list $filelist sources params
set parameter_args {}
foreach param $params {
  lappend parameter_args -parameter $param
}

# Reset gates let the netlist leave reset from unknown values in simulation
set_design_rules -same_polarity
set_reset_inputs i_rst_n
set_reset_gates -where_needed
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $libs
read_rtl -top $top -define CHW_ASAP7_MACROS=1 {*}$parameter_args $sources
# The constraints leave the unbuffered reset to layout
set before_placement 1
read_sdc $sdc
if {[info exists ::env(NUM_CORES)]} {
  set_thread_count $::env(NUM_CORES)
}
synthesize -effort medium -goal speed -stages $outdir/stages

write_netlist -flat -noattr $outdir/$top.v
write_reference -findings $outdir/ref.found $outdir/ref.v
report_checks -path_count 20 -group_path_count 20 > $outdir/timing.rpt
report_wns > $outdir/wns.rpt
report_design_area > $outdir/area.rpt
report_cell_usage > $outdir/cells.rpt
puts "synthesis: netlist and reference in $outdir"
