--timescale 1ns/1fs
+incdir+dv/common
+incdir+dv/top
rtl/elt_pkg.sv
rtl/elt_merger_pkg.sv
dv/common/elt_servo_model.sv
dv/common/elt_tb_pkg.sv
dv/common/elt_osc.sv
dv/common/elt_ref_source.sv
dv/common/elt_apb_master.sv
dv/common/elt_order_engine.sv
dv/common/elt_mac_tx_sink.sv
dv/common/elt_mac_rx_source.sv
dv/common/elt_axi_mem.sv
dv/common/fakeram7_256x256.sv
dv/common/elt_regfile_macro_model.sv
dv/common/fakeregfile_32x46.sv
dv/common/fakeregfile_64x64.sv
dv/common/fakeregfile_128x64.sv
dv/top/tb_cover.sv
dv/top/tb_top.sv
dv/gate/elt_tsu_build_check.sv
