Known issues
============

This list holds every test that fails, every target that is missed or not
yet measured, every feature not yet built and every weakness found so far.
A failing test named here still runs in ``make test`` and is reported as a
known failure (its make target passes ``--known-fail`` to the runner), but
it does not fail the target.

Failing tests
-------------

No test fails. ``make test`` and the three seeds of the long random form
(``make test-top-random-long``, not in CI) pass on commit 9505c96; the
test plan gives the long seeds' figures and run times.

Features not built
------------------

.. list-table::
   :header-rows: 1

   * - Feature
     - Status
   * - SymbiYosys proofs for any length of the queue manager
     - Queue order, no lost entry and the invariants of the whole unit
       are proved for any length (``make formal``) with four pool
       entries and admissions of two queue types to two named ports:
       best effort with race or RC, the tracked queue on port 10, and
       PCF with RC or race, the tracked queue on port 0. Admissions of
       all four types at once, and ports chosen freely, are bounded at
       11 cycles from reset, which does not reach that configuration's
       longest sequence (eight commands to up to eleven ports take up to
       88 cycles of appends). Induction with the ports free had not
       finished after 8 minutes, nor with every queue type on the named
       ports after 9 minutes. The six quiet cycles after which no entry
       may be left without a head hold at the proofs' size only, so
       ``a_no_lost_entry`` of the checker waits 256 quiet cycles at full
       size, where two command FIFOs of eight commands to up to eleven
       ports take 176 cycles of appends at one a cycle. An append can
       stall behind a refill or an empty free-list supply, so the margin
       is a choice of the checker, not a proved bound.
       The cell accounting of ``als_bm`` as a whole and the
       allocator are proved for any length by k-induction, but with the
       arbiter's pick and the allocator's quota and reserve tests free,
       because the pre-class reserves of the eleven ports exceed four
       cells, so those decisions have no proof. Simulation repeats the
       place of each cell only through counts and the checker's cells in
       use, not by walking the free list.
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
   * - Setup slack beyond a tenth of the period, whole top (``make synth
       SYNTH_UNITS=als_top``)
     - core short of the tenth on commit c8d9e45, in a carry chain of
       adder cells in the synchronization unit's correction sequencer;
       every port clock met. The slack and the path are on the synthesis
       page (Results, Worst paths). Best: every clock met, the core by
       19.9 ps, on commit 4c5efaa. Cause: whole-top synthesis sizes the
       design to its own estimate of the layout, which meets the core
       clock on this RTL, and builds a sum as a carry chain of adder
       cells wherever that estimate finds time. Its timing report, with
       longer wires and no repair, finds the longest of those chains short
       of the tenth, and which chain that is moves between units whenever
       any RTL changes. Each unit alone keeps the tenth, and every unit
       meets both corners in layout (``make pnr``).
     - zero or more

Weaknesses
----------

Time base and arrival cycles:
- The frames sent across steps, loads and ICYCLE_LEN writes are best
  effort with TT disabled, so these tests see a wrong arrival cycle only
  when it drops a frame. A TT original's window check or a frame's bank
  would show a wrong cycle that stays within the three cycles the switch
  tells, and no test sends TT frames across a grid change.
- The top-level test of old frames makes them with a TB_RATE far from
  the core clock's period, not by a wait in a receive FIFO (see Buffer
  system and lookup engine). Whether the port time copies have settled to
  the raised rate after 4,000 core cycles is not checked, and the model
  does not follow the rate, so that test counts its frames itself.
- The model takes a frame's lookup at its key time, and the lookup may
  come up to 64 core cycles later, which is an estimate. The scoreboard
  fails a test whose frame would have another outcome on a grid that may
  be in force within that span.

Ports and FIFOs:
- The read side of each port FIFO copies every entry's end mark into its
  own clock on every edge and uses a copy only once the entry's write
  pointer has left the synchronizer. That the copy has settled by then
  rests on the crossing's maximum delay of one core period, which is
  shorter than a read period. It is argued and simulated, not proved, and
  a copy caught mid-change is masked rather than synchronized.
- The 10G receive MAC's CRC lane masks, now decoded from ``xgmii_rxc`` at
  the pins, were compared with the former form by a random simulation of
  400,000 cycles that made no frame with a good FCS, and by the port and
  top-level suites. An equivalence proof of the two forms did not finish
  in 15 minutes and was stopped.
- A frame lost in a transmit reset is counted from the difference of two
  counts, headers pushed on the core side and starts on the pins, taken
  when the flush ends. That the start count has settled by then rests on
  the FIFO handshake and is checked in simulation (``a_start_settled``),
  not proved, and metastability of its synchronizer is not modelled. The
  bound of 18 lost frames at 10G and 10 at 1G is asserted
  (``a_lost_bound``), not proved.
- A transmit reset whose flush overlaps a core reset reports no lost
  frames, as the core reset rule asks; no test makes the overlap. The 1G
  random reset trials never had a frame waiting behind the one on the
  wire, so only the targeted trials reach that case at 1G.
- Each port block synchronizes the core reset again after the top's
  synchronizer, so its core side leaves reset two ``clk`` edges after
  the core units. Nothing depends on it, and it costs two flops a port.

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
- On XGMII, a frame whose delimiter comes in the cycle in which the
  packer writes the late header of the frame before is dropped and
  counted RX_DROP, not received. The frame before then holds four bytes
  or fewer after its delimiter and itself started right after an end or
  inside a frame. The interface page allows the drop for any frame after
  one of four bytes or fewer.
- No port test drops three 10G frames in one receive cycle (a start in
  a late header's cycle, that header refused by a full FIFO, and a start
  given up), so the packer's count of owed drops is exercised up to two.
- The XGMII transmit checker learns from the MAC which starts came at the
  end of their gap, and checks the 15-byte and deficit bounds only for
  those. A MAC that wrongly treats a start as late and clears its count
  is caught only by the unit tests' comparison with the interface page's
  table (``make test-port-tx10g``).
- ``test_top_xgmii`` lets egress fall at most four minimum frames behind
  the ingress pace, a bound of the test's own, because the specification
  gives none. Its 2,000-frame form runs only with ``ALS_XGMII_LONG=1``;
  ``make test`` sends 600 minimum and 250 mixed frames a direction.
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

- No proof covers the policer's verdicts or its window (``cls_progress``
  proves the latency only, with the flow unit left free). The assertions
  of ``als_cls_police_checker`` check the summary RAM's one access a
  cycle, the window's fill from its head, the rank bounds of every entry
  and one neighbour on each side of a lookup judged against fresh state,
  not the verdicts, which the unit and top-level tests check against the
  models.
- The reference model polices on cluster time where the specification
  says local time, which is exact only while no step falls between two
  frames of one flow. It releases a passed frame from its window as soon
  as 31 are kept, never for its age, and does not drop a frame for a full
  window, and its estimate of a host frame's lookup time is the frame's
  start, so at the top level it never drops a frame for the 4,096 ns
  limit. The top-level tests keep away from those limits, and the lookup
  engine's unit model, which follows the slots, checks them.
- While the time base derives the cycle, it crosses no boundary of the
  old grid. A frame that starts after the old grid's next boundary and is
  looked up before the derived cycle lands gets the old cycle with an
  offset of a cycle length or more. This needs a step, load or length
  write with TT disabled that ends within 64 core cycles of a boundary. No
  test makes such a frame.
- The synchronization unit's coldstart and acknowledge take the local
  start of the current cycle from ``tb_grid_offset``, but no unit or
  top-level test grants either operation while a derivation runs, so that
  case is shown by reading only.

- A frame that is old for its arrival cycle is dropped and counted
  RX_DROP of its port. The lookup engine's ``test_arrival_oldest_start``
  judges such a frame old, the ingress's
  ``test_drop_without_reason_counted`` sends its RX_DROP event (ports 3
  and 8 and the host), the register block's ``test_rx_drop_from_ingress``
  counts that event on all eleven ports, and
  ``frames_older_than_three_cycles_are_dropped`` (``make
  test-top-timebase``) counts it at the pins on port 1. No test holds a
  network frame three integration cycles in its receive FIFO, or stalls a
  host frame that long before its 24th byte. From the pins the first needs
  an ingress without a spare cell for three integration cycles, which by
  the buffer system page's rules happens only after a reserve is raised
  while the buffer is full. Neither was tried.
- An RC frame is judged in its place in start order among all the passed
  frames of its flow, whatever the order of the lookups, with the one
  exception that the specification's policing rule states: a late frame
  that conforms in its place but would leave a passed later frame short
  of its gap is dropped, because that frame has been forwarded already
  (``rc_late_frame_that_would_shorten_the_next_gap_is_policed`` and the
  burst of 6 in ``rc_frame_overtaken_by_many_is_judged_in_place``, ``make
  test-top-police``). The state that the lookup engine keeps is finite,
  so a frame that may conform is dropped in three cases that the
  specification states, each checked by ``make test-cls``:

  * Its lookup comes 4,096 ns or more after its start
    (``test_policer_lookup_late``). A network frame is looked up within
    its 24 byte times plus the wait for the lookup engine, so this needs
    an ingress without a free cell, or a host that pauses for about 4 us
    before a frame's 24th byte. No bound is given or proved for the wait
    of a 1G port or the host (see below).
  * It started before a passed frame of its flow that has left the
    window of 32 (``test_policer_before_released``). The window keeps at
    least the 30 passed RC frames of all flows looked up last, so this
    needs more than 30 passed RC frames of all flows looked up between the
    frame's start and its lookup. At the engine's full rate of one lookup
    per slot of four cycles that takes about 340 ns, so a 1G frame whose
    wait for the engine adds some 30 ns or more to its lookup delay of
    about 310 ns can meet it under a load of minimum-size RC frames on
    every fast port, every one of which passes. No top-level test offers
    that load.
  * The window holds 32 entries and none can leave in the frame's slot
    (``test_policer_window_full``). Only a slot whose lookup started
    before the oldest entry, of the same flow, holds an entry back, so
    this too needs a frame overtaken by more than 30 passed RC frames.
- The receive window of a TT original is judged with the offset in force
  at its lookup, so a frame that starts within the lookup delay (up to
  about 310 ns on a 1G port, and without bound for a host frame that
  pauses before its 24th byte) before a correction point is judged on the
  new offset. The schedule rule keeps window edges further than the
  largest step from the correction point, which does not cover that
  delay, so the margin a window edge needs is the largest step plus the
  lookup delay of its port. No test puts a window edge there.
- The bank of a lookup is the old one when the switch cycle lies 1 to 256
  cycles after the arrival cycle. After a load that moves the cycle
  number back (a switch made on the switch's own time line before it
  integrates with its masters), or in the 256 cycles before the 32-bit
  cycle number wraps round to a past switch cycle (about every 4.9 hours
  at 4,096 ns), a frame can take the inactive bank. No test makes either.
- A host frame stamped in the few core cycles after a boundary, and looked
  up three cycles after its header beat, can be given the cycle before
  with an offset of a cycle length or more, because the lookup's time
  snapshot is as old as that delay. No test makes such a frame.
- A change of a flow's gap or burst by a flow write or a bank switch keeps
  the window entries and the flow summary made under the old values, so
  for a while after the change a frame is judged on both, and frames
  that conform to the new values can be dropped. The scrub clears a
  summary only 2^41 ns after its latest released frame.
- The reference model orders lookups across ports by the time the 24th
  key byte is driven (start plus 256 ns on a 1G port, 25.6 ns on a 10G
  port) and leaves out the ports' MAC, FIFO and arbitration delays, an
  estimate of 10 to 20 ns between a 1G and a 10G port. The police tests
  keep planned lookups of two ports at least 50 ns apart, so no test
  depends on the order of a near tie.
- The 10G lookup wait of at most 8 cycles and the scrub bound (every flow
  summary within 73,728 cycles) rest on each port asking again no sooner
  than ten cycles after its grant. The lookup engine does not enforce
  this; its bound checker asserts it in every unit and top-level test, and
  ``make formal`` proves the wait and the 8-cycle answer with this rule as
  an assumption. The lookup proof leaves the hash, flow and time units'
  outputs free, and no bound is given or proved for 1G ports and the host.
- The race clone budget counts no lookup time. Minimum-size and
  1,518-byte originals from a 1G and a 10G port, with every other network
  port and the host sending minimum frames at line rate, start their
  clones within 58.3 core cycles on an idle 1G port and 54.8 on an idle
  10G port (``make test-top-targets``, limit 64). The test sees only the
  pins, so it does not show whether any of those lookups ended after the
  original's last byte.
- Status registers FREE_CELLS and CLASS_CELLS show an operation one
  cycle after its answer.
- Short host frames whose EtherType announces a VLAN tag, the redundancy
  tag or a PCF make the key fields or the transparent-clock patch read past
  the frame's end; the specification has no rule for them.
- No top-level test cuts a frame or fills a FIFO on the buffer arbiter
  of commit ed6e913, which let the top of the latency tier take a 10G
  port's slots and repaid a taken read slot only from an idle one. On
  that arbiter ``top_tier_at_port_line_rate``, ``worst_buffer_load`` and
  ``worst_buffer_load_with_ten_g_races`` fail by the arbiter checker
  alone: ``a_fast_slot_kept`` and ``a_slow_slot_taker`` fire 0.13 to
  0.23 us into the load, then ``a_repay`` and ``a_wait_bound`` of the
  10G requesters. Those rules are written from the same page as the
  current arbiter. The model, the counters and the line-rate assertions
  find nothing there, because the FIFOs absorb the lost slots.
  ``test_bm::test_arbiter_shares_under_top_tier`` gives the 10G ports no
  slot at all on that arbiter. The cut once seen in random seed 101 is
  held only on the arbiter before that one.
- The top of the buffer latency tier can't be kept asking in every cycle
  from the pins, because each request is the last write of a TT or PCF
  frame or the first read of a race copy. With minimum frames the two
  10G ports give at most 0.165 requests a cycle, the eight 1G ports
  0.066, the host's TT frames about 0.077 (they wait for one lookup at a
  time) and the host's copies at most 0.12. ``top_tier_at_port_line_rate``
  asks the top of the tier in 18% of the cycles of its load (``make
  test-top-tier-load``); only the unit tests keep it asking in every
  cycle.
- The FIFO margins on the buffer system page (three beats of a 1G receive
  FIFO, for example) are worked out by hand. The bound assertions check in
  every top-level test that no transmit FIFO runs dry inside a frame and
  no receive FIFO is full when a beat is due, and
  ``test_ingress::test_line_rate_receive_under_top_tier`` measures the
  receive side at line rate, but no test lines up the worst run of taken
  slots on a 1G port, and the transmit side is not measured at the unit
  level.
- A buffer write that carries a cell link waits while the free list's
  splice queue is nearly full (``link_block``). ``make formal`` proves a
  run lasts at most 2 cycles plus one per ingress free answered during
  it; the buffer system page's figure of 43 cycles rests on argued frame
  rates and a backlog of two frames per ingress, not on a proof. No
  top-level test raises it: ``top_tier_at_port_line_rate`` fills at most
  4 of the splice queue's 8 entries and ``worst_buffer_load`` 2.
- The arbiter's wait bounds are proved (``make formal``) for every
  requester: 8, 79 and 75 cycles (10G, 1G, host) for a request raised
  while its requester owes no slot, and 15, 118 and 77 when it owes one,
  as a 10G port does for a frame's second read after a first read that
  took a slot. That network writes never start owing is proved only under
  a frame-gap assumption (8 cycles at 10G, 118 at 1G) that simulation does
  not assert, because the ingress unit tests feed frames faster than line
  rate. At 1G the gap can fail after an ingress stall of more than 43
  cycles; such a write can wait up to 118 cycles, and the 1G receive FIFO
  margin was not worked out again for it. ``a_wait_bound`` does not judge
  requests held back by ``link_block`` or that change tier while
  waiting.
- A top-tier buffer request with ``k`` others ahead of it can wait up to
  ``4k + 1`` cycles, where the earlier arbiter granted within ``k``,
  because a 10G slot whose owner asks is closed to the tier. The race
  clone figures of ``make test-top-targets`` did not change. A host
  request that owes a slot waits up to 34 cycles for its debt to end.
- The arbiter's debts cost flip-flops and slack. When they were added
  they took 132 flip-flops, and the buffer system kept 26 ps less slack
  than before (``make synth SYNTH_UNITS=als_bufsys``). The unit's figures
  as it stands are on the synthesis page (Results).
- The line-rate assertions are bound from the buffer manager's checker
  file, so the port unit tests, which starve and fill the FIFOs on
  purpose, do not run them, and the simulator warns in ``make test-bm``
  and ``make test-ingress`` that their targets are missing.
- The arbiter checker keeps its own copy of the debts from the grants it
  sees, written from the same rules as the RTL rather than from a model.
- The ``als_timing`` slack beyond the tenth depends on how the padded
  length compare is written (-56.0, -5.9 and +39.7 ps for three
  equivalent forms); the form in the RTL gave +39.7 ps when it was
  chosen.

Commit stage and queues:

- A refused copy still goes to CNT_LOST when its queue's count is at 255,
  which needs more than 210 overdue frames reported while one queue waits
  for the counter stream. No test drives overdue frames and refusals
  together at that rate.
- The commit stage proofs hold the reference and release queues ready,
  give the command FIFOs room for four and keep the configuration still,
  so the latency under back-pressure and a window change while frames
  flow are not proved. The window proof checks that every accept lies in
  the window, not that every copy in the window is accepted.
- The hold-to-release proof follows the released slot. With freely
  jumping cycle numbers a dispatch of the released period matched the
  flow's other slot, whose due period had the same low 8 bits, and
  launched that frame. With cycle numbers that advance by one a pulse this
  can't happen, but that is argued, not proved.
- The model tells refused copies of one queue apart only when they commit
  at least 60 core cycles apart, so when a full queue refuses copies
  closer together it can report two neighbouring frames swapped.
  ``top_tier_at_port_line_rate`` therefore races only every eighth host
  frame.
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

- The schedule engine keeps the cluster cycles one and two after its
  lookahead's in registers of their own. A wrong reset value of these
  (0 instead of 1 and 2), which would aim a bank switch decided in the
  first cycle after reset at boundary 0, passed every test and was found
  only by an equivalence check against the former RTL. No test decides a
  switch in that cycle.
- With a nonzero rate adjustment, a change of TB_RATE takes effect two
  cycles after it, and a change of the adjustment three.
- The egress word FIFOs and TT request queues were not cut (see the
  synthesis page).
- Refusals of one source that come while an earlier refusal of that
  source waits to be reported are reported once.
- The table error "a list still reads that bank" is not tested.
- After a length change or a step the time base stops taking cycle
  boundaries for 53 core cycles at most while it divides cluster time by
  ICYCLE_LEN. Every applied step does this, the synchronization unit's
  small steps too, and a boundary inside that time is taken late, within
  the specification's 64 cycles. A step armed at a derived cycle whose
  correction point has already passed is applied at once.
- Cluster time is divided as an unsigned 48-bit number, so a negative
  cluster time gives a very large cycle number. A length change while the
  synchronization unit computes a load lets that load, made with the old
  length, cancel the new division; not tested.
- After a jump each schedule list passes over one entry a visit (12
  cycles) until it reaches the new position, so TT must stay disabled
  until the lists have caught up (up to about 24,600 cycles for a list of
  2,048 entries). Launches whose trigger lay between the step and the new
  position (about 46 cycles) are not issued. ``committed_next`` and the
  bank check read lists that are not placed yet for up to 12 cycles. A
  jump that lands within the schedule lead of a cluster-cycle boundary
  with a bank switch pending is not tested.
- Egress sends a TX_ABORT event only after 16 quiet cycles on its counter
  stream, so aborts owed wait while TX_OK events come closer together;
  no bound is asserted. The 16 cycles rest on the register block's page
  (one TX_OK in 8 cycles a port), which no assertion checks.
- The cycle grid tests allow ICYCLE_NUM 10 core cycles either side of a
  boundary and sample the grid every 1.7 us, so a lag under about 18
  cycles at a boundary would not be seen; the length changes tested all
  go to a longer cycle.
- By reading, after a time line load or a derived cycle, ``position_offset`` is
  computed for one core cycle against the boundaries before the load. The
  quarter in which the synchronization unit adds to the current step is
  opened from that value at the arm.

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
  changes, and its worst core path moves between units by up to about
  200 ps from one change to the next (see Missed or unmeasured figures).
- The synchronization unit keeps only a handful of its 3,000 flip-flops
  in hand (``make synth SYNTH_UNITS=als_sync``, synthesis page, Results).
- The synthesis of ``als_sync`` alone moves by tens of picoseconds with
  the way equal logic is written. With the control side split into
  modules, one form of the clear of the window sets left the frame side's
  path from ``pcf_capture_data`` to ``lost_log`` 10.8 ps short of the
  tenth. The point unit's choice of the grid's offset for the cycle
  start, written as a select ahead of the offset operand, left the same
  path 69.7 ps short. The forms that are kept meet the tenth (synthesis
  page, Results).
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
- SYNC_SENDER_PORTS and the slot keys are in flip-flops, because they
  are compared every cycle. They are the largest groups of the frame side
  (synthesis page, Flip-flops).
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
- The first close on a new time line counts no cycle, with CORR_EN set
  or clear. At the top level ``acknowledge_without_corr_en_then_silence``
  and the three ``tentative_*`` tests of ``make test-top-sync`` check it
  on a compression master waiting for acknowledges, by the cycle in
  which the switch returns to listening. The acknowledged switch sending
  its own acknowledge, a listening switch taking an acknowledge with
  CORR_EN set, and a following switch's first close after a compressed
  frame are checked in the unit tests (``make test-sync-ctrl``) and the
  model's own tests only.
- Without CORR_EN, an acknowledged switch sends its own acknowledge at
  the start of the time base's own cycle with its own cycle number,
  while the reference model sends it at the coldstart line's cycle
  boundary with that line's number. No test compares the two.
- A PCF that reaches the control side's first stage while a close waits
  for its median is handed back and released again four cycles later.
  It is dropped as DUPLICATE if its sender has a second PCF accepted in
  those cycles, as already happens around a load, and the reference
  model does not model that drop.
- ``coldstart_across_two_switches`` runs the model with 100 + 150 ns of
  relay latency a switch, because the model's default estimates put a
  relay across both switches past the permanence delay.
- The membership rule of the integration cycle's compressed frame is
  checked against the specification in ``make test-sync-ctrl``
  (``integration_cycle_membership``); no top-level test compares it with
  the model yet.

Register block and host:

- The counter read proof (``make formal``) leaves the bank RAMs and the
  count update out, and its cover leaves the clear flag free, because no
  read starts in the first 2,576 cycles.
- A counter write to a stream bank waits for a cycle in which that stream
  reports nothing, so it has no time-out under full load; reads are
  bounded to 12 cycles.
- The read copies of the counter banks cost 37 macros.
- A counter write to a counter held in several banks visits the banks
  one a cycle, and a stream bank's clear waits for a free cycle, so
  events that land in a later bank before its clear are lost without a
  CNT_LOST count. The specification says nothing of events during a
  write. An out-of-range counter number that aliases a counter the
  reference model does not keep would not be seen by the top-level test.
- Each counter code is counted only from the streams listed in the
  register block page; that list was checked against the other units by
  reading their RTL, not by a test.
- The pulse lane assumes at most one late launch, abort and receive drop
  per port per minimum frame; faster trains are counted in CNT_LOST.
- The setup slack of ``als_regs`` alone (``make synth
  SYNTH_UNITS=als_regs``) moves by some 240 ps on paths that an RTL change
  does not touch. Three forms of the receive lanes' FIFO entry that count
  alike gave -113.8 ps (``s_axil_awaddr`` to TBL_DATA), -0.3 ps (the
  RX_LO bank's sum add) and +232.7 ps beyond the tenth of the period. The
  RTL keeps the form that gave +232.7 ps, and the synthesis page gives
  its slack as it stands (Results).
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
  (synthesis page, Layout), so a layout with the platform's views does
  not pass ``make pnr``.
- The units are laid out alone, never the whole top. Paths between units
  are timed only through the port delays of each unit's constraints.
- ``als_bufsys`` needs a macro halo of 10 um instead of 2 um to route,
  because its 7,807 ports could not pass a register file column placed
  6.5 um from the die's edge.
- Hold repair adds tens of thousands of buffers to ``als_bufsys`` and
  thousands to each other unit with macros (counted in an earlier
  release's layouts, not in this one's), mostly before macro pins, whose
  Liberty views give every input a hold time of 50 ps. The macros have
  one Liberty corner, used for both WC and BC.
- The reset delays and the recovery and removal checks are applied from
  the clock tree on. Synthesis times neither, so a reset path that misses
  shows only in layout. The reset inputs the layout check expects are a
  table in ``syn/layout/check_layout.py``, so a new reset input must be
  added there. A port reset's input delay of a fifth of its period takes
  part of the one-core-period limit of its path into a core-clock
  synchronizer, which makes that path the worst of each port block
  (synthesis page, Layout).
- The equivalence proofs of the port blocks run without the checker's
  guard against glitches on clocks and resets, because the blocks have
  three clocks, so clock crossings are not part of their proof.
- The gate-level test is one test from one seed, with an integration cycle
  of 5,000 ns and the cell models without timing. The synthesis page
  names the whole-top netlist it last passed on (Gate level).
- The router's DRC check is the only DRC; there is no DRC or LVS sign-off
  deck for ASAP7 beyond the flow's.

Verification:

- At RTL level every flop sees a reset release at once, so
  ``core_reset_released_at_any_phase`` (``make test-top-reset``) checks
  the release latency, the registers and the traffic after a release at
  three phases, not the hazard of a release near a clock edge, which the
  synchronizer and the layout's recovery and removal checks cover.
- The transmit-reset tests with frames in the FIFO infer which frame was
  in the FIFO from the frames lost, and bound TX_OK between the frames
  that left whole and the frames sent, because the pins do not show which
  lost frame had counted TX_OK. No test drops a TT launch request in a
  transmit reset with frames waiting.
- The reference model never steps cluster time, so the large-step test
  sends only best-effort frames after a step, and TT or flows across a
  step are not checked against the model. Across ports the model orders
  lookups by its estimate of when the 24th byte arrives.
- The tentative count is tested at the top level on the path of a
  compression master waiting for acknowledges only. The checker's
  ``a_tentative_first_close_unchecked`` is keyed on entries into
  tentative and does not cover a following switch integrating into
  stable.
- The model estimates the start times of frames other than TT, and does
  not slow down for host backpressure. Egress pick times and the commit
  latency are estimates, so guard decisions within a few ns of the limit
  can differ; in ``tt_launch_error_every_port`` 3 of about 60 went the
  other way on the 10G ports, which ran up to 2.9 us behind the design in
  mid-run and matched it at the end. Best-effort frames on an idle port
  start 30 to 70 ns before the model's estimate; the scoreboard logs the
  range per port and checks nothing on it.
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
  ``build/coverage/summary.txt``. On commit bbade95 these were 14 lines
  and 22 branches. Among them are state event queue arms of the
  synchronization unit that, by reading, two state events never reach
  together, and a charge to the pre-class in the buffer manager that no
  ingress asks for. The others were not traced. Among them are the
  receive packer's arms for a start that cuts a frame while the FIFO is
  not ready and for a frame end in the header state, the default arms of
  the packer's state case and of the counter address map, the
  synchronization unit's log hold taking a frame entry while it already
  holds one, some arms of its lost-frame counts, and a few arms of
  conditional operators in the transmit edit, the schedule table, the
  offset correction and the synchronization frame builder.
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
- Near a cell limit the random test leaves the decision to the switch
  where the buffer manager's rule gives both answers within 30 core
  cycles of the model's estimate of a charge, or where a queue pop falls
  within 30 cycles after a commit. Such a refusal is checked only to be
  possible by the rule, not to be exact. In the last long run this was
  87 of 4,956 frames of seed 101, 38 of 4,996 of seed 202 and 651 of
  4,847 of seed 303, and no queue copy. The pre-class counts show on no signal, so a charge within 17
  cells of the shared limit is left to the switch as well.
- The model takes the switch's commit order between ports, from the
  ingress events, only for best-effort and RC frames. PCF and TT frames
  are committed at the model's own estimates, so two PCF or race copies
  from different ports that reach a queue at its limit within a few
  cycles can still be judged in the other order. Whether a seed does
  that was not checked.
- The counter check keeps away from a dispatch only when it reads
  TT_MISS. A schedule whose dispatches of one port leave no gap of 128
  core cycles in 16 tries is read as it is, and the read can then miss a
  count that the model has.
- A TT copy held for dispatch is sent or counted late by the order in
  which the commit stage starts its commit and its period's dispatch. The
  model puts a commit 40 core cycles after the frame's end and a dispatch
  at its launch time minus the schedule lead, where in seed 202 the
  switch started commits 8 to 25 cycles after the end and took events 9
  to 21 cycles after that time. Where the two lie within 60 core cycles
  of each other in the model, the random test takes their order from the
  commit stage's handshakes, so such a decision is checked against the
  rule but not for its timing. Every other test keeps the model's
  estimates. Until the watch has seen the switch start the event at the
  head of such a pair, the model waits up to 60 cycles behind the
  caller's time. A hash table change made then is dated at the caller's
  time, but a flow table write or a register change takes effect at the
  model's own time.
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
- In ``buffer_calendar_at_line_rate`` the host is driven at one minimum
  frame every 17.2 core cycles; the specification gives no host frame
  rate, so none is checked.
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
- ``refusal_storm`` fills its queues by holding every port in transmit
  reset, so no queue pops during the storm, and it reaches no storm of
  refusals together with overdue frames.
