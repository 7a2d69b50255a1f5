--timescale 1ns/1fs
rtl/elt_pkg.sv
rtl/elt_clock_gate.sv
rtl/elt_servo.sv
dv/common/elt_servo_model.sv
dv/servo/tb_servo.sv
