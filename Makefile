# Basswood LLC

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DELETE_ON_ERROR:

PYTHON ?= python3
JOBS ?= $(shell nproc)

# Under a parallel make, sub-makes and test runners share its job server instead of starting
# JOBS jobs of their own
IN_JOBSERVER = $(findstring --jobserver-auth=,$(MAKEFLAGS))
SUB_JOBS = $(if $(IN_JOBSERVER),,-j$(JOBS))
MUTANT_JOBS ?= $(if $(IN_JOBSERVER),$(JOBS),$(shell echo $$(( $(JOBS) / 2 > 1 ? $(JOBS) / 2 : 1 ))))
OUT := build

TOP := bw_llc
RTL_LIST := rtl/bw_llc.f
DV_LIST := dv/dv.f
VLT := rtl/lint/verilator.vlt
MACRO_LIST := rtl/asap7_macros.f
MACRO_MODELS := rtl/asap7_models.f
MACRO_DEFINE := BW_ASAP7_MACROS

include rtl/builds.mk
include tools/tools.mk

.PHONY: all ci ci-start lint test coverage coverage-report elab synth model formal mutants mutant-rows mutant-check \
  undone-fixes soak clean

all: lint test elab

# Every CI target in one parallel make, each with its start and end time, listed slowest first so
# that a make with few slots starts those first. Only the coverage report and the check of the
# mutant kills read the results of the tests, so everything else starts with them.
CI_TARGETS := test mutant-rows lint formal four-state elab coverage-report mutant-check
AFTER_TEST := coverage-report mutant-check
ci: $(addprefix ci-,$(CI_TARGETS))
	@.ci/summary $(CI_TARGETS)

ci-start:
	@rm -rf $(OUT)/ci/targets && mkdir -p $(OUT)/ci/targets

.PHONY: $(addprefix ci-,$(CI_TARGETS))
$(addprefix ci-,$(AFTER_TEST)): ci-test
ci-mutant-check: ci-mutant-rows
$(addprefix ci-,$(CI_TARGETS)): ci-%: ci-start
	+@.ci/timed $* $(MAKE) --no-print-directory $*

# Lint every build, the macro-mapped default build and the testbench list
LINT_TARGETS := $(addprefix lint-,$(BUILDS)) lint-asap7 lint-dv lint-header
lint:
	$(MAKE) --no-print-directory -k $(SUB_JOBS) --output-sync=target $(LINT_TARGETS)

.PHONY: $(LINT_TARGETS)
$(addprefix lint-,$(BUILDS)): lint-%:
	@echo "lint $*: verilator"
	verilator --lint-only -Wall $(VLT) -F $(RTL_LIST) --top-module $(TOP) $(BUILD_$*)
	@echo "lint $*: slang"
	slang -q -Werror -F $(RTL_LIST) --top $(TOP) $(BUILD_$*)

lint-asap7:
	@echo "lint default with ASAP7 macros: verilator"
	verilator --lint-only -Wall -D$(MACRO_DEFINE) $(VLT) -F $(RTL_LIST) -F $(MACRO_LIST) \
	  -F $(MACRO_MODELS) --top-module $(TOP) $(BUILD_default)
	@echo "lint default with ASAP7 macros: slang"
	slang -q -Werror -D$(MACRO_DEFINE) -F $(RTL_LIST) -F $(MACRO_LIST) -F $(MACRO_MODELS) \
	  --top $(TOP) $(BUILD_default)

lint-dv:
	@test -f $(DV_LIST) || { echo "lint dv: $(DV_LIST) is missing" >&2; exit 1; }
	@echo "lint default with checkers: verilator"
	verilator --lint-only -Wall --assert $(VLT) -F $(RTL_LIST) -F $(DV_LIST) \
	  --top-module $(TOP) $(BUILD_default)
	@echo "lint default with checkers: slang"
	slang -q -Werror -F $(RTL_LIST) -F $(DV_LIST) --top $(TOP) $(BUILD_default)

# Compile the register header with every macro expanded once, so that an error in a macro body
# fails too
HEADER := sw/bw_llc_regs.h
HEADER_CC ?= cc
HEADER_CFLAGS := -std=c99 -Wall -Wextra -pedantic -Werror -fsyntax-only
lint-header:
	@test -f $(HEADER) || { echo "lint header: $(HEADER) is missing" >&2; exit 1; }
	@mkdir -p $(OUT)/lint
	@{ echo '#include "$(abspath $(HEADER))"'; echo 'unsigned long bw_llc_header_use[] = {'; \
	  sed -n -e 's/^#define \(BW_[A-Z0-9_]*\)([a-z]*)[[:space:]].*/  \1(1u),/p' \
	    -e 's/^#define \(BW_[A-Z0-9_]*\)[[:space:]].*/  \1,/p' $(HEADER); \
	  echo '};'; } > $(OUT)/lint/header_use.c
	@echo "lint header: $(HEADER_CC) $(HEADER_CFLAGS), $$(grep -c '^  BW_' $(OUT)/lint/header_use.c) macros"
	$(HEADER_CC) $(HEADER_CFLAGS) $(OUT)/lint/header_use.c

# Unit, model and top-level tests in parallel; listed known issues are expected to fail.
# Every simulation writes coverage data, so that the coverage report needs no second run.
# A run of a clean commit records which tests passed, so that make mutants need not run them again.
# The top-level builds start with the session, and the tests that need no top-level build run
# while they compile.
TESTS ?= dv
COVERAGE_DATA := $(OUT)/coverage/data
TEST_RECORD := $(OUT)/test/record.json
test:
	@rm -rf $(COVERAGE_DATA) && mkdir -p $(OUT)/test $(COVERAGE_DATA)
	@printf 'tests: %s\nbuilds: %s\nmodules: %s\n' "$(TESTS)" "$${BW_TB_BUILDS:-all}" "$${BW_TB_MODULES:-all}" \
	  > $(COVERAGE_DATA)/run.txt
	BW_COVERAGE_DIR=$(CURDIR)/$(COVERAGE_DATA) BW_TEST_RECORD=$(CURDIR)/$(TEST_RECORD) \
	  PYTHONPATH=$(CURDIR)/dv$${PYTHONPATH:+:$$PYTHONPATH} \
	  $(PYTHON) -m pytest -p jobserver -p known_issues -p build_first -p result_record -p no:cacheprovider \
	  --rootdir=$(CURDIR) -n $(JOBS) -v \
	  -rfEX --dist worksteal --durations=25 --junitxml=$(OUT)/test/results.xml $(TESTS) || status=$$?; \
	  echo "exit: $${status:-0}" >> $(COVERAGE_DATA)/run.txt; exit $${status:-0}

# Line, branch and cover-point coverage of a new test run, or of the data the last one left
COVERAGE_REPORT = $(PYTHON) dv/coverage/report.py --data $(COVERAGE_DATA) --out $(OUT)/coverage
coverage: test
	$(COVERAGE_REPORT)

coverage-report:
	$(COVERAGE_REPORT)

# Synthesis reads every build and refuses latches, loops, undriven and multiply driven nets
ELAB_TARGETS := $(addprefix elab-,$(BUILDS)) elab-asap7
elab:
	$(MAKE) --no-print-directory -k $(SUB_JOBS) --output-sync=target $(ELAB_TARGETS)

# Synthesis of every unit and the flat top with the ASAP7 macros, outside CI
include tools/synth.mk

# Layout of the 256 KiB slice at both corners, outside CI
include tools/pnr.mk

# Netlist simulations and the equivalence of the layout, outside CI
include tools/netlist.mk

# Protocol models, outside CI
ifneq ($(wildcard dv/protocol/model.mk),)
include dv/protocol/model.mk
else
model:
	@echo "model: dv/protocol/model.mk is missing, so the protocol models cannot run" >&2
	@exit 1
endif

# Formal proofs
ifneq ($(wildcard dv/formal/formal.mk),)
include dv/formal/formal.mk
else
formal:
	@echo "formal: dv/formal/formal.mk is missing, so the proofs cannot run" >&2
	@exit 1
endif

# Every row of the mutant table. The rows need no test results and can run beside make test
# (mutant-rows). Their kills are then checked against the unmutated runs that make test recorded
# (mutant-check), which run again where the record lacks them.
MUTANTS = $(PYTHON) dv/mutants/run.py --all --jobs $(MUTANT_JOBS) --reuse $(TEST_RECORD)
mutants:
	$(MUTANTS)

mutant-rows:
	$(MUTANTS) --phase rows

mutant-check:
	$(MUTANTS) --phase check

# Design fixes undone in copies of the tree, each against the test that targets it
UNDONE_IDS ?=
undone-fixes:
	$(PYTHON) dv/mutants/undo_fixes.py $(if $(UNDONE_IDS),--ids $(UNDONE_IDS))

# Random top-level tests over many seeds and longer runs, outside CI
SOAK_SEEDS ?= 1-20
SOAK_SCALE ?= 4
SOAK_BUILDS ?= min,odd,mid,max,default
SOAK_TESTS ?=
SOAK_TIMEOUT ?= 1800
SOAK_HOURS ?= 0
soak:
	$(PYTHON) dv/soak.py --seeds $(SOAK_SEEDS) --scale $(SOAK_SCALE) --builds $(SOAK_BUILDS) \
	  $(if $(SOAK_TESTS),--tests $(SOAK_TESTS)) --jobs $(JOBS) --timeout $(SOAK_TIMEOUT) --hours $(SOAK_HOURS)

clean:
	rm -rf $(OUT)
