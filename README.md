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
- Counters in RAM that take every event at line rate, an error log and an
  interrupt.

The synchronization unit (PCF filter, permanence buffers, compression
master and synchronization state machine) is not built yet; its protocol
is model-checked. `doc/known_issues.rst` lists everything that is open.

## Measured results

| Target | Measured | Limit | Make target |
| --- | --- | --- | --- |
| TT launch error, 1G port under 90% best-effort load | 2.00 ns | 8.0 ns (one port cycle) | `make test-top-targets` |
| TT launch error, 10G port under 90% best-effort load | 2.65 ns | 6.4 ns (one port cycle) | `make test-top-targets` |
| Race clone start after the original's last byte | 59.2 core cycles | 64 core cycles | `make test-top-targets` |
| Filter delivery exactly once and in order | 0 faults | 0 faults | `make test-top-targets` |
| Release delivery error | 0.28 port cycles | 1 port cycle | `make test-top-targets` |
| Core clock, worst setup slack of any unit, slow corner, synthesis only | +14 ps (`als_timing`) | 2.778 ns, no negative slack | `make synth` |

Launch errors are measured against a time origin read from the cluster
time register, to its 1 ns resolution.

## Use

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the whole design |
| `make test` | every unit and top-level cocotb test on the simulator |
| `make elab` | synthesis lint: no latch, loop, undriven or multiply driven net |
| `make mutants` | deliberate test bugs from `dv/mutants/mutants.tsv`, each against its test |
| `make synth` | synthesis of each unit at the stated clocks, results in `build/synth` |
| `make model` | the two protocol models (needs Debian's `rumur`; not run in CI) |

`make test SIM=verilator` runs the same tests in Verilator. CI runs
`.ci/run`, which installs the Python packages of `dv/requirements.txt` and
runs `make lint elab mutants test`. The tools behind these targets and
their versions are in `tools/README.rst`.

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
