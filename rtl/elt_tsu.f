rtl/elt_pkg.sv
rtl/elt_hist_pkg.sv
rtl/elt_merger_pkg.sv
rtl/elt_sync_bit.sv
rtl/elt_sync_handshake.sv
rtl/elt_sync_reset.sv
rtl/elt_clock_gate.sv
rtl/elt_ram_sp.sv
rtl/elt_regfile.sv
rtl/elt_async_fifo.sv
rtl/elt_regs_ts_fifo.sv
rtl/elt_regs_field.sv
rtl/elt_regs_port.sv
rtl/elt_regs.sv
rtl/elt_phc_rate.sv
rtl/elt_phc_step.sv
rtl/elt_phc.sv
rtl/elt_ref_io.sv
rtl/elt_servo.sv
rtl/elt_port_time_alive.sv
rtl/elt_port_time_error.sv
rtl/elt_port_time_planner.sv
rtl/elt_port_time_core.sv
rtl/elt_port_time_port.sv
rtl/elt_tx_stamp.sv
rtl/elt_one_step.sv
rtl/elt_rx_stamp.sv
rtl/elt_port.sv
rtl/elt_merger_writer.sv
rtl/elt_merger_reader.sv
rtl/elt_merger_premerge.sv
rtl/elt_merger_release.sv
rtl/elt_merger_output.sv
rtl/elt_merger.sv
rtl/elt_log_packer.sv
rtl/elt_log_engine.sv
rtl/elt_log_reader.sv
rtl/elt_log_moderation.sv
rtl/elt_log_dma.sv
rtl/elt_hist_crossing.sv
rtl/elt_hist_regs.sv
rtl/elt_hist.sv
rtl/elt_tsu.sv
