rtl/elt_pkg.sv
rtl/elt_sync_bit.sv
rtl/elt_clock_gate.sv
rtl/elt_regfile.sv
rtl/elt_async_fifo.sv
dv/async_fifo/async_fifo_props.sv
dv/async_fifo/async_fifo_bind.sv
dv/async_fifo/async_fifo_harness.sv
dv/async_fifo/tb_async_fifo.sv
--timescale 1ns/1ps
