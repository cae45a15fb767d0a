# ============================================================================
# config.mk : OpenROAD flow configuration for nk_top on ASAP7
# ============================================================================

# NK_HOME is the repository root, set by the top-level Makefile
NK_HOME ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM        = asap7
export DESIGN_NAME     = nk_top
export DESIGN_NICKNAME = nickeline

export VERILOG_FILES = $(addprefix $(NK_HOME)/,$(shell cat $(NK_HOME)/rtl/nk_rtl.f))
export SDC_FILE      = $(NK_HOME)/syn/constraint.sdc

# ============================================================================
# Front end and corners
# ============================================================================

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE    :=
export CORNER             = WC
export CORNERS            = WC BC
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ABC maps one kept module at a time. Flat, it spent over an hour on the
# million-cell core. Modules under the keep size are flattened into their
# parent, so each unit is mapped whole and ABC is started a few hundred times.
export SYNTH_HIERARCHICAL      = 1
export SYNTH_MINIMUM_KEEP_SIZE = 20000

# Register copies made to bound fan-out must survive opt_merge
export SYNTH_CANONICALIZE_TCL = $(NK_HOME)/syn/keep_copies.tcl

# A unit alone (NK_UNIT, from make synth-unit or make pnr) is small enough
# to map flat. A layout unit may name a module with its own parameters, and
# <unit>_full is the unit at full size.
NK_BASE_UNIT = $(patsubst %_full,%,$(NK_UNIT))

ifneq ($(NK_UNIT),)
export NK_MODULE          = $(or $(NK_MODULE_$(NK_BASE_UNIT)),$(NK_BASE_UNIT))
export DESIGN_NAME        = $(NK_MODULE)
export DESIGN_NICKNAME    = $(NK_UNIT)
export SYNTH_HIERARCHICAL = 0
endif

# ============================================================================
# Memory macros
# ============================================================================

NK_MACROS := fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 \
             fakeram7_128x64 fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 \
             fakeram7_2048x39 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64

export ADDITIONAL_LEFS  = $(foreach macro,$(NK_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(NK_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# ============================================================================
# Sizes
# ============================================================================

include $(NK_HOME)/syn/units.mk

# The constraints take the port clock periods of nk_mac from this
export NK_PORT_GMII = $(if $(filter nk_mac_gmii,$(NK_BASE_UNIT)),1,0)

# The constraints time these unit pins as pins of the chip
export NK_UNIT_CHIP_PINS = $(if $(NK_UNIT),$(NK_CHIP_PINS) $(NK_CHIP_PINS_$(NK_BASE_UNIT)))

# The other layouts of a unit are black boxes in its rest, and their pins
# become pins of the rest (syn/black_boxes.tcl)
ifneq ($(NK_BLACKBOXES_$(NK_BASE_UNIT)),)
export SYNTH_BLACKBOXES       = $(NK_BLACKBOXES_$(NK_BASE_UNIT))
export SYNTH_CANONICALIZE_TCL = $(NK_HOME)/syn/black_boxes.tcl
endif

# The gate-level test takes the front end of the flow at reduced sizes, and
# maps it flat in its own steps (mk/gate.mk). These are the smallest sizes of
# units.mk, at which every array that is a macro at full size stays a macro.
NK_PARAMS_reduced := NUM_CELLS 2048 NUM_VLS 128 BE_TABLE_SETS 16 SCHED_DEPTH 64

NK_UNIT_PARAMS = $(NK_PARAMS_$(NK_BASE_UNIT)) $(if $(filter %_full,$(NK_UNIT)),,$(NK_SIZE_$(NK_UNIT)))

ifneq ($(NK_UNIT),)
ifneq ($(strip $(NK_UNIT_PARAMS)),)
export VERILOG_TOP_PARAMS = $(strip $(NK_UNIT_PARAMS))
endif
else ifeq ($(NK_REDUCED),1)
export VERILOG_TOP_PARAMS = $(NK_PARAMS_reduced)
export FLOW_VARIANT       = reduced
endif

# ============================================================================
# Floorplan and placement
# ============================================================================

export CORE_UTILIZATION  = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.55

ifneq ($(filter $(NK_UNIT),$(NK_DENSE_PINS)),)
export IO_PLACER_H     = M4 M6
export IO_PLACER_V     = M5 M7
endif

# The register-file macros have their 150 to 212 pins on one long edge. With
# the 2 um halo, the macro placer set nk_lookup's 32 VLAN table tiles in rows
# 4 um apart with no standard-cell row between them, so every pin and the
# tie cell of every unused data bit was reached from outside the row. These
# layouts keep 12 um between macros, with rows in it, in a larger core.
ifneq ($(filter $(NK_UNIT),$(NK_MACRO_ROOM)),)
export MACRO_PLACE_HALO = 6 6
export CORE_UTILIZATION = 25
endif

ifneq ($(NK_UTILIZATION_$(NK_UNIT)),)
export CORE_UTILIZATION = $(NK_UTILIZATION_$(NK_UNIT))
endif

# ============================================================================
# Timing repair
# ============================================================================

# Hold is repaired to a margin above zero, because the slack left by the
# repair after clock tree synthesis and global routing shrinks again with the
# extracted parasitics of the routed design. nk_queue ended at -1.3 ps at the
# fast corner with no margin. The value is in picoseconds.
export HOLD_SLACK_MARGIN = 20

# Setup is repaired to the same margin for the same reason. nk_time ended
# at -0.8 ps at the slow corner with no margin.
export SETUP_SLACK_MARGIN = 20
