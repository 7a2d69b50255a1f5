# Routed unit against its limits: slack at each corner, routing and the
# routed netlist for the equivalence check. Writes pnr_check.txt, whose lines
# make pnr reads, the failing paths and the worst recovery and removal paths.

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

set spef $::env(RESULTS_DIR)/6_final.spef
if {[file exists $spef]} {
  read_spef $spef
  set parasitics extracted
} else {
  estimate_parasitics -global_routing
  set parasitics estimated
}

set out [open $::env(REPORTS_DIR)/pnr_check.txt w]
puts $out "unit $::env(DESIGN_NAME)"
puts $out "parasitics $parasitics"

# Worst slack and total negative slack, setup and hold, at each corner. These
# take in the recovery and removal checks too.
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup max hold min} {
    set worst [worst_slack -$min_max -corner $corner]
    set total [total_negative_slack -$min_max -corner $corner]
    puts $out [format "slack %s %s %.1f %.1f" $corner $check $worst $total]
  }
}

# Recovery and removal at each corner, from the asynchronous path group.
# Every unit has clears behind a timed reset, so a missing group or corner
# writes no line and the summary fails.
set async_group asynchronous
set async_report $::env(REPORTS_DIR)/pnr_reset.txt
file delete $async_report
if {[lsearch -exact [sta::path_group_names] $async_group] >= 0} {
  foreach corner $::env(CORNERS) {
    foreach {check min_max} {recovery max removal min} {
      set worst_end [find_timing_paths -path_group $async_group \
        -path_delay $min_max -corner $corner -group_path_count 1 -sort_by_slack]
      if {[llength $worst_end] == 0} {
        continue
      }
      set total 0.0
      foreach end [find_timing_paths -path_group $async_group \
        -path_delay $min_max -corner $corner -slack_max 0 \
        -group_path_count 1000000 -endpoint_path_count 1] {
        set total [expr {$total + [get_property $end slack]}]
      }
      set worst [get_property [lindex $worst_end 0] slack]
      puts $out [format "slack %s %s %.1f %.1f" $corner $check $worst $total]
      report_checks -path_group $async_group -corner $corner \
        -path_delay $min_max -group_path_count 1 >> $async_report
    }
  }
}

# Nets with two or more pins and no routed wire
set block [ord::get_db_block]
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $out "unrouted_nets $unrouted"
close $out

# Failing paths, worst first, for the RTL
set paths $::env(REPORTS_DIR)/pnr_paths.txt
foreach corner $::env(CORNERS) {
  foreach min_max {max min} {
    report_checks -corner $corner -path_delay $min_max -slack_max 0 \
      -group_path_count 20 -format end >> $paths
    report_checks -corner $corner -path_delay $min_max -slack_max 0 \
      -fields {fanout cap slew} >> $paths
  }
}
