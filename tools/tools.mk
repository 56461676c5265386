# Tool commands for the Makefile. Everything that names the team's
# synthesis, simulation, layout and equivalence tools lives here.

SIMRUN := $(PYTHON) tools/simrun.py

# The team simulator runs make test; SIM=verilator runs the same tests
# in Verilator for coverage
SIM ?= poppy

# Synthesis lint of the whole design: no latch (the clock gate wrapper is
# a black box, because its latch is intended), no combinational loop, no
# undriven or multiply driven net
ELAB_CMD = gatesyn lint --top als_top --rules chip --no-latches \
	--blackbox als_clk_gate -F rtl/als.f

# Synthesis of each design unit alone at the slow corner; reports and the
# summary go to $(BUILD)/synth
SYNTH_UNITS ?=
SYNTH_CMD = bash tools/synth.sh $(BUILD)/synth $(SYNTH_UNITS)
