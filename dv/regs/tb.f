rtl/elt_pkg.sv
rtl/elt_hist_pkg.sv
rtl/elt_sync_bit.sv
rtl/elt_sync_reset.sv
rtl/elt_regfile.sv
rtl/elt_hist_crossing.sv
rtl/elt_hist_regs.sv
rtl/elt_hist.sv
rtl/elt_clock_gate.sv
rtl/elt_regs_field.sv
rtl/elt_regfile.sv
rtl/elt_regs_ts_fifo.sv
rtl/elt_regs_port.sv
rtl/elt_regs.sv
dv/regs/regs_props.sv
dv/regs/regs_bind.sv
dv/regs/elt_reg_model.sv
dv/regs/regs_env.sv
dv/regs/tb_regs.sv
