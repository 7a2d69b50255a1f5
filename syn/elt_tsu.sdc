# Eltanin-TSU timing constraints, times in ps
#
# The same file constrains the whole block and each unit that is laid out on
# its own. Ports are sorted into clock domains by name, so a unit gets the
# constraints of whichever of them it has.

set core_period 2777
set port_period 2560

# Port streams, each in its own port clock. A bus carries one slice per port.
set port_stream_names {
  tx_client tx_client_ready tx_mac tx_mac_ready decision rx_mac rx_client
  event_rst_n tx_event tx_frontier rx_event rx_frontier hist_sample
}

# Asynchronous inputs, which get delays like the others and are then cut
set async_names {ref_in}

# Clocks. The top and the merger have a bus of port clocks, a port has one.
create_clock -name clk -period $core_period [get_ports clk]
# The bus is looked up bit by bit, because get_ports returns it from the
# highest index down and port_clk0 must be the pin port_clk[0].
set num_ports [llength [get_ports -quiet {port_clk[*]}]]
if {$num_ports > 0} {
  for {set p 0} {$p < $num_ports} {incr p} {
    create_clock -name port_clk$p -period $port_period [get_ports "port_clk\[$p\]"]
  }
} elseif {[llength [get_ports -quiet port_clk]] == 1} {
  set num_ports 1
  create_clock -name port_clk0 -period $port_period [get_ports port_clk]
}

# Base name of a port bit (tx_event for tx_event[12])
proc port_base {port} {
  regsub {\[[0-9]+\]$} [get_full_name $port] {} base
  return $base
}

# Bits of a port stream that belong to port p, one equal slice of each bus
proc port_slice {base width p num_ports} {
  if {$width == 1 && [llength [get_ports -quiet $base]] == 1} {
    return [get_ports $base]
  }
  set slice_width [expr {$width / $num_ports}]
  set slice {}
  for {set b [expr {$p * $slice_width}]} {$b < ($p + 1) * $slice_width} {incr b} {
    lappend slice [get_ports "$base\[$b\]"]
  }
  return $slice
}

# Input and output budgets: the outside logic takes 30% of the period at the
# latest and leaves 5% of hold margin at the earliest
proc port_delays {clock period inputs outputs} {
  set late [expr {0.3 * $period}]
  set early [expr {0.05 * $period}]
  if {[llength $inputs] > 0} {
    set_input_delay -clock $clock -max $late $inputs
    set_input_delay -clock $clock -min $early $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -clock $clock -max $late $outputs
    set_output_delay -clock $clock -min [expr {-$early}] $outputs
  }
}

# Sort the data ports by domain and count the bits of each port stream
set core_inputs {}
set core_outputs {}
set stream_inputs [dict create]
set stream_outputs [dict create]
foreach port [all_inputs -no_clocks] {
  set base [port_base $port]
  if {[lsearch -exact $port_stream_names $base] >= 0} {
    dict incr stream_inputs $base
  } else {
    lappend core_inputs $port
  }
}
foreach port [all_outputs] {
  set base [port_base $port]
  if {[lsearch -exact $port_stream_names $base] >= 0} {
    dict incr stream_outputs $base
  } else {
    lappend core_outputs $port
  }
}

# Core ports
port_delays clk $core_period $core_inputs $core_outputs

# Port streams
for {set p 0} {$p < $num_ports} {incr p} {
  set inputs {}
  set outputs {}
  dict for {base width} $stream_inputs {
    lappend inputs {*}[port_slice $base $width $p $num_ports]
  }
  dict for {base width} $stream_outputs {
    lappend outputs {*}[port_slice $base $width $p $num_ports]
  }
  port_delays port_clk$p $port_period $inputs $outputs
}

# Chip reset pins, each into a reset synchronizer, are cut. Only the top
# level has a bus of port resets, and there rst_n is a chip pin too. In a
# unit rst_n comes from the core synchronizer and keeps its input delay, so
# recovery and removal are timed. The port_rst_n of elt_port is the chip pin.
set top_level [expr {[llength [get_ports -quiet {port_rst_n[*]}]] > 0}]
set chip_reset_names port_rst_n
if {$top_level} {
  lappend chip_reset_names rst_n
}
foreach name $chip_reset_names {
  set bits [concat [get_ports -quiet $name] [get_ports -quiet "$name\[*\]"]]
  if {[llength $bits] > 0} {
    set_false_path -from $bits
  }
}

# The reference pulse is asynchronous and enters through a bit synchronizer.
foreach name $async_names {
  set bits [get_ports -quiet $name]
  if {[llength $bits] > 0} {
    set_false_path -from $bits
  }
}

# Crossings between the core and each port go through a synchronizer, a Gray
# pointer or a handshake register, so hold between the clocks is cut. Setup
# is bounded by the shorter period both ways, so the bits of a Gray pointer
# land within one source cycle, in the order they changed, and guarded data
# settles before its pointer or acknowledge.
set crossing_bound [expr {min($core_period, $port_period)}]
for {set p 0} {$p < $num_ports} {incr p} {
  set_max_delay -ignore_clock_latency -from [get_clocks clk] \
    -to [get_clocks port_clk$p] $crossing_bound
  set_max_delay -ignore_clock_latency -from [get_clocks port_clk$p] \
    -to [get_clocks clk] $crossing_bound
  set_false_path -hold -from [get_clocks clk] -to [get_clocks port_clk$p]
  set_false_path -hold -from [get_clocks port_clk$p] -to [get_clocks clk]
}
