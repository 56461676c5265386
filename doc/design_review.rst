Design review
=============

The plan was reviewed before any design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and
reported each fault with the case that shows it. A second reading of the
plan against the requirements added six more cases (rows 13 to 18). Every
row below was fixed in the specification before the unit that it
concerns was written.

The last column names the tests that show the fix. Every test named
there exists and runs in ``make test``, and a row whose test does not
exist says so. Failing tests are listed in ``known_issues.rst``.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 32 27

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - A 1G port holds a best-effort frame back for a TT launch at T. The
       schedule engine issues the event at T minus the lead and its
       lookahead moves on. Until the launch request reaches egress the
       guard sees only the next entry, the frame starts and the TT frame
       leaves up to 12 us late.
     - high
     - The engine latches a pending launch per port at issue, cleared by
       the event's completion, and the guard takes the earlier of it and
       the lookahead.
     - dv/tests/test_top_targets.py (tt_launch_error_under_load),
       dv/unit/egress/test_egress.py (test_guard_edge)
   * - 2
     - The guard is checked at pick time while the transmit FIFO still
       holds the tail of the previous frame, so the new frame starts later
       than assumed and runs into the launch.
     - high
     - Egress keeps a projected wire-free time per port, advanced by every
       pushed frame, and checks the guard from it.
     - dv/unit/egress/test_egress.py (test_guard_edge),
       dv/tests/test_top_targets.py (tt_launch_error_under_load)
   * - 3
     - With the buffer full of best effort, a 10G TT frame needs three to
       five cells before a contended lookup returns its class, against two
       cells of pre-class reserve, and is truncated.
     - high
     - Lookup request after 24 bytes, 10G and ended frames served first,
       a lookup latency of at most 10 cycles, and a pre-class reserve of
       four cells for 10G ports and the host and two for 1G ports.
     - dv/unit/ingress/test_ingress.py
       (test_full_of_best_effort_tt_still_stored),
       dv/tests/test_top_corner.py
       (buffer_full_of_best_effort_with_tt_reserved)
   * - 4
     - Flooded minimum-size frames take all 4,096 queue entries with few
       cells. A PCF then has cells but no entry and synchronization is
       lost.
     - high
     - The entry pool keeps reserves for PCF and race copies, and best
       effort and RC are capped at the pool minus both.
     - dv/unit/fwd/test_fwd.py (test_pool_reserves)
   * - 5
     - A stalled host with PCF copies enabled: the count includes the host
       copy that the queue manager then drops, and the cells never return.
       An end-system port without hold is also cleared from the hold slot
       before its race entry is refused, so the frame never reaches it.
     - high
     - Admission is decided against exact queue state before the count is
       written, and a refused race copy leaves its port in the slot.
     - dv/unit/fwd/test_fwd.py (test_stalled_host_and_port); commit
       model reference-leak invariant, run with ``make model``
   * - 6
     - A PCF with a bit error reaches the synchronization unit from the
       lookup request before its FCS fails.
     - high
     - PCF fields travel with the commit request, which is made only for a
       frame with a good FCS.
     - not written yet (synchronization unit not built)
   * - 7
     - A core reset alone clears the core half of a port FIFO while the
       port half keeps its pointer, so stale beats join a new frame or an
       old TT frame is sent again.
     - high
     - Each FIFO is reset as one unit from either side's reset, the
       receive MAC drops to the next start of frame and the transmit MAC
       ends a cut frame with an error.
     - dv/unit/port/test_port.py (test_reset_rx, test_reset_tx),
       dv/tests/test_top_reset.py
   * - 8
     - One hold slot per flow without a period: with a dispatch lag of a
       period the next clone evicts the frame still due, and a dispatch
       after a good release counts a miss every period.
     - high
     - Two hold slots per flow, each frame tagged with its due period,
       events take only the matching frame, and a release marks the port
       served.
     - dv/unit/fwd/test_fwd.py (test_lag_one_period,
       test_release_then_dispatch), dv/tests/test_top_sync_two.py
       (lost_clone_is_regenerated);
       commit model, run with ``make model``
   * - 9
     - The host moves a flow's dispatch and its receive window. The window
       changes at once and the bank at a later boundary, so originals in
       between are dropped as out of window.
     - medium
     - The per-flow TT fields are banked with the schedule and switch with
       it.
     - dv/unit/cls/test_cls.py (test_window_and_bank),
       dv/tests/test_top_corner.py (bank_switch_with_dispatches_pending)
   * - 10
     - The port time copy may be half a port cycle off and the gate fires
       at the first edge past the launch, so a launch can be 1.5 port
       cycles late.
     - high
     - The copy is held within a quarter cycle by filtering many samples,
       and the gate fires at the nearest edge.
     - dv/unit/port/test_port.py (test_launch, test_port_time),
       dv/tests/test_top_targets.py (tt_launch_error_under_load)
   * - 11
     - The race-clone budget of 47 cycles left out every wait, and the
       worst case exceeded 100 cycles.
     - high
     - Commits at one per cycle, race first reads and TT last writes at
       the top of the latency tier, race entries written first and into
       empty queue heads. The budget is about 60 cycles.
     - dv/tests/test_top_targets.py (race_clone_latency),
       dv/unit/fwd/test_fwd.py (test_latency)
   * - 12
     - Release entries came out of the 2,048 dispatch entries, so a full
       dispatch schedule left no room for them.
     - medium
     - A bank holds 2,048 dispatch and 1,024 release entries in separate
       per-port lists.
     - dv/unit/sched/test_sched.py (test_full_banks)
   * - 13
     - PCF copies to a stalled host, or flooded frames to a port in reset,
       use up a class's cells because quotas are per class only, and new
       PCFs are then dropped before they reach the synchronization unit.
     - high
     - Every queue has a limit on the cells its copies hold, checked at
       commit. The reset limits are an eighth of the class quota, so
       seven blocked queues leave an eighth to the rest. Queued copies of
       a port in transmit reset are held, not discarded.
     - dv/unit/fwd/test_fwd.py (test_stalled_host_and_port),
       dv/tests/test_top_review.py (stalled_host_keeps_pcf_flowing),
       dv/tests/test_top_errors.py (host_backpressure_and_queue_limit)
   * - 14
     - An offset correction while a PCF is stored: the residence time mixes
       two offsets and is off by the step, and the port copies that
       filter the step late can miss TT launches.
     - high
     - Residence and age are measured in local time, which is never
       stepped. The port copies track local time and switch to the new
       offset at its effective local time, which reaches them half an
       integration cycle ahead.
     - dv/unit/sched/test_sched.py (test_offset_step),
       dv/unit/port/test_port.py (test_launch),
       dv/tests/test_top_review.py (offset_step_while_pcf_stored)
   * - 15
     - A PCF waiting for a TT launch overtakes it once the launch request
       reaches egress and the pending launch clears, and the TT frame
       leaves about 300 ns late.
     - high
     - Every launch request waiting in egress stays in the protected
       launch until its frame is picked.
     - dv/unit/egress/test_egress.py (test_waiting_launch_protected),
       dv/tests/test_top_review.py (waiting_pcf_does_not_delay_tt)
   * - 16
     - A clone delayed into the next receive window is tagged with the
       next period. The dispatch of its own period misses, and two frames
       then match the next dispatch, one of which is freed as overdue.
     - high
     - The tag carries the source period and the due period is computed
       from it. A copy whose dispatch has passed is rejected as late
       before it moves the sequence window.
     - dv/unit/fwd/test_fwd.py (test_due_from_source_period),
       dv/tests/test_top_review.py (late_clone_keeps_its_source_period);
       commit model (due period from arrival fails, see the test plan)
   * - 17
     - A reset of one domain is asserted in both halves of a FIFO at once,
       so logic in the other domain sees pointers and flags change at an
       arbitrary point of its cycle and a cell can leak.
     - high
     - Each side's reset reaches the other side through a synchronizer.
       Both halves step through isolate, cleared and ready, and the
       resetting side's pointers hold until the other side has isolated.
     - dv/unit/port/test_port.py (test_reset_rx, test_reset_tx),
       dv/tests/test_top_port_reset.py (receive_resets_one_at_a_time,
       transmit_resets_one_at_a_time)
   * - 18
     - An end-system port without hold whose race queue was full keeps N
       for its TT dispatch. The queue drains, N+1 races at once and
       arrives before N.
     - high
     - A frame races to such a port only when the flow's other hold slot
       has no older frame still pending for it.
     - dv/unit/fwd/test_fwd.py (test_end_system_order),
       dv/tests/test_top_review.py (end_system_race_never_overtakes);
       commit model (the rule removed fails, see the test plan)

The reviewers could not show a breach of the 3,000 flip-flop limit of the
synchronization unit. It holds only if per-sender times are kept relative
(24 to 32 bits). With full 80-bit times it does not, so the unit keeps
relative times, and its synthesis figure is the check once it is built.

Synchronization unit
--------------------

The synchronization section of the specification was reviewed in the
same way before its RTL was written, by a reviewer who had only the
requirements, the reference and that section. The reviewer worked the
cases below through it with numbers (L = 1 ms, D = 10,000 ns, AW = 1,000
ns and CD = 256 ns unless a row says otherwise). Each fix went into the
specification before the unit was built, except where the row gives the
reason for none.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 32 27

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 19
     - Taking a time line moves cluster time to ``c*L`` of the frame's
       cycle ``c``. Masters up for one hour (L = 1 ms, c = 3,600,000) and a
       switch after a core reset (cycle 5): the step of +3.6e12 ns makes
       the time base cross 3.6 million boundaries at one per core cycle
       (10 ms, a cycle pulse every core cycle), and every frame meanwhile
       is out of schedule. A switch up for an hour that acknowledges a
       coldstart (cycle 0) steps back 3.6e12 ns, and its cycle number then
       waits an hour for cluster time. Past 2^48 ns (78 h at 1 ms)
       ``c*L`` no longer fits cluster time at all.
     - high
     - Taking a time line loads the time base at once with the new
       offset, the cycle number and that cycle's start, so no
       boundary is crossed one at a time. Cycle starts beyond 2^48
       ns are out of range (listed).
     - dv/unit/sched/test_sched_cases.py (test_time_line_load: a load
       5,000 cycles ahead and one back to cycle 3). A top-level
       join after a long uptime is not written.
   * - 20
     - Integration and time-line steps are requested whenever the frame
       becomes permanent, at any phase of the switch's own cycle. L = 1 ms,
       D = 10,000, AW = 1,000, CD = 256, SYNC_MIN = 2: the masters' frames
       become permanent 600,000 ns into cycle 7, after its correction
       point. The switch is stable at once, but the step takes effect at
       cycle 8's correction point at the earliest, and cycle 8's
       compression point (8,010,500) comes first with no frame in schedule,
       so a false synchronous clique follows. An acknowledged switch sends
       its acknowledge at the next cycle start of the old time line. The
       time base defines only steps that come in the first quarter.
     - high
     - Outside tentative and stable a time line is taken by a load
       applied at once, and the unit does nothing until the time
       base is in the new cycle.
     - dv/unit/sync/test_sync_ctrl.py (integrate_and_compress),
       dv/tests/test_top_sync.py (sixteen_masters_drift_precision,
       coldstart_four_masters_then_tt)
   * - 21
     - The limits let a switch that is not the compression master correct
       after the first quarter. L = 100,000, D = 20,000, AW = 1,000,
       CD = 256 meet both limits (21,756 < 25,000 and 41,256 < 50,000), but
       the relay switch knows its deviation only at 41,256. The time base
       applies a unit step at the same correction point only in the first
       quarter. One cycle late, the offset loop is
       ``x(n+1) = x(n) - x(n-1)``, so 80 ns goes 80, 80, 0, -80, -80, 0,
       80 and never settles.
     - high
     - The limit for a switch that is not a compression master is ``2*D +
       3*AW/2 + CD < L/4``.
     - dv/tests/test_top_sync_two.py
       (multi_hop_relay_and_transparent_clock)
   * - 22
     - Every step moves the rate, including integration and time-line
       steps. L = 1 ms, AW = 400, SHIFT = 20, RATE_EN: an integration step
       of 300,000 ns asks for 0.29 ns per core cycle and is clipped to 244
       ppm, so the next cycle's frames sit 244 ns off, beyond AW/2 = 200.
       All are out of schedule and an asynchronous clique follows, again
       after every integration. With L = 4 ms and AW = 1,000 the same
       happens (976 ns against 500).
     - high
     - Only steps of tentative and stable cycles with frames in schedule
       move the rate.
     - dv/unit/sync/test_sync_ctrl.py (rate_follows_the_steps,
       refused_load_and_step)
   * - 23
     - The unit's frames enter through the host ingress, taken whole at a
       frame boundary. A host that stops ``s_axis_tvalid`` in mid-frame
       (legal in AXI4-Stream) holds every relay and compressed frame for as
       long as it likes. The relay queue fills (RELAY_FULL), and frames sent
       later carry a transparent clock above D and are rejected as AGE by
       every master.
     - high
     - The host must send frames without gaps; a host frame that gaps for
       more than 64 cycles while a frame of the unit waits is cut
       and counted RX_ABORT. No separate ingress path, for area.
     - dv/unit/regs/test_host.py (test_host_gap). No top-level test.
   * - 24
     - Nothing bounds a PCF's wait against D. A relay or compressed frame on
       a 1G port in shuffling mode meets a 1,522-byte frame and waits
       12,336 ns, above the reset D of 10,000 ns. TT frames may start inside
       the dispatch window and a waiting TT request goes before a PCF, so a
       bank switch that puts a burst of long TT frames at the dispatch point
       delays the compressed frame beyond D in timely-block mode too. Before
       the unit is tentative no window is published, so coldstart and
       acknowledge relays meet full frames in either mode.
     - high
     - The specification gives the rule for D and keeps TT launches on
       synchronization ports out of the PCF dispatch window. Reset
       D is 24,000 ns.
     - dv/tests/test_top_sync.py (pcf_ready_during_long_frame); the rule
       for D is configuration
   * - 25
     - RELAY_LATE has no owner. The unit hands a relay to the buffer before
       the permanence point, but egress picks it later. A relay that waits
       at a busy port starts after the point and is still sent, so "never
       relays a PCF outside its dispatch window" does not hold, and the
       test plan case sync_switch_timing_fault would fail. Egress has no
       per-frame deadline.
     - medium
     - No egress change: a relay that waits past its permanence point
       carries a transparent clock above D and every receiver
       rejects it (AGE), so it takes no effect.
     - none; the receivers' AGE rule is tested by
       dv/unit/sync/test_sync_frame.py (test_filter_reasons)
   * - 26
     - Release one per cycle against the compression point. Sixteen masters
       whose permanence points fall 10 ns before the compression point
       become permanent in one core cycle, and only four are taken before
       the compression point. The rule for a PCF that becomes permanent in
       the compression point's cycle covers one PCF. Whether the other
       twelve join the median, are left out (a median of 4 to 5 early
       values) or count as out of schedule is not said.
     - medium
     - The median is taken 24 core cycles after the compression point,
       from P.
     - dv/tests/test_top_sync.py (sixteen_masters_drift_precision).
       Sixteen points just before the compression point are not
       tested.
   * - 27
     - Clique checks of a switch that is not the compression master. Masters
       M0 and M1 are on the compression master S1, M2 and M3 on relay
       switch S2, and SYNC_MIN = 3. As written, S2 judges the masters' own
       frames against S, so ``in`` is M2 and M3 (2 < 3) and S2 finds a
       synchronous clique in every stable cycle. The compressed frame falls
       under "any other integration frame" and is logged SYNC_WINDOW every
       cycle.
     - high
     - A switch that is not the compression master relays the masters'
       frames only; ``in`` is the membership count of the
       compressed frame in schedule.
     - dv/unit/sync/test_sync_ctrl.py (client_follows_compressed,
       client_out_of_schedule), dv/tests/test_top_sync_two.py
       (multi_hop_relay_and_transparent_clock)
   * - 28
     - Switch frames fail the SENDER rule. A coldstart or acknowledge from a
       switch (sender 16 after reset) is rejected by any other switch,
       because only integration frames from SYNC_ID.CM are let in, so with
       CS_EN the masters behind a second switch never see it. A compression
       master with SYNC_ID.OWN = 5 (a member bit, allowed) is taken as
       master 5 by the rule order and its compressed frame is rejected as
       MEMBERSHIP.
     - medium
     - A sender equal to SYNC_ID.CM is the compression master for every
       type and uses slot 16. A switch that is not a compression
       master does not set CS_EN.
     - dv/unit/sync/test_sync_frame.py (test_filter_reasons). A
       compression master with a member number is not tested.
   * - 29
     - Refused steps. The host applies TB_CORR one core cycle before the
       unit's request at the compression point, so the two-cycle rule
       refuses the unit's step, although "When requests meet" says the two
       are added. The unit has no refusal input, so SYNC_LAST_CORR and the
       rate move as if the step was applied. A re-integration step of a
       quarter cycle or more with TT enabled is refused and the unit is
       stable on the old time line.
     - medium
     - The spacing rule holds per source, and the refusal reaches the
       unit, which moves no rate and returns to listening after a
       refused load.
     - dv/unit/sched/test_sched_cases.py (test_step_limits),
       dv/unit/sync/test_sync_ctrl.py (refused_load_and_step)
   * - 30
     - PCF cells used up. With BE and RC filling the shared cells, PCFs have
       RSV_PCF = 64 cells. Three synchronization ports in transmit reset
       hold 16 relay or compressed frames each (their QLIM) and a stalled
       host with PCF_TO_HOST holds 16 more, which is 64. The next compressed
       frame finds no cell (RX_NOCELL), and the masters on the ports that
       run lose it. The held PCFs are useless after D. Queue entries are
       not short (at most 11 x 16 = 176 of POOL_RSV_PCF = 256).
     - medium
     - Configuration rule: RSV_PCF at least 11 x QLIM(PCF) + 32 cells
       when synchronization is used. Reset values unchanged.
     - none; a configuration rule
   * - 31
     - Flip-flop budget. Slots that rebuild a relay need about 111 bits
       each (P 32, cycle 32, transparent clock minus receive time 40,
       type, port, valid), which is 1,903 for 17 slots. Sixteen deviations
       add 512, registers 449, and state, builder and events about 450,
       about 3,300 in all. A relay queue of 32 full copies (about 150 bits
       each) adds 4,800 more.
     - medium
     - Relay queue and slot fields are in RAM macros; the count is taken
       by synthesis.
     - ``make synth`` (als_sync, flip-flops against the limit)
   * - 32
     - Clearing SYNC_CTRL.EN or writing RESTART while the unit is in
       mid-frame on ``pcfb`` leaves the host ingress with a frame that
       never ends. A step already armed in the time base is still applied
       after EN is cleared, and a compressed frame computed but not yet at
       its dispatch point may or may not go out.
     - low
     - A started frame is always finished; no frame whose dispatch point
       has not come is sent after EN is cleared or RESTART.
     - dv/unit/sync/test_sync_ctrl.py (restart_drops_pending_frame)
   * - 33
     - Window edges with an odd AW. AW = 1,001 and P = S + 500.25 is in the
       window if AW/2 is 500.5 and out if it is 500. A point at
       S + 500 + 2^-16 ns is out at the 2^-16 resolution of P and in after
       truncation to the 2^-8 resolution of deviations.
     - low
     - AW/2 is ``AW >> 1`` in whole ns, and the window test uses P at
       full resolution.
     - dv/unit/sync/test_sync_ctrl.py (random_windows_against_reference)

Cases worked without a fault: arrival order against permanence order,
the median for sixteen values, a master early or late by one window, the
compression master's correction reaching the time base at L/2 before the
next measurement, an offset step meeting a stored compressed frame, the
duplicate rule for one master seen through two switches, and the queue
entries for relays with sixteen masters.

Policing and the arrival grid
-----------------------------

The policing rule that judges a late frame in its start-order place, and
the rule that arrival cycles use the grid in force with its own offset
and length, were reviewed in the same way after they were written into
the specification, by a reviewer who had only the requirements, the
specification and the unit pages. The reviewer worked the cases below
with numbers. The time base change of row 35 and the policer change of
row 34 were made after the review.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 32 27

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 34
     - B = 3, G = 10,000 ns, an idle flow. A 1G frame starts at 1,000 ns
       and 10G frames at 1,050 and 1,100 ns. The two 10G frames are looked
       up first and pass, and the 1G frame, before both kept frames, is
       dropped, although all three pass in start order.
     - high
     - Each frame is judged in its place among all the passed frames of
       its flow. The lookup engine keeps the recent passed RC frames of
       all flows in a window of 32 entries, and a summary of each flow's
       passed frames that have left the window. The specification states the
       drops that remain at the limits of that state, and the known
       issues give when they can happen.
     - ``rc_frame_overtaken_by_two_passes_within_its_burst`` and
       ``rc_frame_overtaken_by_many_is_judged_in_place`` (``make
       test-top-police``), ``test_policer_overtaken`` (``make test-cls``)
   * - 35
     - TT enabled, a sync step of +60 ns at the correction point, and a
       window that opens 70 ns after it. A 10G original that starts 20 ns
       after the point is looked up before the derivation after the step
       lands, and the old grid and offset judge it outside its window.
     - medium
     - A step made while TT is enabled cannot move the grid, so the grid's
       offset now follows the step at once. Frames that start within the
       lookup delay before the point are still judged on the new offset,
       and the known issues give the margin a window edge needs.
     - ``test_grid_small_steps_with_tt`` (``make test-tbase``)
   * - 36
     - A switch made at cycle 151 on the switch's own time line, then a
       load of cycle 40 when it integrates. For 111 cycles the lookups
       take the inactive bank, whose flows are empty after reset.
     - high
     - None in this change, because the bank rule is older than the grid
       rules. Listed in the known issues.
     - none
   * - 37
     - A host frame stamped 5 ns after a boundary and looked up three core
       cycles after its header beat is given the cycle before, with an
       offset of a cycle length and more.
     - low
     - None. Listed in the known issues.
     - none
   * - 38
     - G = 1 ms and B = 4 leave T1 4 ms ahead. A bank switch to G = 100 us
       drops the frames that conform to the new values until 3.7 ms.
     - low
     - None. Listed in the known issues.
     - none
   * - 39
     - A load during a derivation: the timing page could be read as
       keeping the old offset beside the load's number and start.
     - medium
     - The timing page now says that the grid takes the load's offset and
       length with its number and start.
     - ``test_grid_load`` (``make test-tbase``)
   * - 40
     - A length write followed, 40 cycles later, by a step: the grid lands
       about 90 cycles after the write, beyond the 64 of the
       specification if counted from the write.
     - low
     - The specification counts the 64 core cycles from the last step,
       load or length write.
     - ``test_grid_step_during_derivation`` (``make test-tbase``)

Cases worked without a fault, the policing ones on the rule that the
review read, which kept two passed frames of a flow (``S0`` and ``S1``):
burst 0 and 1, the two worked examples, three ports in four other lookup
orders, equal starts, frames at exactly ``S0`` or ``S1``, G = 0 and a
change from it, a late frame after a dropped frame, the state after an age
clear, the time wrap, backward and forward multi-cycle steps, a length
write while a frame waits, a step during a length write's derivation, a
small step with TT enabled, and a bank switch against a frozen grid.
