rtl/elt_pkg.sv
rtl/elt_merger_pkg.sv
rtl/elt_clock_gate.sv
rtl/elt_merger_writer.sv
rtl/elt_merger_rx_writer.sv
dv/merger_writer/merger_writer_harness.sv
dv/merger_writer/rx_writer_harness.sv
dv/merger_writer/tb_merger_writer.sv
--timescale 1ns/1ps
