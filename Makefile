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

.PHONY: ci lint elab test coverage mutants formal model fabric large gate clean

CI_TARGETS := lint elab test coverage mutants formal
CI_MARKS   := $(addprefix $(BUILD)/ci/,lint elab.done test.done coverage mutants formal)

# Every target runs even when another fails. Each one that passes leaves a
# mark, and the closing lines count the marks.
ci:
	@rm -rf $(BUILD)/ci && mkdir -p $(BUILD)/ci
	-@$(MAKE) --no-print-directory -k $(CI_MARKS)
	@passed=0; failed=0; \
	for target in $(CI_TARGETS); do \
	  if [ -e $(BUILD)/ci/$$target ]; then \
	    passed=$$((passed + 1)); echo "ci: $$target passed"; \
	  else \
	    failed=$$((failed + 1)); echo "ci: $$target FAILED"; \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed" | tee $(BUILD)/ci/result; \
	[ $$failed -eq 0 ]

$(BUILD)/ci/%:
	@$(MAKE) --no-print-directory $*
	@touch $@

# The elaboration of the 32-port build holds about 12 GB, so the builds of
# the other targets wait for it, whatever its verdict. Beside them, the
# kernel once stopped it for lack of memory on a host of 23 GB.
$(BUILD)/ci/elab.done:
	-@$(MAKE) --no-print-directory elab && touch $(BUILD)/ci/elab
	@touch $@

$(BUILD)/ci/test.done $(BUILD)/ci/mutants $(BUILD)/ci/formal: | $(BUILD)/ci/elab.done

# The coverage check reads the data of the CI test run, whatever its verdict
$(BUILD)/ci/test.done:
	-@$(MAKE) --no-print-directory test && touch $(BUILD)/ci/test
	@touch $@

$(BUILD)/ci/coverage: $(BUILD)/ci/test.done
	$(CHECK_COVERAGE)
	@touch $@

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

# Unit benches are built with coverage, so one run gives their verdicts and
# the coverage data. The top-level bench is built without it, because its
# coverage build does not fit the CI budget.
UNIT_MANIFESTS = $(foreach manifest,$(wildcard dv/unit/*/tests.txt),--coverage-manifest $(manifest))
CHECK_COVERAGE = $(PYTHON) scripts/coverage.py

test:
	rm -rf $(BUILD)/coverage/data
	$(PYTHON) scripts/run_tests.py -j $(JOBS) --manifest dv/top/tests.txt \
	    --manifest dv/top/large_ci_tests.txt --manifest dv/unit/switch/large_tests.txt \
	    $(UNIT_MANIFESTS) $(if $(TESTS),-k '$(TESTS)')

coverage: test
	$(CHECK_COVERAGE)

mutants:
	$(PYTHON) scripts/mutants.py run -j $(JOBS)

# -----------------------------------------------------------------------------
# Proofs
# -----------------------------------------------------------------------------

# Two proofs at a time, whatever JOBS is, to stay within the CI budget
formal:
	JOBS=2 bash scripts/run_formal.sh

# Fabric runs stay outside CI, because their bench takes too long to build
# for the CI budget. FABRIC_MANIFEST=dv/fabric/ci_tests.txt gives the cut
# fabric runs. make test runs three of the 32-port tests, and make large runs
# all of them.
FABRIC_MANIFEST ?= dv/fabric/tests.txt

fabric:
	$(PYTHON) scripts/run_tests.py -j $(JOBS) --manifest $(FABRIC_MANIFEST) --timeout 3600 \
	    $(if $(TESTS),-k '$(TESTS)')

large:
	$(PYTHON) scripts/run_tests.py -j $(JOBS) --manifest dv/top/large_tests.txt --timeout 1800 \
	    --build-timeout 3600 $(if $(TESTS),-k '$(TESTS)')

# The Murphi models run outside CI
model:
	@test -f scripts/run_model.sh || { echo "scripts/run_model.sh is missing"; exit 1; }
	bash scripts/run_model.sh

# -----------------------------------------------------------------------------
# Netlist started from X
# -----------------------------------------------------------------------------

# Outside CI. Yosys maps the 8-port router to generic cells with the RAM
# macros left as black boxes, and Icarus runs the netlist with the macro
# models from an unknown state. The hierarchy is kept, because Icarus did
# not finish compiling the flat netlist in 30 minutes.
GATE_WORK   = $(BUILD)/gate
GATE_MACROS = $(basename $(notdir $(wildcard rtl/prim/macro/fake*.sv)))

gate:
	mkdir -p $(GATE_WORK)
	yosys -q -l $(GATE_WORK)/synth.log -p "\
	    read_slang -f rtl/hmk_small.f -f rtl/prim/macro/hmk_macro.f --top hmk_router \
	      --keep-hierarchy --disable-instance-caching=false $(addprefix --blackboxed-module ,$(GATE_MACROS)); \
	    hierarchy -check -top hmk_router; \
	    synth -top hmk_router -noabc; \
	    stat; \
	    write_verilog -noattr $(GATE_WORK)/hmk_router.v"
	iverilog -g2012 -o $(GATE_WORK)/sim -s hmk_gate_tb $(GATE_WORK)/hmk_router.v \
	    $(wildcard rtl/prim/macro/fake*.sv) dv/gate/hmk_gate_tb.sv
	set -o pipefail; vvp -n $(GATE_WORK)/sim | tee $(GATE_WORK)/sim.log
	grep -q '^TEST PASSED gate' $(GATE_WORK)/sim.log

clean:
	rm -rf $(BUILD)

include syn/synth.mk
include syn/pnr.mk
