--timescale 1ns/1fs
rtl/elt_pkg.sv
dv/common/fakeram7_256x256.sv
dv/common/fakeregfile_32x46.sv
dv/gate/elt_tsu_netlist_wrap.sv
dv/gate/tb_gate_reset.sv
