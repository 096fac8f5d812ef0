# ============================================================================
# config.mk : OpenROAD flow settings for the home node on ASAP7
# ============================================================================

SAL_ROOT     ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
SAL_RTL_LIST ?= rtl/sal_home_node.f
SIZE         ?= full

# ============================================================================
# Sources
# ============================================================================

# Paths in the .f lists are relative to the repository root
sal_path      = $(if $(filter /%,$(1)),$(1),$(SAL_ROOT)/$(1))
sal_file_list = $(if $(1),$(foreach word,$(shell sed 's#//.*##' $(call sal_path,$(1))),$(if \
                  $(filter %.f,$(word)),$(call sal_file_list,$(word)),$(filter %.sv %.v,$(word)))))

export PLATFORM           = asap7
export DESIGN_NAME        = sal_home_node
export DESIGN_NICKNAME    = sal_home_node
export VERILOG_FILES     := $(foreach file,$(call sal_file_list,$(SAL_RTL_LIST)),$(call sal_path,$(file)))
export SDC_FILE           = $(SAL_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export VERILOG_DEFINES    = -DSAL_MACROS

# ============================================================================
# Layout size
# ============================================================================

LAYOUT_TRACKERS = 16
LAYOUT_RESERVED = 4
LAYOUT_SF_SETS  = 256

ifeq ($(SIZE),layout)
export VERILOG_TOP_PARAMS = NUM_TRACKERS $(LAYOUT_TRACKERS) NUM_RESERVED $(LAYOUT_RESERVED) \
                            SF_SETS $(LAYOUT_SF_SETS)
else ifneq ($(SIZE),full)
$(error SIZE must be full or layout)
endif

# Each unit takes the parameters that the top level passes it at layout size.
# Only the first memory port is laid out, because the second differs from it
# in PORT_INDEX alone.
UNIT_PARAMS_sal_ingress        = NUM_CLUSTERS 4 NUM_PORTS 7 NUM_TRACKERS $(LAYOUT_TRACKERS) \
                                 NUM_RESERVED $(LAYOUT_RESERVED) NUM_VICTIM_RESERVED 2 \
                                 WRITEBACK_LIMIT 6
UNIT_PARAMS_sal_tracker_table  = NUM_CLUSTERS 4 NUM_PORTS 7 NUM_TRACKERS $(LAYOUT_TRACKERS) \
                                 NUM_RESERVED $(LAYOUT_RESERVED) NUM_VICTIM_RESERVED 2 \
                                 IO_LINE_LIMIT 1
UNIT_PARAMS_sal_snoop_filter   = NUM_CLUSTERS 4 NUM_PORTS 7 NUM_TRACKERS $(LAYOUT_TRACKERS) \
                                 SF_SETS $(LAYOUT_SF_SETS) SF_WAYS 16
UNIT_PARAMS_sal_snoop_engine   = NUM_CLUSTERS 4 NUM_TRACKERS $(LAYOUT_TRACKERS) SNOOPS_IN_FLIGHT 8
UNIT_PARAMS_sal_data_buffer    = NUM_CLUSTERS 4 NUM_PORTS 7 NUM_TRACKERS $(LAYOUT_TRACKERS)
UNIT_PARAMS_sal_mem_port       = NUM_TRACKERS $(LAYOUT_TRACKERS) MEM_READ_IDS 32 MEM_WRITE_IDS 16 \
                                 PORT_INDEX 0
UNIT_PARAMS_sal_mbd            = NUM_CLUSTERS 4 NUM_PORTS 7 NUM_TRACKERS $(LAYOUT_TRACKERS) \
                                 MEM_WRITE_IDS 16
UNIT_PARAMS_sal_regs           = NUM_CLUSTERS 4 NUM_IO_PORTS 3 NUM_TRACKERS $(LAYOUT_TRACKERS) \
                                 SF_SETS $(LAYOUT_SF_SETS) SF_WAYS 16

# make pnr lays the units out in this order, smallest first
LAYOUT_UNITS = sal_regs sal_mbd sal_mem_port sal_snoop_filter sal_snoop_engine sal_ingress sal_tracker_table sal_data_buffer

# ============================================================================
# Hierarchy
# ============================================================================

ifeq ($(UNIT),)
# Units keep their hierarchy so that cells are reported per unit
export SYNTH_HIERARCHICAL      = 1
export SYNTH_MINIMUM_KEEP_SIZE = 1000000000
export SYNTH_CANONICALIZE_TCL  = $(SAL_ROOT)/syn/keep_units.tcl

# At full size every slot and table-level part of the tracker table is kept as
# its own module, because ABC did not finish the flat table in over an hour.
# The layout size keeps the flat table that make pnr lays out.
ifeq ($(SIZE),full)
export SAL_KEEP_PARTS = sal_tracker_slot sal_tracker_alloc sal_tracker_place sal_tracker_sched \
                        sal_tracker_issue sal_tracker_ack sal_tracker_buffer sal_tracker_error
endif
else ifneq ($(filter $(UNIT),$(LAYOUT_UNITS)),)
export DESIGN_NAME        = $(UNIT)
export DESIGN_NICKNAME    = $(UNIT)
export VERILOG_TOP_PARAMS = $(UNIT_PARAMS_$(UNIT))
export SYNTH_HIERARCHICAL = 0
else
$(error UNIT must be one of $(LAYOUT_UNITS))
endif

# ============================================================================
# Macros and corners
# ============================================================================

SAL_MACROS = fakeram7_256x256 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

export ADDITIONAL_LEFS  = $(foreach macro,$(SAL_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(SAL_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Adders take the generic Kogge-Stone mapping, not the platform's adder cells
export ADDER_MAP_FILE :=

# ============================================================================
# Layout
# ============================================================================

# Reset paths are timed from CTS on, and the corner checks are written after
# the final report
export PRE_CTS_TCL           = $(SAL_ROOT)/syn/lift_reset_cut.tcl
export POST_FINAL_REPORT_TCL = $(SAL_ROOT)/syn/layout_checks.tcl

# A unit has a port on every signal that crosses to another unit, so the core
# is kept at 40% to leave room for the pins and for the buffers that repair
# the port paths. Placement density stays at the platform's value.
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.60

# Setup and hold are repaired with a margin, because detailed routing moves
# the slack of a path repaired on global routes by a picosecond or two
export SETUP_SLACK_MARGIN ?= 10
export HOLD_SLACK_MARGIN  ?= 25
