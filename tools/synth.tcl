# Synthesis of the core, or of one unit alone, for area and timing reports.
# Arguments: the file list, the output folder and optionally the top module.
set file_list [lindex $argv 0]
set out_dir   [lindex $argv 1]
set top       [expr {[llength $argv] > 2 ? [lindex $argv 2] : "enc_core"}]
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
if {$top eq "enc_core"} {
  set_keep_hierarchy enc_bpu enc_ifu enc_idu enc_map enc_isu enc_gct enc_fxu enc_fpu enc_lsu enc_dcu enc_mmu
}
set_design_rules -same_polarity
read_sdc syn/constraints.sdc

synthesize -effort low
report_cell_usage > $out_dir/area.rpt
report_design_area > $out_dir/design_area.rpt
report_checks > $out_dir/timing.rpt
report_checks -as_given -group_path_count 1000000 -format end > $out_dir/endpoints.rpt
write_netlist $out_dir/$top.v

# WORST PATH OF EACH UNIT
# The endpoint report lists the worst first, so the first line of a unit is its worst.
set reported {}
set handle [open $out_dir/endpoints.rpt r]
while {[gets $handle line] >= 0} {
  if {![regexp {^Endpoint (\S+), slack} $line -> pin]} {
    continue
  }
  if {![regexp {^u_([a-z]+)[./]} $pin -> unit] || [lsearch -exact $reported $unit] >= 0} {
    continue
  }
  lappend reported $unit
  report_checks -as_given -to $pin > $out_dir/path_$unit.rpt
}
close $handle
