# Balchik-TOE build and test

BK_ROOT := $(abspath .)
BUILD ?= $(BK_ROOT)/build
JOBS ?= $(shell nproc)

RTL_FILELIST := $(BK_ROOT)/rtl/bk_toe.f
SVA_FILELIST := $(BK_ROOT)/dv/sva.f
RTL_INCLUDE := $(BK_ROOT)/rtl/include
TOP := bk_toe

UNIT_TESTS :=
TOP_TESTS :=

.PHONY: all ci lint lint-verilator lint-slang test test-units elab model mutants clean

all: ci

-include $(sort $(wildcard $(BK_ROOT)/dv/unit/*/unit.mk))
-include $(BK_ROOT)/dv/top.mk
include $(BK_ROOT)/tools/tools.mk
-include $(BK_ROOT)/dv/coverage.mk
-include $(BK_ROOT)/dv/formal/formal.mk

# Run every check side by side. The proofs keep normal priority and job slots
# of their own, because the bounded proof with resets is the longest single
# step. The other checks run below them, the deliberate test bugs, their
# largest share, first, and the tests and the coverage run share their builds
# and runs (COVERAGE_SHARED in dv/coverage.mk).
CI_DIR := $(BUILD)/ci
CI_NICE ?= 10
CI_CHECKS := mutants test coverage lint elab
CI_FORMAL_JOBS ?= $(shell n=$(words $(FORMAL_PROOFS)); j=$$(( $(JOBS) / 2 > 0 ? $(JOBS) / 2 : 1 )); \
	echo $$(( j < n ? j : n )))
CI_VERDICTS := -e '^lint: [a-z]+ clean$$' -e '^elab: clean$$' -e '^[a-z-]+: [0-9]+ passed, [0-9]+ failed$$' \
	-e '^top: [0-9]+ of the failures' -e '^test: ' -e '^cover points: ' -e '^coverage: (lines |.*(fail|did not|no ))' \
	-e '^formal: .*(passed in|ended|proofs|failed|known)' -e '^mutants: [0-9]+ killed' -e '^mutants: .* survives' \
	-e '^ci: ' -e '^make(\[[0-9]+\])?: \*\*\*'

.PHONY: ci-start
ci-start:
	@rm -rf $(CI_DIR) && mkdir -p $(CI_DIR) && date +%s > $(CI_DIR)/start

# Note when each check ends, counted from the start of the run
ci-done-%: %
	@echo "ci: $* done after $$(( $$(date +%s) - $$(cat $(CI_DIR)/start) )) s"

ci: ci-start
	@echo "ci: proofs at normal priority, $(CI_FORMAL_JOBS) at a time, and $(CI_CHECKS) at nice $(CI_NICE)" \
	  "with $(JOBS) jobs, logs in $(CI_DIR)"
	@{ MAKEFLAGS='$(filter-out --jobserver%,$(MAKEFLAGS))' $(MAKE) --no-print-directory -j$(CI_FORMAL_JOBS) \
	     ci-done-formal 2>&1; echo $$? > $(CI_DIR)/formal.rc; } | tee $(CI_DIR)/formal.log & \
	  { TOP_COVERAGE=1 COVERAGE_SHARED=1 nice -n $(CI_NICE) $(MAKE) --no-print-directory -k \
	     $(addprefix ci-done-,$(CI_CHECKS)) 2>&1; echo $$? > $(CI_DIR)/checks.rc; } | tee $(CI_DIR)/checks.log & \
	  wait
	@echo "ci: verdicts"
	@grep -hE $(CI_VERDICTS) $(CI_DIR)/checks.log $(CI_DIR)/formal.log || true
	@formal=$$(cat $(CI_DIR)/formal.rc 2>/dev/null || echo 1); checks=$$(cat $(CI_DIR)/checks.rc 2>/dev/null || echo 1); \
	  seconds=$$(( $$(date +%s) - $$(cat $(CI_DIR)/start) )); \
	  if [ "$$formal" = 0 ] && [ "$$checks" = 0 ]; then echo "ci: every check passed in $$seconds s"; \
	  else echo "ci: failed in $$seconds s (formal exit $$formal, other checks exit $$checks)"; exit 1; fi

# Lint the shipped build with both front ends
lint: lint-verilator lint-slang

lint-verilator:
	@echo "lint: verilator -Wall on $(TOP)"
	verilator --lint-only -Wall -I$(RTL_INCLUDE) -f $(RTL_FILELIST) --top-module $(TOP)
	@echo "lint: verilator clean"

lint-slang:
	@echo "lint: slang on $(TOP)"
	slang -I$(RTL_INCLUDE) -f $(RTL_FILELIST) --top $(TOP) --error-limit=50
	@echo "lint: slang clean"

# Unit tests first, then the top level
test: test-units $(TOP_TESTS)
	@echo "test: all suites passed"

test-units: $(UNIT_TESTS)

model:
	$(MAKE) -C $(BK_ROOT)/dv/model BUILD=$(BUILD)/model

# Deliberate test bugs, each on a copy of the tree, for the units whose tests pass.
# Three quarters of the jobs, and at least two, run copies side by side, each
# building with two jobs, and the top-level rows, the slowest, start first. The
# time limit only catches a hang, so it allows for a loaded machine.
MUTANT_UNITS ?= mac thr rtx sch tx ing bat rxp trx con vrx csr
MUTANT_JOBS ?= $(shell echo $$(( $(JOBS) * 3 / 4 > 2 ? $(JOBS) * 3 / 4 : 2 )))
MUTANT_MAKE_JOBS ?= 2
MUTANT_FIRST ?= test-csr
# The equivalence rows share the machine with every other check, so their proof
# gets twice the budget of a run on its own, and the time limit covers it
MUTANT_EQUIV_WALL ?= 1800
MUTANT_TIMEOUT ?= 2700

mutants:
	@echo "mutants: running the drawn faults of $(MUTANT_UNITS), $(MUTANT_JOBS) at a time"
	cd $(BK_ROOT) && TOP_COVERAGE=0 COVERAGE_SHARED=0 EQUIV_WALL=$(MUTANT_EQUIV_WALL) python3 dv/mutants/run.py --table dv/mutants/mutants.tsv \
	  --waivers dv/mutants/waivers.tsv --open dv/mutants/open.tsv --proofs dv/mutants/proofs.tsv \
	  --build $(BUILD)/mutants --units "$(MUTANT_UNITS)" --jobs $(MUTANT_JOBS) --make-jobs $(MUTANT_MAKE_JOBS) \
	  --first "$(MUTANT_FIRST)" --timeout $(MUTANT_TIMEOUT)

clean:
	rm -rf $(BUILD)
