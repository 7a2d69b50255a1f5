[tasks]
prove

[options]
multiclock on
mode prove

[engines]
abc pdr

[script]
read_verilog -formal fv_step_delay.v
read_slang -D FORMAL -D SYNTHESIS --top fv_async_fifo --blackboxed-module fv_step_delay fv_step_delay_stub.sv elt_pkg.sv elt_sync_bit.sv elt_clock_gate.sv elt_regfile.sv elt_async_fifo.sv async_fifo_props.sv async_fifo_bind.sv gray_props.sv fv_async_fifo.sv
hierarchy -top fv_async_fifo
prep -top fv_async_fifo

[files]
fv_step_delay.v
fv_step_delay_stub.sv
../rtl/elt_pkg.sv
../rtl/elt_sync_bit.sv
../rtl/elt_clock_gate.sv
../rtl/elt_regfile.sv
../rtl/elt_async_fifo.sv
../dv/async_fifo/async_fifo_props.sv
../dv/async_fifo/async_fifo_bind.sv
gray_props.sv
fv_async_fifo.sv
