# Synthesis of one unit alone for its timing estimate and area.
# Arguments: the unit's top module, its file list, the constraints and the
# output folder.
set top       [lindex $argv 0]
set file_list [lindex $argv 1]
set sdc       [lindex $argv 2]
set out_dir   [lindex $argv 3]
set lib_dir   $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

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

# DESIGN
read_rtl -top $top -define SYNTHESIS=1 [read_file_list $file_list]
set_design_rules -same_polarity
read_sdc $sdc

synthesize -effort low
report_design_area > $out_dir/design_area.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
write_netlist $out_dir/$top.v
