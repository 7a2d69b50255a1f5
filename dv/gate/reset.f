--timescale 1ns/1fs
rtl/elt_pkg.sv
dv/common/fakeram7_256x256.sv
dv/gate/elt_tsu_build_check.sv
dv/gate/tb_gate_reset.sv
