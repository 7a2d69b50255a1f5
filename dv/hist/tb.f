rtl/elt_pkg.sv
rtl/elt_hist_pkg.sv
rtl/elt_sync_bit.sv
rtl/elt_sync_reset.sv
rtl/elt_regfile.sv
rtl/elt_clock_gate.sv
rtl/elt_regs_field.sv
rtl/elt_hist_crossing.sv
rtl/elt_hist_regs.sv
rtl/elt_hist.sv
dv/hist/tb_hist.sv
--timescale 1ns/1ps
