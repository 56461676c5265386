# Test suites run by make test; each runs one cocotb module through
# tools/simrun.py and fails on any failure or when no test ran.
# RTL points at the design, so the mutant runner can test a copy.
RTL ?= rtl
TESTCASE ?=
CASE_ARG = $(if $(TESTCASE),--testcase $(TESTCASE))
RUN = $(SIMRUN) --sim $(SIM) --seed $(SEED) --incdir $(RTL)/include $(CASE_ARG)

TEST_SUITES :=

TEST_SUITES += test-cls
test-cls:
	$(RUN) --top als_cls --module test_cls --pythonpath dv/unit/cls \
	  -f $(RTL)/cls/cls.f --source dv/checkers/als_cls_checker.sv \
	  --build $(BUILD)/$(SIM)/cls
