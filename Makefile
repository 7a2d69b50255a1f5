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
MUTANT_TIMEOUT := 1200
MODEL_TIMEOUT := 300

# Shipped builds
BUILDS := default minimal
define_default :=
define_minimal := +define+ELT_MINIMAL
# Default build on the RAM wrapper's macro branch, tested with the macro model
define_macro := +define+ELT_ASAP7_MACROS

include tools/tools.mk

.PHONY: all lint test vtest coverage formal elab synth mutants mutant-draw model \
  check-tools tool-versions clean FORCE
all: lint test elab

# Tools
OPEN_TOOLS := verilator verilator_coverage slang verible-verilog-format timeout shuf awk \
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

# Test list: each dv/<unit>/tb.f with top tb_<unit>, expanded by tests.txt
$(shell mkdir -p $(BUILD) && \
  scripts/list_tests.sh $(DV) > $(BUILD)/tests.mk.new && \
  mv $(BUILD)/tests.mk.new $(BUILD)/tests.mk)
include $(BUILD)/tests.mk

TEST_RESULTS := $(TESTS:%=$(BUILD)/test/%.result)
VTEST_RESULTS := $(TESTS:%=$(BUILD)/vtest/%.result)
COVER_RESULTS := $(TESTS:%=$(BUILD)/cover/%.result)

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
VERILATOR_COVER := --coverage-line --coverage-user
COVER_EXCLUSIONS := $(DV)/coverage_exclusions.txt
COVER_POINTS := $(DV)/top/cover_points.txt

# Model of a test: <dir>/obj/<unit>.<build>
test_unit = $(notdir $(patsubst %/,%,$(dir $(test_$(1)_list))))
vmodel = $(2)/obj/$(call test_unit,$(1)).$(test_$(1)_build)

# Model build: unit and build from the folder name, options by run kind
vmodel_options_vtest :=
vmodel_options_cover := $(VERILATOR_COVER)
define vmodel_rule
$(BUILD)/$(1)/obj/%/built: FORCE
	@mkdir -p $$(@D) && rm -f $$@
	@unit=$$$$(echo $$* | cut -d. -f1); build=$$$$(echo $$* | cut -d. -f2); \
	  defines="$$(define_default)"; \
	  case $$$$build in minimal) defines="$$(define_minimal)";; macro) defines="$$(define_macro)";; esac; \
	  echo "verilator model $$* ($(1))"; \
	  if $$(VERILATOR_TEST) $$(vmodel_options_$(1)) --top-module tb_$$$$unit $$$$defines \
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
	@scripts/run_test.sh $* $(BUILD)/vtest $(TEST_TIMEOUT) \
	  $(test_$*_list) $(test_$*_dut) -- \
	  bash -c '$(call verilator_run,$*,$(BUILD)/vtest)'

# Coverage: every test on its seed, then line and branch coverage of rtl/
# and the test plan's cover points from the merged database. The slowest
# models are named first so that their builds start first.
VMODELS = $(sort $(foreach t,$(TESTS),$(call test_unit,$(t)).$(test_$(t)_build)))
VMODELS_FIRST = $(filter top.%,$(VMODELS)) $(filter-out top.%,$(VMODELS))

coverage: $(VMODELS_FIRST:%=$(BUILD)/cover/obj/%/built) $(COVER_RESULTS)
	@scripts/test_summary.sh $(BUILD)/cover $(KNOWN_FAILURES) $(TESTS) || true
	@scripts/coverage_summary.sh $(BUILD)/cover rtl $(COVER_EXCLUSIONS) \
	  $(COVER_POINTS) $(KNOWN_FAILURES)

$(BUILD)/cover/%.result: $$(call vmodel,$$*,$(BUILD)/cover)/built FORCE
	@rm -f $(BUILD)/cover/$*.dat
	@scripts/run_test.sh $* $(BUILD)/cover $(TEST_TIMEOUT) \
	  $(test_$*_list) $(test_$*_dut) -- \
	  bash -c '$(call verilator_run,$*,$(BUILD)/cover,+verilator+coverage+file+$(BUILD)/cover/$*.dat)'

# Proofs: each formal/<name>.sby task, in build/formal/<name>_<task>
FORMAL_TIMEOUT := 900
FORMAL_PROOFS := async_fifo_prove sync_handshake_prove regs_bmc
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
  $(ASAP7)/lib/NLDM/fakeram7_256x256.lib
# The platform's list without ICG*, which the clock gate wrapper maps to
DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF*
SDC := syn/elt_tsu.sdc
SYNTH_DEFINES := +define+ELT_ASAP7_MACROS

# The merger of the default build is also synthesized alone with its parts
# kept apart, for the parts table. Its boundaries cost cells, so the unit
# figures come from the whole-design runs.
SYNTH_RUNS := $(BUILDS) merger
synth_top_merger := elt_merger
synth_build_merger := default

synth: $(SYNTH_RUNS:%=$(BUILD)/synth/%/report.txt)
	@scripts/synth_summary.sh $(BUILD)/synth $(BUILDS) | tee $(BUILD)/synth/report.txt

$(BUILD)/synth/%/report.txt: FORCE
	@mkdir -p $(@D)
	@echo "synthesis run $*, log in $(@D)/synth.log"
	@$(call synth_cmd,$(RTL_LIST),$(or $(synth_top_$*),$(TOP)),$(SYNTH_DEFINES) $(define_$(or $(synth_build_$*),$*)),$(SDC),$(@D),"$(ASAP7_LIBS)","$(DONT_USE)") \
	  > $(@D)/synth.log 2>&1 || { tail -40 $(@D)/synth.log; exit 1; }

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
