+incdir+dv/common
rtl/elt_pkg.sv
rtl/elt_hist_pkg.sv
dv/common/elt_port_stim_pkg.sv
rtl/elt_clock_gate.sv
rtl/elt_sync_reset.sv
rtl/elt_tx_stamp.sv
rtl/elt_one_step.sv
dv/common/elt_tb_port_resets.sv
dv/common/elt_ptp_frames.sv
dv/one_step/tb_one_step.sv
--timescale 1ns/1ps
