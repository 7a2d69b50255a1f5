rtl/elt_pkg.sv
rtl/elt_clock_gate.sv
rtl/elt_phc_rate.sv
rtl/elt_phc_step.sv
rtl/elt_phc.sv
dv/phc/tb_phc.sv
