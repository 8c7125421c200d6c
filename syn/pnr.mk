# =============================================================================
# pnr.mk
# Layout of every unit through the OpenROAD flow
# =============================================================================

# Both routers are far past 40,000 cells, so each unit is laid out on its
# own from its flat-port top in syn/wrap, with the one config and SDC of
# make synth. Each entry is build:module. The 8-port build is the reduced
# size of the 32-port router, and the large entries are the units that the
# 32-port build adds or widens. hmk_mgmt_counters_syn_top holds the counter
# array of one port and one group, and hmk_subswitch_syn_top a subswitch
# with fewer outputs.
PNR_UNITS ?= \
  small:hmk_reset \
  small:hmk_link \
  small:hmk_inbuf \
  small:hmk_route \
  small:hmk_table \
  small:hmk_costorder \
  small:hmk_vcalloc \
  small:hmk_swalloc \
  small:hmk_xbar \
  small:hmk_outq \
  small:hmk_fault \
  small:hmk_mgmt_engine \
  small:hmk_mgmt_regs \
  small:hmk_mgmt_table \
  small:hmk_mgmt_inband \
  small:hmk_mgmt_counters \
  large:hmk_reset \
  large:hmk_route \
  large:hmk_table \
  large:hmk_costorder \
  large:hmk_vcalloc \
  large:hmk_buffer_claim \
  large:hmk_subswitch \
  large:hmk_column \
  large:hmk_credit_assign \
  large:hmk_outq \
  large:hmk_mgmt_engine \
  large:hmk_mgmt_regs \
  large:hmk_mgmt_table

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
             HMK_DEFINES="$(if $(filter large,$(call pnr_build,$(1))),-D HMK_LARGE)" \
             NUM_CORES=$(PNR_CORES)

.PHONY: pnr

# Every unit is laid out again, and runs even when another fails. Then make
# gate runs the netlist of the whole router from unknown state, and the
# closing lines count the layouts that passed.
pnr:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "FLOW_HOME must name the OpenROAD flow"; exit 1; }
	@rm -f $(PNR_MARKS) $(PNR_WORK)/gate.pass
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
