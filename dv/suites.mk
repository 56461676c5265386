# Test suites run by make test; each runs one cocotb module through
# tools/simrun.py and fails on any failure or when no test ran.
# RTL points at the design, so the mutant runner can test a copy.
RTL ?= rtl
TESTCASE ?=
CASE_ARG = $(if $(TESTCASE),--testcase '$(TESTCASE)')
RUN = $(SIMRUN) --sim $(SIM) --seed $(SEED) --incdir $(RTL)/include --incdir dv/checkers \
  $(CASE_ARG) $(PART_ARGS)

TEST_SUITES :=

# A long suite also runs as parts, each a make target of its own, so that
# make -j spreads its cases over the machine. A numbered part lists its
# cases, and each one listed must run. The part .rest runs every case that
# no numbered part lists, so a new test lands there and is never left out.
# $(call split,SUITE,NUMBERS) after the lists SUITE.NUMBER
define split
$(1).parts := $(foreach n,$(2),$(1).$(n)) $(1).rest
$(foreach n,$(2),$(1).$(n)): private PART_ARGS = $$(foreach c,$$($$@),--case $$(c))
$(1).rest: private PART_ARGS = $(foreach n,$(2),$(foreach c,$($(1).$(n)),--except-case $(c)))
$(foreach n,$(2),$(1).$(n)) $(1).rest: private PART = $$(suffix $$@)
.PHONY: $(foreach n,$(2),$(1).$(n)) $(1).rest
endef

TEST_SUITES += test-cls
test-cls:
	$(RUN) --top als_cls --module test_cls --pythonpath dv/unit/cls \
	  -f $(RTL)/cls/cls.f --source dv/checkers/als_cls_checker.sv \
	  --source dv/checkers/als_cls_cover.sv --build $(BUILD)/$(SIM)/cls

TIMING_CHECKERS = $(foreach c,tbase sched egress timing,--source dv/checkers/als_$(c)_checker.sv) \
  --source dv/checkers/als_sched_cover.sv --source dv/checkers/als_egress_port_cover.sv \
  --source dv/checkers/als_egress_port_checker.sv

TEST_SUITES += test-sched
test-sched:
	$(RUN) --top als_timing --module test_sched --pythonpath dv/unit/sched \
	  -f $(RTL)/timing/timing.f $(TIMING_CHECKERS) --build $(BUILD)/$(SIM)/sched

TEST_SUITES += test-egress
test-egress:
	$(RUN) --top als_timing --module test_egress --pythonpath dv/unit/sched \
	  --pythonpath dv/unit/egress -f $(RTL)/timing/timing.f $(TIMING_CHECKERS) \
	  --build $(BUILD)/$(SIM)/egress

TEST_SUITES += test-sched-cases
test-sched-cases:
	$(RUN) --top als_timing --module test_sched_cases --pythonpath dv/unit/sched \
	  -f $(RTL)/timing/timing.f $(TIMING_CHECKERS) --build $(BUILD)/$(SIM)/sched_cases

TEST_SUITES += test-egress-cases
test-egress-cases.1 = test_guard_charge_10g
$(eval $(call split,test-egress-cases,1))
test-egress-cases $(test-egress-cases.parts):
	$(RUN) --top als_timing --module test_egress_cases --pythonpath dv/unit/sched \
	  --pythonpath dv/unit/egress -f $(RTL)/timing/timing.f $(TIMING_CHECKERS) \
	  --build $(BUILD)/$(SIM)/egress_cases$(PART)

PORT_CHECKERS = $(foreach c,afifo mac_rx mac_tx port_time port_core,--source dv/checkers/als_$(c)_checker.sv) \
  --source dv/checkers/als_port_1g_cover.sv --source dv/checkers/als_port_10g_cover.sv \
  --source dv/checkers/als_port_cover.sv

TEST_SUITES += test-port
test-port.1 = test_launch test_port_time test_reset_tx test_reset_rx test_rx_reset_window
$(eval $(call split,test-port,1))
test-port $(test-port.parts):
	$(RUN) --top tb_port --module test_port --pythonpath dv/unit/port \
	  -f $(RTL)/port/port.f $(PORT_CHECKERS) --source dv/unit/port/tb_port.sv \
	  --build $(BUILD)/$(SIM)/port$(PART)

TEST_SUITES += test-bm
test-bm:
	$(RUN) --top als_bm --module test_bm --pythonpath dv/unit/bm \
	  -f $(RTL)/bufsys/bufsys.f --source dv/checkers/als_bm_checker.sv \
	  --source dv/checkers/als_bm_alloc_cover.sv --build $(BUILD)/$(SIM)/bm

TEST_SUITES += test-ingress
test-ingress:
	$(RUN) --top als_bufsys --module test_ingress --pythonpath dv/unit/ingress \
	  -f $(RTL)/bufsys/bufsys.f --source dv/checkers/als_bm_checker.sv \
	  --source dv/checkers/als_ingress_checker.sv --source dv/checkers/als_bm_alloc_cover.sv \
	  --source dv/checkers/als_ingress_receive_cover.sv --build $(BUILD)/$(SIM)/ingress

TEST_SUITES += test-regs
test-regs:
	$(RUN) --top als_regs --module test_regs --pythonpath dv/unit/regs \
	  -f $(RTL)/regs/regs.f --source dv/checkers/als_regs_checker.sv \
	  --source dv/checkers/als_regs_cover.sv --build $(BUILD)/$(SIM)/regs

TEST_SUITES += test-host
test-host:
	$(RUN) --top als_host --module test_host --pythonpath dv/unit/regs \
	  -f $(RTL)/regs/regs.f --source dv/checkers/als_host_checker.sv \
	  --source dv/checkers/als_host_cover.sv --build $(BUILD)/$(SIM)/host

TEST_SUITES += test-ram
test-ram:
	$(PYTHON) dv/unit/ram/run_ram.py --build $(BUILD)/$(SIM)/ram --seed $(SEED) \
	  $(if $(filter verilator,$(SIM)),--sim verilator)

TEST_SUITES += test-sync-median
test-sync-median:
	$(RUN) --top als_sync_median --module test_sync_median --pythonpath dv/unit/sync \
	  --source $(RTL)/sync/als_sync_median.v --build $(BUILD)/$(SIM)/sync_median

SYNC_CTRL_SOURCES = $(foreach m,median fsm corr point deviation events judge sequencer ctrl,--source $(RTL)/sync/als_sync_$(m).v)

TEST_SUITES += test-sync-ctrl
test-sync-ctrl.1 = out_of_schedule_and_clique integrate_and_compress client_follows_compressed \
  random_windows_against_reference rate_follows_the_steps
$(eval $(call split,test-sync-ctrl,1))
test-sync-ctrl $(test-sync-ctrl.parts):
	$(RUN) --top als_sync_ctrl --module test_sync_ctrl --pythonpath dv/unit/sync \
	  $(SYNC_CTRL_SOURCES) --source dv/checkers/als_sync_ctrl_checker.sv \
	  --source dv/checkers/als_sync_fsm_cover.sv --build $(BUILD)/$(SIM)/sync_ctrl$(PART)

TEST_SUITES += test-sync-frame
test-sync-frame:
	$(RUN) --top als_sync --module test_sync_frame --pythonpath dv/unit/sync \
	  -f $(RTL)/sync/sync.f --source dv/checkers/als_sync_checker.sv \
	  --source dv/checkers/als_sync_fsm_cover.sv --source dv/checkers/als_sync_cover.sv \
	  --build $(BUILD)/$(SIM)/sync_frame


# Top-level suites: the whole switch against the reference model, with
# every bound checker. The tests touch only the top's pins, so the
# Verilator model makes only those visible, and every top-level suite
# shares that one model.
ALL_CHECKERS = $(foreach c,$(sort $(wildcard dv/checkers/*.sv)),--source $(c))
TOP_RUN = $(RUN) --top als_top --visible top --pythonpath dv/tests --pythonpath dv \
  --pythonpath dv/tb -f $(RTL)/als.f $(ALL_CHECKERS)

TEST_SUITES += test-top-basic
test-top-basic:
	$(TOP_RUN) --module test_top_basic --build $(BUILD)/$(SIM)/top_basic

TEST_SUITES += test-top-tt
test-top-tt:
	$(TOP_RUN) --module test_top_tt --build $(BUILD)/$(SIM)/top_tt

# A test listed in TOP_TIMEBASE_KNOWN_FAIL is a known failure
# (doc/known_issues.rst).
TOP_TIMEBASE_KNOWN_FAIL ?=
TEST_SUITES += test-top-timebase
test-top-timebase:
	$(TOP_RUN) --module test_top_timebase --build $(BUILD)/$(SIM)/top_timebase \
	  $(foreach t,$(TOP_TIMEBASE_KNOWN_FAIL),--known-fail $(t))

TEST_SUITES += test-top-police
test-top-police:
	$(TOP_RUN) --module test_top_police --build $(BUILD)/$(SIM)/top_police

TEST_SUITES += test-top-targets
test-top-targets.1 = tt_launch_error_every_port
test-top-targets.2 = race_clone_latency tt_launch_error_under_load
$(eval $(call split,test-top-targets,1 2))
test-top-targets $(test-top-targets.parts):
	$(TOP_RUN) --module test_top_targets --build $(BUILD)/$(SIM)/top_targets$(PART)

TEST_SUITES += test-top-corner
test-top-corner.1 = bank_switch_with_dispatches_pending egress_takes_classes_in_order
$(eval $(call split,test-top-corner,1))
test-top-corner $(test-top-corner.parts):
	$(TOP_RUN) --module test_top_corner --build $(BUILD)/$(SIM)/top_corner$(PART)

TEST_SUITES += test-top-review
test-top-review:
	$(TOP_RUN) --module test_top_review --build $(BUILD)/$(SIM)/top_review

TEST_SUITES += test-top-errors
test-top-errors:
	$(TOP_RUN) --module test_top_errors --build $(BUILD)/$(SIM)/top_errors

TEST_SUITES += test-top-reset
test-top-reset:
	$(TOP_RUN) --module test_top_reset --build $(BUILD)/$(SIM)/top_reset

TEST_SUITES += test-top-port-reset
test-top-port-reset:
	$(TOP_RUN) --module test_top_port_reset --build $(BUILD)/$(SIM)/top_port_reset


FWD_CHECKERS = $(foreach c,rfilt qm fwd,--source dv/checkers/als_$(c)_checker.sv) \
  --source dv/checkers/als_rfilt_cover.sv

TEST_SUITES += test-fwd
test-fwd:
	$(RUN) --top tb_fwd --module test_fwd --pythonpath dv/unit/fwd \
	  -f $(RTL)/fwd/fwd.f --source dv/unit/fwd/tb_fwd.sv $(FWD_CHECKERS) \
	  --build $(BUILD)/$(SIM)/fwd

TEST_SUITES += test-top-regs
test-top-regs:
	$(TOP_RUN) --module test_top_regs --build $(BUILD)/$(SIM)/top_regs

TEST_SUITES += test-port-tx10g
test-port-tx10g:
	$(RUN) --top tb_port --module test_port_tx10g --pythonpath dv/unit/port \
	  -f $(RTL)/port/port.f $(PORT_CHECKERS) --source dv/unit/port/tb_port.sv \
	  --build $(BUILD)/$(SIM)/port_tx10g

TEST_SUITES += test-port-rx10g
test-port-rx10g:
	$(RUN) --top tb_port --module test_port_rx10g --pythonpath dv/unit/port \
	  -f $(RTL)/port/port.f $(PORT_CHECKERS) --source dv/unit/port/tb_port.sv \
	  --build $(BUILD)/$(SIM)/port_rx10g

TEST_SUITES += test-port-sweep
test-port-sweep:
	$(RUN) --top tb_port --module test_port_sweep --pythonpath dv/unit/port \
	  -f $(RTL)/port/port.f $(PORT_CHECKERS) --source dv/unit/port/tb_port.sv \
	  --build $(BUILD)/$(SIM)/port_sweep

# Every length at 1G too; about ten minutes, so it is not part of make test
test-port-sweep-full:
	$(RUN) --top tb_port --module test_port_sweep --pythonpath dv/unit/port \
	  -f $(RTL)/port/port.f $(PORT_CHECKERS) --source dv/unit/port/tb_port.sv \
	  --env ALS_SWEEP_1G_STEP=1 --build $(BUILD)/$(SIM)/port_sweep_full

# Synchronization unit at the top level; the sync model's own tests run with
# pytest. A test listed in SYNC_KNOWN_FAIL is a known failure (doc/known_issues.rst).
SYNC_KNOWN_FAIL ?=
SYNC_RUN = $(TOP_RUN) $(foreach t,$(SYNC_KNOWN_FAIL),--known-fail $(t))

TEST_SUITES += test-sync-model
test-sync-model:
	$(PYTHON) -m pytest -q dv/model/test_sync_model.py

TEST_SUITES += test-top-sync
test-top-sync.1 = cliques_restart_and_reintegration rate_correction_follows_drifting_masters \
  acknowledge_without_corr_en_then_silence master_outside_window_early_and_late
test-top-sync.2 = coldstart_four_masters_then_tt core_and_port_reset_in_round \
  sixteen_masters_drift_precision integration_cycle_members_in_compressed_frame
test-top-sync.3 = tentative_two_counts_from_the_cycle_after_the_acknowledge \
  tentative_four_counts_from_the_cycle_after_the_acknowledge \
  tentative_one_keeps_the_acknowledge_cycle
$(eval $(call split,test-top-sync,1 2 3))
test-top-sync $(test-top-sync.parts):
	$(SYNC_RUN) --module test_top_sync --build $(BUILD)/$(SIM)/top_sync$(PART)

TWO_SWITCH_RUN = $(RUN) --top tb_two_switch --visible top --pythonpath dv/tests \
  --pythonpath dv --pythonpath dv/tb -f $(RTL)/als.f $(ALL_CHECKERS) \
  --source dv/tb/tb_two_switch.sv \
  $(foreach t,$(SYNC_KNOWN_FAIL),--known-fail $(t))

TEST_SUITES += test-top-sync-two
test-top-sync-two.1 = relay_and_compressed_frame_under_host_frames
test-top-sync-two.2 = coldstart_across_two_switches lost_clone_is_regenerated
$(eval $(call split,test-top-sync-two,1 2))
test-top-sync-two $(test-top-sync-two.parts):
	$(TWO_SWITCH_RUN) --module test_top_sync_two --build $(BUILD)/$(SIM)/top_sync_two$(PART)

# Longer form, not part of make test: the protocol cases that need many
# integration cycles, the drift run over 60 cycles and the rate correction
# over 12 cycles of 100 us, where the drift outweighs the masters' reading error
test-top-sync-long:
	$(SYNC_RUN) --module test_top_sync_long --build $(BUILD)/$(SIM)/top_sync_long
	$(SYNC_RUN) --module test_top_sync --testcase sixteen_masters_drift_precision \
	  --env ALS_SYNC_CYCLES=60 --build $(BUILD)/$(SIM)/top_sync_drift
	$(SYNC_RUN) --module test_top_sync --testcase rate_correction_follows_drifting_masters \
	  --env ALS_SYNC_RATE_CYCLES=12 --env ALS_SYNC_RATE_ICYCLE=100000 \
	  --build $(BUILD)/$(SIM)/top_sync_rate

TEST_SUITES += test-top-random
test-top-random.1 = random_traffic_seed_303
test-top-random.2 = random_traffic_seed_101
$(eval $(call split,test-top-random,1 2))
test-top-random $(test-top-random.parts):
	$(TOP_RUN) --module test_top_random --build $(BUILD)/$(SIM)/top_random$(PART)

# 2.5 ms of traffic a seed, and on until every frame length has been
# sent (3.5 ms at most), in 20 to 45 minutes a seed on a shared machine.
# One target a seed, so make -j3 runs them side by side; not part of make
# test
RANDOM_SEEDS = 101 202 303
RANDOM_LONG_TARGETS = $(foreach s,$(RANDOM_SEEDS),test-top-random-long-$(s))
.PHONY: $(RANDOM_LONG_TARGETS)
test-top-random-long: $(RANDOM_LONG_TARGETS)
$(RANDOM_LONG_TARGETS): test-top-random-long-%:
	$(TOP_RUN) --module test_top_random --testcase random_traffic_seed_$* \
	  --env ALS_RANDOM_LONG=1 --build $(BUILD)/$(SIM)/top_random_long_$*

TEST_SUITES += test-top-reset-random
test-top-reset-random.1 = port_resets_under_random_traffic
$(eval $(call split,test-top-reset-random,1))
test-top-reset-random $(test-top-reset-random.parts):
	$(TOP_RUN) --module test_top_reset_random --build $(BUILD)/$(SIM)/top_reset_random$(PART)

TEST_SUITES += test-top-load
test-top-load:
	$(TOP_RUN) --module test_top_load --build $(BUILD)/$(SIM)/top_load

TEST_SUITES += test-top-reset-edges
test-top-reset-edges:
	$(TOP_RUN) --module test_top_reset_edges --build $(BUILD)/$(SIM)/top_reset_edges

TEST_SUITES += test-top-xgmii
test-top-xgmii:
	$(TOP_RUN) --module test_top_xgmii --build $(BUILD)/$(SIM)/top_xgmii

TEST_SUITES += test-top-tier-load
test-top-tier-load:
	$(TOP_RUN) --module test_top_tier_load --build $(BUILD)/$(SIM)/top_tier_load

# Directed cases for cover points that no other test reaches
TEST_SUITES += test-top-cover
test-top-cover:
	$(TOP_RUN) --module test_top_cover --build $(BUILD)/$(SIM)/top_cover

# make test and make coverage run the parts in place of their suites, the
# longest first (by their time on the simulator), so that no long run is
# left to start at the end
LONG_FIRST = test-top-sync.rest test-top-sync.1 test-top-sync.2 test-top-sync-two.1 test-top-sync.3 \
  test-top-reset-random.1 test-top-sync-two.2 test-top-random.1 test-egress-cases.1 \
  test-top-targets.2 test-sched test-sched-cases test-top-review test-top-targets.1 \
  test-top-tt test-top-reset-random.rest test-top-random.2 test-top-random.rest \
  test-egress-cases.rest test-top-targets.rest test-port-sweep test-top-xgmii \
  test-sync-ctrl.rest test-sync-ctrl.1 test-top-errors test-egress test-top-corner.rest \
  test-top-load test-port-tx10g test-top-corner.1 test-port.1 test-top-regs test-top-basic \
  test-top-sync-two.rest test-top-port-reset test-port.rest test-top-tier-load test-ram \
  test-regs test-ingress test-fwd
TEST_JOBS := $(foreach s,$(TEST_SUITES),$(or $($(s).parts),$(s)))
TEST_JOBS := $(filter $(TEST_JOBS),$(LONG_FIRST)) $(filter-out $(LONG_FIRST),$(TEST_JOBS))
COVERAGE_SUITES = $(TEST_JOBS)
.PHONY: test-jobs
test-jobs: $(TEST_JOBS)

# On Verilator the runs of one design share one model. Its own target
# builds it ahead of the runs, so that no run holds a job slot while it
# waits for another's build; the largest models come first.
VERILATOR_FIRST = verilator-model-top verilator-model-two-switch test-regs test-ingress \
  verilator-model-timing verilator-model-port verilator-model-sync-ctrl
.PHONY: verilator-model-top verilator-model-two-switch verilator-model-timing \
  verilator-model-port verilator-model-sync-ctrl
ifeq ($(SIM),verilator)
$(filter-out test-top-sync-two%,$(filter test-top-%,$(TEST_JOBS))): | verilator-model-top
$(filter test-top-sync-two%,$(TEST_JOBS)): | verilator-model-two-switch
$(filter test-sched% test-egress%,$(TEST_JOBS)): | verilator-model-timing
$(filter test-port%,$(TEST_JOBS)): | verilator-model-port
$(filter test-sync-ctrl%,$(TEST_JOBS)): | verilator-model-sync-ctrl
endif

verilator-model-top:
	$(TOP_RUN) --module test_top_basic --build-only --build $(BUILD)/$(SIM)/model_top

verilator-model-two-switch:
	$(TWO_SWITCH_RUN) --module test_top_sync_two --build-only --build $(BUILD)/$(SIM)/model_two_switch

verilator-model-timing:
	$(RUN) --top als_timing --module test_sched -f $(RTL)/timing/timing.f $(TIMING_CHECKERS) \
	  --build-only --build $(BUILD)/$(SIM)/model_timing

verilator-model-port:
	$(RUN) --top tb_port --module test_port -f $(RTL)/port/port.f $(PORT_CHECKERS) \
	  --source dv/unit/port/tb_port.sv --build-only --build $(BUILD)/$(SIM)/model_port

verilator-model-sync-ctrl:
	$(RUN) --top als_sync_ctrl --module test_sync_ctrl $(SYNC_CTRL_SOURCES) \
	  --source dv/checkers/als_sync_ctrl_checker.sv --source dv/checkers/als_sync_fsm_cover.sv \
	  --build-only --build $(BUILD)/$(SIM)/model_sync_ctrl

# Integration cycle grid of the time base after length changes, steps and
# loads. A test listed in TBASE_KNOWN_FAIL is a known failure
# (doc/known_issues.rst).
TBASE_KNOWN_FAIL ?=
TEST_SUITES += test-tbase
test-tbase:
	$(RUN) --top als_timing --module test_tbase --pythonpath dv/unit/sched \
	  -f $(RTL)/timing/timing.f $(TIMING_CHECKERS) --build $(BUILD)/$(SIM)/tbase \
	  $(foreach t,$(TBASE_KNOWN_FAIL),--known-fail $(t))
ifeq ($(SIM),verilator)
test-tbase: | verilator-model-timing
endif
