# =============================================================================
# Makefile
# Lint, elaboration, tests, mutants and proofs of Hummock-RTR
# =============================================================================

SHELL  := /bin/bash
PYTHON ?= python3
BUILD  ?= build
TESTS  ?=
JOBS   ?= $(shell n=$$(nproc); echo $$(( n > 4 ? n / 2 : 2 )))

export HMK_BUILD := $(abspath $(BUILD))
export TMPDIR    := /tmp
export TERM      ?= dumb

.PHONY: ci lint elab test coverage mutants formal model fabric large clean

ci: lint elab test coverage mutants formal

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
	$(PYTHON) scripts/run_tests.py -j $(JOBS) $(if $(TESTS),-k '$(TESTS)')

# Coverage is measured on the unit testbenches, because the coverage builds of
# the top-level benches do not fit the CI budget. Verdicts come from make test,
# so a failing test here only shows as missing coverage.
UNIT_MANIFESTS = $(foreach manifest,$(wildcard dv/unit/*/tests.txt),--manifest $(manifest))

coverage:
	rm -rf $(BUILD)/coverage/data
	-$(PYTHON) scripts/run_tests.py -j $(JOBS) --coverage $(UNIT_MANIFESTS)
	$(PYTHON) scripts/coverage.py

mutants:
	$(PYTHON) scripts/mutants.py run -j $(JOBS)

# -----------------------------------------------------------------------------
# Proofs
# -----------------------------------------------------------------------------

# Two proofs at a time, whatever JOBS is, to stay within the CI budget
formal:
	JOBS=2 bash scripts/run_formal.sh

# Fabric and 32-port top-level runs stay outside CI, because their benches
# take too long to build for the CI budget. FABRIC_MANIFEST=dv/fabric/ci_tests.txt
# gives the cut fabric runs.
FABRIC_MANIFEST ?= dv/fabric/tests.txt

fabric:
	$(PYTHON) scripts/run_tests.py -j $(JOBS) --manifest $(FABRIC_MANIFEST) --timeout 3600

large:
	$(PYTHON) scripts/run_tests.py -j $(JOBS) --manifest dv/top/large_tests.txt --timeout 1800 \
	    --build-timeout 3600 $(if $(TESTS),-k '$(TESTS)')

# The Murphi models run outside CI
model:
	@test -f scripts/run_model.sh || { echo "scripts/run_model.sh is missing"; exit 1; }
	bash scripts/run_model.sh

clean:
	rm -rf $(BUILD)

include syn/synth.mk
