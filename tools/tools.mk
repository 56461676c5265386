# Tool commands for the Makefile. Everything that names the team's
# synthesis, simulation, layout and equivalence tools lives here.

SIMRUN := $(PYTHON) tools/simrun.py

# The team simulator runs make test; SIM=verilator runs the same tests
# in Verilator for coverage
SIM ?= poppy

# Suites of one design share one Verilator model in this folder, and
# COVERAGE=1 gives them a separate coverage model. These are exported
# because dv/unit/ram/run_ram.py calls simrun.py itself, and ALS_SUITE
# names the make target in each run folder for the coverage report.
COVERAGE ?=
VERILATOR_MODELS ?= $(abspath $(BUILD))/verilator-models
export ALS_COVERAGE = $(COVERAGE)
export ALS_VERILATOR_MODELS = $(VERILATOR_MODELS)
export ALS_SUITE = $@

# Every run of make test (COVERAGE_SUITES, a whole suite or a part of
# one) on Verilator with coverage, then the merged report in
# $(BUILD)/coverage, which fails on a run that left no record, below the
# line or branch target and on a cover point never hit that is listed
# neither as unreachable nor as a known miss
COVERAGE_JOBS ?= 4
COVERAGE_SUITES ?= $(TEST_SUITES)
COVERAGE_TARGET = 90
COVERAGE_RUNS = $(BUILD)/coverage/runs
COVERAGE_CMD = $(PYTHON) tools/coverage.py --runs $(COVERAGE_RUNS) --out $(BUILD)/coverage \
	--exclude dv/coverage/exclude.txt --target $(COVERAGE_TARGET) --suites "$(COVERAGE_SUITES)" \
	--unreachable dv/coverage/unreachable.txt --known-misses dv/coverage/known_misses.txt \
	--checkers dv/checkers

# Synthesis lint of the whole design: no latch (the clock gate wrapper is
# a black box, because its latch is intended), no combinational loop, no
# undriven or multiply driven net
ELAB_CMD = gatesyn lint --top als_top --rules chip --no-latches \
	--blackbox als_clk_gate -F rtl/als.f

# Synthesis of each design unit alone at the slow corner; reports and the
# summary go to $(BUILD)/synth
SYNTH_UNITS ?=
SYNTH_CMD = bash tools/synth.sh $(BUILD)/synth $(SYNTH_UNITS)

# Layout of each unit under the stock flow on laypnr, the check of its
# reports and the eqcheck proof of the routed netlist, in $(BUILD)/pnr;
# then the gate-level run of the whole top's netlist on Poppy
PNR_UNITS ?=
PNR_CMD = bash tools/pnr.sh $(BUILD)/pnr $(PNR_UNITS)

# PNR_GATE=no leaves the gate-level run out, for make pnr calls that
# share the units between them; the run says so
PNR_GATE ?= yes
ifeq ($(PNR_GATE),no)
GATE_CMD = echo "gate-level run left out (PNR_GATE=no)"
else
GATE_CMD = bash tools/gate.sh $(BUILD)/pnr/gate
endif
