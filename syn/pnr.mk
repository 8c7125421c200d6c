# =============================================================================
# pnr.mk
# Layout of every unit through the OpenROAD flow
# =============================================================================

# The whole router is far past 40,000 cells, so each unit is laid out on its
# own from its flat-port top in syn/wrap, with the one config and SDC of
# make synth. Each entry is build:module. A unit past 40,000 cells is split
# into the units it instantiates, and the SEC-DED counter array of hmk_mgmt
# is laid out at a reduced size (HMK_PNR_REDUCED).
PNR_UNITS ?= \
  small:hmk_link \
  small:hmk_inbuf \
  small:hmk_fault \
  small:hmk_outq

PNR_JOBS  ?= 2
PNR_CORES ?= $(shell n=$$(nproc); echo $$(( n / $(PNR_JOBS) > 1 ? n / $(PNR_JOBS) : 1 )))
PNR_WORK   = $(HMK_BUILD)/pnr
PNR_MARKS  = $(foreach unit,$(PNR_UNITS),$(PNR_WORK)/$(subst :,/,$(unit))/pass)

pnr_build  = $(word 1,$(subst /, ,$(1)))
pnr_module = $(word 2,$(subst /, ,$(1)))
pnr_top    = $(if $(wildcard syn/wrap/$(1)_syn_top.sv),$(1)_syn_top,$(1))

PNR_FLOW = $(MAKE) --no-print-directory -C $(FLOW_HOME) \
             DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(PNR_WORK)/$(1) \
             HMK_TOP=$(call pnr_top,$(call pnr_module,$(1))) HMK_FILELIST=rtl/hmk_rtl.f \
             HMK_DEFINES="$(if $(filter large,$(call pnr_build,$(1))),-D HMK_LARGE) \
                          $(if $(filter hmk_mgmt_counters,$(call pnr_module,$(1))),-D HMK_PNR_REDUCED)" \
             NUM_CORES=$(PNR_CORES)

.PHONY: pnr

# Every unit runs even when another fails, then make gate runs the netlist
# of the whole router from unknown state, and the closing lines count the
# layouts that passed.
pnr:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "FLOW_HOME must name the OpenROAD flow"; exit 1; }
	-@$(MAKE) --no-print-directory -k -j $(PNR_JOBS) $(PNR_MARKS)
	-@$(MAKE) --no-print-directory gate && touch $(PNR_WORK)/gate.pass
	@passed=0; failed=0; \
	for unit in $(subst :,/,$(PNR_UNITS)); do \
	  if [ -e $(PNR_WORK)/$$unit/pass ]; then \
	    passed=$$((passed + 1)); echo "pnr: $$unit passed"; \
	  else \
	    failed=$$((failed + 1)); echo "pnr: $$unit FAILED"; \
	  fi; \
	done; \
	if [ -e $(PNR_WORK)/gate.pass ]; then echo "pnr: gate passed"; \
	else failed=$$((failed + 1)); echo "pnr: gate FAILED"; fi; \
	echo "$$passed layouts passed, $$failed checks failed" | tee $(PNR_WORK)/result; \
	[ $$failed -eq 0 ]

# The flow pipes its tools through tee, so a layout passes only on the
# closing line of its check report
$(PNR_WORK)/%/pass:
	rm -rf $(PNR_WORK)/$* && mkdir -p $(PNR_WORK)/$*
	-$(call PNR_FLOW,$*) finish > $(PNR_WORK)/$*/flow.log 2>&1
	-set -o pipefail; $(call PNR_FLOW,$*) run RUN_SCRIPT=$(abspath syn/pnr_check.tcl) \
	  RUN_LOG_NAME_STEM=pnr_check > $(PNR_WORK)/$*/check.txt 2>&1
	@grep -E '^(unrouted nets|drc violations|corner|instances|check FAILED)' \
	  $(PNR_WORK)/$*/check.txt | sed 's,^,$*: ,' || true
	@grep -q '^pnr check passed' $(PNR_WORK)/$*/check.txt || \
	  { echo "$*: layout failed, see $(PNR_WORK)/$*/flow.log and check.txt"; exit 1; }
	@touch $@
