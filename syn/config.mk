# =============================================================================
# config.mk
# OpenROAD flow settings for any Hummock-RTR top
# =============================================================================

HMK_SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
HMK_ROOT    := $(patsubst %/,%,$(dir $(HMK_SYN_DIR)))

# -----------------------------------------------------------------------------
# Design selection
# -----------------------------------------------------------------------------

# HMK_TOP names the module, HMK_FILELIST the file list read for it. Nested
# -f lines are expanded here because the flow takes plain file names.
HMK_TOP      ?= hmk_router
HMK_FILELIST ?= rtl/hmk_small.f
HMK_DEFINES  ?=

hmk_expand = $(if $(1),$(foreach word,$(shell sed -e 's,//.*,,' -e 's,#.*,,' $(HMK_ROOT)/$(1)),\
               $(if $(filter -f +%,$(word)),,\
                 $(if $(filter %.f,$(word)),$(call hmk_expand,$(word)),$(HMK_ROOT)/$(word)))))

HMK_MACROS   := $(basename $(notdir $(wildcard $(HMK_ROOT)/rtl/prim/macro/fake*.sv)))
HMK_WRAPPERS := $(wildcard $(HMK_SYN_DIR)/wrap/*.sv)

export PLATFORM        = asap7
export DESIGN_NAME     = $(HMK_TOP)
export DESIGN_NICKNAME = $(HMK_TOP)
export VERILOG_FILES   = $(strip $(call hmk_expand,$(HMK_FILELIST)) \
                           $(call hmk_expand,rtl/prim/macro/hmk_macro.f) $(HMK_WRAPPERS))
export VERILOG_DEFINES = $(HMK_DEFINES)
export SDC_FILE        = $(HMK_SYN_DIR)/constraint.sdc

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc

# Instances with equal parameters share one elaborated module, so that each
# unique module is synthesized once. By default read_slang gives every
# instance a module of its own, over 8,000 in the 32-port router.
export SYNTH_SLANG_ARGS   = --disable-instance-caching=false

# Adders go through the generic mapping and ABC instead of the platform
# full-adder cells.
export ADDER_MAP_FILE     =

# -----------------------------------------------------------------------------
# Corners and RAM macros
# -----------------------------------------------------------------------------

export ADDITIONAL_LEFS = $(foreach macro,$(HMK_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(HMK_MACROS),$(LIB_DIR)/$(macro).lib)

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Floorplan
# -----------------------------------------------------------------------------

export CORE_UTILIZATION = 40
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# -----------------------------------------------------------------------------
# Timing repair
# -----------------------------------------------------------------------------

# Repair aims past zero, because the parasitics extracted after detailed
# routing differ from the estimates that the repair steps work on. Without a
# margin, hold paths into the RAM macros of hmk_link ended 13 ps short at the
# fast corner.
export SETUP_SLACK_MARGIN = 20
export HOLD_SLACK_MARGIN  = 25

# -----------------------------------------------------------------------------
# Clock tree
# -----------------------------------------------------------------------------

# The stock arguments without dummy loads. In hmk_inbuf a dummy load was put
# in the channel between two RAM macros, which their halos fill, and
# detailed placement could not legalize it.
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -dont_use_dummy_load

# -----------------------------------------------------------------------------
# Hold repair
# -----------------------------------------------------------------------------

export PRE_CTS_TCL          = $(HMK_SYN_DIR)/hold_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(HMK_SYN_DIR)/hold_repair.tcl
