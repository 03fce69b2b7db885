# Bushshrike-LSU build

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := ci

TOP ?= bsk_lsu
SIM_LIST ?= rtl/bsk_lsu.f
ASAP7_LIST ?= rtl/bsk_lsu_asap7.f
JOBS ?= $(shell nproc)
export BSK_RUN_ID ?= $(shell date +%s%N)

ASSERT_FILES ?= $(wildcard dv/assert/*_sva.sv)
VERILATOR_LINT := verilator --lint-only -Wall --default-language 1364-2005 +systemverilogext+sv \
  --top-module $(TOP)
SLANG_LINT := slang --top $(TOP) -f lint/slang.f

# Registered tests
UNIT_TESTS :=
TOP_TESTS :=
include $(wildcard dv/unit/*/test.mk)
-include dv/top/test.mk
TESTS := $(UNIT_TESTS) $(TOP_TESTS)

.PHONY: ci lint lint-sim lint-asap7 lint-assert test elab model clean

# Run the CI checks in order, even under make -j
ci:
	@$(MAKE) --no-print-directory lint
	@$(MAKE) --no-print-directory test
	@$(MAKE) --no-print-directory elab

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
define test_rule
.PHONY: run-$(1)
run-$(1):
	@TEST_FILES='$$($(1)_FILES)' TEST_DEFINES='$$($(1)_DEFINES)' \
	  TEST_PLUSARGS='$$($(1)_PLUSARGS)' TEST_BUILD='$$($(1)_BUILD)' \
	  scripts/run_test.sh $(1) $$($(1)_TOP)
endef
$(foreach test,$(TESTS),$(eval $(call test_rule,$(test))))

test:
	@echo "test: $(words $(TESTS)) tests, $(JOBS) at a time"
ifneq ($(strip $(TESTS)),)
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix run-,$(TESTS)) || true
endif
	@scripts/test_summary.sh $(TESTS)

# Elaborate in Yosys
elab:
	@command -v yosys >/dev/null || { echo "elab: yosys not found" >&2; exit 1; }
	@mkdir -p build/elab
	BSK_TOP=$(TOP) BSK_FILE_LIST=$(SIM_LIST) yosys -q -l build/elab/elab.log -c scripts/elab.tcl

# Check the rumur models, outside CI
model:
	@scripts/run_models.sh

clean:
	rm -rf build
