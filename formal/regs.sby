[tasks]
bmc

[options]
mode bmc
depth 16
multiclock on

[engines]
abc bmc3

[script]
read_verilog -formal fv_step_delay.v
read_slang -D FORMAL --top elt_regs --blackboxed-module fv_step_delay fv_step_delay_stub.sv elt_pkg.sv elt_clock_gate.sv elt_regs_field.sv elt_regfile.sv elt_regs_ts_fifo.sv elt_regs_port.sv elt_regs.sv regs_props.sv regs_bind.sv fv_clocked_inputs.sv fv_regs.sv
hierarchy -top elt_regs
prep -top elt_regs

[files]
fv_step_delay.v
fv_step_delay_stub.sv
../rtl/elt_pkg.sv
../rtl/elt_clock_gate.sv
../rtl/elt_regs_field.sv
../rtl/elt_regfile.sv
../rtl/elt_regs_ts_fifo.sv
../rtl/elt_regs_port.sv
../rtl/elt_regs.sv
../dv/regs/regs_props.sv
../dv/regs/regs_bind.sv
fv_clocked_inputs.sv
fv_regs.sv
