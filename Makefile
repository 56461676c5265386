# Alshain-TTS: lint, tests, coverage, mutants, proofs, synthesis, layout and protocol models
PYTHON ?= python3
BUILD ?= build
SEED ?= 1
FORMAL_JOBS ?= 4

include tools/tools.mk
include dv/suites.mk

.PHONY: $(TEST_SUITES) test-port-sweep-full test-top-random-long test-top-sync-long coverage all lint lint-verilator lint-slang lint-format test elab synth pnr model mutants clean

all: lint test elab

lint: lint-verilator lint-slang lint-format

lint-verilator:
	verilator --lint-only -Wall -Irtl/include --top-module als_top rtl/lint.vlt rtl/timing/lint.vlt -F rtl/als.f

lint-slang:
	slang --top als_top -I rtl/include -F rtl/als.f --quiet

# Fails on any RTL file that the formatter would change
lint-format:
	@command -v verible-verilog-format > /dev/null || { echo "verible-verilog-format is not installed"; exit 1; }
	@status=0; for f in $$(find rtl -name '*.v' -o -name '*.vh' | sort); do \
	  verible-verilog-format --verify $$f > /dev/null 2>&1 || { echo "not formatted: $$f"; status=1; }; \
	done; exit $$status

elab:
	$(ELAB_CMD)

synth:
	$(SYNTH_CMD)

# Layout and equivalence of every unit, then the gate-level run; both
# run before the target fails
pnr:
	$(PNR_CMD); status=$$?; $(GATE_CMD) && exit $$status

test: $(TEST_JOBS)

model:
	bash model/run.sh

# Runs go on after a failure, so the report counts every suite that ran.
# An empty COVERAGE_JOBS takes the job slots of the calling make -j.
coverage:
	rm -rf $(BUILD)/coverage
	-$(MAKE) -k -O $(if $(COVERAGE_JOBS),-j$(COVERAGE_JOBS)) $(VERILATOR_FIRST) $(TEST_JOBS) \
	  SIM=verilator COVERAGE=1 BUILD=$(COVERAGE_RUNS) VERILATOR_MODELS=$(VERILATOR_MODELS)
	$(COVERAGE_CMD)

mutants:
	$(PYTHON) dv/mutants/run_mutants.py --build $(BUILD)/mutants

# Proofs of dv/formal/proofs.tsv; a failed, undecided or timed-out proof fails
.PHONY: formal
formal:
	$(PYTHON) dv/formal/run_formal.py --build $(BUILD)/formal --jobs $(FORMAL_JOBS)

# Every step of CI side by side in one pool of jobs (make -j ci), the
# simulator runs, the Verilator builds and runs, the mutants and the
# proofs alike. Each step keeps its own log and exit status in $(BUILD)/ci.
CI_STEPS = coverage test formal mutants lint elab
CI_FLAGS_test = -k -O
CI_FLAGS_coverage = COVERAGE_JOBS=
CI_FLAGS_lint = -O
.PHONY: ci $(addprefix ci-,$(CI_STEPS))
ci: $(addprefix ci-,$(CI_STEPS))

$(addprefix ci-,$(CI_STEPS)): ci-%:
	@mkdir -p $(BUILD)/ci
	+@$(MAKE) --no-print-directory $(CI_FLAGS_$*) $* > $(BUILD)/ci/$*.log 2>&1; \
	  status=$$?; echo $$status > $(BUILD)/ci/$*.status; exit $$status

clean:
	rm -rf $(BUILD)
