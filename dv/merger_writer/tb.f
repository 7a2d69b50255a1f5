rtl/elt_pkg.sv
rtl/elt_merger_pkg.sv
rtl/elt_clock_gate.sv
rtl/elt_merger_writer.sv
dv/merger_writer/merger_writer_harness.sv
dv/merger_writer/tb_merger_writer.sv
