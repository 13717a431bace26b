# Butterfly-DMC and Butterfly NoC build and check targets

SHELL := /bin/bash
PYTHON ?= python3
BUILD := build

RTL_F := rtl/bfy_dmc.f
SVA_F := rtl/bfy_dmc_sva.f
SCHED_F := rtl/bfy_sched.f
LINT_VLT := rtl/lint/bfy_lint.vlt
NOC_F := rtl/bfy_noc.f
NOC_SVA_F := rtl/bfy_noc_sva.f
NOC_LINT_VLT := rtl/lint/bfy_noc_lint.vlt
COVERAGE_DIR := $(BUILD)/cov

# Build the tests with coverage when test and coverage are asked for in one
# call, so that make coverage reports their data instead of running them
# again. Put test before coverage, because make coverage then runs nothing
# and fails on data that is missing or from other sources.
ifneq ($(filter test,$(MAKECMDGOALS)),)
ifneq ($(filter coverage,$(MAKECMDGOALS)),)
TEST_COVERAGE := 1
endif
endif

.PHONY: all lint lint-verilator lint-slang elab test test-unit test-top model mutants mutants-ci mutants-noc formal coverage synth pnr netlist clean

all: lint elab test

lint: lint-verilator lint-slang

# Verilator -Wall on every shipped build, with and without checkers
lint-verilator:
	@echo "== lint: verilator, full design with checkers"
	verilator --lint-only -Wall --assert $(LINT_VLT) -f $(RTL_F) -f $(SVA_F) --top-module bfy_dmc_top
	@echo "== lint: verilator, full design without checkers"
	verilator --lint-only -Wall $(LINT_VLT) -f $(RTL_F) --top-module bfy_dmc_top
	@echo "== lint: verilator, scheduler build"
	verilator --lint-only -Wall --assert $(LINT_VLT) -f $(SCHED_F) --top-module bfy_sched
	@echo "== lint: verilator, NoC with checkers"
	verilator --lint-only -Wall --assert $(LINT_VLT) $(NOC_LINT_VLT) -f $(NOC_F) -f $(NOC_SVA_F) --top-module bfy_noc_top
	@echo "== lint: verilator, NoC without checkers"
	verilator --lint-only -Wall $(LINT_VLT) $(NOC_LINT_VLT) -f $(NOC_F) --top-module bfy_noc_top
	@echo "== lint: verilator, NoC at the 2 x 2 mesh"
	verilator --lint-only -Wall --assert $(LINT_VLT) $(NOC_LINT_VLT) -f $(NOC_F) -f $(NOC_SVA_F) --top-module bfy_noc_top -GNX_P=2 -GNY_P=2
	@echo "== lint: verilator passed"

# The shared package serves every build, and no one build uses all of it.
SLANG_FLAGS := -Weverything -Werror -Wno-unused-package-parameter -Wno-unused-package-typedef

lint-slang:
	@echo "== lint: slang, full design with checkers"
	slang $(SLANG_FLAGS) --top bfy_dmc_top -f $(RTL_F) -f $(SVA_F)
	@echo "== lint: slang, scheduler build"
	slang $(SLANG_FLAGS) --top bfy_sched -f $(SCHED_F)
	@echo "== lint: slang, NoC with checkers"
	slang $(SLANG_FLAGS) -Wno-unused-package-subroutine --top bfy_noc_top -f $(NOC_F) -f $(NOC_SVA_F)
	@echo "== lint: slang, NoC at the 2 x 2 mesh"
	slang $(SLANG_FLAGS) -Wno-unused-package-subroutine --top bfy_noc_top -f $(NOC_F) -f $(NOC_SVA_F) -G NX_P=2 -G NY_P=2
	@echo "== lint: slang passed"

elab:
	@mkdir -p $(BUILD)/elab
	@echo "== elab: yosys read_slang, latch, loop, driver checks"
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/elab.log syn/elab.ys
	@echo "== elab: scheduler outputs free of paths from its inputs"
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/sched_boundary.log syn/sched_boundary.ys
	@echo "== elab: NoC at the reset mesh and the 2 x 2 mesh"
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/noc_elab.log syn/noc_elab.ys
	@echo "== elab passed"

test: test-unit test-top

test-unit:
	$(PYTHON) scripts/run_unit_tests.py $(if $(TEST_COVERAGE),--coverage-dir $(COVERAGE_DIR))

test-top:
ifdef TEST_COVERAGE
	$(PYTHON) scripts/coverage.py --runner top --unit-suites --build-dir $(COVERAGE_DIR)
else
	$(PYTHON) dv/run_tests.py
endif
	$(PYTHON) dv/noc/run_tests.py
	$(PYTHON) dv/noc/run_system_tests.py

model:
	bash dv/murphi/run_models.sh
	bash dv/noc/murphi/run_models.sh

# The NoC rows join CI unit by unit, so make mutants runs the NoC rows marked for CI.
mutants:
	$(PYTHON) scripts/mutants.py run --all
	$(PYTHON) scripts/mutants.py --block noc run --ci

mutants-ci:
	$(PYTHON) scripts/mutants.py run --ci
	$(PYTHON) scripts/mutants.py --block noc run --ci

# Every NoC row, with the eqy proofs and the rows that the top-level suite catches (outside CI)
mutants-noc:
	$(PYTHON) scripts/mutants.py --block noc run --all

clean:
	rm -rf $(BUILD)

# Implementation flow on ASAP7, outside CI
# The NoC is synthesized unit by unit, because its full top is far above
# the size one synthesis run handles in the memory of a build machine.
NOC_SYN_UNITS := bfy_noc_router bfy_noc_inject bfy_noc_eject bfy_noc_check bfy_noc_regs bfy_noc_ni_req bfy_noc_ni_mem

synth:
	BUILD_DIR=$(abspath $(BUILD))/syn bash syn/run_flow.sh synth
	for unit in $(NOC_SYN_UNITS); do BUILD_DIR=$(abspath $(BUILD))/noc_syn bash syn/run_flow.sh synth $$unit || exit 1; done

pnr:
	BUILD_DIR=$(abspath $(BUILD))/syn bash syn/run_flow.sh pnr

# Netlist from make synth: Icarus reset check and the top-level smoke test, outside CI
NETLIST_SYN_DIR ?= $(BUILD)/syn
netlist:
	$(PYTHON) scripts/netlist_check.py --syn-dir $(abspath $(NETLIST_SYN_DIR)) --build-dir $(abspath $(BUILD))/netlist

# Line, branch and cover point coverage over the unit and top-level tests
coverage:
	$(PYTHON) scripts/coverage.py --build-dir $(COVERAGE_DIR) $(if $(TEST_COVERAGE),--from-tests)

# SymbiYosys proofs of the scheduler at proof size, with their simulation run
formal:
	FORMAL_JOBS=$$(nproc) bash dv/formal/run_formal.sh
