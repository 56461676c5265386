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

- Store-and-forward switching with a shared buffer of 2,048 cells, one
  single-port 256-bit buffer word per core cycle, and a 40-slot calendar
  that carries every port at line rate.
- One shared lookup engine: a two-choice hashed table of 2,048 entries plus
  an eight-entry overflow CAM, 1,024 critical flows, TT receive windows and
  rate-constrained policing.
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
| TT launch error, every 1G port under 90% best-effort load | 4.71 ns (240 launches) | 8.0 ns (one port cycle) | `make test-top-targets` |
| TT launch error, every 10G port under 90% best-effort load | 3.16 ns (60 launches) | 6.4 ns (one port cycle) | `make test-top-targets` |
| Race clone start after the original's last byte, idle 1G / 10G port | 59.9 / 56.5 core cycles | 64 core cycles | `make test-top-targets` |
| Filter delivery exactly once and in order | 0 faults | 0 faults | `make test-top-targets` |
| Release delivery error | 0.28 port cycles | 1 port cycle | `make test-top-targets` |
| Synchronization unit flip-flops, sixteen masters, registers included | 2,958 | 3,000 | `make synth` |
| Synchronization precision, sixteen masters with drift up to 100 ppm (offset correction) | 2.64 ns | none in the requirements; the test bounds it at 19.0 ns (two port cycles plus twice the drift over one cycle) | `make test-top-sync` |
| Line and branch coverage, every unit and top-level test on Verilator from random initial state | 99.9% / 99.5% of Verilator's points | 90% / 90% | `make coverage` |
| Whole top, synthesis only, slow corner | 103,523 flip-flops, 215,890 um2; core 140 ps short of the tenth | 2.778 ns core clock with a tenth in hand | `make synth` |

Launch errors are measured against a time origin read from the cluster
time register, to its 1 ns resolution. The synthesis page gives every
unit's figures; the known-issues list names the units that keep less than
a tenth of the clock period in hand.

## Use

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the whole design |
| `make test` | every unit and top-level cocotb test on the simulator |
| `make elab` | synthesis lint: no latch, loop, undriven or multiply driven net |
| `make mutants` | deliberate test bugs from `dv/mutants/mutants.tsv`, each against its test |
| `make coverage` | every test again on Verilator from random initial state, with line and branch coverage against 90%, report in `build/coverage` |
| `make synth` | synthesis of each unit and the whole top at the stated clocks, results in `build/synth` |
| `make model` | the two protocol models (needs Debian's `rumur`; not run in CI) |

`make test SIM=verilator` runs the same tests in Verilator. CI runs
`.ci/run`, which installs the Python packages of `dv/requirements.txt` and
runs `make lint elab mutants test coverage`. The tools behind these
targets and their versions are in `tools/README.rst`.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | the design, one folder a unit, shared include files in `rtl/include`, file list `rtl/als.f` |
| `sw/include/als_regs.h` | the register header |
| `dv/` | reference model, top-level testbench, unit tests, bound checkers, mutants |
| `doc/` | specification (`interface.rst`), microarchitecture, design review, test plan, known issues |
| `model/` | protocol models |
| `syn/` | timing constraints |
| `tools/` | the scripts that name the team's tools |
