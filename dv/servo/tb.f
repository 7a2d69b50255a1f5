--timescale 1ns/1fs
-f rtl/elt_tsu.f
dv/common/elt_servo_model.sv
dv/servo/tb_servo.sv
