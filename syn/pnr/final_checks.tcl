# Routing and timing checks of a routed unit at each corner, and its netlist for equivalence.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

set handle [open $::env(REPORTS_DIR)/7_checks.rpt w]

# NETS WITHOUT WIRES
# Every signal net with two or more pins must carry routed wire.
set signal_nets 0
set unrouted {}
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  }
}
puts $handle "nets $signal_nets"
puts $handle "unrouted_nets [llength $unrouted]"
foreach name [lrange $unrouted 0 19] {
  puts $handle "unrouted_net $name"
}

# SLACK AT EACH CORNER
foreach corner $::env(CORNERS) {
  puts $handle [format "setup_slack %s %.1f" $corner [worst_slack -max -corner $corner]]
  puts $handle [format "hold_slack %s %.1f" $corner [worst_slack -min -corner $corner]]
}
close $handle

# WORST PATHS
set paths $::env(REPORTS_DIR)/7_paths.rpt
file delete $paths
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -group_path_count 10 -format end >> $paths
  report_checks -path_delay min -corner $corner -group_path_count 10 -format end >> $paths
  report_checks -path_delay max -corner $corner >> $paths
  report_checks -path_delay min -corner $corner >> $paths
}

# NETLIST FOR EQUIVALENCE
# Taps, fillers and decaps hold no logic, so they are left out.
write_verilog -remove_cells {TAPCELL* FILLER* DECAP*} $::env(OBJECTS_DIR)/equiv_netlist.v
set handle [open $::env(OBJECTS_DIR)/liberty_files.txt w]
puts $handle $::env(WC_LIB_FILES)
close $handle
