# Synthesis of one build with cells and flip-flops per unit and per port
# Arguments: file list, top, defines, SDC, output folder, libraries, cells not
# to use, what is kept apart (units, or parts for every submodule), threads

lassign $argv file_list top defines sdc out_dir libs dont_use keep threads
if {$keep eq ""} {
  set keep units
}
if {$threads eq ""} {
  set threads 3
}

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

# Units kept apart so that each reports its own cells. A parts run keeps
# every module apart but the packages and the clock gate, which is one cell.
if {$keep eq "parts"} {
  set units {}
  foreach source $sources {
    set name [file rootname [file tail $source]]
    if {![string match *_pkg $name] && $name ne "elt_clock_gate" && $name ne $top} {
      lappend units $name
    }
  }
} else {
  set units {
    elt_regs elt_phc elt_ref_io elt_servo elt_port_time_core elt_port
    elt_merger elt_log_dma elt_hist
  }
}
read_rtl -top $top {*}$define_options {*}$sources
# Units that a build leaves out are not in its design
if {[lsearch $define_options ELT_MINIMAL] >= 0} {
  set units [lsearch -all -inline -not -exact $units elt_servo]
}
if {[lsearch $define_options ELT_EXTENDED] < 0} {
  set units [lsearch -all -inline -not -exact $units elt_hist]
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
set_thread_count $threads
synthesize -effort medium

report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt
report_checks -path_count 20 -format end > $out_dir/endpoints.txt
report_checks -slack_max 100 -path_count 2000 -format end > $out_dir/endpoints_under_100ps.txt
report_checks > $out_dir/worst_path.txt
write_netlist $out_dir/$top.v

# Cells, flip-flops and macros of each module, kept units apart
proc is_flop {cell} {
  return [regexp {^(DFF|ASYNC_DFF|SDF)} $cell]
}
proc is_macro {cell} {
  return [regexp {^fake(ram|regfile)} $cell]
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
  } elseif {![regexp {^\s*$} $line] &&
            ![regexp {^\s+\d+\s+-\s+(ports|port bits|submodules|\S+)$} $line] &&
            ![regexp {^\s+Chip area for (top )?module } $line] &&
            ![regexp {^\s+of which used for sequential elements: } $line]} {
    puts stderr "cell report: unparsed line: $line"
    exit 1
  }
}
close $usage
foreach module [list "" $top] {
  if {![dict exists $counts $module]} {
    puts stderr "cell report: no section for [expr {$module eq "" ? "the design" : $module}]"
    exit 1
  }
}

# Instances of kept modules inside each module of the netlist
set netlist [open $out_dir/$top.v r]
set module ""
set children [dict create]
while {[gets $netlist line] >= 0} {
  if {[regexp {^module\s+\\?(\S+?)\s*\(} $line -> name]} {
    set module $name
    dict set children $module {}
  } elseif {$module ne "" && [regexp {^\s+\\?(\S+)\s+\\?(\S+)\s+\($} $line -> type name]} {
    if {[dict exists $counts $type] && $type ne $module} {
      dict lappend children $module [list $name $type]
    }
  }
}
close $netlist

# Cells of an instance with everything kept below it
proc subtree {module} {
  global counts children
  set entry [dict get $counts $module]
  set cells [dict get $entry cells]
  set flops [dict get $entry flops]
  set macros [dict get $entry macros]
  set area [dict get $entry area]
  if {[dict exists $children $module]} {
    foreach child [dict get $children $module] {
      lassign [subtree [lindex $child 1]] c f m a
      incr cells $c
      incr flops $f
      incr macros $m
      set area [expr {$area + $a}]
    }
  }
  return [list $cells $flops $macros $area]
}

# One row per instance, depth first, with its path
proc walk {module path depth table} {
  global children
  if {![dict exists $children $module]} {
    return
  }
  foreach child [lsort -index 0 [dict get $children $module]] {
    lassign $child name type
    set child_path [expr {$path eq "" ? $name : "$path/$name"}]
    lassign [subtree $type] cells flops macros area
    puts $table [join [list $child_path $type $depth $cells $flops $macros [format %.1f $area]] "\t"]
    walk $type $child_path [expr {$depth + 1}] $table
  }
}

set table [open $out_dir/units.tsv w]
puts $table "instance\tmodule\tdepth\tcells\tflip-flops\tmacros\tarea"
set top_entry [dict get $counts $top]
puts $table [join [list (top) $top 0 [dict get $top_entry cells] [dict get $top_entry flops] \
  [dict get $top_entry macros] [format %.1f [dict get $top_entry area]]] "\t"]
walk $top "" 1 $table
set total [dict get $counts ""]
puts $table [join [list (total) - 0 [dict get $total cells] [dict get $total flops] \
  [dict get $total macros] [format %.1f [dict get $total area]]] "\t"]
close $table

set timing [open $out_dir/timing.tsv w]
puts $timing "worst slack\t[format %.1f [worst_slack]]"
puts $timing "total negative slack\t[format %.1f [total_negative_slack]]"
close $timing
