# Bislig-LPDDR build and test targets

include tools/tools.mk

BUILDS := small large
TEST_LISTS ?= $(sort $(wildcard dv/lists/*.list))

.PHONY: all ci lint test elab synth model mutants formal coverage pnr netlist-sim

all: ci

ci: lint elab test mutants formal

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
	@$(COVERAGE) $(TEST_LISTS)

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
	@python3 dv/mutants/mutants.py run
