[tasks]
prove
bmc

[options]
multiclock on
prove: mode prove
bmc: mode bmc
bmc: depth 30

[engines]
prove: abc pdr
bmc: abc bmc3

[script]
read_verilog -formal fv_step_delay.v
prove: read_slang -D FORMAL -D FV_SKIP_ORDER --top fv_merger_premerge --blackboxed-module fv_step_delay fv_step_delay_stub.sv elt_pkg.sv elt_merger_pkg.sv fv_merger_pkg.sv elt_clock_gate.sv elt_merger_premerge.sv premerge_props.sv premerge_bind.sv fv_clocked_inputs.sv fv_merger_premerge.sv
bmc: read_slang -D FORMAL --top fv_merger_premerge --blackboxed-module fv_step_delay fv_step_delay_stub.sv elt_pkg.sv elt_merger_pkg.sv fv_merger_pkg.sv elt_clock_gate.sv elt_merger_premerge.sv premerge_props.sv premerge_bind.sv fv_clocked_inputs.sv fv_merger_premerge.sv
hierarchy -top fv_merger_premerge
prep -top fv_merger_premerge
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
../rtl/elt_merger_premerge.sv
../dv/merger/props_common.svh
../dv/merger/premerge_props.sv
../dv/merger/premerge_bind.sv
fv_clocked_inputs.sv
fv_clocked_inputs.svh
fv_merger_premerge.sv
