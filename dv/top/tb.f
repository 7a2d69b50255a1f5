--timescale 1ns/1fs
+incdir+dv/common
+incdir+dv/top
-f rtl/elt_tsu.f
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
dv/common/fakeregfile_32x46.sv
dv/common/ICGx1_ASAP7_75t_R.sv
dv/top/tb_cover.sv
dv/regs/regs_props.sv
dv/async_fifo/async_fifo_props.sv
dv/async_fifo/async_fifo_bind.sv
dv/sync/sync_handshake_props.sv
dv/sync/sync_handshake_bind.sv
dv/merger/merger_props.sv
dv/merger/merger_bind.sv
dv/regs/regs_bind.sv
dv/top/tb_top.sv
