# =============================================================================
# synth.mk
# Synthesis and post-synthesis timing of one top
# =============================================================================

UNIT      ?= hmk_router
LARGE     ?= 0
NUM_CORES ?= 2

# The router and hmk_mgmt are synthesized module by module and timed flat.
# Flattened, the 239 SEC-DED counters of the 8-port build reach ABC as one
# netlist of about 225,000 gates, on which ABC did not finish in 14 minutes,
# and the flat 8-port router took 3.4 hours against about 40 minutes.
SYNTH_HIERARCHICAL ?= $(if $(filter hmk_mgmt hmk_router,$(UNIT)),1,0)

SYN_TOP      = $(if $(wildcard syn/wrap/$(UNIT)_syn_top.sv),$(UNIT)_syn_top,$(UNIT))
SYN_BUILD    = $(if $(filter 1,$(LARGE)),large,small)
SYN_FILELIST = $(if $(filter hmk_router,$(UNIT)),rtl/hmk_$(SYN_BUILD).f,rtl/hmk_rtl.f)
SYN_DEFINES  = $(if $(filter 1,$(LARGE)),-D HMK_LARGE)
SYN_WORK     = $(HMK_BUILD)/synth/$(SYN_BUILD)/$(UNIT)
SYN_REPORT   = $(SYN_WORK)/sta.txt

SYN_FLOW = $(MAKE) --no-print-directory -C $(FLOW_HOME) \
             DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(SYN_WORK) \
             HMK_TOP=$(SYN_TOP) HMK_FILELIST=$(SYN_FILELIST) HMK_DEFINES="$(SYN_DEFINES)" \
             NUM_CORES=$(NUM_CORES) SYNTH_HIERARCHICAL=$(SYNTH_HIERARCHICAL)

.PHONY: synth

# The flow pipes its tools through tee, so the report is checked for the
# slack line instead of trusting the exit status. A negative slack fails.
synth:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "FLOW_HOME must name the OpenROAD flow"; exit 1; }
	rm -f $(SYN_REPORT)
	$(SYN_FLOW) synth
	set -o pipefail; $(SYN_FLOW) run RUN_SCRIPT=$(abspath syn/sta.tcl) RUN_LOG_NAME_STEM=sta \
	  | tee $(SYN_REPORT)
	@grep -E '^(cells|flops|macros|failing endpoints) ' $(SYN_REPORT)
	@grep '^worst setup slack ' $(SYN_REPORT) || \
	  { echo "synth: no slack line in $(SYN_REPORT)"; exit 1; }
	@awk '/^worst setup slack / { found = 1; if ($$4 < 0) failing = 1 } \
	      END { exit !(found && !failing) }' $(SYN_REPORT) || \
	  { echo "synth: negative setup slack in $(SYN_REPORT)"; exit 1; }
