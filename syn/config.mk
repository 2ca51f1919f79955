# Mellen-OLT on ASAP7 for the OpenROAD flow

MO_SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
MO_ROOT := $(patsubst %/,%,$(dir $(MO_SYN_DIR)))
LIST ?= tdma
MO_FILE_LIST := $(MO_ROOT)/rtl/mo_$(LIST).f
MO_LIST_DEFINES := $(shell sed -n -e 's@^+define+@-D @p' $(MO_FILE_LIST))

# Design
# TOP picks one unit for a unit-by-unit run from this config and SDC.
TOP ?= mo_top

export PLATFORM = asap7
export DESIGN_NAME = $(TOP)
export DESIGN_NICKNAME = $(TOP)

# Sources
MO_LISTED := $(shell sed -e 's@//.*@@' $(MO_FILE_LIST) | tr -s ' \t' '\n' | grep -v -e '^[-+]' -e '^$$')

# A top that has not joined the file list yet is read together with every
# other rtl/mo_*.sv file, which slang parses but only elaborates when used.
MO_LISTED_PATHS := $(addprefix $(MO_ROOT)/,$(MO_LISTED))
MO_UNLISTED := $(if $(filter rtl/$(TOP).sv,$(MO_LISTED)),,\
  $(filter-out $(MO_LISTED_PATHS),$(wildcard $(MO_ROOT)/rtl/mo_*.sv)))

export VERILOG_FILES = $(MO_LISTED_PATHS) $(MO_UNLISTED)
export VERILOG_INCLUDE_DIRS = $(MO_ROOT)/rtl/pkg
export VERILOG_DEFINES = -D SYNTHESIS $(MO_LIST_DEFINES)
export SDC_FILE = $(MO_SYN_DIR)/constraint.sdc

# A unit of the OFDMA build gets its variant as a parameter, because only
# mo_top reads the define of the file list
MO_VARIANT_UNIT := $(if $(filter-out mo_top,$(TOP)),$(shell \
  grep -l -E 'parameter +variant_e +VARIANT' $(MO_ROOT)/rtl/$(TOP).sv 2>/dev/null))
export VERILOG_TOP_PARAMS = $(if $(and $(filter ofdma,$(LIST)),$(MO_VARIANT_UNIT)),VARIANT mo_pkg::VARIANT_OFDMA)

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# RAM macros
MO_MACROS = fakeram_32x46 fakeram_64x20 fakeram7_64x21 fakeram_64x22 fakeram7_64x25 \
  fakeram7_64x28 fakeram7_128x64 fakeram7_256x32 fakeram7_256x34 fakeram_256x64 \
  fakeram_256x128 fakeram7_256x256 fakeram_512x8 fakeram7_2048x39

export ADDITIONAL_LEFS = $(foreach macro,$(MO_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MO_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Hold repair aims 40 ps past zero at the slow corner. Repair at 20 ps left
# the routed mo_statistics 0.6 ps short of hold at the fast corner, on the
# data pins of its 256 x 256 macro, whose 50 ps hold time is the same in both
# corners' libraries.
export HOLD_SLACK_MARGIN ?= 40

# Slew repair aims 10% below the library limit in the GATE builder and
# registration. Repaired to the limit itself, pins of both came out of
# detailed routing over the 320 ps limit at the slow corner (up to 7.9 ps on
# 17 pins of the builder, 8.8 ps on one output buffer of registration).
MO_SLEW_MARGIN_mo_gate_builder = 10
MO_SLEW_MARGIN_mo_registration = 10
export SLEW_MARGIN ?= $(MO_SLEW_MARGIN_$(TOP))

# Floorplan and placement
# Units with many ports for their area get a larger die, so that their pins
# fit at about 9.5 per um of edge
MO_UTILIZATION_mo_timeline_place_walker = 28
MO_UTILIZATION_mo_timeline_release_walker = 8
MO_UTILIZATION_mo_timeline_release_path = 15
MO_UTILIZATION_mo_timeline_input = 25
export CORE_UTILIZATION ?= $(or $(MO_UTILIZATION_$(TOP)),40)
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2
