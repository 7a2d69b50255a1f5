# Eltanin-TSU timing constraints, times in ps

set core_period 2777
set port_period 2560
set num_ports [llength [get_ports {port_clk[*]}]]

# Clocks
create_clock -name clk -period $core_period [get_ports clk]
for {set p 0} {$p < $num_ports} {incr p} {
  create_clock -name port_clk$p -period $port_period [get_ports "port_clk\[$p\]"]
}

# Bits of one port's slice of a packed port array
proc port_slice {name p num_ports} {
  set bits [get_ports "$name\[*\]"]
  set width [expr {[llength $bits] / $num_ports}]
  set slice {}
  for {set b [expr {$p * $width}]} {$b < ($p + 1) * $width} {incr b} {
    lappend slice [get_ports "$name\[$b\]"]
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

# Core ports
set core_inputs {}
foreach name {apb_req axi_rsp} {
  lappend core_inputs {*}[get_ports "$name\[*\]"]
}
set core_outputs {}
foreach name {apb_rsp axi_req} {
  lappend core_outputs {*}[get_ports "$name\[*\]"]
}
lappend core_outputs {*}[get_ports irq] {*}[get_ports pps_out]
port_delays clk $core_period $core_inputs $core_outputs

# Port streams, each in its own port clock
for {set p 0} {$p < $num_ports} {incr p} {
  set inputs {}
  foreach name {tx_client decision rx_mac} {
    lappend inputs {*}[port_slice $name $p $num_ports]
  }
  lappend inputs [get_ports "tx_mac_ready\[$p\]"]
  set outputs {}
  foreach name {tx_mac rx_client} {
    lappend outputs {*}[port_slice $name $p $num_ports]
  }
  lappend outputs [get_ports "tx_client_ready\[$p\]"]
  port_delays port_clk$p $port_period $inputs $outputs
}

# Resets are asserted asynchronously and released through a reset
# synchronizer in each domain, so only the synchronizer outputs are timed.
set_false_path -from [get_ports rst_n]
set_false_path -from [get_ports {port_rst_n[*]}]

# The reference pulse is asynchronous and enters through a bit synchronizer.
set_false_path -from [get_ports ref_in]

# Crossings between the core and each port. Every crossing goes through a
# synchronizer, a Gray pointer or a handshake register, so hold between the
# asynchronous clocks is meaningless and is cut. Setup is bounded to one
# period of the receiving clock instead of cut, so that the bits of a Gray
# pointer arrive within one sample of each other and FIFO or handshake data
# settles before the pointer or acknowledge that guards it.
for {set p 0} {$p < $num_ports} {incr p} {
  set_max_delay -ignore_clock_latency -from [get_clocks clk] \
    -to [get_clocks port_clk$p] $port_period
  set_max_delay -ignore_clock_latency -from [get_clocks port_clk$p] \
    -to [get_clocks clk] $core_period
  set_false_path -hold -from [get_clocks clk] -to [get_clocks port_clk$p]
  set_false_path -hold -from [get_clocks port_clk$p] -to [get_clocks clk]
}
