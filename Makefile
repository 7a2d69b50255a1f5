# Eltanin-TSU build: lint, tests, design checks, synthesis, mutants and models

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
MAKEFLAGS += --no-builtin-rules --output-sync=target

TOP := elt_tsu
RTL_LIST := rtl/elt_tsu.f
CLOCK_GATE := elt_clock_gate
BUILD := build
DV := dv
KNOWN_FAILURES := $(DV)/known_failures.txt
MUTANT_TABLE := $(DV)/mutants/mutants.tsv
MUTANT_UNITS := $(DV)/mutants/ci_units.txt

# Wall-clock limits in seconds
TEST_TIMEOUT := 1200
# Verilator's top-level models are unoptimized, and the servo tests at the
# 100 us reference take up to 17 minutes of CPU time in them
VTEST_TIMEOUT := 3600
MUTANT_TIMEOUT := 1200
MODEL_TIMEOUT := 300

# Shipped builds, and the extended build with every finished later feature
BUILDS := default minimal extended
define_default :=
define_minimal := +define+ELT_MINIMAL
define_extended := +define+ELT_EXTENDED
# Default build on the RAM wrapper's macro branch, tested with the macro model
define_macro := +define+ELT_ASAP7_MACROS

include tools/tools.mk

.PHONY: all lint test vtest coverage coverage-report formal elab synth pnr gate mutants \
  mutant-draw model check-tools tool-versions clean FORCE
all: lint test elab

# Tools
OPEN_TOOLS := verilator verilator_coverage slang flock verible-verilog-format timeout shuf awk \
  yosys sby yosys-abc yices-smt2
check-tools:
	@missing=0; \
	for tool in $(OPEN_TOOLS) $(tool_commands); do \
	  if ! command -v $$tool > /dev/null; then \
	    echo "missing tool: $$tool"; missing=1; \
	  fi; \
	done; \
	exit $$missing

tool-versions:
	@verilator --version; slang --version; $(tool_versions)

# Lint
LINT_TARGETS := $(foreach b,$(BUILDS),lint-verilator-$(b) lint-slang-$(b))
lint: $(LINT_TARGETS)
	@echo "lint passed: $(BUILDS)"

lint-verilator-%: FORCE
	verilator --lint-only -Wall --top-module $(TOP) $(define_$*) \
	  lint/verilator.vlt -f $(RTL_LIST)

lint-slang-%: FORCE
	slang --quiet --top $(TOP) $(define_$*) -f lint/slang.f -f $(RTL_LIST)

# Test list: each dv/<unit>/tb.f with top tb_<unit>, expanded by tests.txt.
# Each make process writes its own temporary file and renames it into
# place, because several can start at once and the rename is atomic.
TESTS_MK_NEW := $(BUILD)/tests.mk.$(shell echo $$PPID).new
$(shell mkdir -p $(BUILD) && \
  scripts/list_tests.sh $(DV) > $(TESTS_MK_NEW) && \
  mv -f $(TESTS_MK_NEW) $(BUILD)/tests.mk; rm -f $(TESTS_MK_NEW))
include $(BUILD)/tests.mk

TEST_RESULTS := $(TESTS:%=$(BUILD)/test/%.result)
VTEST_RESULTS := $(TESTS:%=$(BUILD)/vtest/%.result)
# Coverage runs every unit test and the top-level tests of dv/top/cover_tests.txt
COVER_TESTS := $(filter-out top.%,$(TESTS)) \
  $(addprefix top.,$(shell grep -v '^\#' $(DV)/top/cover_tests.txt))
COVER_RESULTS := $(COVER_TESTS:%=$(BUILD)/cover/%.result)

# Simulator runs
test: $(TEST_RESULTS)
	@scripts/test_summary.sh $(BUILD)/test $(KNOWN_FAILURES) $(TESTS)

$(BUILD)/test/%.result: FORCE
	@scripts/run_test.sh $* $(BUILD)/test $(TEST_TIMEOUT) \
	  $(test_$*_list) $(test_$*_dut) -- \
	  $(call sim_cmd,$(test_$*_list),$(test_$*_top),$(test_$*_seed),$(test_$*_dut),$(define_$(test_$*_build)),$(test_$*_args))

# Verilator runs, with coverage under make coverage. Each testbench is built
# once per build and shared by its tests, which differ only in seed and
# plusargs.
VERILATOR_TEST := verilator --binary --timing --assert -Wno-fatal -Wno-lint \
  -Wno-style --x-initial unique --x-assign unique -j 2
VERILATOR_COVER := --coverage-line --coverage-user +define+ELT_TB_COVERAGE
COVER_EXCLUSIONS := $(DV)/coverage_exclusions.txt
COVER_POINTS := $(DV)/top/cover_points.txt

# Model of a test: <dir>/obj/<unit>.<build>
test_unit = $(notdir $(patsubst %/,%,$(dir $(test_$(1)_list))))
vmodel = $(2)/obj/$(call test_unit,$(1)).$(test_$(1)_build)

# Model build: unit and build from the folder name, options by run kind.
# The top-level models are built without optimization, because an optimized
# one takes over half an hour to compile (over an hour on a shared machine),
# while the unit benches compile quickly either way and run several times
# faster optimized. VTEST_UNOPTIMIZED=1 builds every make vtest model
# without optimization.
VTEST_UNOPTIMIZED :=
VERILATOR_UNOPTIMIZED := -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
vmodel_options_vtest := $(if $(VTEST_UNOPTIMIZED),$(VERILATOR_UNOPTIMIZED))
# Coverage models are built with more compile jobs, except the top-level
# ones: they compile side by side and beside the proofs, and four of them at
# eight jobs each ran the machine out of memory
vmodel_options_cover := $(VERILATOR_COVER) -j 8
$(BUILD)/cover/obj/top.%/built: vmodel_options_cover := $(VERILATOR_COVER) -j 3
$(BUILD)/cover/obj/top.%/built: vmodel_speed := $(VERILATOR_UNOPTIMIZED)
# The top-level coverage models each need up to about 5 GB for their largest
# file, and three at once beside the unit models and the proofs ran a 24 GB
# machine out of memory, so the default and macro builds take turns
vmodel_wait :=
$(BUILD)/cover/obj/top.default/built $(BUILD)/cover/obj/top.macro/built: \
  vmodel_wait = flock $(BUILD)/cover/obj/top.lock
$(BUILD)/vtest/obj/top.%/built: vmodel_speed := $(VERILATOR_UNOPTIMIZED)
define vmodel_rule
$(BUILD)/$(1)/obj/%/built: FORCE
	@mkdir -p $$(@D) && rm -f $$@
	@unit=$$$$(echo $$* | cut -d. -f1); build=$$$$(echo $$* | cut -d. -f2); \
	  defines="$$(define_default)"; \
	  case $$$$build in minimal) defines="$$(define_minimal)";; extended) defines="$$(define_extended)";; macro) defines="$$(define_macro)";; esac; \
	  echo "verilator model $$* ($(1))"; \
	  if $$(vmodel_wait) $$(VERILATOR_TEST) $$(vmodel_options_$(1)) $$(vmodel_speed) --top-module tb_$$$$unit $$$$defines \
	    -f $$(DV)/$$$$unit/tb.f --Mdir $$(@D) > $$(@D)/build.log 2>&1; then \
	    echo tb_$$$$unit > $$@; \
	  else echo "verilator model $$*: build failed, see $$(@D)/build.log"; fi
endef
$(eval $(call vmodel_rule,vtest))
$(eval $(call vmodel_rule,cover))

# A test whose model did not build fails with the build log's tail
verilator_run = model=$(call vmodel,$(1),$(2)); \
  if [ ! -f $$model/built ]; then tail -20 $$model/build.log; \
    echo "model $$model did not build"; exit 3; fi; \
  $$model/V$(test_$(1)_top) +verilator+seed+$(test_$(1)_seed) \
  +verilator+rand+reset+2 $(3) $(test_$(1)_args)

.SECONDEXPANSION:

vtest: $(VMODELS_FIRST:%=$(BUILD)/vtest/obj/%/built) $(VTEST_RESULTS)
	@scripts/test_summary.sh $(BUILD)/vtest $(KNOWN_FAILURES) $(TESTS)

$(BUILD)/vtest/%.result: $$(call vmodel,$$*,$(BUILD)/vtest)/built FORCE
	@scripts/run_test.sh $* $(BUILD)/vtest $(VTEST_TIMEOUT) \
	  $(test_$*_list) $(test_$*_dut) -- \
	  bash -c '$(call verilator_run,$*,$(BUILD)/vtest)'

# Coverage: every test on its seed, then line and branch coverage of rtl/
# and the test plan's cover points from the merged database. The slowest
# models are named first so that their builds start first.
VMODELS = $(sort $(foreach t,$(TESTS),$(call test_unit,$(t)).$(test_$(t)_build)))
VMODELS_FIRST = $(filter top.%,$(VMODELS)) $(filter-out top.%,$(VMODELS))
COVER_VMODELS = $(sort $(foreach t,$(COVER_TESTS),$(call test_unit,$(t)).$(test_$(t)_build)))
COVER_VMODELS_FIRST = $(filter top.%,$(COVER_VMODELS)) $(filter-out top.%,$(COVER_VMODELS))

# A test that fails in the coverage run, and is not a known failure, fails
# coverage as a missed figure does. make coverage-report gives the summary of
# the results already in the build folder.
coverage_report = rm -f $(BUILD)/cover/summary.txt; \
  scripts/test_summary.sh $(BUILD)/cover $(KNOWN_FAILURES) $(COVER_TESTS); \
  scripts/coverage_summary.sh $(BUILD)/cover rtl $(COVER_EXCLUSIONS) \
    $(COVER_POINTS) $(KNOWN_FAILURES) $(BUILD)/cover/summary.txt

coverage: $(COVER_VMODELS_FIRST:%=$(BUILD)/cover/obj/%/built) $(COVER_RESULTS)
	@$(coverage_report)

coverage-report: FORCE
	@$(coverage_report)

$(BUILD)/cover/%.result: $$(call vmodel,$$*,$(BUILD)/cover)/built FORCE
	@rm -f $(BUILD)/cover/$*.dat
	@scripts/run_test.sh $* $(BUILD)/cover $(TEST_TIMEOUT) \
	  $(test_$*_list) $(test_$*_dut) -- \
	  bash -c '$(call verilator_run,$*,$(BUILD)/cover,+verilator+coverage+file+$(BUILD)/cover/$*.dat)'

# Proofs: each formal/<name>.sby task, in build/formal/<name>_<task>
FORMAL_TIMEOUT := 900
FORMAL_PROOFS := async_fifo_prove sync_handshake_prove regs_bmc merger_release_prove \
  merger_premerge_prove merger_premerge_bmc
FORMAL_RESULTS := $(FORMAL_PROOFS:%=$(BUILD)/formal/%.result)

formal: $(FORMAL_RESULTS)
	@scripts/formal_summary.sh $(BUILD)/formal $(KNOWN_FAILURES) $(FORMAL_PROOFS)

$(BUILD)/formal/%.result: FORCE
	@scripts/run_proof.sh $* $(BUILD)/formal $(FORMAL_TIMEOUT)

# Design checks: no unintended latch, loop, undriven or multiply driven net
elab: $(BUILDS:%=elab-build-%) elab-gate
	@echo "elab passed: $(BUILDS)"

elab-build-%: FORCE
	$(call elab_cmd,$(RTL_LIST),$(TOP),$(define_$*),$(CLOCK_GATE))

elab-gate: FORCE
	$(call elab_gate_cmd,rtl/$(CLOCK_GATE).sv,$(CLOCK_GATE))

# Synthesis to ASAP7 at the slow corner
ASAP7 := $(FLOW_HOME)/platforms/asap7
ASAP7_LIBS := \
  $(ASAP7)/lib/NLDM/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7)/lib/NLDM/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7)/lib/NLDM/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7)/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7)/lib/NLDM/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7)/lib/NLDM/fakeram7_256x256.lib \
  $(ASAP7)/lib/NLDM/fakeregfile_32x46.lib \
  $(ASAP7)/lib/NLDM/fakeregfile_64x64.lib \
  $(ASAP7)/lib/NLDM/fakeregfile_128x64.lib
# The platform's list without ICG*, which the clock gate wrapper maps to
DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF*
SDC := syn/elt_tsu.sdc
SYNTH_DEFINES := +define+ELT_ASAP7_MACROS

SYNTH_BUDGETS := syn/budgets.tsv
SYNTH_THREADS := 3

# Each build is synthesized with its units kept apart, for the unit figures
# and the limits. The default build is synthesized once more with every
# submodule kept apart, for the parts table. Its boundaries cost cells, so
# the unit figures come from the first runs.
SYNTH_RUNS := $(BUILDS) parts
synth_build_parts := default
synth_keep_parts := parts

synth: $(SYNTH_RUNS:%=$(BUILD)/synth/%/report.txt)
	@scripts/synth_summary.sh $(BUILD)/synth $(SYNTH_BUDGETS) parts $(BUILDS) | tee $(BUILD)/synth/report.txt

$(BUILD)/synth/%/report.txt: FORCE
	@rm -rf $(@D) && mkdir -p $(@D)
	@echo "synthesis run $*, log in $(@D)/synth.log"
	@$(call synth_cmd,$(RTL_LIST),$(TOP),$(SYNTH_DEFINES) $(define_$(or $(synth_build_$*),$*)),$(SDC),$(@D),"$(ASAP7_LIBS)","$(DONT_USE)",$(or $(synth_keep_$*),units),$(SYNTH_THREADS)) \
	  > $(@D)/synth.log 2>&1 || { tail -40 $(@D)/synth.log; exit 1; }

# Layout (outside CI). A build of up to PNR_WHOLE_LIMIT cells in make synth
# is laid out whole, a larger one unit by unit. Each layout is synthesized
# alone, placed and routed under the stock flow with syn/config.mk and the
# SDC, checked at both corners and proved equal to its RTL, in
# build/pnr/BUILD/UNIT. Layouts run PNR_CORES threads each, and make -j2 runs
# two at once.
PNR_BUILDS := $(BUILDS)
PNR_WHOLE_BUILDS := minimal
PNR_WHOLE_LIMIT := 40000
PNR_UNITS := elt_log_dma elt_port elt_regs elt_phc elt_port_time_core elt_servo \
  elt_ref_io elt_merger
PNR_DIR := $(BUILD)/pnr
PNR_CORES := 3
PNR_CONFIG := syn/config.mk
PNR_CHECK := syn/pnr_check.tcl
PNR_PORTS := 4
pnr_port_clocks := $(foreach p,$(shell seq 0 $$(($(PNR_PORTS) - 1))),port_clk[$(p)])
pnr_clocks_elt_port := clk port_clk
pnr_clocks_elt_merger := clk $(pnr_port_clocks)
pnr_clocks_elt_hist := clk $(pnr_port_clocks)
pnr_clocks_elt_tsu := clk $(pnr_port_clocks)
pnr_clocks = $(or $(pnr_clocks_$(1)),clk)

# Units laid out for a build that is not laid out whole. The extended build
# adds the histograms to the default configuration, which changes only the
# port and the registers besides the histogram unit itself. The other units
# keep their default layouts, and pnr-shared-BUILD checks that each of them
# elaborates exactly as in the default build.
pnr_units_default := $(PNR_UNITS)
pnr_units_extended := elt_hist elt_port elt_regs
pnr_layouts = $(if $(filter $(1),$(PNR_WHOLE_BUILDS)),$(TOP),$(pnr_units_$(1)))
pnr_shared = $(filter-out $(pnr_units_$(1)),$(PNR_UNITS))
PNR_LAYOUTS := $(foreach build,$(PNR_BUILDS),$(addprefix $(build)/,$(call pnr_layouts,$(build))))
PNR_SHARED_BUILDS := $(filter-out default $(PNR_WHOLE_BUILDS),$(PNR_BUILDS))

# A unit's configuration parameter defaults to the default build's, so
# every layout sets it to the configuration of its build.
PNR_PARAMETERS := -GCfg=elt_pkg::BuildCfg
pnr_defines = $(SYNTH_DEFINES) $(define_$(1)) $(PNR_PARAMETERS)

# A unit too large to prove whole is checked part by part. pnr_parts_UNIT
# names the modules (patterns) that its synthesis keeps. The routed netlist
# is proved equal to the synthesized one, then each kept module and the
# unit's own logic to their RTL, for example
#   make pnr-elt_merger pnr_parts_elt_merger='elt_merger_* elt_async_fifo* elt_sync_reset*'
pnr_parts = $(pnr_parts_$(1))

# Equivalence of a routed unit with its RTL, whole or part by part: folder,
# unit, build
pnr_eq_whole = $(call eq_ref_cmd,$(RTL_LIST),$(2),$(call pnr_defines,$(3)),$(1)/eq/in/ref.v,$(ASAP7_LIBS)) \
  > $(1)/eq/ref.log 2>&1 && \
  $(eq_job_cmd) $(2) "$(call pnr_clocks,$(2))" "$(ASAP7_LIBS)" in/st \
    $(1)/eq/in/ref.v.found > $(1)/eq/job.yaml && \
  $(call eq_cmd,$(1)/eq)
pnr_eq_parts = $(call eq_text_cmd,$(RTL_LIST),$(2),$(call pnr_defines,$(3)),$(1)/eq/in/text.v,$(ASAP7_LIBS)) \
  > $(1)/eq/text.log 2>&1 && \
  cp $(1)/synth.v $(1)/eq/in/synth.v && \
  $(call eq_parts_cmd,$(1)/eq,$(2),$(call pnr_clocks,$(2)),$(ASAP7_LIBS),$(PNR_CORES))

pnr: $(PNR_BUILDS:%=$(BUILD)/synth/%/report.txt) $(subst /,-,$(PNR_LAYOUTS:%=pnr-%)) \
  $(PNR_SHARED_BUILDS:%=pnr-shared-%) gate
	@scripts/pnr_summary.sh $(PNR_DIR) $(BUILD)/synth $(PNR_WHOLE_LIMIT) "$(PNR_BUILDS)" \
	  "$(PNR_WHOLE_BUILDS)" $(PNR_LAYOUTS) | tee $(PNR_DIR)/report.txt

# One layout: build, unit. Every step is run and its exit status kept in
# steps.txt, so that the summary reports a failed step with the others.
define pnr_layout
@rm -rf $(PNR_DIR)/$(1)/$(2) && mkdir -p $(PNR_DIR)/$(1)/$(2)/eq/in
@echo "layout of $(2) in the $(1) build, logs in $(PNR_DIR)/$(1)/$(2)"
@echo "$$(git rev-parse --short HEAD) $$(git status --porcelain rtl | wc -l)" > $(PNR_DIR)/$(1)/$(2)/rtl_commit.txt
@$(call pnr_synth_cmd,$(RTL_LIST),$(2),$(call pnr_defines,$(1)),$(SDC),$(PNR_DIR)/$(1)/$(2)/synth.v,$(PNR_DIR)/$(1)/$(2)/eq/in/st,$(ASAP7_LIBS),$(DONT_USE),$(call pnr_parts,$(2))) \
  > $(PNR_DIR)/$(1)/$(2)/synth.log 2>&1; echo "synthesis $$?" >> $(PNR_DIR)/$(1)/$(2)/steps.txt
@$(call pnr_flow_cmd,,$(PNR_CONFIG),$(2),$(PNR_DIR)/$(1)/$(2)/synth.v,$(PNR_DIR)/$(1)/$(2)/flow) \
  > $(PNR_DIR)/$(1)/$(2)/flow.log 2>&1; echo "layout $$?" >> $(PNR_DIR)/$(1)/$(2)/steps.txt
@$(call pnr_flow_cmd,run,$(PNR_CONFIG),$(2),$(PNR_DIR)/$(1)/$(2)/synth.v,$(PNR_DIR)/$(1)/$(2)/flow,RUN_SCRIPT=$(abspath $(PNR_CHECK))) \
  > $(PNR_DIR)/$(1)/$(2)/check.log 2>&1; echo "timing $$?" >> $(PNR_DIR)/$(1)/$(2)/steps.txt
@for report in pnr_check.txt pnr_paths.txt pnr_reset.txt pnr_constraints.txt; do \
  cp $(PNR_DIR)/$(1)/$(2)/flow/reports/asap7/$(2)/base/$$report $(PNR_DIR)/$(1)/$(2)/ 2>/dev/null; done; \
  cp $(PNR_DIR)/$(1)/$(2)/flow/logs/asap7/$(2)/base/5_2_route.json $(PNR_DIR)/$(1)/$(2)/route.json 2>/dev/null; \
  cp $(PNR_DIR)/$(1)/$(2)/flow/results/asap7/$(2)/base/6_final.v $(PNR_DIR)/$(1)/$(2)/eq/in/net.v 2>/dev/null; true
@$(call pnr_eq_$(if $(call pnr_parts,$(2)),parts,whole),$(PNR_DIR)/$(1)/$(2),$(2),$(1)) > $(PNR_DIR)/$(1)/$(2)/eq/run.log 2>&1; \
  echo "equivalence $$?" >> $(PNR_DIR)/$(1)/$(2)/steps.txt
@cat $(PNR_DIR)/$(1)/$(2)/steps.txt
endef

# pnr-UNIT lays out a unit of the default build, pnr-BUILD-UNIT one of any
# build, for example pnr-extended-elt_hist or pnr-minimal-elt_tsu.
pnr-%: FORCE
	$(call pnr_layout,default,$*)

$(foreach build,$(BUILDS),$(eval pnr-$(build)-%: FORCE ; $$(call pnr_layout,$(build),$$*)))

# Units that a build shares with the default build's layouts: the
# elaborated text of each, with every module kept, must be the same in both.
pnr-shared-%: FORCE
	@rm -rf $(PNR_DIR)/$*/shared && mkdir -p $(PNR_DIR)/$*/shared
	@for unit in $(call pnr_shared,$*); do \
	  for build in default $*; do \
	    case $$build in \
	      default) defines="$(call pnr_defines,default)";; \
	      *) defines="$(call pnr_defines,$*)";; \
	    esac; \
	    $(call eq_text_cmd,$(RTL_LIST),$$unit,$$defines,$(PNR_DIR)/$*/shared/$$unit.$$build.v,$(ASAP7_LIBS)) \
	      > $(PNR_DIR)/$*/shared/$$unit.$$build.log 2>&1 || echo failed > $(PNR_DIR)/$*/shared/$$unit.failed; \
	  done; \
	  if [ -f $(PNR_DIR)/$*/shared/$$unit.failed ]; then echo "$$unit not elaborated"; \
	  elif cmp -s $(PNR_DIR)/$*/shared/$$unit.default.v $(PNR_DIR)/$*/shared/$$unit.$*.v; then echo "$$unit same"; \
	  else echo "$$unit differs"; fi; \
	done > $(PNR_DIR)/$*/shared.txt
	@cat $(PNR_DIR)/$*/shared.txt

# Gate level (outside CI): each build's netlist from make synth runs the
# build's main test of the top-level testbench, and a reset bench of its own
# checks that every control output leaves reset known. Both start from
# unknown register values, with the platform's cell models.
GATE_BUILDS := $(BUILDS)
GATE_DIR := $(BUILD)/gate
GATE_CELLS := $(wildcard $(ASAP7)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
  $(ASAP7)/verilog/stdcell/empty.v
gate_test_default := top.main
gate_test_minimal := top.main_minimal
gate_test_extended := top.main_extended
gate_suffix = $(if $(filter default,$(1)),,_$(1))
GATE_TESTS := $(foreach build,$(GATE_BUILDS),gate.main$(call gate_suffix,$(build)) \
  gate.reset$(call gate_suffix,$(build)))
# Tests that look inside the RTL's hierarchy are left out of the netlist's bench
GATE_DEFINES := +define+ELT_GATE_LEVEL
gate_main_list := dv/gate/top.f
gate_main_top := tb_top
gate_reset_list := dv/gate/reset.f
gate_reset_top := tb_gate_reset

gate: $(GATE_TESTS:%=$(GATE_DIR)/%.result)
	@scripts/test_summary.sh $(GATE_DIR) /dev/null $(GATE_TESTS)

# The netlist's top is given the RTL's configuration parameter, which it
# does not use, so that the testbenches instantiate it as they do the RTL.
# The main run takes the seed and plusargs of the build's top-level test.
define gate_rules
$(GATE_DIR)/elt_tsu_$(1).v: $(BUILD)/synth/$(1)/report.txt
	@mkdir -p $$(@D)
	sed 's/^module elt_tsu(/module elt_tsu #(parameter elt_pkg::elt_cfg_t Cfg = elt_pkg::BuildCfg) (/' \
	  $(BUILD)/synth/$(1)/elt_tsu.v > $$@

$(GATE_DIR)/gate.main$(call gate_suffix,$(1)).result: $(GATE_DIR)/elt_tsu_$(1).v FORCE
	@scripts/run_test.sh gate.main$(call gate_suffix,$(1)) $(GATE_DIR) $(TEST_TIMEOUT) $(gate_main_list) $(gate_main_top) -- \
	  $$(call gate_sim_cmd,$(gate_main_list),$(GATE_DIR)/elt_tsu_$(1).v $(GATE_CELLS),$(gate_main_top),$$(test_$(gate_test_$(1))_seed),$(GATE_DEFINES) $(define_$(1)) $$(test_$(gate_test_$(1))_args))

$(GATE_DIR)/gate.reset$(call gate_suffix,$(1)).result: $(GATE_DIR)/elt_tsu_$(1).v FORCE
	@scripts/run_test.sh gate.reset$(call gate_suffix,$(1)) $(GATE_DIR) $(TEST_TIMEOUT) $(gate_reset_list) $(gate_reset_top) -- \
	  $$(call gate_sim_cmd,$(gate_reset_list),$(GATE_DIR)/elt_tsu_$(1).v $(GATE_CELLS),$(gate_reset_top),1,$(GATE_DEFINES) $(define_$(1)))
endef
$(foreach build,$(GATE_BUILDS),$(eval $(call gate_rules,$(build))))

# Mutants: the table is drawn once, later draws only add rows
MUTANT_COUNT := 30
MUTANT_SEED := 1
MUTANT_JOBS := $(shell nproc)
mutant-draw:
	scripts/draw_mutants.py --table $(MUTANT_TABLE) --count $(MUTANT_COUNT) \
	  --seed $(MUTANT_SEED)

mutants: FORCE
	@scripts/run_mutants.py $(MUTANT_TABLE) $(MUTANT_UNITS) $(BUILD)/mutants \
	  --make "$(MAKE)" --jobs $(MUTANT_JOBS) $(MUTANT_FLAGS)

# One mutant, or a test's unmutated baseline, in build/mutants/<name>
mutant_test = $(shell cat $(BUILD)/mutants/$(1)/test)
mutant_run = \
  if $(call sim_check_cmd,$(2)/test.f,$(test_$(1)_top),$(define_$(test_$(1)_build))) \
    > $(2)/build.log 2>&1; then \
    scripts/run_test.sh $(notdir $(2)) $(2) $(MUTANT_TIMEOUT) $(2)/test.f $(test_$(1)_dut) -- \
      $(call sim_cmd,$(2)/test.f,$(test_$(1)_top),$(test_$(1)_seed),$(test_$(1)_dut),$(define_$(test_$(1)_build)),$(test_$(1)_args)); \
  else \
    echo "NO-BUILD" > $(2)/$(notdir $(2)).result; echo "$(notdir $(2)): no build"; \
  fi

mutant-run-%: FORCE
	@$(call mutant_run,$(call mutant_test,$*),$(BUILD)/mutants/$*)

# Protocol models
MODELS := $(wildcard model/*.m)
model: $(MODELS:model/%.m=$(BUILD)/model/%.result)
	@scripts/test_summary.sh $(BUILD)/model /dev/null $(MODELS:model/%.m=%)

$(BUILD)/model/%.result: model/%.m FORCE
	@scripts/run_model.sh $< $(BUILD)/model $(MODEL_TIMEOUT)

clean:
	rm -rf $(BUILD)

FORCE:
