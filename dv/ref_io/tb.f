rtl/elt_pkg.sv
rtl/elt_sync_bit.sv
rtl/elt_clock_gate.sv
rtl/elt_phc_rate.sv
rtl/elt_phc_step.sv
rtl/elt_phc.sv
rtl/elt_ref_io.sv
rtl/elt_servo.sv
dv/ref_io/tb_ref_io.sv
