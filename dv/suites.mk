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

TIMING_CHECKERS = $(foreach c,tbase sched egress timing,--source dv/checkers/als_$(c)_checker.sv)

TEST_SUITES += test-sched
test-sched:
	$(RUN) --top als_timing --module test_sched --pythonpath dv/unit/sched \
	  -f $(RTL)/timing/timing.f $(TIMING_CHECKERS) --build $(BUILD)/$(SIM)/sched

TEST_SUITES += test-egress
test-egress:
	$(RUN) --top als_timing --module test_egress --pythonpath dv/unit/sched \
	  --pythonpath dv/unit/egress -f $(RTL)/timing/timing.f $(TIMING_CHECKERS) \
	  --build $(BUILD)/$(SIM)/egress

PORT_CHECKERS = $(foreach c,afifo mac_rx mac_tx port_time,--source dv/checkers/als_$(c)_checker.sv)

TEST_SUITES += test-port
test-port:
	$(RUN) --top tb_port --module test_port --pythonpath dv/unit/port \
	  -f $(RTL)/port/port.f $(PORT_CHECKERS) --source dv/unit/port/tb_port.sv \
	  --build $(BUILD)/$(SIM)/port

TEST_SUITES += test-bm
test-bm:
	$(RUN) --top als_bm --module test_bm --pythonpath dv/unit/bm \
	  -f $(RTL)/bufsys/bufsys.f --source dv/checkers/als_bm_checker.sv \
	  --build $(BUILD)/$(SIM)/bm

TEST_SUITES += test-ingress
test-ingress:
	$(RUN) --top als_bufsys --module test_ingress --pythonpath dv/unit/ingress \
	  -f $(RTL)/bufsys/bufsys.f --source dv/checkers/als_bm_checker.sv \
	  --source dv/checkers/als_ingress_checker.sv --build $(BUILD)/$(SIM)/ingress

TEST_SUITES += test-regs
test-regs:
	$(RUN) --top als_regs --module test_regs --pythonpath dv/unit/regs \
	  -f $(RTL)/regs/regs.f --source dv/checkers/als_regs_checker.sv \
	  --build $(BUILD)/$(SIM)/regs

TEST_SUITES += test-host
test-host:
	$(RUN) --top als_host --module test_host --pythonpath dv/unit/regs \
	  -f $(RTL)/regs/regs.f --source dv/checkers/als_host_checker.sv \
	  --build $(BUILD)/$(SIM)/host
