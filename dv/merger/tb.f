+incdir+dv/merger
rtl/elt_pkg.sv
rtl/elt_merger_pkg.sv
rtl/elt_clock_gate.sv
rtl/elt_sync_bit.sv
rtl/elt_sync_reset.sv
rtl/elt_regfile.sv
rtl/elt_async_fifo.sv
rtl/elt_merger_writer.sv
rtl/elt_merger_reader.sv
rtl/elt_merger_premerge.sv
rtl/elt_merger_release.sv
rtl/elt_merger_output.sv
rtl/elt_merger.sv
dv/merger/merger_props.sv
dv/merger/merger_bind.sv
dv/merger/release_props.sv
dv/merger/release_bind.sv
dv/merger/premerge_props.sv
dv/merger/premerge_bind.sv
dv/merger/tb_merger_pkg.sv
dv/merger/gap_delay_check.sv
dv/merger/tb_merger.sv
