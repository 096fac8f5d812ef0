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

ifeq ($(SIZE),layout)
export VERILOG_TOP_PARAMS = NUM_TRACKERS 16 NUM_RESERVED 4 SF_SETS 256
else ifneq ($(SIZE),full)
$(error SIZE must be full or layout)
endif

# Units keep their hierarchy so that cells are reported per unit
export SYNTH_HIERARCHICAL      = 1
export SYNTH_MINIMUM_KEEP_SIZE = 1000000000
export SYNTH_CANONICALIZE_TCL  = $(SAL_ROOT)/syn/keep_units.tcl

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
