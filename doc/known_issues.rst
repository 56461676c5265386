Known issues
============

This list holds every test that fails, every target that is missed or not
yet measured, every feature not yet built and every weakness found so far.
A failing test named here still runs in ``make test`` and is reported as a
known failure (its make target passes ``--known-fail`` to the runner), but
it does not fail the target.

Failing tests
-------------

No test fails.

Features not built
------------------

.. list-table::
   :header-rows: 1

   * - Feature
     - Status
   * - SymbiYosys proofs of the progress bounds (commit answer under
       load, lookup in 10 cycles, counter read in 12 cycles, buffer
       request within its calendar bound)
     - Not written; these properties are checked by bound assertions in
       simulation only. ``make formal`` proves the commit latency only for
       a lone commit. A trial harness of the buffer arbiter in which every
       port asked freely, tier requests included, found port 8's write
       waiting 9 cycles; the buffer system page derives its 8-cycle bound
       from the ports' frame timing, which that harness did not model,
       and the trace was not followed further. The filter's window (at
       most once) is proved only to 13 cycles from reset, without
       resynchronization or the hold-to-release path. Of the proofs
       that ``make formal`` runs, queue order is bounded at 11 and 12
       cycles from reset and the allocator's free list at 26, and
       neither depth reaches the unit's longest sequence (the test plan
       lists what they leave out). The buffer manager's cell accounting
       is proved for the frame table and the allocator apart, each with
       its neighbours modelled in its harness, and not for ``als_bm``
       as a whole.
   * - Formal harness of the synchronization unit
     - Written for the median and the state machine only (``make
       formal``). The median is proved with the control side's take rule
       as an assumption, and the state machine with four rules on the
       events of the control side; both sets of rules are asserted in
       simulation only. The filter, permanence slots, relay queue and
       corrections have no proof.

Missed or unmeasured figures
----------------------------

.. list-table::
   :header-rows: 1

   * - Figure (make target)
     - Best result
     - Target
   * - Setup slack beyond a tenth of the period, ``als_timing`` alone
       (``make synth SYNTH_UNITS=als_timing``)
     - core -30.4 ps from ``cfg_icycle_len_q[2]`` to
       ``u_sched.lookahead_next[37]`` (36 cells), on commit 0cb7706. The
       path was not changed; the unit's synthesis built its sum again as a
       ripple chain after the time base's undo select was changed. The
       whole top (``make synth SYNTH_UNITS=als_top``) keeps the tenth on
       every clock on that commit, with 55.1 ps in the core clock. A split
       of the sum into kept halves met the unit alone (118.9 ps) but left
       the whole top 60.3 ps short in the synchronization unit, and was
       not kept.
     - zero or more

Weaknesses
----------

Ports and FIFOs:

- The frame-length sweep in ``make test`` sends every length from 64 to
  1,536 bytes through the 10G port in both directions, but at 1G every
  length only up to 200 bytes and every fifth length above.
  ``make test-port-sweep-full`` sends every length at 1G and is not run by
  CI.
- The asynchronous FIFO storage is a flop array inside ``als_afifo``, not
  behind a RAM wrapper, because there is no two-clock RAM wrapper.
- The 1G FIFOs were halved (receive 8, transmit 16 entries) on the
  argument that a 1G port moves beats ten times slower than a 10G port. No
  test measures the worst ingress or egress stall itself.
- When the core and a transmit domain are reset together, the wire goes
  idle without the error code; only a transmit reset alone ends the frame
  with it. The joint reset is the power-up reset, so ending the frame with
  the code would need a transmit flop without an asynchronous clear.
- No test reaches the late case of the receive reset rule (the
  synchronizer taking the release at edge 2), because every test releases
  the reset half a cycle before edge 1.
- The receive start delay of 21 cycles rests on the time base sampling
  every 32 core cycles at 360 MHz, which leaves one cycle in hand at 10G.
  With a slower core clock, frames just after the delay are dropped and
  counted instead of received.
- On XGMII, a frame that starts in lane 0 of the word right after the one
  that ended the frame before is dropped and counted RX_DROP, because the
  packer writes the earlier frame's end beat in that cycle. Such a start
  can leave a gap of five to eight bytes, which an Ethernet receiver is
  expected to take. A start in lane 4 of the end word is received,
  because the packer writes its header a cycle late.
- On XGMII, a frame whose start character follows the data of the frame
  before with no terminate or idle character between them is lost without
  a count. The start ends the frame before with a symbol error, and the
  MAC skips the new frame as the rest of the cut one. Found by reading,
  not tested.
- A frame that spans a receive reset shorter than itself is counted twice,
  RX_ABORT for the part the core had begun and RX_DROP for the rest;
  ``receive_reset_inside_a_frame`` checks RX_DROP exactly and RX_ABORT only
  within a range.
- The transmit MAC's reset goes through a synchronizer in its own clock,
  so a transmit MAC whose clock is stopped while its reset is asserted is
  not reset until the clock runs again.
- The transmit edits (copy kind, transparent clock) on a stored frame
  shorter than the edited field apply partly. Egress is not expected to
  send such a frame; not tested.
- The port time copy follows rate changes through its frequency loop, not
  from the published rate.
- In ``als_mac_tx_edit`` the header arm of the drop branch cannot be
  reached, because a drop needs either no current word or a lookahead on
  a word that is not the last; it was found by coverage and left in.
- Some branch arms of ``als_mac_rx_pack`` are not reached by any test: the
  1G instance's arms for an end with a push, an end with a start and a
  partial push cannot happen with one lane, and a FIFO flush in the cycle
  a frame ends is reachable but not tested.
- The receive FIFO-full unit tests measure the stalled FIFO's capacity
  from the design and accept the specified depth or one beat more, because
  the port page does not say whether the read register adds a beat.

Buffer system and lookup engine:

- A frame whose start waited three integration cycles or more in its
  receive FIFO is dropped and counted RX_DROP by the arrival cycle rule.
  Only the lookup engine's unit test (``test_arrival_oldest_start``) makes
  such a frame; no top-level test holds a frame that long.
- The 10G lookup wait of at most 8 cycles and the scrub bound (every flow
  within 73,728 cycles) rest on each port asking again no sooner than ten
  cycles after its grant. The lookup engine does not enforce this; its
  bound checker asserts it in every unit and top-level test, in simulation
  only.
- The race clone budget counts no lookup time. A minimum-size 10G
  original whose lookup ends after its last byte was not measured.
- Status registers FREE_CELLS and CLASS_CELLS show an operation one
  cycle after its answer.
- Short host frames whose EtherType announces a VLAN tag, the redundancy
  tag or a PCF make the key fields or the transparent-clock patch read past
  the frame's end; the specification has no rule for them.
- No top-level test cuts a 10G frame on the buffer arbiter of the start
  of this release, ``worst_buffer_load`` included.
  ``test_bm::test_arbiter_shares_under_top_tier`` gives the 10G ports no
  slot at all on that arbiter, and the checker property that keeps a 10G
  slot for its asking owner fires there. The cut once seen in random seed
  101 is held only on the arbiter before that one: there the transmit
  dry assertion fires on port 9 at 54.0 us, run once outside ``make
  test`` with that RTL and its tests.
- The FIFO margins on the buffer system page (three beats of a 1G receive
  FIFO, for example) are worked out by hand. The bound assertions check in
  every top-level test that no transmit FIFO runs dry inside a frame and
  no receive FIFO is full when a beat is due, and
  ``test_ingress::test_line_rate_receive_under_top_tier`` measures the
  receive side at line rate, but no test lines up the worst run of taken
  slots on a 1G port, and the transmit side is not measured at the unit
  level.
- A buffer write that carries a cell link waits while the free list's
  splice queue is nearly full (``link_block``). The calendar bounds leave
  this out, and how long it can last was not worked out.
- A top-tier buffer request with ``k`` others ahead of it can wait up to
  ``4k + 1`` cycles, where the earlier arbiter granted within ``k``,
  because a 10G slot whose owner asks is closed to the tier. The race
  clone figures of ``make test-top-targets`` did not change. A host
  request that owes a slot waits up to 34 cycles for its debt to end.
- The arbiter's debts take 132 flip-flops, and the buffer system keeps
  90.4 ps beyond the tenth of the period (``make synth
  SYNTH_UNITS=als_bufsys``), 26 ps less than before.
- The line-rate assertions are bound from the buffer manager's checker
  file, so the port unit tests, which starve and fill the FIFOs on
  purpose, do not run them, and the simulator warns in ``make test-bm``
  and ``make test-ingress`` that their targets are missing.
- The arbiter checker keeps its own copy of the debts from the grants it
  sees, written from the same rules as the RTL rather than from a model.
- The ``als_timing`` slack beyond the tenth depends on how the padded
  length compare is written (-56.0, -5.9 and +39.7 ps for three
  equivalent forms); the form in the RTL gives +39.7 ps.

Commit stage and queues:

- A refused copy still goes to CNT_LOST when its queue's count is at 255,
  which needs more than 210 overdue frames reported while one queue waits
  for the counter stream. No test drives overdue frames and refusals
  together at that rate.
- The commit stage's checker holds each queue's own QUEUE_FULL total to
  its refusals only until the first loss is reported on ``counter_event_lost``,
  because a loss names no queue. After that it checks the total, and an
  event that takes more than its queue holds.

- A dispatch to an end-system port without hold is dropped (counted
  QUEUE_FULL) while the port's race queue holds any entry and the flow has
  raced there since the queue was last seen empty, so other flows' entries
  also drop it.
- Races to an end-system port are held for 255 cycles after a launch
  request, and the bound assertion checks this only up to egress taking
  the request, not to the wire.
- The pool room is taken from the previous cycle's counts (safe, one
  cycle stale).

Time base, schedule and egress:

- With a nonzero rate adjustment, a change of TB_RATE takes effect two
  cycles after it, and a change of the adjustment three.
- The egress word FIFOs and TT request queues were not cut (see the
  synthesis page).
- Refusals of one source that come while an earlier refusal of that
  source waits to be reported are reported once.
- The table error "a list still reads that bank" is not tested.

Synchronization unit:

- A cycle start of a time line load beyond 2^48 ns (78 hours at L = 1 ms)
  is out of range; masters number their cycles from 0 at each coldstart.
- Error-log entries of the unit can still be lost in a burst (a relay loss
  that finds its queue full, a returned DUPLICATE, a third entry in one
  cycle); each is counted as SYNC_REJECT index 12 (LOG_LOST). The small
  counts of relay losses, returned duplicates and lost entries have five
  bits and saturate at 31, which the ports' frame rates keep far away but
  no proof bounds.
- A PCF handed back to its slot during a load is dropped and counted as
  DUPLICATE, without a log entry, when its sender had a second PCF
  accepted in those few cycles.
- PCFs in the control side's stages 0 to 2 when the unit returns to
  listening on a RESTART or a clique are dropped without a count; they
  count as looked at before the return.
- A frame of the integration cycle that becomes permanent between the end
  of the candidate's window and its close (24 core cycles or more later)
  is looked at while the switch still listens, so it is neither a member
  nor counted out of schedule.
- The relay lead is a constant of 712 ns, worked out for the 360 MHz core
  clock (256 cycles); a slower core clock would need a larger value.
- The synthesis of the whole top draws its cells anew whenever any unit
  changes, and its worst paths moved by tens of picoseconds between runs
  of the same session. The synchronization unit's path from
  ``u_fsm.state[2]`` to ``line_offset[26]`` missed the tenth by 22.7 ps
  in one run and was not among the five worst in the next, with no change
  to the unit. On commit 6a93234 every clock met, the core by 55.1 ps,
  and a change to the schedule engine alone then moved the core to
  -60.3 ps at three paths of the synchronization unit.
- ``als_sync_ctrl.v`` holds about 1,070 lines, past the house limit of
  about 600 lines of logic a file, and the synchronization unit keeps only
  6 of its 3,000 flip-flops in hand (``make synth``).
- The host bridge cuts a host frame that a unit frame has waited for
  during 224 cycles even when the host sent it without gaps, if the buffer
  grants the host ingress too few writes (fewer than one per five cycles
  over a 1,532-byte frame); the cut is counted RX_ABORT on port 10.
- The relay lead of 712 ns assumes that the host ingress takes the cut
  beat and the relay's header within 23 cycles; under a full buffer that
  is not proven, and such a relay reaches the buffer late and is rejected
  by AGE downstream. A relay also needs D - TC of more than 712 ns at each
  switch, so small values of D leave less room for relays across several
  hops.
- An acknowledge that comes during an open integration candidate in
  waiting for acknowledge is not checked against the own time line.
- An acknowledge of a neighbouring cycle number counts as another time
  line; the protocol model takes the larger group of one cycle.
- TBL_SYNC bit 72 of slot 16 is the frame side's own window check.
- The host gap rule counts only cycles in which the host stall and the
  unit's waiting frame overlap, so a unit frame that arrives in a long
  stall waits its own 65 cycles (or less, once it has waited 224 cycles in
  all). ``host_stall_while_unit_frame_waits`` measures 63 to 66 core
  cycles from the cut; its allowance of 16 cycles from the cut to the
  relay's start is the test's own, because the specification gives a
  figure only for the header beat (2 cycles while the ingress has room).
- SYNC_SENDER_PORTS and the slot keys are in flip-flops (585), because
  they are compared every cycle.
- At an integration cycle of 10 us the relays' transparent clocks at 1G
  are up to about 1.3 ns off, within the port resolution the
  specification allows, and that error outweighs the masters' drift. The
  offset correction then steps -0.52 ns a cycle where the model steps
  +0.51 ns, and the network's time runs about 100 ppm off the masters'
  median. ``rate_correction_follows_drifting_masters`` therefore compares
  the rate with the model only within 2 ns / L (200 ppm) in ``make test``;
  the 20 ppm comparison runs at L = 100 us in ``make test-top-sync-long``.
- ``relay_queue_full_losses_and_later_relays`` checks the sum of
  RELAY_LATE and RELAY_FULL exactly, but their split only within one,
  because which short-lived relay finds the queue full depends on the
  switch's latency from a frame's end to its relay, for which the
  specification gives no figure. The model's relay timing leaves out the
  switch's own frames.
- The model's latency from a frame's end to its relay (100 ns, and never
  before its 120 ns capture estimate) and its builder time per relay (12
  core cycles) are estimates, so RELAY_LATE decisions within about 50 ns
  of the relay lead can differ from the switch's.
  ``coldstart_four_masters_then_tt`` (D 1,900 ns) and
  ``sync_switch_timing_fault`` (transparent clock 0) keep about 90 ns from
  the lead for that reason.
- In ``relay_and_compressed_frame_under_host_frames`` the host frames take
  213 to 230 core cycles each, and no host frame was cut in the run, so
  the 224-cycle cut under host traffic at full rate is checked only by its
  bound (no frame of 224 cycles or less cut, every frame delivered or
  counted); ``host_stall_while_unit_frame_waits`` measures the cut itself
  with a gapped host frame. The test runs with D = 3,000 ns, which
  budgets the wait behind a host frame.
- The first close on a time line taken without CORR_EN counts no cycle.
  ``acknowledge_without_corr_en_then_silence`` checks it for an
  acknowledge on a compression master only, by the time the switch
  returns to listening; the coldstart and compressed-frame loads are
  checked in the model's own test only.
- ``coldstart_across_two_switches`` runs the model with 100 + 150 ns of
  relay latency a switch, because the model's default estimates put a
  relay across both switches past the permanence delay.
- The membership rule of the integration cycle's compressed frame is
  checked against the specification in ``make test-sync-ctrl``
  (``integration_cycle_membership``); no top-level test compares it with
  the model yet.

Register block and host:

- A counter write to a stream bank waits for a cycle in which that stream
  reports nothing, so it has no time-out under full load; reads are
  bounded to 12 cycles.
- The read copies of the counter banks cost 37 macros.
- Each counter code is counted only from the streams listed in the
  register block page; that list was checked against the other units by
  reading their RTL, not by a test.
- The pulse lane assumes at most one late launch, abort and receive drop
  per port per minimum frame; faster trains are counted in CNT_LOST.
- The PCF receive-time FIFO assumes every admitted host PCF copy reaches
  the host port, and a time must be pushed three cycles before its frame's
  header beat; checked by assertions in simulation only.

RAM wrappers:

- The macro control pins are assumed active high; the platform's views do
  not state polarity.
- Narrow two-port RAMs use 64-bit register-file macros, so most of their
  bits are unused. The wrapper registers are now the largest flip-flop
  group left in several units.

Layout:

- The layouts use copies of the RAM macros' LEF views in which the M4
  supply rectangles and blockage begin 0.1 um from the pin edge. With the
  platform's own views every wire into a macro pin is a DRC violation
  (347 in ``als_host``), so a layout with the platform's views does not
  pass ``make pnr``.
- The units are laid out alone, never the whole top. Paths between units
  are timed only through the port delays of each unit's constraints.
- ``als_bufsys`` needs a macro halo of 10 um instead of 2 um to route,
  because its 7,807 ports could not pass a register file column placed
  6.5 um from the die's edge.
- Hold repair adds 43,747 buffers to ``als_bufsys`` and up to 14,917 to
  each other unit with macros, mostly before macro pins, whose Liberty
  views give every input a hold time of 50 ps. The macros have one Liberty
  corner, used for both WC and BC.
- The equivalence proofs of the port blocks run without the checker's
  guard against glitches on clocks and resets, because the blocks have
  three clocks, so clock crossings are not part of their proof.
- The gate-level test is one test from one seed, with an integration cycle
  of 5,000 ns and the cell models without timing. It passed on a netlist
  of the working tree just after commit 23085ff and on that of commit
  3f59f7d, not on a later netlist.
- The router's DRC check is the only DRC; there is no DRC or LVS sign-off
  deck for ASAP7 beyond the flow's.

Verification:

- The model estimates the start times of frames other than TT, and does
  not slow down for host backpressure. Egress pick times and the commit
  latency are estimates, so guard decisions within a few ns of the limit
  can differ; in ``tt_launch_error_every_port`` 3 of about 60 went the
  other way on the 10G ports, which ran up to 2.9 us behind the design in
  mid-run and matched it at the end. Best-effort frames on an idle port
  start 30 to 70 ns before the model's estimate; the scoreboard logs the
  range per port and checks nothing on it.
- The egress page does not say whether the guard's wire time is rounded
  to whole ns; the model leaves it unrounded (under 1 ns a frame).
- Flow table writes, unlike hash table changes, take effect in the model
  at the time of the write, also for frames whose key bytes came earlier.
- The random tests time their fill and transmit-reset phases from the
  model's wire times and draw every choice from one random stream, so a
  change of the model's timing changes the traffic of a seed.
- In one run of ``core_reset_under_random_traffic`` the model left a frame
  queued for port 5 after the design had sent everything; the event that
  failed to wake the port was not traced, and the model's wake-up at the
  launch covers it.
- The simulator starts plain registers unknown rather than random; only
  Verilator runs start every register random.
- Coverage counts Verilator's line points and the branch points of if
  statements and conditional operators only. A continuous assignment
  without ``?:`` has no point, and no toggle, expression or FSM coverage
  is measured. The test plan's cover points are counted apart from
  these figures.
- ``make coverage`` lists the lines and branches it still misses in
  ``build/coverage/summary.txt``. Among them are state event queue arms
  of the synchronization unit that, by reading, two state events never
  reach together, and a charge to the pre-class in the buffer manager
  that no ingress asks for.
- Cover points are counted on Verilator only (``make coverage``). The
  simulator of ``make test`` compiles the cover checkers and counts
  nothing.
- The receive errors, the filter and admission drops, TT_MISS and the
  refused offset step are covered where their counter events enter the
  register block, so only top-level tests reach them. The register bench
  drives those events itself and does not take that checker.
- Several cover checkers read internal signals of their unit
  (``als_bm_alloc``, ``als_egress_port``, ``als_rfilt_judge``,
  ``als_ingress_receive``, ``als_regs``). A rename there stops the
  elaboration of every suite that takes the checker, which ``make test``
  shows at once, and the checker must follow it.
- The bank switch point counts events handed on by the schedule engine
  and not yet done over all ports, from the event handshake and
  ``event_done_valid``, not from the engine's own count per port.
- The long-frame PCF points use egress's projected end of the frame on
  the wire rather than the MAC's, and take every frame of 1,518 stored
  bytes or more.
- A guard point names the cause of a hold from the guard's third stage
  one cycle earlier. A frame held by both a protected launch and the PCF
  window counts for both, and a hit counts every cycle of a hold.
- Two cover points are never hit in ``make coverage`` and are listed as
  known misses in ``dv/coverage/known_misses.txt``: an RC frame held by
  the PCF dispatch window (``cover_guard_rc_meets_pcf_window``), which
  ``test_timely_block_window`` would reach with an RC frame queued alone,
  because the guard takes the race copy ahead of it; and a compression
  master's frame out of schedule at a switch that is not one
  (``cover_sync_window_compression_master``), which
  ``client_out_of_schedule`` reaches at ``als_sync_ctrl`` but the cover
  checker is bound to ``als_sync``, whose benches send no such frame.
- Near a cell limit the random test leaves the decision to the switch
  where the buffer manager's rule gives both answers within 30 core
  cycles of the model's estimate of a charge, or where a queue pop falls
  within 30 cycles after a commit. Such a refusal is checked only to be
  possible by the rule, not to be exact. In the long form this was 659 of
  4,862 frames and 3 of 8,432 queue copies of seed 303 and 210 frames of
  seed 101. The pre-class counts show on no signal, so a charge within 17
  cells of the shared limit is left to the switch as well.
- The buffer watch reads nets inside ``als_top`` and matches ingress
  events to frames by their order on a port, so only
  ``test_top_random`` uses it, whose frames are all told to the model.
  Every other test, and the copy of the model that ``settle`` runs ahead,
  still takes the model's own estimates of charge and free times (two
  port cycles in the MAC, 14 cycles from the 24th byte to the class
  charge where the buffer system page's worst case is 32, frames not yet
  reported at most 1,612 wire bytes), whose best-effort count drifted
  from CLASS_CELLS by up to 82 cells, enough to refuse a 199-byte frame
  that the switch stored with its count at 1,004 of 1,024 cells (seed
  101 of the long form, before the watch).
- The first mismatch that the known issues gave for seed 101 of the long
  form (a 702-byte frame from port 8 to an idle port 9 at 2,263,764 ns)
  came from traffic older than this release's and was not reproduced;
  no such frame is in the seed's traffic now.
- The short random form sends the length limits and about 160 other
  lengths a seed; every length is sent only by the long form. Seed 202
  holds a host frame back for only 4 cycles.
- A hash table write in the random traffic waits until no frame to its
  address is in flight; one that still finds such a frame after 50 us is
  skipped and counted as ``write_skipped`` in the log (none was skipped in
  the runs so far).
- The minimum counts that each random seed checks (multicast frames,
  short host frames, VIDs above 255, race copies to ports 8 and 9) count
  traffic sent, not faults caught; the probe's faults were not run again
  on the new mix.
- ``egress_takes_classes_in_order`` checks a waiting launch request
  ahead of PCFs that fail the guard, not a PCF that passes the guard going
  ahead of it; its launch phase keeps 300 ns from the guard limit because
  the model's pick times are estimates.
- ``irq_status_write_one_to_clear`` lets ``irq`` fall up to two clock
  edges after the write response; the specification gives no figure.
- Broken XGMII frame starts are checked by the port unit test only; the
  top-level broken preamble test drives GMII.
- In ``buffer_calendar_at_line_rate`` a 10G egress with minimum frames is
  slower than its 10G partner (70.4 against 67.2 ns a frame, because every
  frame starts in lane 0), so it builds a backlog of about 15 frames that
  drains afterwards. The host is driven at one minimum frame every 17.2
  core cycles; the specification gives no host frame rate, so none is
  checked.
- Run against the deliberate test bugs of the mutant table on the RTL and
  tests at the start of this release, the random and reset-random modules
  alone caught 21 of the 35 rows. Of the 14 that passed them, four are
  equivalent at the pins or waived, four lie in the synchronization unit,
  which the random traffic runs disabled, and six were never reached. The
  directed tests added since catch rows 6, 15 and 26 and two of the
  probe's own faults (class order, twelve-bit VLAN keys); row 8 (a
  compare in the buffer calendar) still passes
  ``buffer_calendar_at_line_rate``. In ``make mutants`` each row is still
  run against its own test.
- A known failure is marked per test name, so it hides any other failure
  inside that test.
- The real source port of held TT frames is not visible on any pin,
  because no frame is held for the host; it is checked in the commit
  stage's unit test only.
- The transmit reset tests bound TX_OK and TX_ABORT by the frames seen on
  the wire, because the model does not predict which frame a reset cuts.
- ``worst_buffer_load`` and ``worst_buffer_load_with_ten_g_races`` pass
  on the RTL as it stood at the start of this release as well, so they
  have not shown the 10G read-slot weakness of the buffer arbiter. Their
  host sends one 24-byte TT frame every 12.9 core cycles, so by count of
  frames the top tier is asked in about one cycle in six (one in three
  with the 10G races), not in every cycle, and the 1G slots are mostly
  idle for the repayment of a taken 10G read slot.
- ``refusal_storm`` fills its queues by holding every port in transmit
  reset, so no queue pops during the storm, and it reaches no storm of
  refusals together with overdue frames.
- ``xgmii_error_word_then_next_frame`` lets a frame that starts in lane 0
  right after a frame cut by error characters be either received or
  dropped and counted RX_DROP, because the interface page does not say
  which; it fails only on a frame lost without a count.
