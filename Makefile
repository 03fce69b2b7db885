# Bushshrike-LSU build

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := ci

TOP ?= bsk_lsu
SIM_LIST ?= rtl/bsk_lsu.f
ASAP7_LIST ?= rtl/bsk_lsu_asap7.f
JOBS ?= $(shell nproc)
# Expand the run id once, so that every test of one make shares its builds
BSK_RUN_ID := $(or $(BSK_RUN_ID),$(shell date +%s%N))
export BSK_RUN_ID

ASSERT_FILES ?= $(wildcard dv/assert/*.sv) $(wildcard dv/formal/*/*_sva.sv)
VERILATOR_LINT := verilator --lint-only -Wall --default-language 1364-2005 +systemverilogext+sv \
  --top-module $(TOP)
SLANG_LINT := slang --top $(TOP) -f lint/slang.f

# Registered tests
UNIT_TESTS :=
TOP_TESTS :=
include $(wildcard dv/unit/*/test.mk)
-include dv/top/test.mk
TESTS := $(UNIT_TESTS) $(TOP_TESTS)

.PHONY: ci lint lint-sim lint-asap7 lint-assert test elab coverage model formal synth pnr pnr-report clean spike-install

# Install Spike, the reference of the Spike tests, in a virtual environment
# The spike wheels exist for CPython 3.10 to 3.12 only, so the newest of those
# on PATH runs the environment.
SPIKE_VENV ?= build/venv
SPIKE_PACKAGE ?= spike==0.0.5.dev20
SPIKE_PYTHON ?= $(firstword $(foreach version,3.12 3.11 3.10,\
  $(shell python$(version) -c 'import venv' >/dev/null 2>&1 && command -v python$(version))) python3)
spike-install:
	@echo "spike-install: $(SPIKE_PACKAGE) into $(SPIKE_VENV) with $(SPIKE_PYTHON)"
	$(SPIKE_PYTHON) -m venv $(SPIKE_VENV)
	$(SPIKE_VENV)/bin/pip install --disable-pip-version-check -q $(SPIKE_PACKAGE)
	$(SPIKE_VENV)/bin/spike --help 2>&1 | sed -n 1p

# Run the CI checks in order, even under make -j
# Lint and elaboration run side by side. The coverage pass runs every
# registered test once and judges it as make test does, so CI does not run
# make test on its own. The proofs take jobs in the pool of the coverage pass
# and are judged after it.
ci:
	@$(MAKE) --no-print-directory -k -j$(JOBS) lint elab
	@$(MAKE) --no-print-directory coverage COVERAGE_FORMAL=1
	@$(MAKE) --no-print-directory mutants

# Lint both shipped builds and the bound checkers
lint: lint-sim lint-asap7 lint-assert

lint-sim:
	@echo "lint: simulation view ($(SIM_LIST))"
	$(VERILATOR_LINT) -f $(SIM_LIST) lint/verilator.vlt
	$(SLANG_LINT) -f $(SIM_LIST)

lint-asap7:
	@echo "lint: ASAP7 view ($(ASAP7_LIST))"
	$(VERILATOR_LINT) -f $(ASAP7_LIST) lint/asap7_stubs.v lint/verilator.vlt
	$(SLANG_LINT) -f $(ASAP7_LIST) lint/asap7_stubs.v

lint-assert:
ifeq ($(ASSERT_FILES),)
	@echo "lint: no bound checker under dv/assert/"
else
	@echo "lint: bound checkers ($(words $(ASSERT_FILES)) files)"
	$(VERILATOR_LINT) --timing -f $(SIM_LIST) $(ASSERT_FILES) lint/verilator.vlt
	$(SLANG_LINT) -f $(SIM_LIST) $(ASSERT_FILES)
endif

# Build and run every registered test
# Tests that share a TEST_BUILD share one simulator. Each test depends on its
# build, so that under make -j a test takes a job only once its simulator is
# ready.
test_build = $(or $($(1)_BUILD),$(1))
BUILDS := $(sort $(foreach test,$(TESTS),$(call test_build,$(test))))

define build_rule
.PHONY: build-$(1)
build-$(1):
	@TEST_FILES='$$($(2)_FILES)' TEST_DEFINES='$$($(2)_DEFINES)' \
	  scripts/build_test.sh $(1) $$($(2)_TOP)
endef
$(foreach build,$(BUILDS),$(eval $(call build_rule,$(build),$(firstword \
  $(foreach test,$(TESTS),$(if $(filter $(build),$(call test_build,$(test))),$(test)))))))

define test_rule
.PHONY: run-$(1)
run-$(1): build-$(call test_build,$(1))
	@TEST_FILES='$$($(1)_FILES)' TEST_DEFINES='$$($(1)_DEFINES)' \
	  TEST_PLUSARGS='$$($(1)_PLUSARGS)' TEST_BUILD='$$($(1)_BUILD)' \
	  scripts/run_test.sh $(1) $$($(1)_TOP)
endef
$(foreach test,$(TESTS),$(eval $(call test_rule,$(test))))

# Put the longest builds and tests first, by the times of an earlier run
# A build or test without a recorded time goes first.
RUN_ORDER = scripts/run_order.sh $(BUILDS) -- $(TESTS)

test:
	@echo "test: $(words $(TESTS)) tests in $(words $(BUILDS)) builds, $(JOBS) jobs"
ifneq ($(strip $(TESTS)),)
	@$(MAKE) --no-print-directory -k -j$(JOBS) $$($(RUN_ORDER)) || true
endif
	@scripts/test_summary.sh $(TESTS)

# Run the tests with line, branch and cover-point coverage of the RTL
# The tests pass or fail by the rule of make test, and the coverage is checked
# even when a test has failed. With COVERAGE_FORMAL=1 the proofs of make formal
# take jobs from the same pool and are judged after the tests.
COVERAGE_FLAGS := --coverage-line --coverage-user dv/coverage/coverage.vlt
COVERAGE_FORMAL ?= 0
coverage:
	@command -v verilator_coverage >/dev/null || { echo "coverage: verilator_coverage not found" >&2; exit 1; }
	@echo "coverage: $(words $(TESTS)) tests in $(words $(BUILDS)) builds, $(JOBS) jobs"
	$(if $(filter 1,$(COVERAGE_FORMAL)),@rm -f $(addprefix build/formal/,$(addsuffix .status,$(FORMAL))))
	@TEST_ROOT=build/coverage TEST_COVERAGE='$(COVERAGE_FLAGS)' \
	  $(MAKE) --no-print-directory -k -j$(JOBS) \
	  $(if $(filter 1,$(COVERAGE_FORMAL)),$(addprefix formal-,$(FORMAL))) $$($(RUN_ORDER)) || true
	@result=0; \
	TEST_ROOT=build/coverage scripts/test_summary.sh $(TESTS) || result=1; \
	scripts/coverage.sh $(TESTS) || result=1; \
	$(if $(filter 1,$(COVERAGE_FORMAL)),$(MAKE) --no-print-directory formal-summary || result=1;) \
	exit $$result

# Elaborate in Yosys
elab:
	@command -v yosys >/dev/null || { echo "elab: yosys not found" >&2; exit 1; }
	@mkdir -p build/elab
	BSK_TOP=$(TOP) BSK_FILE_LIST=$(SIM_LIST) yosys -q -l build/elab/elab.log -c scripts/elab.tcl

# Run the mutant share of every unit whose tests pass
MUTANT_JOBS ?= $(JOBS)

.PHONY: mutants mutant-proofs
mutants:
	@MUTANT_JOBS=$(MUTANT_JOBS) scripts/mutants.sh run

# Rerun the proofs of the equivalent mutant rows, outside CI
mutant-proofs:
	@MUTANT_JOBS=$(MUTANT_JOBS) scripts/mutants.sh prove

# Prove the SymbiYosys properties at small sizes, the proofs side by side
# Each proof leaves PASS or FAIL in build/formal/<proof>.status, and
# formal-summary fails on a proof that did not pass or did not run.
FORMAL ?= ssbf sb mshr
FORMAL_TIMEOUT ?= 600
.PHONY: $(addprefix formal-,$(FORMAL)) formal-summary
formal:
	@command -v sby >/dev/null || { echo "formal: sby not found" >&2; exit 1; }
	@echo "formal: $(FORMAL), $(FORMAL_TIMEOUT) s each"
	@rm -f $(addprefix build/formal/,$(addsuffix .status,$(FORMAL)))
	@$(MAKE) --no-print-directory -k -j$(words $(FORMAL)) $(addprefix formal-,$(FORMAL)) || true
	@$(MAKE) --no-print-directory formal-summary

$(addprefix formal-,$(FORMAL)): formal-%:
	@mkdir -p build/formal
	@rm -f build/formal/$*.status
	@command -v sby >/dev/null || { echo FAIL >build/formal/$*.status; echo "formal: $* FAIL, sby not found"; exit 1; }
	@start=$$(date +%s); \
	if timeout $(FORMAL_TIMEOUT) sby -f --prefix build/formal/$* dv/formal/$*/$*.sby \
	    >build/formal/$*.log 2>&1; then \
	  grep -o 'build/formal/[a-z0-9_]*\] DONE ([A-Z]*' build/formal/$*.log | \
	    sed 's#^build/formal/\([a-z0-9_]*\)\] DONE (#formal: \1 #'; \
	  echo PASS >build/formal/$*.status; \
	  echo "formal: $* passed in $$(( $$(date +%s) - start )) s"; \
	else \
	  echo FAIL >build/formal/$*.status; \
	  echo "formal: $* FAIL after $$(( $$(date +%s) - start )) s (build/formal/$*.log)"; exit 1; \
	fi

formal-summary:
	@failed=0; \
	for proof in $(FORMAL); do \
	  status=$$(cat build/formal/$$proof.status 2>/dev/null || echo MISSING); \
	  echo "formal: $$proof $$status"; \
	  [ "$$status" = PASS ] || failed=1; \
	done; \
	exit $$failed

# Synthesize and time the full design on ASAP7, outside CI
synth:
	@syn/synth.sh

# Gate-level test of a reduced-size netlist, outside CI
# The netlist is synthesized when it is missing. Run gls-synth again after an
# RTL change, because the netlist does not track its sources.
GLS_NETLIST ?= build/gls/synth/bsk_lsu_gls.v
.PHONY: gls gls-synth
gls-synth:
	@syn/gls_synth.sh

$(GLS_NETLIST):
	@syn/gls_synth.sh

gls: $(GLS_NETLIST)
	@GLS_NETLIST=$(GLS_NETLIST) scripts/gls.sh

# Lay out the units on ASAP7 and check every unit's reports, outside CI
pnr:
	@syn/pnr.sh
	@syn/pnr_report.sh

# Check the layouts already in build/pnr
pnr-report:
	@syn/pnr_report.sh

# Check the rumur models, outside CI
model:
	@scripts/run_models.sh

clean:
	rm -rf build
