# Tool commands behind the project's make targets

SIM        ?= poppy sim --timescale 1ns/1ps
VERILATOR  ?= verilator
SLANG      ?= slang
GATESYN    ?= gatesyn
LAYPNR     ?= laypnr
SBY        ?= sby

# Lint: every warning is an error, and each waiver in lint_waivers.vlt
# carries its reason
LINT_FIRST = $(VERILATOR) --lint-only -Wall tools/lint_waivers.vlt --top-module bsl_top -f
LINT_SECOND = $(SLANG) --top bsl_top -Werror -q -f

# Elaboration: no latch, loop, undriven or multiply driven net
ELAB = $(GATESYN) lint --top bsl_top --rules chip --no-latches -f

# Test runner: list files in, one line per test. The simulator keeps each
# compiled testbench in a cache folder, so the tests of one testbench and
# options compile it once. An entry is used only while every source file
# it was compiled from is unchanged.
RUN_TESTS = SIM="$(SIM) --cache $(or $(OUT),build/test)/cache" tools/run_tests.sh

# Full-size synthesis at the slow corner
SYNTH = SYNTH_THREADS=$(shell nproc) $(GATESYN) tools/synth.tcl

# Place and route of each block under the stock flow, with the report check
# and the equivalence of the routed netlist
PNR = PNR_ROUTER="$(shell command -v $(LAYPNR))" tools/pnr.sh

# Synthesized netlist of the small build: one top-level test and the reset
# from unknown state
NETLIST_SIM = SIM="$(SIM)" tools/netlist_sim.sh

# Coverage: every test list rebuilt in the coverage simulator with line,
# branch, expression and cover-point counts, merged over the RTL and both
# builds, and checked against its target
COVERAGE = python3 tools/coverage.py --verilator $(VERILATOR) --exclusions dv/coverage_exclusions.txt

# Formal proofs: every proof under dv/formal, one line per task
FORMAL = SBY="$(SBY)" SIM="$(SIM)" tools/formal.sh

# Deliberate test bugs, each against its test in the simulator
MUTANTS = SIM="$(SIM)" python3 dv/mutants/mutants.py run
