--timescale 1ns/1fs
+incdir+dv/common
rtl/elt_regfile.sv
dv/common/elt_regfile_macro_model.sv
dv/common/fakeregfile_32x46.sv
dv/common/fakeregfile_64x64.sv
dv/common/fakeregfile_128x64.sv
dv/regfile/regfile_clocks.sv
dv/regfile/regfile_model_check.sv
dv/regfile/regfile_harness.sv
dv/regfile/tb_regfile.sv
