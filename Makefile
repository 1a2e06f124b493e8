# Bislig-LPDDR build and test targets

include tools/tools.mk

BUILDS := small large
TEST_LISTS ?= $(sort $(wildcard dv/lists/*.list))

.PHONY: all ci lint test elab synth model mutants formal coverage pnr netlist-sim

all: ci

# CI runs its targets side by side, each into its own log, and shares the
# cores among the long ones, letting the test and coverage runs take every
# core so that none idles once the shorter targets end
CI_TARGETS := formal coverage test mutants lint elab
CI_LOGS := build/ci
CI_SHARE_test := JOBS=$(shell nproc)
CI_SHARE_mutants := MUTANT_JOBS=4
CI_SHARE_coverage := COVERAGE_JOBS=$(shell nproc)
CI_SHARE_formal := FORMAL_JOBS=2 FORMAL_TIMEOUT=3600
# The single-threaded proofs get their cores first, so that the long
# bank-state proof is not starved by the test runs. So does the coverage
# run's work on the top-level testbenches, whose builds and longest tests
# are the longest path of CI. The coverage run lowers the priority of its
# unit testbenches itself.
CI_NICE_test := nice -n 10
CI_NICE_mutants := nice -n 10
COVERAGE_JOBS ?= $(shell nproc)

ci:
	@mkdir -p $(CI_LOGS)
	@echo "ci: running $(CI_TARGETS) side by side, logs in $(CI_LOGS)"
	@start=$$(date +%s); \
	if $(MAKE) --no-print-directory -k -j$(words $(CI_TARGETS)) $(addprefix ci-,$(CI_TARGETS)); then \
	  echo "ci: every target passed in $$(( $$(date +%s) - start ))s"; \
	else \
	  echo "ci: FAILED after $$(( $$(date +%s) - start ))s"; exit 1; \
	fi

ci-%:
	@echo "ci: $* started"
	@start=$$(date +%s); \
	if $(CI_NICE_$*) $(MAKE) --no-print-directory $* $(CI_SHARE_$*) >$(CI_LOGS)/$*.log 2>&1; then \
	  echo "ci: $* passed in $$(( $$(date +%s) - start ))s"; \
	else \
	  echo "ci: $* FAILED in $$(( $$(date +%s) - start ))s, end of $(CI_LOGS)/$*.log:"; \
	  tail -n 60 $(CI_LOGS)/$*.log; exit 1; \
	fi

lint:
	@for build in $(BUILDS); do \
	  echo "lint: $$build build, first linter"; \
	  $(LINT_FIRST) rtl/bsl_$$build.f || exit 1; \
	  echo "lint: $$build build, second linter"; \
	  $(LINT_SECOND) rtl/bsl_$$build.f || exit 1; \
	done
	@echo "lint: clean"

elab:
	@for build in $(BUILDS); do \
	  echo "elab: $$build build"; \
	  $(ELAB) rtl/bsl_$$build.f || exit 1; \
	done
	@echo "elab: clean"

test:
	@$(RUN_TESTS) $(TEST_LISTS)

coverage:
	@$(COVERAGE) --jobs $(COVERAGE_JOBS) $(TEST_LISTS)

synth:
	@$(SYNTH)

model:
	@$(MAKE) -C model

pnr:
	@status=0; $(PNR) || status=1; $(NETLIST_SIM) || status=1; exit $$status

netlist-sim:
	@$(NETLIST_SIM)

formal:
	@$(FORMAL)

mutants:
	@$(MUTANTS) $(if $(MUTANT_JOBS),--jobs $(MUTANT_JOBS))
