# Synthesis of one unit alone for its timing estimate and area.
# Arguments: the unit's top module, its file list, the constraints and the
# output folder.
set top       [lindex $argv 0]
set file_list [lindex $argv 1]
set sdc       [lindex $argv 2]
set out_dir   [lindex $argv 3]

source [file join [file dirname [info script]] synth_common.tcl]

# DESIGN
read_rtl -top $top -define SYNTHESIS=1 [read_file_list $file_list]
set_design_rules -same_polarity
read_sdc $sdc
keep_buffer_trees

synthesize -effort low
report_design_area > $out_dir/design_area.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_checks -as_given > $out_dir/timing.rpt
write_netlist $out_dir/$top.v
