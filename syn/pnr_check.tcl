# Routed unit against its limits: slack at each corner, routing, clocks,
# port delays and unconstrained endpoints. Writes pnr_check.txt, whose lines
# make pnr reads, the failing paths, the worst recovery and removal paths and
# the ports and endpoints that the constraint checks name.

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

# Clocks of the final constraints, each with its period and source pins
foreach clock [all_clocks] {
  set sources {}
  foreach source [get_property $clock sources] {
    lappend sources [get_full_name $source]
  }
  puts $out [format "clock %s %.1f %s" [get_property $clock name] \
    [get_property $clock period] [expr {[llength $sources] ? [join $sources ,] : "-"}]]
}

# Port delays as the constraints hold them, read back from the written SDC.
# A delay given without -min or -max is both, and one without -rise or
# -fall covers both edges.
set sdc_file $::env(REPORTS_DIR)/pnr_final.sdc
write_sdc -no_timestamp $sdc_file
set sdc_in [open $sdc_file r]
set sdc_text [string map [list "\\\n" " "] [read $sdc_in]]
close $sdc_in
set delays [dict create]
set cut_ports {}
foreach line [split $sdc_text "\n"] {
  set command [lindex [split [string trim $line]] 0]
  set names [regexp -all -inline {get_ports \{([^\}]+)\}} $line]
  if {$command in {set_input_delay set_output_delay}} {
    set min_max {min max}
    if {[regexp { -min } $line]} {
      set min_max min
    } elseif {[regexp { -max } $line]} {
      set min_max max
    }
    set edges {rise fall}
    if {[regexp { -rise } $line]} {
      set edges rise
    } elseif {[regexp { -fall } $line]} {
      set edges fall
    }
    foreach {match name} $names {
      foreach kind $min_max {
        foreach edge $edges {
          dict set delays $name.$kind.$edge 1
        }
      }
    }
  } elseif {$command eq "set_false_path" && [regexp { -from } $line] &&
            ![regexp { -(to|through|setup|hold) } $line]} {
    foreach {match name} $names {
      lappend cut_ports $name
    }
  }
}

# Chip resets and the reference pulse enter synchronizers. Where the SDC
# cuts them they need no port delay, and every other data port needs a
# minimum and a maximum delay on both edges.
set async_names {rst_n port_rst_n ref_in}
set asynchronous_ports {}
foreach port [all_inputs] {
  set name [get_full_name $port]
  regsub {\[[0-9]+\]$} $name {} base
  if {$base in $async_names && $name in $cut_ports} {
    lappend asynchronous_ports $name
  }
}
set clock_ports {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_ports [get_full_name $source]
  }
}
set constraints_report [open $::env(REPORTS_DIR)/pnr_constraints.txt w]
set checked 0
set missing 0
foreach port [concat [all_inputs] [all_outputs]] {
  set name [get_full_name $port]
  if {$name in $clock_ports} {
    continue
  }
  if {$name in $asynchronous_ports} {
    puts $constraints_report "asynchronous $name"
    continue
  }
  incr checked
  set absent {}
  foreach kind {min max} {
    foreach edge {rise fall} {
      if {![dict exists $delays $name.$kind.$edge]} {
        lappend absent $kind.$edge
      }
    }
  }
  if {[llength $absent] > 0} {
    incr missing
    puts $constraints_report "no_delay $name [join $absent ,]"
  }
}
puts $out "port_delays $checked $missing [llength $asynchronous_ports]"

# Endpoints without a timing check. The first stage of a synchronizer
# behind a cut asynchronous port has none by design, so it is counted apart.
sta::redirect_string_begin
check_setup -verbose -unconstrained_endpoints
set setup_text [sta::redirect_string_end]
set unconstrained 0
set behind_async 0
set listed 0
set expected ""
foreach line [split $setup_text "\n"] {
  if {[regexp {There (?:is|are) ([0-9]+) unconstrained endpoint} $line -> count]} {
    set expected $count
    continue
  }
  set name [string trim $line]
  if {$name eq ""} {
    continue
  }
  incr listed
  if {[string first / $name] >= 0} {
    set endpoint [get_pins -quiet $name]
  } else {
    set endpoint [get_ports -quiet $name]
  }
  set starts {}
  if {[llength $endpoint] == 1} {
    set starts [get_fanin -to $endpoint -startpoints_only]
  }
  set async_only [expr {[llength $starts] > 0}]
  foreach start $starts {
    if {![get_property $start is_port] || [get_full_name $start] ni $asynchronous_ports} {
      set async_only 0
    }
  }
  if {$async_only} {
    incr behind_async
    puts $constraints_report "behind_asynchronous $name"
  } else {
    incr unconstrained
    puts $constraints_report "unconstrained $name"
  }
}
close $constraints_report
if {$expected eq "" ? $listed != 0 : $expected != $listed} {
  set unconstrained unparsed
}
puts $out "unconstrained_endpoints $unconstrained $behind_async"
close $out
