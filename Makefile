# =============================================================================
# Makefile
# Lint, elaboration, tests and mutants of Hummock-RTR
# =============================================================================

SHELL  := /bin/bash
PYTHON ?= python3
BUILD  ?= build
TESTS  ?=
JOBS   ?= $(shell n=$$(nproc); echo $$(( n > 4 ? n / 2 : 2 )))

export HMK_BUILD := $(abspath $(BUILD))
export TMPDIR    := /tmp
export TERM      ?= dumb

.PHONY: ci lint elab test mutants model fabric clean

ci: lint elab test mutants

# -----------------------------------------------------------------------------
# Static checks
# -----------------------------------------------------------------------------

lint:
	scripts/check_rtl.sh lint rtl/lint_targets.txt

elab:
	scripts/check_rtl.sh elab rtl/elab_targets.txt

# -----------------------------------------------------------------------------
# Simulation
# -----------------------------------------------------------------------------

test:
	$(PYTHON) scripts/run_tests.py -j $(JOBS) $(if $(TESTS),-k $(TESTS))

mutants:
	$(PYTHON) scripts/mutants.py run -j $(JOBS)

# Full-length fabric runs, outside CI, on the binary that make test builds
FABRIC_SIM := $(HMK_BUILD)/tests/hmk_fabric_tb/fabric_tb/sim

fabric:
	$(PYTHON) scripts/run_tests.py -j $(JOBS) -k fab_
	@mkdir -p $(HMK_BUILD)/tests/logs; status=0; \
	while read -r name top filelist args; do \
	  seed=$${args#*+seed=}; seed=$${seed%% *}; \
	  log=$(HMK_BUILD)/tests/logs/$$name.log; \
	  $(FABRIC_SIM) +verilator+rand+reset+2 +verilator+seed+$$seed +test=$$name $$args > $$log 2>&1; \
	  grep -h '^FIGURE\|^TEST' $$log; \
	  grep -q "^TEST PASSED $$name" $$log || { echo "$$name failed, see $$log"; status=1; }; \
	done < <(grep -v '^#' dv/fabric/tests.txt | grep .); exit $$status

# The Murphi models run outside CI
model:
	@test -f scripts/run_model.sh || { echo "scripts/run_model.sh is missing"; exit 1; }
	bash scripts/run_model.sh

clean:
	rm -rf $(BUILD)

include syn/synth.mk
