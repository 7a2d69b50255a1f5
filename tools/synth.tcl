# Synthesis of one build with cells and flip-flops per unit and per port
# Arguments: file list, top, defines, SDC, output folder, libraries, cells not
# to use

lassign $argv file_list top defines sdc out_dir libs dont_use

foreach lib $libs {
  read_liberty $lib
}
set_dont_use $dont_use

# Sources
set sources {}
set list_file [open $file_list r]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "//*" $line] && ![string match "#*" $line]} {
    lappend sources $line
  }
}
close $list_file

set define_options {}
foreach word $defines {
  if {[regexp {^\+define\+(.+)$} $word -> name]} {
    lappend define_options -define $name
  }
}

# Units kept apart so that each reports its own cells. A run with the merger
# as its top keeps the merger's parts apart instead.
if {$top eq "elt_merger"} {
  set units {
    elt_merger_writer elt_merger_rx_writer elt_async_fifo elt_merger_reader
    elt_merger_rx_reader elt_merger_premerge elt_merger_release elt_merger_matrix
    elt_merger_output
  }
} else {
  set units {
    elt_regs elt_phc elt_ref_io elt_servo elt_port_time_core elt_port
    elt_merger elt_log_dma
  }
}
read_rtl -top $top {*}$define_options {*}$sources
# Units that a build leaves out are not in its design
if {[lsearch $define_options ELT_MINIMAL] >= 0} {
  set units [lsearch -all -inline -not -exact $units elt_servo]
}
set kept {}
foreach unit $units {
  foreach source $sources {
    if {[file rootname [file tail $source]] eq $unit} {
      lappend kept $unit
    }
  }
}
set_keep_hierarchy -in_place {*}$kept

read_sdc $sdc
set_thread_count 8
synthesize -effort medium

report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt
report_checks -path_count 20 -format end > $out_dir/endpoints.txt
report_checks > $out_dir/worst_path.txt
write_netlist $out_dir/$top.v

# Cells, flip-flops and macros of each module, kept units apart
proc is_flop {cell} {
  return [regexp {^(DFF|ASYNC_DFF|SDF)} $cell]
}
proc is_macro {cell} {
  return [regexp {^fakeram} $cell]
}
set usage [open $out_dir/cells.txt r]
set module ""
set counts [dict create]
foreach line [split [read $usage] "\n"] {
  if {[regexp {^=== (.+) ===$} $line -> name]} {
    set module [expr {$name eq "design hierarchy" ? "" : $name}]
    dict set counts $module {cells 0 flops 0 macros 0 area 0.0}
    continue
  }
  if {[regexp {^\s+(\d+)\s+([0-9.]+)\s+(\S+)$} $line -> count area cell]} {
    if {$cell eq "cells"} {
      continue
    }
    set entry [dict get $counts $module]
    if {[is_macro $cell]} {
      dict incr entry macros $count
    } else {
      dict incr entry cells $count
      dict set entry area [expr {[dict get $entry area] + $area}]
      if {[is_flop $cell]} {
        dict incr entry flops $count
      }
    }
    dict set counts $module $entry
  }
}
close $usage

# Instances of the kept units, from the top module of the netlist
set netlist [open $out_dir/$top.v r]
set in_top 0
set instances {}
while {[gets $netlist line] >= 0} {
  if {[string first "module $top\(" $line] == 0} {
    set in_top 1
  } elseif {$in_top && [regexp {^\s+(\S+)\s+\\?(\S+)\s+\($} $line -> module name]} {
    if {[dict exists $counts $module]} {
      lappend instances [list $name $module]
    }
  }
}
close $netlist

set table [open $out_dir/units.tsv w]
puts $table "instance\tmodule\tcells\tflip-flops\tmacros\tarea"
set top_entry [dict get $counts $top]
puts $table [join [list (top) $top {*}[dict values $top_entry]] "\t"]
foreach instance [lsort -index 0 $instances] {
  lassign $instance name module
  puts $table [join [list $name $module {*}[dict values [dict get $counts $module]]] "\t"]
}
set total [dict get $counts ""]
puts $table [join [list (total) - {*}[dict values $total]] "\t"]
close $table

set timing [open $out_dir/timing.tsv w]
puts $timing "worst slack\t[format %.1f [worst_slack]]"
puts $timing "total negative slack\t[format %.1f [total_negative_slack]]"
close $timing
