# Layout of Eltanin-TSU on ASAP7 with OpenROAD-flow-scripts
#
# A build is laid out whole or one unit at a time, all with these settings.
# UNIT names the unit (elt_tsu for the whole block) and UNIT_NETLIST the
# netlist that make pnr synthesized for it.

UNIT ?= elt_tsu

export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export PLATFORM = asap7

SYN_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
REPO_DIR := $(abspath $(SYN_DIR)..)

export VERILOG_FILES = $(addprefix $(REPO_DIR)/,$(shell cat $(REPO_DIR)/rtl/elt_tsu.f))
export VERILOG_DEFINES = -DELT_ASAP7_MACROS
export SDC_FILE = $(REPO_DIR)/syn/elt_tsu.sdc
export SYNTH_NETLIST_FILES = $(UNIT_NETLIST)

# Macros: the log buffer's RAM and the register files
MACROS = fakeram7_256x256 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The clock gate wrapper maps to the integrated clock gate, which the
# platform lists as don't-use. The platform's settings are read after this
# file, so the list is overridden.
override export DONT_USE_CELLS = *x1p*_ASAP7* *xp*_ASAP7* SDF*

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
export HOLD_SLACK_MARGIN = 20
