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

// The register file's simulation model makes its read data unknown from the
// edges of both clocks, as the macros do, and keeps the time of the last read
// and write in blocking variables. Synthesis never reads that branch.
lint_off -rule MULTIDRIVEN -file "rtl/elt_regfile.sv"
lint_off -rule BLKSEQ -file "rtl/elt_regfile.sv"
lint_off -rule PROCASSINIT -file "rtl/elt_regfile.sv"
