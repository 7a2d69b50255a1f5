# Commands of the simulator, synthesis, router and equivalence tools

SIM := poppy
SYN := gatesyn
PNR := laypnr
EQV := eqcheck

TOOLS_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))

# Simulation: file list, top, seed, module started from random state, defines,
# plusargs. The random start applies to every instance of that module.
sim_cmd = $(SIM) sim -f $(1) --top $(2) --seed $(3) \
  --two-state=random:$(3) --two-state-module $(4) $(5) $(6)

# Design check: file list, top, defines, clock gate module. The gate is the
# one intended latch, so it is kept as a black box here and checked alone.
elab_cmd = $(SYN) lint --top $(2) --rules chip --no-latches \
  --blackbox $(4) $(3) -f $(1)
elab_gate_cmd = $(SYN) lint --top $(2) --rules chip $(1)

# Synthesis: file list, top, defines, SDC, output folder, libraries (the
# macros' last), cells not to use
synth_cmd = $(SYN) $(TOOLS_DIR)/synth.tcl $(1) $(2) "$(3)" $(4) $(5) $(6) $(7)

# Compile only: file list, top, defines
sim_check_cmd = $(SIM) sim --lint-only -f $(1) --top $(2) $(3)

# Commands that make check-tools looks for
tool_commands := $(SIM) $(SYN) $(PNR) $(EQV)

# Versions, printed by make tool-versions
tool_versions = $(SIM) --version; $(SYN) --version; $(PNR) -version; \
  $(EQV) --version
