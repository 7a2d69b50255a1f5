--timescale 1ns/1fs
+incdir+dv/common
rtl/elt_pkg.sv
dv/common/fakeram7_256x256.sv
dv/common/elt_regfile_macro_model.sv
dv/common/fakeregfile_32x46.sv
dv/common/fakeregfile_64x64.sv
dv/common/fakeregfile_128x64.sv
dv/gate/elt_tsu_build_check.sv
dv/gate/tb_gate_reset.sv
