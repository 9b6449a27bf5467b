# Synthesis of the core, or of one unit alone, for area and timing reports.
# Arguments: the file list, the output folder and optionally the top module.
set file_list [lindex $argv 0]
set out_dir   [lindex $argv 1]
set top       [expr {[llength $argv] > 2 ? [lindex $argv 2] : "enc_core"}]

source [file join [file dirname [info script]] synth_common.tcl]

# DESIGN
read_rtl -top $top -define SYNTHESIS=1 [read_file_list $file_list]
if {$top eq "enc_core"} {
  set_keep_hierarchy enc_bpu enc_ifu enc_idu enc_map enc_isu enc_gct enc_fxu enc_fpu enc_lsu enc_dcu enc_mmu
}
set_design_rules -same_polarity
read_sdc syn/constraints.sdc
keep_buffer_trees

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
