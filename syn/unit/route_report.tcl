# Routed unit sign-off figures

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 5_route.sdc
set_propagated_clock [all_clocks]

# Read the extracted wires
set spef_file $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef_file]} {
  error "no extracted parasitics in $spef_file"
}
read_spef $spef_file

# Count the routed signal nets
# A net with fewer than two connections needs no wire.
set routed 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set connections [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$connections < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
puts "result routed_nets $routed"
puts "result unrouted_nets $unrouted"

# Count the router violations left after the last pass
set route_log [open $::env(LOG_DIR)/5_2_route.log]
set violations ""
foreach line [split [read $route_log] "\n"] {
  if {[regexp {Number of violations = (\d+)} $line -> count]} {
    set violations $count
  }
}
close $route_log
if {$violations eq ""} {
  error "no violation count in $::env(LOG_DIR)/5_2_route.log"
}
puts "result drc_violations $violations"

# Sum the negative slack of one corner
proc slack_figures {corner delay_type} {
  set ends [find_timing_paths -scenes $corner -path_delay $delay_type \
    -group_path_count 100000 -endpoint_path_count 1 -sort_by_slack]
  if {[llength $ends] == 0} {
    error "no $delay_type paths at $corner"
  }
  set worst [expr {[[lindex $ends 0] slack] * 1e12}]
  set total 0.0
  set failing 0
  foreach path_end $ends {
    set slack [expr {[$path_end slack] * 1e12}]
    if {$slack >= 0} {
      break
    }
    set total [expr {$total + $slack}]
    incr failing
  }
  return [list $worst $total $failing [llength $ends]]
}

# Report both corners
foreach corner {WC BC} {
  foreach {delay_type check} {max setup min hold} {
    lassign [slack_figures $corner $delay_type] worst total failing endpoints
    puts [format "result %s_%s_wns %.1f" [string tolower $corner] $check $worst]
    puts [format "result %s_%s_tns %.1f" [string tolower $corner] $check $total]
    puts [format "result %s_%s_failing %d" [string tolower $corner] $check $failing]
    puts [format "result %s_%s_endpoints %d" [string tolower $corner] $check $endpoints]
  }
}

# Report the clock tree insertion delay
# The port budget assumes the neighbour flops see clk_insertion of the SDC, so the
# latency found here shows how far that assumption is off at each corner.
foreach corner {WC BC} {
  puts "clock latency at $corner"
  report_clock_latency -clocks [get_clocks clk_i] -scenes $corner -digits 1
}

# Check that every port is constrained
check_setup -verbose -unconstrained_endpoints -no_clock -loops

# Size of the unit
set cells 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {![is_physical_only_master $master] && [has_signal_pins $master]} {
    incr cells
  }
}
puts "result cells $cells"

# Write the worst paths
report_checks -scenes WC -path_delay max -group_path_count 5 -sort_by_slack -fields {fanout cap slew} \
  -digits 1 > $::env(REPORTS_DIR)/route_setup_wc.rpt
report_checks -scenes BC -path_delay min -group_path_count 5 -sort_by_slack -fields {fanout cap slew} \
  -digits 1 > $::env(REPORTS_DIR)/route_hold_bc.rpt
