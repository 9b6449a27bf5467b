# Library reading and settings shared by the core and unit synthesis scripts.
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# FILE LIST
proc read_file_list {path} {
  set files {}
  set handle [open $path r]
  foreach line [split [read $handle] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
      continue
    }
    if {[string match "-f *" $line]} {
      set files [concat $files [read_file_list [string trim [string range $line 3 end]]]]
    } else {
      lappend files $line
    }
  }
  close $handle
  return $files
}

# LIBRARIES
foreach group {AO INVBUF OA SIMPLE} {
  read_liberty [glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib.gz]
}
read_liberty [glob $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib]
foreach macro [glob $lib_dir/fakeram*.lib $lib_dir/fakeregfile*.lib] {
  read_liberty $macro
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# BUFFER TREES
# Buffer trees stay in the netlist, and nets that feed four or more register
# or macro data pins are buffered by synthesis. By default both are left to
# layout, and the netlist's own timing report then shows single gates driving
# a hundred pins at several times the library's slew limit.
#
# Synthesis aims at 90% of the period in its own layout estimate. It stops
# working on a path once the estimate meets, and the estimate counts sizing
# and buffering that the netlist report does not see, so at the full period
# the report of the same netlist missed by up to 200 ps on paths that the
# estimate met. The clock and the reports stay at the full period.
proc keep_buffer_trees {} {
  set_layout_estimate -figures {hand_over 0 pin_trees 4 aim 0.9}
}
