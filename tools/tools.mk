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
# macros' last), cells not to use, what is kept apart (units, or parts for
# every submodule), threads
synth_cmd = $(SYN) $(TOOLS_DIR)/synth.tcl $(1) $(2) "$(3)" $(4) $(5) $(6) $(7) $(8) $(9)

# Compile only: file list, top, defines
sim_check_cmd = $(SIM) sim --lint-only -f $(1) --top $(2) $(3)

# Commands that make check-tools looks for
tool_commands := $(SIM) $(SYN) $(PNR) $(EQV)

# Versions, printed by make tool-versions
tool_versions = $(SIM) --version; $(SYN) --version; $(PNR) -version; \
  $(EQV) --version

# Layout synthesis of one unit: file list, top, defines, SDC, netlist, stages
# folder for the equivalence check, libraries (the macros' last), cells not
# to use, modules kept apart (patterns). Registers keep their polarity so
# that the check pairs them. Kept modules are built where they stand and
# keep the ports of the text.
pnr_synth_cmd = $(SYN) --top $(2) $(3) -f $(1) --sdc $(4) -o $(5) \
  --stages $(6) $(addprefix --lib ,$(7)) $(addprefix --dont-use ,$(8)) \
  $(foreach part,$(9),--keep '$(part)') $(if $(9),--in-place) \
  --same-polarity --threads $(PNR_CORES)

# Stock flow under the router: flow target, config, unit, netlist, work
# folder, then further variables. The flow's stages run one at a time even
# under make -j, because the stock makefile has no rule for the SDC that its
# floorplan stage writes beside the database, and in parallel it asks for
# that file before the stage has run.
pnr_flow_cmd = $(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile $(1) \
  DESIGN_CONFIG=$(abspath $(2)) UNIT=$(3) UNIT_NETLIST=$(abspath $(4)) \
  WORK_HOME=$(abspath $(5)) OPENROAD_EXE=$(shell command -v $(PNR)) \
  NUM_CORES=$(PNR_CORES) $(6)

# Equivalence of a routed netlist with its RTL: the reference is written
# from the file list (file list, top, defines, reference, libraries), then
# the job that tools/eq_job.sh writes is run in the check's own folder.
eq_ref_cmd = $(SYN) ref --top $(2) $(3) -f $(1) -o $(4) \
  --findings $(4).found $(addprefix --lib ,$(5))
eq_cmd = (cd $(1) && $(EQV) --config job.yaml)
eq_job_cmd = $(TOOLS_DIR)/eq_job.sh

# Gate-level simulation from unknown values: file list, netlist and cell
# models, top, seed, plusargs. The cell models' timing is left out.
gate_sim_cmd = $(SIM) sim -f $(1) $(2) --top $(3) --seed $(4) -nospecify $(5)

# Equivalence part by part: the elaborated text with every module kept
# (file list, top, defines, text, libraries), then tools/eq_parts.sh in the
# check's folder (folder, top, clocks, libraries, jobs at a time)
eq_text_cmd = $(SYN) elab --top $(2) $(3) -f $(1) --keep-hier --as-synthesis \
  $(addprefix --lib ,$(5)) -o $(4)
eq_parts_cmd = (cd $(1) && $(abspath $(TOOLS_DIR))/eq_parts.sh $(2) "$(3)" "$(4)" $(5))
