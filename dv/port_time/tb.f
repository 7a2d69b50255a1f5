rtl/elt_pkg.sv
rtl/elt_sync_bit.sv
rtl/elt_sync_reset.sv
rtl/elt_sync_handshake.sv
rtl/elt_clock_gate.sv
rtl/elt_regfile.sv
rtl/elt_port_time_port.sv
rtl/elt_port_time_alive.sv
rtl/elt_port_time_error.sv
rtl/elt_port_time_planner.sv
rtl/elt_port_time_core.sv
dv/port_time/tb_port_time.sv
