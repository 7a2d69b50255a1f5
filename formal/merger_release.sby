[tasks]
prove

[options]
multiclock on
mode prove

[engines]
abc pdr

[script]
read_verilog -formal fv_step_delay.v
read_slang -D FORMAL -D ELT_DRAIN_CYCLES=3 --top fv_merger_release --blackboxed-module fv_step_delay fv_step_delay_stub.sv elt_pkg.sv elt_merger_pkg.sv fv_merger_pkg.sv elt_clock_gate.sv elt_merger_release.sv release_props.sv release_bind.sv fv_clocked_inputs.sv fv_merger_release.sv
hierarchy -top fv_merger_release
prep -top fv_merger_release
# Fold the record bits that the harness holds constant, which would otherwise start free
opt_dff -sat
opt -full

[files]
fv_step_delay.v
fv_step_delay_stub.sv
../rtl/elt_pkg.sv
../rtl/elt_merger_pkg.sv
fv_merger_pkg.sv
../rtl/elt_clock_gate.sv
../rtl/elt_merger_release.sv
../dv/merger/props_common.svh
../dv/merger/release_props.sv
../dv/merger/release_bind.sv
fv_clocked_inputs.sv
fv_clocked_inputs.svh
fv_merger_release.sv
