# Alshain-TTS

Alshain-TTS is a ten-port time-triggered Ethernet switch IP in Verilog-2005:
eight 1 Gb/s GMII ports, two 10 Gb/s XGMII uplinks, a 64-bit AXI4-Stream
host port and an AXI4-Lite register block, built around one 128 KiB
single-port frame buffer in a 360 MHz core clock, for the ASAP7 PDK.

```
 GMII 0-7, XGMII 8-9                                      GMII 0-7, XGMII 8-9
   │ receive MACs, port time                 transmit MACs, launch gate ▲
   ▼ async FIFOs                                          async FIFOs │
 ingress ×10 ──┐                                          ┌── egress (11 ports)
 host ingress ─┤◄─ lookup engine (hash, flows, policer)   │   class order, guard band
 (AXI4-Stream) │                                          │      ▲
               ▼                                          │      │ launch requests
     buffer manager: 2,048 × 64-byte cells, ─────────────►┘      │
     calendar arbiter, free list, quotas          schedule engine, time base
               │ commit requests                          │ dispatch/release events
               ▼                                          ▼
     commit stage and redundancy filter ────────► queue manager (44 queues)
               │ PCFs (good commits)                      ▲ steps, loads, rate
               ▼                                          │ PCF dispatch window
     synchronization unit: filter, permanence slots, ─────┘
     relay queue, median, state machine ──► PCFs out through the host ingress
               │
 AXI4-Lite ── register block: configuration, tables, counters, error log, irq
```

## Features

- XGMII uplinks at full line rate: frames start in lane 0 or lane 4 with
  a deficit idle count (gaps of 9 to 15 bytes, 12 on average), and every
  received gap of five bytes or more is taken.
- Store-and-forward switching with a shared buffer of 2,048 cells, one
  single-port 256-bit buffer word per core cycle, and a 40-slot calendar
  that carries every port at line rate.
- One shared lookup engine: a two-choice hashed table of 2,048 entries plus
  an eight-entry overflow CAM, 1,024 critical flows, TT receive windows and
  rate-constrained policing that judges every frame in its place in start
  order among the passed frames of its flow, whatever the order in which
  the ports complete their lookups.
- Time-triggered frames held per flow and launched at their schedule time
  by a launch gate in each port clock; a double-banked schedule of 2,048
  dispatch and 1,024 release entries that switches at a cluster-cycle
  boundary.
- Clone-and-race delivery with a per-flow redundancy filter (sequence
  windows with wraparound, duplicate and stale discard, two hold slots per
  flow, release to end systems inside a one-cycle jitter window).
- Per-class quotas and reserves, per-queue held-cell limits, and a host
  port that fills only its own queues when it stalls.
- Fault-tolerant clock synchronization for sixteen masters: a PCF filter
  with counted reject reasons, permanence slots, relays with the residence
  time in the transparent clock, a compression master with the
  fault-tolerant median, offset and rate correction of the switch's own
  clock, coldstart, integration and clique detection, and a switch that
  follows another compression master in a multi-hop network.
- Counters in RAM that take every event at line rate, an error log and an
  interrupt.

`doc/known_issues.rst` lists everything that is open.

## Measured results

| Target | Measured | Limit | Make target |
| --- | --- | --- | --- |
| TT launch error, every 1G port under 90% best-effort load | 5.16 ns (240 launches) | 8.0 ns (one port cycle) | `make test-top-targets` |
| TT launch error, every 10G port under 90% best-effort load | 2.56 ns (60 launches) | 6.4 ns (one port cycle) | `make test-top-targets` |
| Race clone start after the original's last byte, idle 1G / 10G port, TT frames ending together | 62.1 / 58.8 core cycles | 64 core cycles | `make test-top-targets` |
| Race clone start, 64-byte and 1,522-byte originals from a 1G and a 10G port, every other port and the host sending minimum frames, idle 1G / 10G port | 58.3 / 53.0 core cycles | 64 core cycles | `make test-top-targets` |
| Filter delivery exactly once and in order | 0 faults | 0 faults | `make test-top-targets` |
| Release delivery error | 0.37 port cycles | 1 port cycle | `make test-top-targets` |
| 10G port to 10G port at line rate, minimum and mixed frames | no drop, every gap 9 to 15 bytes with a running average of 12, egress within 4 frames of ingress (600 and 250 frames a direction; 2,000 with `ALS_XGMII_LONG=1`) | line rate | `make test-top-xgmii` |
| XGMII receive gaps | every terminate lane with both start lanes at the shortest gap of 5 bytes received on both 10G ports | every gap of 5 bytes or more | `make test-top-xgmii` |
| Synchronization unit flip-flops, sixteen masters, registers included | 2,994 | 3,000 | `make synth` |
| Synchronization precision, sixteen masters with drift up to 100 ppm (offset correction) | 2.38 ns | none in the requirements; the test bounds it at 19.0 ns (two port cycles plus twice the drift over one cycle) | `make test-top-sync` |
| Line and branch coverage, every unit and top-level test on Verilator from random initial state | 99.7% / 99.2% of Verilator's points (7,023 of 7,041 lines, 2,785 of 2,807 branches) | 90% / 90% | `make coverage` |
| Cover points of the test plan | 105 of 105 hit, none listed as unreachable or as a known miss | every point hit, or unreachable with its reason | `make coverage` |
| Formal proofs on reduced units | 37 of 37 tasks pass, four at a time: the median, state machine, frame table, filter window, hold-to-release path, commit latency under load, lookup answer, counter read, arbiter waits, splice queue bound, the allocator and the buffer manager's cell accounting proved for any length; queue order and no lost entry proved for any length with two queue types on named ports, and bounded at 11 cycles with all four types and free ports (known issues) | every task proved, or its bound reached and argued | `make formal` |
| Deliberate test bugs (mutants) | 35 rows: 32 killed, 1 proved equivalent, 2 waived with their reasons | every row killed or proved equivalent, at most two waived | `make mutants` |
| Whole top, synthesis, slow corner | 114,564 flip-flops, 229,653 um2; core -17.8 ps short of the tenth in the synchronization unit's correction sequencer, every port clock met (best: every clock met, the core by 19.9 ps, on commit 4c5efaa; known issues) | 2.778 ns core clock with a tenth in hand | `make synth SYNTH_UNITS=als_top` |
| Each unit alone, synthesis, slow corner | all nine units keep the tenth (least `als_sync`, 23.8 ps beyond it) | a tenth in hand | `make synth` |
| Clock-domain crossings, port blocks | every crossing within one period of the faster clock (one port period for the time samples); worst after layout 1,160.2 ps in hand (a port reset into a core-clock synchronizer) | met | `make synth`, `make pnr` |
| Each unit, layout at the WC and BC corners | every net routed, no router DRC violation, no negative setup, hold, recovery or removal slack, a minimum and a maximum delay on every port, every routed netlist proved equal to its RTL | the same | `make pnr` |
| Long random traffic, three seeds of 2.5 ms or more | all three passed on commit c8d9e45 (about 25, 25 and 28 min side by side) | pass | `make test-top-random-long` |

The simulation, coverage, cover point, mutant and formal figures above
come from one run of `.ci/run` on commit a1406ab in a clean clone with an
empty HOME (484 tests passed, 33 mutant runs passed, 37 proofs passed,
every step passed; a run on commit 08bd096 gave the same figures), and
the synthesis figures from `make synth` on commit c8d9e45, whose RTL
differs from a1406ab's in one comment only. Later commits change
documents only.

Every unit was laid out alone by `make pnr` on the RTL of commit
c8d9e45: `als_cls` on that commit, the other units on earlier commits
whose RTL of those units is the same. The synthesis page gives each unit's layout figures at both
corners (cells, setup, hold, recovery and removal slack, and the
equivalence proofs), with the commit each row was measured on.

No ECO or metal change was made to an earlier layout: every unit was laid
out anew, so the tree holds no ECO script or patch.

Launch errors are measured against a time origin read from the cluster
time register, to its 1 ns resolution. Every unit goes through layout
whole, at the full sizes of the design; the four units past 40,000 cells (`als_bufsys`,
`als_regs`, `als_fwd`, `als_timing`) took 2.6 to 4.8 minutes each in the
router on a loaded machine, so none was reduced or split. The layout reads copies of the RAM macros' LEF views in
which the M4 supply shapes are kept 0.1 um off the pins, because the
platform's views put every wire into a pin in DRC violation (synthesis
page, Layout). The test plan gives the formal proofs, their sizes and
depths, and every cover point with its hits. The known-issues list names
every figure that is missed.

## Use

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the whole design, and Verible's formatter, which must leave every RTL file unchanged |
| `make test` | every unit and top-level cocotb test on the simulator |
| `make elab` | synthesis lint: no latch, loop, undriven or multiply driven net |
| `make mutants` | deliberate test bugs from `dv/mutants/mutants.tsv`, each against its test |
| `make coverage` | every test again on Verilator from random initial state, with line and branch coverage against 90% and the test plan's cover points, report in `build/coverage` |
| `make formal` | the SymbiYosys proofs of `dv/formal/proofs.tsv` on reduced units; a failed, undecided or timed-out proof fails (needs Yosys and SymbiYosys) |
| `make synth` | synthesis of each unit and the whole top at the stated clocks, results in `build/synth` |
| `make pnr` | layout of every unit at both corners, equivalence of each routed netlist with its RTL, and the gate-level test of the whole top, results in `build/pnr` (needs OpenROAD-flow-scripts with the ASAP7 platform; the units' layouts took 18 minutes in two calls side by side, and the gate-level test 37 minutes, on a shared 8-core machine; not run in CI) |
| `make test-top-random-long` | the three random seeds in their long form, 22 to 27 minutes a seed (not in CI) |
| `make test-top-sync-long` | the synchronization cases that need many integration cycles (not in CI) |
| `make test-port-sweep-full` | every frame length through a 1G port (not in CI) |
| `make model` | the two protocol models (needs Debian's `rumur`; not run in CI) |

`make test SIM=verilator` runs the same tests in Verilator. CI runs
`.ci/run`, which installs the Python packages of `dv/requirements.txt` and
then runs `make lint`, `make elab`, `make mutants`, `make test`, `make
coverage` and `make formal` side by side as `make -j ci`. The steps share
one pool of jobs, one job a core, and each keeps its own log, exit status
and summary line in `build/ci`. The longest suites run as several make
targets of a few cases each (`dv/README.rst`), the longest first. On
commit bf75660, in a clean clone with an empty HOME on an otherwise idle
8-core machine, `.ci/run` took 2,236 s (37 min); on commit 9505c96 it
took 1,724 s (29 min) beside the gate-level run of `make pnr` and three
long random seeds, on commit 123d48b 1,348 s (22 min) alone, on commit
08bd096 2,033 s (34 min) beside the gate-level run and three long random
seeds, and on commit a1406ab 1,569 s (26 min) alone. The tools behind these
targets and their versions are in `tools/README.rst`.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | the design, one folder a unit, shared include files in `rtl/include`, file list `rtl/als.f` |
| `sw/include/als_regs.h` | the register header |
| `dv/` | reference model, top-level testbench, unit tests, bound checkers and cover points, formal harnesses, mutants |
| `doc/` | specification (`interface.rst`), microarchitecture, design review, test plan, known issues |
| `model/` | protocol models |
| `syn/` | timing constraints and the layout settings of each unit kind |
| `tools/` | the scripts that name the team's tools |
