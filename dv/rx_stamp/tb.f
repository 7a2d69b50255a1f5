+incdir+dv/common
rtl/elt_pkg.sv
rtl/elt_hist_pkg.sv
dv/common/elt_port_stim_pkg.sv
rtl/elt_clock_gate.sv
rtl/elt_sync_reset.sv
rtl/elt_rx_stamp.sv
dv/common/elt_tb_port_resets.sv
dv/common/elt_ptp_frames.sv
dv/rx_stamp/tb_rx_stamp.sv
--timescale 1ns/1ps
