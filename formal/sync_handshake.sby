[tasks]
prove

[options]
multiclock on
mode prove

[engines]
abc pdr

[script]
read_verilog -formal fv_step_delay.v
read_slang -D FORMAL --top fv_sync_handshake --blackboxed-module fv_step_delay fv_step_delay_stub.sv elt_pkg.sv elt_sync_bit.sv elt_sync_handshake.sv sync_handshake_props.sv fv_sync_handshake.sv
hierarchy -top fv_sync_handshake
prep -top fv_sync_handshake

[files]
fv_step_delay.v
fv_step_delay_stub.sv
../rtl/elt_pkg.sv
../rtl/elt_sync_bit.sv
../rtl/elt_sync_handshake.sv
../dv/sync/sync_handshake_props.sv
fv_sync_handshake.sv
