rtl/elt_pkg.sv
rtl/elt_sync_bit.sv
rtl/elt_clock_gate.sv
rtl/elt_sync_handshake.sv
rtl/elt_sync_reset.sv
dv/sync/sync_handshake_props.sv
dv/sync/sync_handshake_bind.sv
dv/sync/tb_sync.sv
--timescale 1ns/1ps
