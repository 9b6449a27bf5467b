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

# PORT PATHS
# The longest path from each input to the registers, from the registers to
# each output and from each input to each output it reaches, for the split
# of the port budgets.
proc report_port_paths {netlist top report} {
  set inputs {}
  set outputs {}
  set handle [open $netlist r]
  set in_top 0
  foreach line [split [read $handle] "\n"] {
    if {[regexp "^module $top\\M" $line]} {
      set in_top 1
    } elseif {$in_top && [regexp {^endmodule} $line]} {
      break
    } elseif {$in_top && [regexp {^\s*(input|output)\s+(\[[^]]*\]\s+)?(\w+)\s*;} $line -> direction width name]} {
      if {$name eq "clk_i"} {
        continue
      }
      if {$direction eq "input"} {
        lappend inputs $name
      } else {
        lappend outputs $name
      }
    }
  }
  close $handle

  set ends $report.ends
  report_checks -as_given -from [all_inputs] -to [all_outputs] -format end -group_path_count 100000 > $ends
  set handle [open $ends r]
  set text [read $handle]
  close $handle
  file delete $ends
  set through_outputs {}
  foreach name $outputs {
    if {[regexp "Endpoint ${name}(\\\[|,)" $text]} {
      lappend through_outputs $name
    }
  }

  file delete $report
  foreach name $inputs {
    mark_report $report "INPUT $name"
    report_checks -as_given -from [get_ports $name] -to [get_clocks clk] -format end -path_count 1 >> $report
    foreach output $through_outputs {
      mark_report $report "THROUGH $name $output"
      report_checks -as_given -from [get_ports $name] -to [get_ports $output] -format end -path_count 1 >> $report
    }
  }
  foreach name $outputs {
    mark_report $report "OUTPUT $name"
    report_checks -as_given -from [get_clocks clk] -to [get_ports $name] -format end -path_count 1 >> $report
  }
}

proc mark_report {report text} {
  set handle [open $report a]
  puts $handle $text
  close $handle
}

report_port_paths $out_dir/$top.v $top $out_dir/ports.rpt
