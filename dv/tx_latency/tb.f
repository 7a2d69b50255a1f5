rtl/elt_pkg.sv
rtl/elt_hist_pkg.sv
dv/common/elt_port_stim_pkg.sv
rtl/elt_sync_reset.sv
rtl/elt_tx_stamp.sv
dv/common/elt_tb_port_resets.sv
dv/tx_latency/tb_tx_latency.sv
--timescale 1ns/1ps
