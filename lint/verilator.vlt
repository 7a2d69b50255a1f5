`verilator_config

// The reset synchronizer with synchronous assertion samples its reset input
// as data, and the other variant takes the same net as an asynchronous clear,
// so the reset nets reach both kinds of pin on purpose.
lint_off -rule SYNCASYNCNET -file "rtl/elt_sync_reset.sv"
lint_off -rule SYNCASYNCNET -file "rtl/elt_tsu.sv" -match "*rst_n*"
lint_off -rule SYNCASYNCNET -file "rtl/elt_port.sv" -match "*port_reset_in_n*"
// The stream gate is a reset of the stamping logic and also gates the
// stream's valid and ready, so it reaches both kinds of pin on purpose.
lint_off -rule SYNCASYNCNET -file "rtl/elt_port.sv" -match "*stream_rst_n*"

// The package holds the definitions of both builds and of the testbench, so
// one build leaves some of its constants unused.
lint_off -rule UNUSEDPARAM -file "rtl/elt_pkg.sv"

// An output that a unit does not need is written as an empty named
// connection, so that every port of the instance is listed.
lint_off -rule PINCONNECTEMPTY


// The register file's simulation model notes the time and row of the last
// read and write in its own processes, with blocking assignments, so that a
// read meeting a write at the same edge returns unknown data.
lint_off -rule BLKSEQ -file "rtl/elt_regfile.sv"
lint_off -rule PROCASSINIT -file "rtl/elt_regfile.sv"
