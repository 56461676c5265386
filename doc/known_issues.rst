Known issues
============

This list holds every test that fails, every target that is missed or not
yet measured, every feature not yet built and every weakness found so far.
A failing test named here still runs in ``make test`` and is reported, but
does not fail the target.

Failing tests
-------------

No test fails on the design as it stands (last run of ``make test``).
On Verilator, the top-level tests with every bound checker stop 6 ns
into the run at the asynchronous FIFO checker (``wr_pointer_step``),
before the resets have taken hold, although every checker is armed only
after it has seen a reset. The cause is not found yet. The same modules
without the checkers passed on Verilator for ``test_top_basic``,
``test_top_tt``, ``test_top_corner`` and ``test_top_review``. ``make test``
runs the top-level suite on the simulator only.

Features not built
------------------

.. list-table::
   :header-rows: 1

   * - Feature
     - Status
   * - Synchronization unit (PCF filter, permanence buffers, compression
       master, synchronization state machine, PCF builder)
     - Not built. Its protocol is model-checked (``make model``). PCF
       fields are not yet passed on by the commit stage, the PCF dispatch
       window inputs of the egress are held low, and the 3,000 flip-flop
       target is not measured.
   * - SymbiYosys proofs (reference counts, queue order, at most once
       through the filter)
     - Not written. The same properties are checked by bound assertions
       in simulation only.
   * - Coverage target (90% of lines and branches)
     - Not in CI. One Verilator run of ``test_top_basic``, without the
       bound checkers, gave 66% of lines.
   * - Place and route, hold analysis, equivalence of netlists, synthesis
       of the whole top level
     - Not scripted. ``make synth`` synthesizes each unit alone.
   * - Two-hop test with two switch instances
     - The upstream switch is played by the reference model.

Missed or unmeasured figures
----------------------------

.. list-table::
   :header-rows: 1

   * - Figure
     - Best result
     - Target
   * - Core clock margin of ``als_timing`` and ``als_fwd`` (``make synth``)
     - +14 ps and +24 ps worst setup slack at the slow corner, from
       synthesis alone (no placement or routing)
     - 2.778 ns, no negative slack
   * - ``als_port_10g`` XGMII transmit clock (``make synth``)
     - +82 ps, a logic depth of 119 in the transmit editor
     - met, but with little margin
   * - CI run time
     - see the last CI run
     - ten minutes

Weaknesses
----------

Ports and FIFOs:

- The frame-length sweep in ``make test`` sends every length from 64 to
  1,536 bytes through the 10G port in both directions, but at 1G every
  length only up to 200 bytes and every fifth length above, because every
  length at 1G takes about ten minutes. ``make test-port-sweep-full``
  sends every length at 1G too. It passed once in this form (1,473 frames
  in each 1G direction, no failure) but is not run by CI.
- The asynchronous FIFO storage is a flop array inside ``als_afifo``
  (1,152 and 2,208 bits), not behind a RAM wrapper, because there is no
  two-clock RAM wrapper.
- The FIFO pointers are cleared only while both sides are in reset, so the
  design relies on every domain's reset being asserted at power-up.
- A frame cut by a transmit-domain reset goes idle without an error code
  and is not reported. A frame cut by a core reset is reported while the
  counter RAM is still being cleared, so it is never counted.
- Frames that a receive MAC drops whole (start of frame while its FIFO is
  full or flushing, or before the port time copy has its first sample)
  are not counted.
- The transmit MAC does not pad frames shorter than 60 bytes, and the 10G
  transmit MAC rounds the gap up to whole words.
- The port time copy ignores the broadcast rate and follows rate changes
  through its frequency loop only.

Buffer system:

- The ingress header registers keep resets they do not need, because the
  ingress unit test reads the lookup and commit buses of idle ports.
- The splice queue of the free list is not stress-tested at line rate.
- A lookup drop whose reason field is "none" is freed without a count.

Lookup engine:

- The policer scrub runs only in idle slots, so it stalls at 100% slot
  use.
- The arrival cycle assumes a frame is looked up within one integration
  cycle of its start.

Commit stage and queues:

- The pool room is taken from the previous cycle's counts (safe, one cycle
  stale).
- If an end-system race queue stays backed up for more than a period, a
  later TT launch can overtake an earlier raced frame. Not tested.
- Races to an end-system port are held for 255 cycles after a launch
  request to it, which assumes a launch follows its decision within that
  time.
- Held frames reach egress with source port 0, because the hold slot has
  no room for it.
- No assertion checks that a taken commit always finds room in its output
  queues.

Time base, schedule and egress:

- Offset steps must stay below a quarter of an integration cycle while TT
  dispatch is enabled, and correction requests must be at least two cycles
  apart. The hardware does not enforce either.
- The table error "a list still reads that bank" is not tested.

Register block:

- A counter read waits for a free cycle of its bank and has no time-out.
- If two lookup or commit streams report the same counter code in most
  cycles, events are lost and counted in ``CNT_LOST``.

RAM wrappers:

- The macro control pins are assumed active high; the platform's views do
  not state polarity.
- Narrow two-port RAMs use 64-bit register-file macros, so most of their
  bits are unused.

Verification:

- The model estimates the start times of frames other than TT, and does
  not slow down for host backpressure.
- Offset steps, the PCF dispatch window, late launches and the losses of
  transmit and core resets are not modelled; those tests check only that
  no frame comes out altered with a good FCS.
- The simulator starts plain registers unknown rather than random; only
  Verilator runs start every register random.
