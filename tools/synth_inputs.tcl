# Shared inputs of the synthesis scripts

# ASAP7 RVT slow-corner cells and the macros of the RAM wrappers, macros last
set libdir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set libs [list \
  $libdir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $libdir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $libdir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $libdir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $libdir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $libdir/fakeram7_64x21.lib \
  $libdir/fakeram7_64x25.lib \
  $libdir/fakeram7_64x28.lib \
  $libdir/fakeram7_64x256.lib \
  $libdir/fakeram7_128x64.lib \
  $libdir/fakeram7_256x32.lib \
  $libdir/fakeram7_256x34.lib \
  $libdir/fakeram7_256x256.lib \
  $libdir/fakeram7_2048x39.lib \
  $libdir/fakeregfile_64x64.lib \
  $libdir/fakeregfile_128x64.lib \
  $libdir/fakeregfile_32x46.lib]

# Cells kept out of every netlist
set dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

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

# Collect the sources and parameter overrides of one file list
proc read_design_list {filelist sources_var parameter_args_var} {
  upvar $sources_var sources
  upvar $parameter_args_var parameter_args
  set sources {}
  set params {}
  read_list $filelist sources params
  set parameter_args {}
  foreach param $params {
    lappend parameter_args -parameter $param
  }
}

# Cap the threads by NUM_CORES where it is set
proc set_threads {default} {
  if {[info exists ::env(NUM_CORES)]} {
    set_thread_count $::env(NUM_CORES)
  } elseif {$default ne ""} {
    set_thread_count $default
  }
}
