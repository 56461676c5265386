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
       test_release_then_dispatch), dv/tests/test_top_two_hop.py;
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
