Test plan: protocol model cases
===============================

Every counterexample that the two protocol models produced, and every
rule whose removal a model was seen to catch, is kept here as a test case
for the design. The models themselves and what they leave out
are described in the interface specification under "Protocol models".
A case whose test file does not exist yet says so, and no case below is
claimed to pass until its test has been run.

.. list-table::
   :header-rows: 1
   :widths: 22 52 26

   * - Case
     - What it checks
     - Test file
   * - sync_ack_while_listening
     - Two masters send coldstart frames in the same cycle and one
       acknowledges the other's. The acknowledge reaches a master that is
       listening or has just sent its own coldstart frame, and it is
       dropped there without a state change.
     - dv/tests/test_top_sync.py (sync_ack_while_listening)
   * - sync_coldstart_after_ack
     - A master that has acknowledged a coldstart receives a later
       coldstart frame. It keeps the one it acknowledged.
     - dv/tests/test_top_sync.py (sync_coldstart_after_ack)
   * - sync_coldstart_while_synchronized
     - Coldstart and acknowledge frames reach tentative and stable nodes,
       including our switch. Stable nodes drop them, a tentative node
       follows the newer coldstart.
     - dv/tests/test_top_sync.py (sync_coldstart_while_synchronized)
   * - sync_staggered_restart
     - Masters that restart in different integration cycles, two of them
       tentative on one time line and two coldstarting on another. Without
       the rule that a tentative node follows a newer coldstart they stay
       staggered for ever; with it every correct node reaches stable
       synchronization.
     - dv/tests/test_top_sync_long.py (sync_staggered_restart), in
       ``make test-top-sync-long`` only
   * - sync_clique_bound
     - Two masters tentative on a second time line next to our switch and
       the other two. The clique is dissolved by the tentative timeout
       within three integration cycles, and a bound of two is exceeded.
     - dv/tests/test_top_sync_long.py (sync_clique_bound), in ``make
       test-top-sync-long`` only
   * - sync_switch_timing_fault
     - A switch that relays frames one phase off to one master keeps that
       master stable in a clique of one, so our switch must never relay a
       PCF outside its dispatch window. The test checks that a PCF whose
       permanence point has passed is not forwarded.
     - dv/tests/test_top_sync.py (sync_switch_timing_fault)
   * - sync_switch_coldstart
     - With CS_EN, our switch sends a coldstart frame after
       SYNC_TIMERS.LISTEN cycles and goes to coldstart sent, then to
       waiting for acknowledge. Acknowledges on its time line make it
       tentative and then stable; without one it listens again.
     - dv/unit/sync/test_sync_ctrl.py (coldstart_and_acknowledge); no
       top-level test
   * - sync_switch_master_coldstart_same_cycle
     - From the model's timing-fault trace: our switch and master 0 send
       coldstart frames in the same cycle; each acknowledges the other's
       and every correct node is tentative on one time line in the next
       cycle.
     - not written yet
   * - sync_coldstart_and_ack_one_cycle
     - A coldstart and an acknowledge on another time line become
       permanent in one cycle, in both orders; the switch ends
       acknowledged on the coldstart's time line.
     - not written yet
   * - sync_duplicate_two_time_lines
     - A master's PCF reaches the switch twice within one permanence
       time; the second is rejected as DUPLICATE and not relayed.
     - dv/tests/test_top_sync.py (filter_rejects_each_reason_and_bad_fcs,
       the DUPLICATE reason)
   * - sync_two_switch_coldstart
     - A four-step coldstart through a relaying switch, which the protocol
       model leaves out; both switches and every master end stable.
     - dv/tests/test_top_sync_two.py (coldstart_across_two_switches)
   * - sync_relay_before_permanence
     - From the specification's rule: a relay that cannot be handed to
       the buffer before the frame's permanence point is not sent and
       counts RELAY_LATE.
     - dv/unit/sync/test_sync_frame.py (test_relay_late_and_table)
   * - commit_sweep_before_event
     - A sweep step decided after an integration cycle pulse while a
       dispatch of the previous period is still behind it in the commit
       stage frees the slot as overdue and the dispatch misses. The test
       issues a dispatch in the last lead time of a period with the sweep
       running and checks that the frame is sent.
     - dv/unit/fwd/test_fwd.py (test_sweep_before_event)
   * - commit_end_system_order
     - Design review row 18: a clone of N is refused by a full race queue of an
       end-system port without hold, the queue drains, and N+1 arrives.
       N+1 must not race while N still waits for that port.
     - dv/unit/fwd/test_fwd.py (test_end_system_order),
       dv/tests/test_top_review.py (end_system_race_never_overtakes)
   * - commit_due_from_source_period
     - Design review row 16: a clone that arrives one period late after its
       original was lost keeps the due period of its source period and is
       sent by its own dispatch or rejected as late.
     - dv/unit/fwd/test_fwd.py (test_due_from_source_period),
       dv/tests/test_top_review.py (late_clone_keeps_its_source_period)
   * - commit_race_before_next_dispatch
     - A race copy of frame N on an end-system port must leave before the
       flow's next dispatch on that port, or N+1 goes out first. The test
       loads the port with race and best-effort traffic and checks the
       race latency against the shortest period.
     - dv/unit/fwd/test_fwd.py (test_race_before_next_dispatch)
   * - commit_two_copies_same_cycle
     - An original and its clone request a commit in the same cycle; one
       is accepted and one is a duplicate whatever their ports.
     - dv/unit/fwd/test_fwd.py (test_two_copies_same_cycle)
   * - commit_release_then_dispatch
     - A release serves the port, and the dispatch of the same period
       finds the slot, sends nothing and counts no miss.
     - dv/unit/fwd/test_fwd.py (test_release_then_dispatch)
   * - buffer_shares_under_top_tier
     - Every buffer requester asks in every cycle while the top of the
       latency tier asks wherever it can (1G and host ports, 10G ports,
       both, and random tiers). Every port gets its calendar share, a 10G
       port outside the tier every slot of its own, and a slot taken from
       its owner is repaid within 39 cycles.
     - dv/unit/bm/test_bm.py (test_arbiter_shares_under_top_tier)
   * - buffer_line_rate_receive
     - Every network port receives TT frames at line rate (65-byte,
       minimum and maximum frames) while the host keeps TT last writes
       asking at the top of the tier. No ingress lets more beats wait
       than its receive FIFO holds beside the clock crossing.
     - dv/unit/ingress/test_ingress.py
       (test_line_rate_receive_under_top_tier)
   * - ingress_charge_refused_after_end
     - A best-effort charge is refused just before, with or after a
       frame's last beat, while the frame's last word waits for the step
       to its next cell. The frame is freed and counted RX_NOCELL once,
       and the port takes its next frame.
     - dv/unit/ingress/test_ingress.py (test_charge_refused_after_end)
   * - buffer_line_rate_bounds
     - No transmit FIFO of a network port runs dry inside a frame and no
       receive FIFO is full when a beat is due, in every top-level test.
       Bound assertions, with the arbiter's share, repay and taker rules.
     - dv/checkers/als_bm_checker.sv
   * - tt_hold_from_tt_mask
     - A TT flow whose TT mask names one switch-facing port and whose
       reserved bits are zero, one whose reserved bits name another port,
       one whose TT mask names two ports and whose reserved bits name one
       of them, and one whose TT mask names an end-system port with hold.
       Every frame is held for each network port of its TT mask and sent
       by that port's dispatch or release entry, the reserved bits change
       nothing, and the flow entries read back as written.
     - dv/tests/test_top_tt.py
       (tt_frames_held_for_every_port_of_the_tt_mask)
   * - police_gap_zero_out_of_lookup_order
     - Pairs of RC frames of one flow with a minimum gap of 0 and a burst
       of 0, 1 or 2: a 114-byte frame from a 1G port and, 0 to 210 ns or
       800 ns later, a 60-byte frame from port 8, which is looked up first.
       Both frames of every pair are forwarded and none is policed.
     - dv/tests/test_top_police.py
       (rc_gap_zero_conforms_in_any_lookup_order)
   * - police_starts_apart_out_of_lookup_order
     - The same pairs with a gap of 100 ns and starts 160 to 210 ns
       apart conform in either lookup order. Two frames of port 8 back to
       back, closer than the gap, still police the second.
     - dv/tests/test_top_police.py
       (rc_starts_further_apart_than_the_gap_conform)
   * - police_late_slow_frame_passes
     - An RC flow to the host with a minimum gap of 10,000 ns and a burst
       of 2 gets one 10G frame and then six rounds 40 us apart. Each round
       is a 300-byte frame from a 1G port and, 0 to 100 ns later in steps
       of 20 ns, a 60-byte frame from port 8 or 9, which is looked up
       first. Every frame reaches the host, FLOW_POLICED stays 0 and
       nothing is logged. In this and the other cases of
       ``test_top_police.py`` below the planned lookups from two ports lie
       at least 50 ns apart, because the model orders lookups by the time
       the 24th byte is driven and cannot tell which of two closer ones
       ends first.
     - dv/tests/test_top_police.py
       (rc_slow_frame_looked_up_after_a_fast_one_passes)
   * - police_slow_frame_between_fast_frames
     - Two flows with a gap of 100 ns, one with a burst of 0 and one with
       a burst of 1. Every 20 us a 60-byte frame A starts on a 10G port, a
       1,000-byte frame C on a 1G port 20 ns later and a 60-byte frame D on
       the 10G port 200 ns after A, so D is looked up before C. C is
       dropped in all six rounds of each flow, with FLOW_POLICED at 6 and a
       POLICED entry naming C's port and flow each time, while A and D
       reach the host.
     - dv/tests/test_top_police.py
       (rc_slow_frame_between_fast_frames_is_policed)
   * - police_late_frame_shortens_next_gap
     - A gap of 100 ns and a burst of 2. Port 8 sends 60-byte frames at 0
       and 80 ns, and a 1G port a 60-byte frame at 20 to 60 ns that is
       looked up last. The late frame conforms after the one at 0 but
       would leave the one at 80 short of its gap, so it is dropped in all
       six rounds. A second flow whose second 10G frame starts at 130 ns
       passes all three frames.
     - dv/tests/test_top_police.py
       (rc_late_frame_that_would_shorten_the_next_gap_is_policed)
   * - police_frame_overtaken_by_two
     - A gap of 100 ns and a burst of 4. Frames at 50 ns from port 8 and
       130 ns from port 9 pass and are looked up before a 60-byte 1G frame
       that started at 20 ns. That frame conforms in its place in start
       order, and all three frames pass in all six rounds.
     - dv/tests/test_top_police.py
       (rc_frame_overtaken_by_two_is_judged_in_place)
   * - police_three_frames_slow_first
     - The specification's first example: a gap of 10,000 ns and a burst
       of 3, after 40 us without frames. A 300-byte 1G frame X, a 60-byte
       10G frame Y 20 to 60 ns later and a 60-byte frame Z right behind Y
       on the same 10G port, or 55 to 70 ns after Y on the other one. Y
       and Z are looked up before X, and all three reach the host in all
       six trials, with FLOW_POLICED at 0 and nothing logged.
     - dv/tests/test_top_police.py
       (rc_frame_overtaken_by_two_passes_within_its_burst)
   * - police_three_frames_short_gap
     - The specification's second example: the same three frames with a
       gap of 40 ns and a burst of 0 or 1, Y 60 to 70 ns after X, so
       neighbours start more than 40 ns apart and X and Z more than 80 ns
       apart. All three pass in all six trials.
     - dv/tests/test_top_police.py
       (rc_frame_overtaken_by_two_passes_with_starts_apart)
   * - police_frame_overtaken_by_many
     - A gap of 58 ns. A 60-byte 1G frame X starts at 0 and is looked up
       after nine later frames of its flow: four back to back on port 8
       from 2 ns, three on port 9 from 26 ns and two from the host at 50
       and 150 ns. With a burst of 7 every frame conforms in start order
       and all pass. With a second 1G frame L at 166 ns, looked up last,
       only L does not conform in start order, and L alone is dropped.
       With a burst of 6 only the third port 9 frame breaks the rule in
       start order, but it has passed when X is looked up, so X is the
       one dropped (it conforms in its place and would leave that frame
       short), as the model gives. Six rounds of each.
     - dv/tests/test_top_police.py
       (rc_frame_overtaken_by_many_is_judged_in_place)
   * - police_state_limits
     - The lookup engine alone, against its unit model. A frame whose
       lookup comes just under 4,096 ns after its start is judged in its
       place and one just over is dropped. A frame that started before a
       frame of its flow released from the window is dropped, and so is a
       frame looked up while the window holds 32 entries and none is
       released in its slot. With a gap of 0 each of these frames passes.
     - dv/unit/cls/test_cls.py (test_policer_lookup_late,
       test_policer_before_released, test_policer_scrub_release,
       test_policer_window_full, test_policer_gap_zero)
   * - police_model_rule
     - The model's policer on the specification's three worked examples,
       frames of one flow looked up in several orders, the exception for
       a late frame that would leave a passed later frame short of its
       gap, a gap of 0, bursts of 0 and 1, both limits (a lookup 4,096 ns
       or more after the start, and a start before a passed frame that
       has been released), the time wrap, and random sequences of frames
       looked up late. In each sequence the passed frames, in start
       order, start at least k x G - tau apart when k frames apart, and
       frames looked up in start order follow the TAT rule. The same
       model, fed the cases above through its receive path, looks the
       10G frames up first and gives the same verdicts.
     - dv/model/test_model.py (test_police_* and test_rc_*)
   * - grid_after_length_change
     - ICYCLE_LEN goes from 10,000 to 16,000 ns in the middle of a cycle,
       then to 17,801 and 20,281 ns. From 64 core cycles after each write,
       every read of ICYCLE_NUM equals cluster time divided by the new
       length, also 50 ns either side of each boundary.
     - dv/tests/test_top_timebase.py
       (icycle_length_change_restarts_the_grid)
   * - tt_launch_after_length_change
     - After the change from 10,000 to 16,000 ns, TT is enabled and a
       flow's frames are launched on ports 8 and 3 at their offsets from
       n x 16,000 ns.
     - dv/tests/test_top_timebase.py
       (tt_launches_on_the_grid_after_a_length_change)
   * - grid_after_large_steps
     - With TT disabled and a cycle of 4,096 ns, register steps of
       +22,848,097 ns and -7,881,674 ns each take effect at their
       correction point, and ICYCLE_NUM follows cluster time within 64
       core cycles. Best-effort frames from port 1 after the backward step
       are forwarded and counted, and a later step of +300 ns takes effect
       at its own correction point.
     - dv/tests/test_top_timebase.py
       (large_steps_keep_the_grid_and_forwarding)
   * - frames_across_steps
     - With TT disabled and a cycle of 4,096 ns, cluster time is stepped
       forward by 1,100 cycles and 173 ns, then back and forth by 4, 17
       and 40 cycles a few hundred ns off the grid (-16,521, +16,521,
       -69,381, +69,381, -164,128 and +164,128 ns). Across each
       correction point, from 1,800 ns before it, 40 frames of 60 bytes
       go from port 8 to port 9 with five idle words between frames. The
       bursts start 0, 32 or 64 ns later in turn, so the three backward
       steps meet the frames in three phases of the 96 ns between starts.
       Every frame is forwarded as the model predicts, RX_OK[8] and
       TX_OK[9] read 280, RX_DROP[8] and CNT_LOST read 0, and the error
       log is empty.
     - dv/tests/test_top_timebase.py
       (frames_across_backward_and_forward_steps)
   * - frames_across_length_writes
     - After the same forward step, ICYCLE_LEN is written from 4,096 ns
       to 1 ms and back twice, then to 6,151 ns and back, each write
       1,800 ns into a burst of 40 frames from port 8 to port 9. All 240
       frames are forwarded and counted with the checks above, and
       ICYCLE_NUM follows the new length after each burst.
     - dv/tests/test_top_timebase.py
       (frames_across_icycle_length_writes)
   * - frames_across_loads
     - With CS_EN, LISTEN 2 and no master sending, the synchronization
       unit loads cluster time 0 in cycle 0 whenever its listen timeout
       ends, every fourth cycle of 10,000 ns. A register step of 1,100
       cycles comes first, so the first load goes back that far. The
       synchronization model gives the time of each load, and a burst of
       40 frames crosses each of the first three. Every frame is
       forwarded and counted with the checks above, ICYCLE_NUM reads 0
       2,000 ns after each load, and SYNC_STATE agrees with the model.
     - dv/tests/test_top_timebase.py (frames_across_coldstart_loads)
   * - old_frames_dropped
     - No input at the pins holds a receive FIFO back for three
       integration cycles at the nominal rate, so the test raises TB_RATE
       to 255 ns per core cycle with a cycle of 4,096 ns. The key of a 1G
       frame then ends more than five cycles after its start. Eight frames
       on port 1 are dropped whole and counted RX_DROP[1], with CNT_LOST
       at 0 and no log entry, and four frames before and four after, at
       the nominal rate, are forwarded to port 2. The model keeps the
       nominal rate, so the test computes the counts itself.
     - dv/tests/test_top_timebase.py
       (frames_older_than_three_cycles_are_dropped)

Random traffic
--------------

The random traffic test (``dv/tests/test_top_random.py``) runs three
fixed seeds, each with best-effort, RC, TT and PCF traffic, receive
errors, host backpressure and table writes on all ten network ports and
the host at once, and one port whose best-effort queue fills and drops.
Each seed first sends one of every traffic kind (unicast, to the host,
multicast, flood, flood on an unknown VLAN, address churn with a delete,
PCF, bad FCS, runt, giant, symbol error, a 14-byte host frame, an RC
burst and an RC frame over its length limit, TT clones before and after
their original and a lost original) and the length limits (60, 1,518 and
1,522 tagged, 1,532 both ways), and fails if any kind was not sent, if a
port sent nothing, or if the model never counted one of the error and
flow counters these kinds reach.

Each seed also fails if it sends fewer than 20 multicast frames, 5 host
frames under 60 bytes or 10 frames with a VID above 255, if the model
makes no multicast copy to port 8, port 9 or the host, or no race copy to
port 8, port 9 or a 1G port, and unless the filled queue holds exactly
its limit of 48 cells in the model before its port runs again.

Near a cell limit the outcome depends on the cycles of charges, frees
and pops, which the specification leaves to the design, so the model
takes the buffer's state from the switch there. A watch samples the
class and free cell counts, each ingress port's counter events, the queue
pops with the popped entry's length and the queue-full events of the
commit stage every core cycle, at the signals between the units. The
model applies the buffer manager's rule to each charge of a frame with
every count in force from 30 core cycles before its own estimate of the
charge's cycle to 30 after, and the admission rule to each queue copy
with the cells held before and after the pops seen in the 30 cycles from
the frame's ingress event. Where the rule gives one answer over the span
the model decides. Where it gives both, the frame's ingress event
(RX_OK or RX_NOCELL) or a queue-full count of that queue decides, and a
refusal that every count in a later span forces still stands. Each seed
logs how many decisions were left to the switch. The switch admits the
copies of a commit against every copy committed before it, and its
commit order between ports can differ from the order of the model's
estimated commit times by a few cycles. The model therefore holds a
best-effort or RC frame back while a frame of another port whose
ingress event came earlier, and which has a copy to one of the same
queues, is still to be committed. The final counter check of every
top-level test reads TT_MISS of a port only when no dispatch of that port
falls due within 64 core cycles, because the model counts a miss when
its dispatch falls due and the switch up to 24 cycles later, behind the
commit stage and the counter pipeline.

A TT copy held for dispatch is sent when its commit starts in the commit
stage before its period's dispatch, and is late otherwise. The model
only estimates both times, so the watch also records the cycle in which
the commit stage takes each TT commit request and each schedule event,
from their handshakes. Where a TT commit and an event of its flow and
period lie within 60 core cycles of each other in the model, the model
takes them in the order the switch started them, and waits for the
watch when it has not yet seen the first of them start. Each seed logs
how many such pairs came up and how many the switch took the other way
round.

``make test`` runs each seed in its short form, 120 us of traffic, which
takes two to four minutes a seed in CI. The long form, ``make test-top-random-long``, runs
each seed in a target of its own, so ``make -j3`` runs them side by side.
It sends traffic for 2.5 ms and then until every stored length from 60
to 1,518 bytes untagged and to 1,522 bytes tagged, and 1,532 bytes both
ways (2,924 lengths), has been sent, for 3.5 ms at most, and fails if a
length is missing. The long form is not part of ``make test``. Its last
run, on commit 9505c96 in a clean clone, the three seeds side by side
with the gate-level run of ``make pnr`` and a CI run on the same 8-core
machine, gave:

.. list-table::
   :header-rows: 1

   * - Make target
     - Result
     - Run time
     - Frames left to the switch (charges, queue copies)
     - TT commit and dispatch pairs within 60 cycles (taken the other way)
   * - ``test-top-random-long-101``
     - pass
     - 25 min
     - 198 of 4,940, 0 of 8,579
     - 4 (0)
   * - ``test-top-random-long-202``
     - pass
     - 22 min
     - 140 of 4,905, 0 of 8,610
     - 4 (2)
   * - ``test-top-random-long-303``
     - pass
     - 27 min
     - 582 of 4,787, 2 of 8,300
     - 0

On commit 4c5efaa, and with the testbench of commit 2fdcb18 on the RTL
of the previous release, seed 303 stopped port 9's ingress for good at
1,224.3 us and seed 202 ended with TX_LATE[7] at 1 against the model's
0; ``dv/tests/FAILURES.md`` gives both cases and how they ended.

Seeds 202 and 303 had failed on commits 625d712 and 4931a9f, and in both
the switch followed the specification and the model did not. In seed 202
two clones of TT flow 103 from port 7 (their host originals lost) ended
11 ns and 75 ns before the model's dispatch of their period. The commit
stage started the first clone's commit one cycle before the dispatch for
port 5 and the second 22 cycles before, so both were sent. The model had
put each commit 40 cycles after the frame's end and each dispatch 19
cycles earlier than the switch started it, and judged both late
(FLOW_LATE[103] 0 against 2). In seed 303 the best-effort queue of port
1 ran at its limit of 512 cells, and at 1,589.28 us the switch committed
a frame of port 1 two cycles before one of port 6, both with a copy to
that queue. It admitted the first with 503 cells held and refused the
second (7 cells). The model committed them the other way round by its
estimates, admitted both, and from then on held 7 cells more than the
switch (TX_OK[1] 1,158 against 1,163, QUEUE_FULL[7] 49 against 44). The
same seed read TT_MISS[5] about 30 ns after a dispatch of port 5 fell
due, before the switch had counted it. The model now takes the switch's
commit order for best-effort and RC admissions and for a close TT commit
and dispatch, and the counter check reads TT_MISS clear of a due
dispatch (see above and the known issues). With the admission change, a
traced run of seed 303 matched the switch's decision for all 1,143 copies
to that queue. ``test_watched_admission_follows_the_switch_commit_order``
of ``dv/model/test_model.py`` fails on the old model, and its two TT order
tests fail with the span of 60 cycles set to 0.

``dv/tests/test_top_reset_random.py`` runs each reset alone under the same
traffic.

Load, refusal storm and receive reset edges
-------------------------------------------

These top-level tests compare every counter with the model at the end,
as the other top-level tests do.

.. list-table::
   :header-rows: 1
   :widths: 22 52 26

   * - Test
     - What it checks
     - Make target
   * - worst_buffer_load
     - Ports 8 and 9 send best effort to each other at line rate (120
       minimum frames, six maximum frames, then six pairs of both). Each
       1G port sends minimum TT frames at line rate that race to its
       neighbour and go to the host, every third one a PCF to its
       neighbour, and the host sends 24-byte TT frames of a flow without
       ports as fast as it is taken, so each is a single TT last write.
       Every 10G frame must reach the wire whole, RX_ABORT, RX_DROP and
       TX_ABORT of ports 8 and 9 and CNT_LOST must stay zero, and every
       frame count must match what was sent.
     - ``make test-top-load``
   * - worst_buffer_load_with_ten_g_races
     - The same load with the 10G frames sent as TT frames that race to
       the other 10G port, so that their last writes and first reads are
       in the top tier too.
     - ``make test-top-load``
   * - top_tier_at_port_line_rate
     - Every network port receives and sends at line rate while the host
       sends 24-byte TT frames back to back, one every 13 core cycles as
       its lookups are answered. Ports 8 and 9 send TT frames that race to
       each other and go to the host (60 minimum, 60 of 65 bytes, four
       maximum, then four pairs of minimum and maximum frames). The 1G
       ports start together with the same lengths, 65-byte TT frames to
       the host and minimum PCFs to their neighbour with one maximum PCF,
       so their last writes come in bursts of eight. Every eighth host
       frame races to all eight 1G ports and the others go to no port, so
       the 1G ports send race copies between the PCFs. Then every port
       sends frames of two to five cells at once, into a flow without
       ports or with a bad FCS, so that chains are freed together. Every
       frame and counter is checked against the model, and every 10G
       frame and every PCF must reach the wire whole. In the 7,085 cycles
       of the load the top of the tier is asked in 1,291 (0.18), counted
       by ``als_bm_tier_count`` on the simulator, and by count of frames
       the traffic makes 0.24 requests a cycle. The splice queue holds at
       most 4 of its 8 entries and ``link_block`` never rises. On the
       arbiter of commit ed6e913 the model, the counters and the line-rate
       assertions find nothing. The run fails only by the arbiter
       checker, ``a_fast_slot_kept`` and ``a_slow_slot_taker`` at 23.20 us
       (0.16 us into the load), ``a_repay`` at 23.32 us and ``a_wait_bound``
       of the 10G writes and reads from 23.47 us.
     - ``make test-top-tier-load``
   * - refusal_storm
     - Every network port is held in transmit reset and the host is
       stalled, every best-effort queue is filled to a QLIM of 8 cells,
       and then every network port and the host send minimum broadcast
       frames at line rate for 9 us (about 5,800 refused copies, 1.8 a
       core cycle). CNT_LOST and IRQ_STATUS.CNT_LOST must stay clear, and
       each queue's QUEUE_FULL must equal its copies less those it
       holds, both from the frames sent and from the model. The queued
       frames must then drain.
     - ``make test-top-load``
   * - xgmii_terminate_word_after_receive_reset
     - The receive reset of port 9 is released so that edge 3, the
       MAC's first sample, takes the terminate word of a frame that
       started in reset (terminate in lane 0, then lane 5). Each such
       frame must be dropped and counted RX_DROP exactly once, and the
       frame after it must pass.
     - ``make test-top-reset-edges``
   * - xgmii_error_word_then_next_frame
     - Port 9's pins are driven word by word: a frame whose terminate word
       a PHY replaced by error characters, and the next frame at once. A
       next frame that starts in lane 4 after idles (in the next word, or
       in the same word after an error in lane 0) must pass, and one that
       starts in lane 0 of the next word must be dropped whole and counted
       RX_DROP once, as the XGMII receive rules say.
     - ``make test-top-reset-edges``

Resets and counter commands
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 52 26

   * - Test
     - What it checks
     - Make target
   * - transmit_reset_with_frames_in_fifo_ten_g,
       transmit_reset_with_frames_in_fifo_one_g
     - Six host frames of 300 to 1,000 bytes go to port 8 (10G) or port 3
       (1G), the third of 300 bytes. The port's transmit reset comes while
       the third is on the wire, 60, 80 and 100 core cycles after its
       start on port 8, and 60, 780 and 840 on port 3, where the 1G FIFO
       holds the next frame only near the end of the third. The reset is
       held for 5, 40 and 100 port cycles. The frames that leave whole are
       counted on the wire and must be in order. TX_ABORT must equal the
       frames that never left whole, and TX_OK lie between the frames that
       left whole and the frames sent. On the RTL before this release two
       frames were lost for one TX_ABORT.
     - ``make test-top-port-reset``
   * - counter_commands_out_of_range_and_flow_wrap
     - COUNTER commands with op 2 to 7 on RX_ABORT[3] end with ERROR and
       leave its count. READ and WRITE of RX_OK[11], TX_OK[15],
       RX_DROP[11], RX_NOCELL[4], QUEUE_FULL[44], TT_MISS[11], RX_OK[1023],
       the synchronization counters just outside their indexes and code 28
       end with ERROR. FLOW_MAXLEN of an RC flow with a maximum length of
       64, written to 2^32 - 2, reads 1 after three 114-byte frames from
       port 0, 5, 6, 7, 8, 9 or the host. On the RTL before this release
       the first five ranges were written and read back, and ports 6 to 10
       read 2^32 + 1.
     - ``make test-top-regs``
   * - core_reset_released_at_any_phase
     - rst_n is released 20 ps before a clock edge, 20 ps after one and in
       mid-cycle, each time in mid-traffic, with an AXI4-Lite read of
       SEQ_WINDOW and a write of SWITCH_MAC_LO offered in the first cycle
       after the release. Both are taken one cycle later than in normal
       operation, the read returns the reset value and the write lands.
       Frames between ports 0, 8 and the host then pass, and every counter
       matches the model.
     - ``make test-top-reset``

Race clone start
----------------

``test_top_targets`` times each race clone on its port from the last
byte of its original on the ingress wire, or from the end of the clone
ahead of it when the port was still sending one. Every clone must start
within 64 core cycles, and the worst clone of each egress speed is
printed as a target line.

.. list-table::
   :header-rows: 1
   :widths: 22 52 26

   * - Test
     - What it checks
     - Make target
   * - race_clone_latency
     - Flows from ports 0, 1 and 2 (200-byte originals) and port 8
       (1,500-byte originals) race to ports 3 and 9, and the four
       originals end together in eight cycles while ports 5 to 7 carry
       best effort. 32 clones on each port, worst 59.9 core cycles on
       port 3 (1G) and 56.5 on port 9 (10G).
     - ``make test-top-targets``
   * - race_clone_latency_at_minimum_frame_load
     - Ports 0 (1G) and 8 (10G) send originals of 60 and 1,518 stored
       bytes that race to the idle ports 3 (1G) and 9 (10G), while every
       other network port and the host send minimum frames at line rate,
       so the lookup engine and the buffer calendar run full. Six pairs
       of minimum originals end with port 8's 900 or 40 ns before port
       0's, together, or 12, 150 or 900 ns after it. Then a 1,518-byte
       original from each port ends while both race ports are idle. 14
       clones on each port, the worst of each ingress speed, length and
       egress speed logged, worst 58.3 core cycles on port 3 and 54.8 on
       port 9, both after originals from port 0.
     - ``make test-top-targets``

Neither test puts TT or PCF commits other than the originals' ahead of an
original's commit, or top-tier buffer requests other than the originals'
and clones'.

XGMII line rate and receive gaps
--------------------------------

Ports 8 and 9 are driven word by word (``XgmiiLanes`` and ``drive_xgmii``
in ``dv/tb/als_env.py``), and the model's XGMII receive rules
(``xgmii_receive``) find the frames, their errors and outcomes in the
same words. Every frame the two ports send to each other is checked
against the model, and every counter is compared at the end. Every gap
between two frames on each transmit wire is checked against the deficit
rule. A gap longer than the rule gives is taken as a frame that was not
ready, after which the count starts again from 0. Any other gap fails,
and so does a start outside lanes 0 and 4 or a run of gaps more than 3
bytes from 12 a gap. In the line-rate tests a frame must not start late
once the first frame's wait and four minimum frames have passed since
its end on the ingress, and the same checks run on the receive pins,
where the stimulus must pass them with no late start and with the start
times told to the model.

.. list-table::
   :header-rows: 1
   :widths: 22 52 26

   * - Test
     - What it checks
     - Make target
   * - minimum_frames_at_line_rate
     - Ports 8 and 9 send minimum frames to each other at line rate, with
       the transmit rule's gaps and lane-4 starts (600 frames a port, 2,000
       with ``ALS_XGMII_LONG=1``). No frame may be dropped. Each egress must
       keep the pace of its ingress: no frame may start more than four
       minimum frames later than the first frame's wait and the ingress
       spacing allow, and the backlog (frames ended on the ingress less
       frames ended on the egress, sampled every 100 ns) may pass the one
       at that pace by at most four frames.
     - ``make test-top-xgmii``
   * - mixed_frames_at_line_rate
     - The same with lengths of every residue modulo 8 from 60 to 155
       bytes and every ninth frame of any length to 1,532 (250 frames a
       port, 2,000 in the long form).
     - ``make test-top-xgmii``
   * - shortest_receive_gaps
     - Both ports receive frames back to back whose terminate falls in
       each lane 0 to 7, each followed by the next start at the shortest
       gap into lane 0 and into lane 4, and after a terminate in lanes 4
       to 7 also into lane 0 one word later (20 cases in shuffled order,
       four times). A lane-0 start 1 to 4 bytes after the terminate may
       be received or dropped. Each such frame must then leave the other
       port once or be counted RX_DROP, and the counters take the
       outcome seen. Every other frame must pass, and once the backlog
       holds a frame, no egress frame may start later than the rule.
     - ``make test-top-xgmii``
   * - start_inside_a_frame
     - On both ports, twelve frames are cut by a start character right
       after their data (from a lane 0 or lane 4 start, into lane 0 or
       lane 4, after 65 to 95 frame bytes). Each cut frame must be
       counted RX_SYMBOL, and the frame the start begins must pass.
     - ``make test-top-xgmii``

In ``make test`` the module runs in its short form. The long form is run
by hand with ``ALS_XGMII_LONG=1 make test-top-xgmii``.

Synchronization rules at the pins
---------------------------------

Each test compares the switch's counters, states and compressed frames
with the synchronization model running the same masters.

.. list-table::
   :header-rows: 1
   :widths: 22 52 26

   * - Test
     - What it checks
     - Make target
   * - relay_and_compressed_frame_under_host_frames
     - Two switches (D 3,000 ns, L 28 us) whose hosts send back-to-back
       1,522-byte frames the whole time. Every relay of switch b and every
       compressed frame of switch a that reaches the other switch carries
       a transparent clock equal to its residence and at most D, and is
       accepted there. Master 3 waits 2,200 ns on its link, so switch b
       must drop its relays as RELAY_LATE instead of sending them late.
       The compressed frames' membership at b's ports, every
       synchronization counter of both switches, and the host frames
       (each either delivered or counted RX_ABORT, none of at most 224
       core cycles cut) are checked.
     - ``make test-top-sync-two``
   * - integration_without_corr_en_while_tt_enabled
     - A write of RESTART while EN is clear changes nothing. With CORR_EN
       clear and TT enabled the switch integrates on four masters and
       runs stable on their time line, while its cluster time stays, no
       load is refused and SYNC_LAST_CORR stays zero.
     - ``make test-top-sync``
   * - integration_cycle_members_in_compressed_frame
     - Five masters at -300, +40, +90, +130 and +205 ns: the compressed
       frame of the integration cycle carries exactly the three of the
       candidate (window up to +100 ns). The frame at +130 ns, between
       the window's end and the close, is neither a member nor counted,
       and the one at +205 ns, after the close, is out of schedule
       (SYNC_WINDOW).
     - ``make test-top-sync``
   * - acknowledge_without_corr_en_then_silence
     - With CORR_EN clear a listening switch takes an acknowledge's time
       line without moving its cluster time, and nothing follows. The
       first close on that line counts no cycle, so the switch returns to
       listening after three more bad cycles, when the model does.
     - ``make test-top-sync``
   * - tentative_two_counts_from_the_cycle_after_the_acknowledge,
       tentative_four_counts_from_the_cycle_after_the_acknowledge
     - The switch (CS_EN, L 12 us, D 2,000 ns) sends its own coldstart in
       cycle 0, three masters acknowledge it in cycle 1 on its time line,
       and from cycle 2 on one master sends integration frames. The
       acknowledge's own cycle is no bad cycle, so with SYNC_TIMERS.TENTATIVE
       t the switch is listening in cycle 1 + t (t = 2 and 4), as the
       protocol model counts, with no clique. On the RTL before this
       release it was listening in cycle t.
     - ``make test-top-sync``
   * - tentative_one_keeps_the_acknowledge_cycle
     - The same start with TENTATIVE 1 and all three masters sending
       integration frames from cycle 2 on. The switch stays tentative
       through cycle 1 and is stable in cycle 3, after two good cycles. On
       the RTL before this release it returned to listening at the close
       of cycle 1 and integrated in cycle 2.
     - ``make test-top-sync``
   * - relay_queue_full_losses_and_later_relays
     - Back-to-back 1,500-byte host frames hold the frame builder for one
       relay each. Long-lived relays wait at the head while short-lived
       ones die behind them and the queue of 32 fills (RELAY_FULL).
     - ``make test-top-sync``
   * - host_stall_while_unit_frame_waits
     - A relay that waits for a host frame with 40-cycle stalls cuts it
       after 224 core cycles, and one that waits for a stall of 2,000
       cycles cuts it after 64; each cut counts RX_ABORT on port 10.
     - ``make test-top-sync``
   * - pcfs_permanent_as_a_load_starts
     - A listening switch takes an acknowledge's time line when it becomes
       permanent, and seven integration frames of that cycle become
       permanent 3 to 21 ns after it. Each must be judged after the load:
       SYNC_SEEN 0xFE and the compressed frame of the cycle with members
       0xFE. On the RTL at the start of this release two of them were
       dropped without a count.
     - ``make test-top-sync``

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs listed in
``dv/formal/proofs.tsv`` on the real modules, with parameters reduced
where a size would make a proof intractable, four at a time
(``FORMAL_JOBS``). Any result but
a pass fails the target, a time-out or an undecided proof included. A
harness in ``dv/formal`` drives the module's inputs freely within the
rules of its neighbours, which it states as assumptions, and keeps ghost
state of its own. Each property is also a concurrent assertion in the
unit's bound checker, so every simulation checks it, and so are the
rules that the median, state machine, frame table, lookup engine and
counter engine proofs assume about their neighbours. The ``abc pdr``
tasks turn off the time slices by wall clock that SymbiYosys gives
``pdr`` by default, so a proof takes the same steps under any load:
with the slices, ``fwd_window_prove`` took 55 to 102 s in four runs
here and did not finish within its 900 s time-out in one CI run on
another machine; without them it took 56 to 64 s in four runs here, each
taking the same steps (three of ABC alone on the task's model, one of
``dv/formal/run_formal.py``). A cover task
for each harness shows
that the situations named below are reached. The times below are those
of the runs made while each harness was written, on a shared and
heavily loaded machine. The last ``make formal`` alone, on commit 420805e
with four proofs at a time, passed all 37 tasks in 9 min 20 s (26 min of
processor time), and the CI run on commit bbade95 passed them as well.

.. list-table::
   :header-rows: 1
   :widths: 32 18 12 22 16

   * - Property
     - Unit and parameters
     - Engine
     - Proved or bounded
     - Result (``make formal``)
   * - The median of the values inserted since the last clear has at
       least f+1 of them at or below it and f+1 at or above it, for every
       count k from 1 to 16 and beyond (f from the unit page's table). It
       comes two cycles after the take, with ``median_count`` equal to
       the smaller of k and 16. The harness compares each value with a
       probe chosen once, so the property holds for every result.
     - ``als_sync_median``, ``VALUE_W`` = 6, and again at 32
     - smtbmc with yices
     - proved, k-induction of depth 4, strengthened by the order of the
       kept values
     - pass, 4 s (6 bits) and 46 s (32 bits)
   * - The state machine leaves a state only by a transition of the
       specification's state table, taken on the events of the cycle
       before. EN clear gives disabled, and no state beyond 6 is reached.
     - ``als_sync_fsm``, full size
     - abc pdr
     - proved
     - pass, 2 s
   * - A tracked queue pops in admission order and never loses or
       duplicates an entry. Two admissions chosen freely are marked; a
       marked entry shows at the head only while it is queued, the second
       only after the first has been popped, and a head shows only while
       an entry is queued. Pushes and pops meet on the queue, and the
       pool fills. The runs of any length add invariants of the whole
       unit, listed below the table.
     - ``als_qm``, ``POOL_W`` = 2 (four entries), 44 queues, command
       FIFOs of 8. Two queue types to the tracked port and one other,
       all named: best effort on port 10 (tracked) with race or RC, and
       PCF on port 0 (tracked) with RC or race, the other port being 0
       or 10. Every queue type to the tracked port and one other, both
       chosen freely, in the bounded run.
     - smtbmc with yices; abc bmc3 for the bounded run
     - proved, k-induction of depth 1 (``low``, ``high``, ``low_mixed``
       and ``high_mixed``); bounded, depth 11 from reset (``bmc``)
     - pass, 73 s, 95 s, 110 s and 92 s; 96 s bounded
   * - No queued entry is lost: once every command has its release and
       nothing has been admitted, released or popped for six cycles, a
       tracked queue that holds an entry shows a head.
     - as above
     - smtbmc with yices; abc bmc3 for the bounded run
     - proved, k-induction of depth 8 with the order and the invariants
       assumed (the four ``_settle`` tasks); bounded in the ``bmc`` run
     - pass, 32 s to 39 s each
   * - A frame is freed exactly when its last reference is taken, at once
       for a count of zero and in the cycle after its last release
       otherwise, with the tail, cell count and class of its commit. A
       free therefore never meets a count of zero, and no frame is freed
       twice or left behind.
     - ``als_bm_ftab``, ``CELL_ADDR_W`` = 3 (eight heads)
     - abc pdr
     - proved
     - pass, 41 s
   * - The allocator hands out a cell only while it is free, answers one
       asking port at a time and never refuses the free of a chain, and
       three cycles after its last answer its free count equals the
       ghost count of free cells, so no cell leaks and none is counted
       twice. Cells come from the counter first and then from the free
       list through the link table. Every cell is in exactly one place,
       and the free count with its pending change always equals the
       cells not yet used, in the supply queue, on the free list and in
       the splice queue.
     - ``als_bm_alloc`` with the link table of ``als_bm``,
       ``CELL_ADDR_W`` = 2 (four cells), with the quota and reserve
       tests cut (their results free)
     - smtbmc with yices
     - proved, k-induction of depth 2
     - pass, 54 s
   * - Every cell of the buffer manager is free, held by the port that
       builds a frame in it, or referenced by a committed frame until its
       last reference is released. A step hands out only a free cell, a
       dropped chain holds only cells of its port, a commit takes only
       held cells, and the frame table frees exactly the cells of a frame
       when its last reference is taken (at once for a count of zero), so
       a free never meets a count of zero and no cell is freed twice.
       Three cycles after the last answer or free, the free count equals
       the ghost count of free cells, so no cell leaks. Ports 8 and 9
       step, drop, charge and commit frames of up to three cells with up
       to three references, egress and the filter release them in any
       split, and port 8 reads any cell. Every cell is in exactly one
       place, and each frame table entry holds the ghost count, tail,
       cells and class of its frame.
     - ``als_bm``, ``CELL_ADDR_W`` = 2 (four cells), with the arbiter's
       pick and the allocator's quota and reserve tests cut (their
       results free)
     - smtbmc with yices
     - proved, k-induction of depth 2
     - pass, 175 s
   * - Every request of the buffer arbiter is granted within its bound,
       counted from the cycle it is raised to its grant: 8 cycles at 10G,
       79 at 1G and 75 for the host when the requester owes no slot at
       the raise, and 15, 118 and 77 when it does. A network port's write
       never starts owing a slot. One requester, chosen freely once, is
       watched while the others ask freely. Ghost debts kept from the
       grants, and the cycle of the own or the taker's slot that the
       request waits for, make the bound inductive.
     - ``als_bm_arbiter``, full size, ``link_block`` low
     - smtbmc with yices (10G) and bitwuzla (others)
     - proved, k-induction of depth 3, in two tasks (10G requesters and
       the others)
     - pass, 58 s (10G) and 112 s (others)
   * - ``link_block`` stays high for at most 2 cycles plus one for every
       ingress free answered while it is high, and the splice queue never
       holds more than 7 of its 8 chains. Every port asks any operation,
       and the cover task reaches a run of 2 cycles with no free.
     - ``als_bm_alloc``, ``CELL_ADDR_W`` = 2 (four cells)
     - smtbmc with yices
     - proved, k-induction of depth 6
     - pass, 13 s
   * - Every commit request taken gives ``reference_valid`` exactly five
       cycles later with its own head cell, as the commit stage page's
       latency table states, whatever its verdict, copies and table state,
       under any load: commits of every port in any cycle, schedule
       events, table accesses and sweep steps.
     - ``als_rfilt``, ``FLOW_W_P`` = 1 (two flows)
     - abc pdr
     - proved
     - pass, 49 s
   * - A copy of a flow is accepted only when the flow is not in step
       (the first copy after reset, after SEQ_RESYNC idle sweep visits or
       after a table write that clears ``FS_SYNC``), or when its sequence
       number lies 1 to W ahead of the last accepted one, modulo 2^16. No
       number is therefore accepted twice between resynchronizations,
       across the wraparound and for a clone that arrives after the next
       original too. A reference window per flow, moved by every accept,
       sweep visit and table write in the order they start, is compared
       with each accept of the judge stage.
     - ``als_rfilt``, ``FLOW_W_P`` = 1 (two flows), 16-bit sequence
       numbers
     - abc pdr
     - proved
     - pass, 253 s
   * - A held frame that a release event has launched on a port gives no
       second launch request there: a later dispatch event of the same
       flow, port and period that matches the same hold slot launches
       nothing, as long as the slot holds that frame (it is neither given
       up nor taken by a new frame).
     - ``als_rfilt``, ``FLOW_W_P`` = 1 (two flows)
     - abc pdr
     - proved
     - pass, 70 s
   * - Every granted lookup is answered on ``lookup_result_valid`` exactly 8 cycles
       (``CLS_LATENCY``) after its grant, with its own port, and a request
       of port 8 or 9 made after ``init_done`` is granted within 8 cycles
       of its first cycle, under any mix of requests, table commands and
       scrub steps.
     - ``als_cls``, full size, with the hash table, flow table and time
       units cut (their outputs free)
     - abc pdr
     - proved
     - pass, 7 s
   * - Every counter read ends in time for TBL_STATUS.BUSY to fall within
       ``CNT_READ_BOUND`` = 12 cycles of the edge that takes the GO write,
       whatever the events of all 27 streams and the pulses. The command
       starts a cycle after that edge and BUSY falls a cycle after
       ``command_done``, so ``command_done`` must come at most 11 cycles
       after the start.
     - ``als_regs_counters``, full size, with the RAMs and the count
       update cut (their outputs free)
     - abc pdr
     - proved
     - pass, 34 s

Each proof assumes these rules of its neighbours.

* Median: no take in the cycle after a take, and no insert in a take
  cycle or the cycle after it, because the second cycle of the sum reads
  the kept values again. ``a_median_take_alone`` in
  ``als_sync_ctrl_checker`` asserts the rule in simulation.
* State machine: a coldstart comes only with CS_EN in listening,
  coldstart sent, waiting for acknowledge or tentative; an acknowledge
  only in listening, waiting for acknowledge or tentative; an integration
  only in listening, coldstart sent or waiting for acknowledge; an
  acknowledge sent only in acknowledged. The ``a_fsm_*_states``
  assertions of ``als_sync_fsm_checker`` check them in simulation.
* Frame table: a frame is committed only while it holds no reference,
  and a release returns at least one of the references still held and
  no more. ``a_ftab_commit_new`` and the two ``a_ftab_*_release_held``
  assertions of ``als_bm_ftab_reference_checker`` check this in
  simulation, next to the proved rules.
* Allocator: ports 0 (1G) and 8 (10G) build frames of up to three cells
  with pre-class steps and free them whole; their chaining links are
  written while ``link_block`` is low, and egress link reads come at any
  time. The other ports stay idle, and the quota and reserve tests
  decide freely, as in the proof of the whole unit. Class charges and
  commits are not driven, because the frame table proof covers the
  references. The allocator's properties are asserted in simulation by
  ``a_alloc_free_cell``, ``a_chain_in_use`` and ``a_free_count`` of
  ``als_bm_checker``, and its count and queue invariants by
  ``a_free_queued``, ``a_pending_free``, ``a_supply_pointers``,
  ``a_splice_pointers``, ``a_list_length`` and ``a_operation_request`` of
  ``als_bm_free_checker``.
* Arbiter: each request is held until its grant and keeps its place in
  or out of the tier, and ``link_block`` stays low, because its own proof
  bounds it. Only the corollary that a network port's write never starts
  owing a slot also assumes that a 10G port raises its next write at
  least 8 cycles, and a 1G port at least 118 cycles, after it raised the
  last write of a frame. ``a_tier_kept`` of ``als_bm_request_checker``,
  bound to every ingress and egress port, asserts the first rule in
  simulation, and ``a_wait_bound`` of ``als_bm_arbiter_checker`` the
  bounds for every request that kept its tier and that ``link_block``
  did not hold back. The
  write gap is not asserted. The ingress unit tests feed frames faster
  than line rate, and a trial assertion of it failed in six of the ten
  tests of ``make test-ingress``, though not in
  ``test_line_rate_receive_under_top_tier``.
* Splice queue: an ingress holds its accounting request until the answer
  and asks only the three operations, the frame table frees a frame only
  when the queue held 5 or fewer chains in that cycle or in the cycle
  before with no free then, and a link write comes only in the cycle
  after one without ``link_block``. ``a_splice_bound`` and
  ``a_link_block_bound`` of ``als_bm_link_block_checker`` assert the
  properties in simulation.
* Commit stage, filter window and hold and release: commits and events
  come after ``init_done``, an event holds with its fields until taken,
  ref and release readies are high, the command FIFOs have room for four,
  and the configuration holds still with W below 2^15. Copies that ask in
  one cycle carry the same fields, and flow numbers keep their unused bits
  zero. Launch readiness, table requests, sweep pulses and cycle numbers
  are free. ``a_sev_stable`` of ``als_rfilt_checker`` checks the event
  rule in simulation. The readies, the room of four and the still
  configuration are limits of the proofs, not rules that a checker
  asserts, so a stalled buffer manager or a configuration change while
  frames flow is outside them. The checker repeats the properties as
  ``a_commit_latency`` (a lone commit), ``a_commit_reference`` (a commit
  taken while the reference queue is empty and ``reference_ready`` stays high),
  ``a_accept_resync``, ``a_accept_ahead`` and
  ``a_release_then_dispatch``.
* Queue manager: admissions come after ``init_done`` and only with room
  in the command FIFOs, a release (``enqueue_go_valid``) only for a
  written command of its FIFO, and pops only of non-empty queues. To keep
  the proof within its time, admissions go to the tracked port and one
  other, every frame is one cell, the pool reserves are zero and the
  queues' cell limits are open, so the pool is what fills a queue. The
  runs of any length also name the ports and admit two queue types, as
  given above.
* Buffer manager as a whole: each port asks one operation at a time
  and holds it until its answer, writes a chaining link (held until
  granted) before its next operation, and commits a frame only after a
  granted charge, holding the commit until ``reference_ready``. A refused free
  is asked again. Releases name a live frame and return at least one of
  its references and no more. The arbiter's pick is replaced by a free
  choice of one asking requester that ``link_block`` does not hold back,
  which contains every grant of the real arbiter, and the allocator's
  quota and reserve tests decide freely, because the pre-class reserves of
  the eleven ports (28 cells) exceed the four cells and no charge would
  pass otherwise. Cell accounting does not depend on those decisions.
  ``a_commit_held``, ``a_drop_unreferenced`` and ``a_free_referenced`` of
  ``als_bm_checker`` repeat the cell states in simulation, next to
  ``a_alloc_free_cell``, ``a_chain_in_use`` and ``a_free_count`` and the
  frame table's ``a_ftab_free_when_due``. ``a_ftab_entry_read`` of
  ``als_bm_ftab_reference_checker`` repeats the frame table invariant on
  the read of each release: the entry holds the ghost count plus the
  release's own count, and the tail, cells and class of its commit.
  ``a_ftab_splice_room`` repeats that a release under way leaves room for
  its free in the splice queue.
* Queue manager, loss of an entry: ``a_no_lost_entry`` of
  ``als_qm_checker`` repeats the property in simulation for all 44
  queues, after 256 quiet cycles instead of six, because at full size the
  two command FIFOs can take 176 cycles of appends. ``a_append_free``, ``a_refill_front``, ``a_list_listed``,
  ``a_free_places``, ``a_free_pointers``, ``a_room_free``,
  ``a_command_words``, ``a_occupancy``, ``a_class_counts`` and
  ``a_release_count`` repeat the invariants of the proofs at full size.
  The checker follows each list's pool entries from the appends and
  refills instead of walking the link RAM, so the words that a refill
  reads are checked only through the order of the pops. The marked
  entries and the zero reserves belong to the harness and have no
  counterpart.
* Lookup engine: a request holds until its grant, and a port asks again
  no sooner than ``CLS_REQUEST_GAP`` = 10 cycles after its grant.
  ``a_valid_held`` and ``a_request_gap`` of ``als_cls_checker`` assert
  both in simulation, and ``a_lookup_latency``, ``a_response_port`` and
  ``a_fast_wait_8`` and ``_9`` repeat the properties.
* Counter engine: one command at a time as a one-cycle pulse, only once
  the banks are clear. Its number holds from the cycle before it and its
  operation, which GO itself writes, from its start, both until its end.
  ``als_regs_checker`` asserts these rules next to the read bound, which
  it now counts as the proof does (it allowed 12 cycles from the start
  before).

The queue order proofs close by induction, so they hold for runs of any
length after reset and need no argument about the longest sequence. The
harness states invariants over the real module's registers and RAM words
that describe every reachable state at the reduced size:

* Every pool entry is in exactly one place: on one queue's list, not yet
  used (at or above the free list's counter), freed and waiting in the
  free RAM, being read from it, or ready in the flops. The places add up
  to the four entries, and together they hold every entry.
* Each list reaches its tail within four links of its head, a queue that
  no admission reaches holds nothing, and a refill under way reads the
  head of its list, with the link that the RAM or the one-entry bypass
  returns.
* The tracked queue's ghost count equals its head register, its list and
  the copies still to be written from the command FIFO, and the marked
  entries lie among them in admission order. Every queued entry carries
  only its mark.
* The pool counts equal the copies queued per class, with the last
  cycle's grants, which the unit counts one cycle late, and the room never
  exceeds the free entries.
* Each command FIFO holds its released commands and those still waiting
  for release, each with a port mask that is not empty and a queue type
  of its own FIFO, and the FIFO being served follows the release counts.

With these, one step of induction closes. The settle property needs its
six quiet cycles inside the induction window, so its runs assume the order
and the invariants, which the order runs of the same configuration prove,
and close within depth 8.

The induction runs name the tracked queue, the other port and a second
queue type, because with the ports chosen freely the solver had not
finished after 8 minutes. The ports differ only in priority: refill goes
to the lowest queue that needs one, and the append pick and the pool room
go by the lowest port. The ``low`` runs put the tracked queue (port 10,
best effort, in the low command FIFO) last in every priority, and the
``high`` runs put it (port 0, PCF, in the high command FIFO) first. The
second type comes from the other command FIFO in ``low`` (race) and
``high`` (RC), so both FIFOs and the order in which they are served take
part, and from the same FIFO in ``low_mixed`` (RC) and ``high_mixed``
(race), so one FIFO holds commands of two queue types. Together they
give every class of the pool counts. A run with every queue type on the
two named ports had not finished after 9 minutes, so all four types at
once and freely chosen ports are only bounded: the ``bmc`` run admits
every type to the tracked port and one other, both chosen freely, and
leaves the invariants out to reach depth 11. Its cover task reaches a
push and a pop of the tracked queue in one cycle at step 6,
the tracked queue holding the whole pool at step 7, the second marked entry
popped after the first at step 8 and an entry handed out again from the
free list at step 9, so the depth of 11 checks each of these for at least
one cycle. It does not cover that configuration's longest sequence, in
which a command FIFO of eight commands to up to eleven ports takes up to
88 cycles of appends. The known issues list this shortfall.

A trial on a copy of the unit whose command FIFOs never narrow the head
command's remaining ports, so that a command keeps appending a port it has
already written, made the ``low`` and ``high`` runs fail their induction
step within seconds. A bounded run of the ``low`` configuration on that
copy failed an invariant at step 6 from reset, where the earlier bounded
run with one queue type caught the fault on the order at step 11.

The times of the queue manager runs come from one run of ``make
formal``'s script with only these proofs, two at a time, on the shared
machine (a load average of about 9 on eight cores). The
one-queue cover task shows the queue filling with the whole pool and
draining twice at step 24, which spends the never-used pool entries and
wraps the free list. The ``low`` runs contain that sequence, because their
other port may stay idle. A trial cover run with the assumptions of each of
the four named configurations, which ``make formal`` does not repeat,
reached the same four situations as the bounded run's cover at steps 6 to
9, so no configuration's assumptions leave its proof empty.

The buffer manager and allocator proofs close by k-induction of depth 2,
so they hold for a run of any length after reset and need no argument
about the longest sequence. Each harness asserts invariants that describe
every reachable state, so the step from one cycle to the next closes.
Every cell is in exactly one place: not yet used (at or above the
allocator's fresh counter), in the supply queue, on the free list, in a
chain of the splice queue, in the answer of a step, held by a port as its
spare or in its frame, or in a frame of the frame table that still holds a
reference or is being freed. The free list, each chain of the splice queue
and each frame are walked through the real link table and must end at
their recorded tail, so a wrong link shows as a cell in no place or in
two. The ghost state of each cell matches its place. The free count plus
its pending change equals the cells in the allocator's queues, and the
pending change is the last frame table free plus the answer under way.
Each frame table entry holds the ghost tail, cells and class, and the
ghost count plus any release under way. The allocator's decision stage
carries the asking port's own operation, a dropped chain is whole in the
splice queue when its answer comes, and no chaining link is in flight for
a port that asks or commits. Two deliberate faults in a copy of the
allocator, a splice that links to the head plus one and a pop that keeps a
stale head, each failed the induction step of the whole-unit proof.

The whole-unit cover task reaches a commit with three references at step
15, the last release of a frame at step 16 and a cell of a released frame
handed out again at step 21. The allocator's harness leaves the frame
table out, so its free of a committed frame (``release_free_*``) is not
driven there. Its cover task hands out the first cell at step 5, frees the
first chain at step 13 and hands out a freed cell again from the free list
at step 16. It does not reach a full splice queue (``link_block``), class
charges, or more than two asking ports. The whole-unit proof adds the
charges and the frame table's frees.

The arbiter proof settles the calendar bounds of the buffer system page,
with one correction made there. A request raised while its requester
owes a slot loses the next own slot to the repay, and the egress raises
such a request for the second word of every frame whose first read took
a slot. The cover task shows a 10G read granted 9 and 15 cycles after it
was raised, and a request that owed nothing granted after 8. The earlier
trial that saw port 8's write wait 9 cycles let every port ask freely,
so a write could start while its port owed a slot. The frame gap keeps
network writes from doing so, at 1G unless the ingress stalled for more
than 43 cycles first. The ``link_block`` proof covers the splice queue
alone, with the frame table and the ports as free neighbours, so the
page works out from it how long a run can last under frame timing.

The filter window and the hold-and-release path are proved for any
length by property-directed reachability, which finds its own invariants
over the flow state RAM and the forwarding of stages 2 and 3, so no depth
needs arguing. Both harnesses let every port commit in any cycle next to
events, table accesses and sweep passes. They leave out the sweep's own
timing (a pass is taken whenever the unit starts one) and the buffer and
queue managers beyond the room and grants of their interface. The window
proof checks accepts only, not that every copy inside the window is
accepted. The integration cycle number is free in both, so it can jump
by any amount. With such numbers a first form of the release proof,
which followed the flow rather than the slot, failed at step 19: the
sweep gave up the released slot, and the dispatch of the same period
then matched the other slot, whose due period had the same low 8 bits,
and launched that frame. The proof therefore follows the released slot.
With cycle numbers that advance by one at each pulse, the live slots of
a flow lie within 256 periods and a passed slot is given up by the next
sweep pass, so two slots should not match one event, but that is
reasoning and not proved.

The window's cover task reaches an accept across the wraparound, one
exactly W ahead, a resynchronization after idle sweep visits and a copy
one behind the last accept refused at step 7. The release cover reaches a
dispatch of the released slot at step 10, and the commit cover three
commits in a row at step 9 and a reference next to a launch request and
a release at step 11. The times of the commit stage, lookup and counter
rows come from one later ``make formal`` on the shared machine under a
load of about 20, in which the ten tasks of these five harnesses took
605 s of proof time in all. The window proof took 447 s in another run
under that load.

The lookup and counter proofs cut the units that only carry data (the
lookup engine's hash table, flow table and time units, the counter
banks' RAMs and count update), so their outputs take any value. The
proved properties do not read those values, and a free value stands for
every value the real unit could give. Reaching a lookup or a counter read
needs the reset sweep to end first (2,048 and 2,576 cycles), so each
cover task cuts ``init_done`` or the banks' clear flag as well. Their
covers then reach a 10G request granted after 8 cycles of waiting at step
11 and a counter read over three banks that ends 10 cycles after
its start at step 13. The proofs themselves start from reset and
keep the sweep.

The proofs were also run against changed copies of the RTL: a median that
drops one value too few at k = 5, a state machine that goes from waiting
for acknowledge to tentative at a cycle start, the command FIFO above,
a frame table that frees only when the count is below the released
references, and an allocator that splices the chain's head plus one, each
failed. So did a filter window that takes an equal stored number as
below the copy's (a duplicate accepted, step 7), a release that leaves
its port pending (step 16), and the commit latency proof under load when
its harness expected four cycles instead of five (step 9). The lookup
and counter covers, with the sweep cut, reach a 10G wait of 8 cycles and
a read of 10, so bounds one lower would fail. Those two were not run as
changed copies.
An arbiter that serves a 10G owner ahead of its repay failed the arbiter
proof, with a trace from reset at step 5 in which a creditor is not
served in its debtor's slot. An allocator whose ingress frees go into
the splice queue up to 7 chains left the ``link_block`` proof undecided
(its induction failed, and no trace was found within 16 cycles), which
fails the target too. The arbiter cover task reaches waits of 8, 9 and
15 cycles at 10G and the ``link_block`` cover a run of 2 cycles, so those
bounds could not be one lower. The 1G and host bounds are not covered,
because their waits are far beyond the cover depth of 24.

Cover points
------------

Each cover point is a named ``cover property`` in a checker of its own,
bound to the unit it watches (``dv/checkers/als_*_cover.sv``), so the
designers' checkers stay as they are. The top-level suites take every
checker, and each unit suite takes the cover checkers of its units.
``make coverage`` runs every suite of ``make test`` on Verilator, which
records each cover property as a user point, and adds up the hits of a
point over every instance (all ports, say) and every suite. It writes
each point with its hits to ``build/coverage/cover.txt`` and fails when
a point has no hit and is listed neither in ``dv/coverage/unreachable.txt``
nor in ``dv/coverage/known_misses.txt``, each entry with its reason. The
simulator of ``make test`` compiles the same properties but counts no
hits.

Most points are taken at the unit that raises the event, so a unit bench
counts as well as a top-level test. The receive errors, the filter and
admission drops, TT_MISS and the refused offset step are taken from the
counter events where they enter the register block, and only top-level
tests reach them there, because the register bench drives those events
itself. A reset point of a port samples the core reset in that port's
clock to find the edge at which it fell.

The hits below are those of ``make coverage`` in the ``.ci/run`` of
commit bbade95 in a clean clone, which ran 417 tests in 50 make targets (the
long suites in parts), none failing, and hit all 96 points, so no point
is listed as unreachable or as a known miss. A ``make coverage`` alone on
commit 4931a9f gave the same hits and the same line and branch figures.
The policer's points, added later, are in a table of their own below.

Corner cases of the requirements
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 46 14

   * - Cover point
     - Hit when
     - Hits
   * - ``cover_corner_clone_after_original_across_wrap``
     - A TT copy is judged stale at commit while its number lies
       behind the flow's last accepted number across the wrap from
       65,535 to 0 (the clone of the previous period after the
       current original).
     - 2
   * - ``cover_filter_accept_across_wrap``
     - A TT copy is accepted while its number lies ahead of the
       last accepted one across the wrap.
     - 3
   * - ``cover_corner_bank_switch_with_pending_dispatch``
     - The active schedule bank changes while an event handed on by
       the schedule engine has not had its ``ev_done`` yet.
     - 1
   * - ``cover_corner_pcf_during_long_frame_timely_block``
     - A PCF queue of a network port in timely-block mode becomes
       non-empty while a frame of 1,522 bytes or more (FCS
       included) is still on the port's wire by egress's
       projection.
     - 5
   * - ``cover_corner_pcf_during_long_frame_shuffling``
     - The same on a port in shuffling mode.
     - 3
   * - ``cover_corner_master_outside_window``
     - SYNC_WINDOW counts a master (sender slot 0 to 15).
     - 22
   * - ``cover_sync_window_compression_master``
     - SYNC_WINDOW counts the compression master's frame (slot 16)
       on a switch that is not one.
     - 1
   * - ``cover_corner_buffer_full_of_best_effort``
     - A best-effort cell request within the BE quota is refused by
       the shared cells while the TT reserve has room.
     - 181
   * - ``cover_corner_tt_reserve_taken_while_best_effort_full``
     - A TT cell request is granted after such a refusal and before
       best effort gets a cell again.
     - 293

Errors and drops
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 46 14

   * - Cover point
     - Hit when
     - Hits
   * - ``cover_error_rx_fcs``
     - RX_FCS counted.
     - 86
   * - ``cover_error_rx_symbol``
     - RX_SYMBOL counted.
     - 42
   * - ``cover_error_rx_runt``
     - RX_RUNT counted.
     - 24
   * - ``cover_error_rx_giant``
     - RX_GIANT counted.
     - 20
   * - ``cover_error_rx_abort``
     - RX_ABORT counted.
     - 17
   * - ``cover_error_rx_drop``
     - RX_DROP counted.
     - 23
   * - ``cover_error_rx_disabled``
     - RX_DISABLED counted.
     - 1
   * - ``cover_error_rx_nocell``
     - RX_NOCELL counted.
     - 10
   * - ``cover_drop_frame_before_ready``
     - A frame starts at an ingress while ``sys_ready`` is low and
       is dropped uncounted.
     - 8
   * - ``cover_error_lookup_miss``
     - LOOKUP_MISS counted.
     - 18,582
   * - ``cover_error_flow_maxlen``
     - FLOW_MAXLEN counted.
     - 7
   * - ``cover_error_flow_window``
     - FLOW_WINDOW counted.
     - 95
   * - ``cover_error_flow_policed``
     - FLOW_POLICED counted.
     - 268
   * - ``cover_error_flow_dup``
     - FLOW_DUP counted.
     - 36
   * - ``cover_error_flow_stale``
     - FLOW_STALE counted.
     - 1
   * - ``cover_error_flow_late``
     - FLOW_LATE counted.
     - 2
   * - ``cover_error_flow_overdue``
     - FLOW_OVERDUE counted.
     - 4
   * - ``cover_error_queue_full``
     - QUEUE_FULL counted.
     - 3,337
   * - ``cover_error_hash_full``
     - HASH_FULL logged.
     - 2
   * - ``cover_error_tt_miss``
     - TT_MISS counted.
     - 497
   * - ``cover_error_tx_late``
     - A port launches more than half a port cycle late (TX_LATE).
     - 16
   * - ``cover_error_tx_abort``
     - A port cuts a frame on the wire (TX_ABORT from the port).
     - 13
   * - ``cover_error_tx_abort_in_egress``
     - Egress drops a picked frame or a launch request of a port in
       transmit reset (TX_ABORT from egress).
     - 3
   * - ``cover_error_counter_lost``
     - A counter event lost to CNT_LOST.
     - 144
   * - ``cover_error_log_overflow``
     - An error log entry dropped to ELOG_OVERFLOW.
     - 1,664
   * - ``cover_error_corr_refused``
     - An offset step refused (CORR_REFUSED).
     - 2
   * - ``cover_sync_clique_synchronous``
     - SYNC_CLIQUE counts a synchronous clique.
     - 4
   * - ``cover_sync_clique_asynchronous``
     - SYNC_CLIQUE counts an asynchronous clique.
     - 2

Policer window
~~~~~~~~~~~~~~

These points came with the policer window. Their hits are those of
``make coverage`` in the ``.ci/run`` of commit 08bd096 in a clean clone,
which ran 484 tests and hit all 105 points, and all of them come from
``make test-cls``.

.. list-table::
   :header-rows: 1
   :widths: 40 46 14

   * - Cover point
     - Hit when
     - Hits
   * - ``cover_police_release_old``
     - The oldest window entry is released because it started 4,096 ns
       or more before the local time.
     - 2,306
   * - ``cover_police_release_count``
     - The oldest entry is released because 31 or more are kept.
     - 1,654
   * - ``cover_police_release_held``
     - A due release stays because the slot's lookup is policed, of the
       entry's flow and started before it.
     - 21
   * - ``cover_police_release_after_clear``
     - A due release waits for a scrub step that clears a summary.
     - 20
   * - ``cover_police_late``
     - A policed lookup comes 4,096 ns or more after its start.
     - 9
   * - ``cover_police_before_summary``
     - A policed frame started before the latest frame of its flow's
       summary.
     - 20
   * - ``cover_police_full``
     - A policed lookup finds 32 entries and none released in its slot.
     - 8
   * - ``cover_police_between``
     - A frame passes with kept frames of its flow both before and after
       it.
     - 1,124
   * - ``cover_police_window_full``
     - The window holds 32 entries.
     - 111

Filter reject reasons
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 46 14

   * - Cover point
     - Hit when
     - Hits
   * - ``cover_sync_reject_length``
     - SYNC_REJECT counts LENGTH.
     - 4
   * - ``cover_sync_reject_type``
     - SYNC_REJECT counts TYPE.
     - 2
   * - ``cover_sync_reject_domain``
     - SYNC_REJECT counts DOMAIN.
     - 516
   * - ``cover_sync_reject_priority``
     - SYNC_REJECT counts PRIORITY.
     - 2
   * - ``cover_sync_reject_sender``
     - SYNC_REJECT counts SENDER.
     - 4
   * - ``cover_sync_reject_port``
     - SYNC_REJECT counts PORT.
     - 2
   * - ``cover_sync_reject_membership``
     - SYNC_REJECT counts MEMBERSHIP.
     - 3
   * - ``cover_sync_reject_age``
     - SYNC_REJECT counts AGE.
     - 4
   * - ``cover_sync_reject_cycle``
     - SYNC_REJECT counts CYCLE.
     - 1
   * - ``cover_sync_reject_duplicate``
     - SYNC_REJECT counts DUPLICATE.
     - 2
   * - ``cover_sync_reject_relay_late``
     - SYNC_REJECT counts RELAY_LATE.
     - 116
   * - ``cover_sync_reject_relay_full``
     - SYNC_REJECT counts RELAY_FULL.
     - 10
   * - ``cover_sync_reject_log_lost``
     - SYNC_REJECT counts LOG_LOST (index 12).
     - 1

Synchronization states and transitions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 46 14

   * - Cover point
     - Hit when
     - Hits
   * - ``cover_sync_state_listening``
     - Listening entered.
     - 92
   * - ``cover_sync_state_coldstart_sent``
     - Coldstart sent entered.
     - 9
   * - ``cover_sync_state_waiting``
     - Waiting for acknowledge entered.
     - 5
   * - ``cover_sync_state_acknowledged``
     - Acknowledged entered.
     - 7
   * - ``cover_sync_state_tentative``
     - Tentative entered.
     - 21
   * - ``cover_sync_state_stable``
     - Stable entered.
     - 44
   * - ``cover_sync_transition_disabled_to_listening``
     - EN set.
     - 70
   * - ``cover_sync_transition_enabled_to_disabled``
     - EN cleared in any enabled state.
     - 13
   * - ``cover_sync_transition_listening_to_coldstart_sent``
     - Listen time over with CS_EN.
     - 9
   * - ``cover_sync_transition_listening_to_acknowledged``
     - Permanent coldstart with CS_EN.
     - 3
   * - ``cover_sync_transition_listening_to_tentative``
     - Permanent acknowledge.
     - 14
   * - ``cover_sync_transition_listening_to_stable``
     - Integration.
     - 36
   * - ``cover_sync_transition_coldstart_sent_to_waiting``
     - Next cycle start.
     - 5
   * - ``cover_sync_transition_coldstart_sent_to_acknowledged``
     - Coldstart of another sender.
     - 1
   * - ``cover_sync_transition_coldstart_sent_to_stable``
     - Integration.
     - 1
   * - ``cover_sync_transition_waiting_to_tentative``
     - Acknowledge on its own time line.
     - 2
   * - ``cover_sync_transition_waiting_to_acknowledged``
     - Coldstart of another sender.
     - 1
   * - ``cover_sync_transition_waiting_to_listening``
     - Cycle end without either.
     - 2
   * - ``cover_sync_transition_acknowledged_to_tentative``
     - Own acknowledge sent.
     - 5
   * - ``cover_sync_transition_acknowledged_to_listening``
     - Restart or a refused load.
     - 1
   * - ``cover_sync_transition_tentative_to_acknowledged``
     - Newer coldstart.
     - 2
   * - ``cover_sync_transition_tentative_to_stable``
     - SYNC_TIMERS.STABLE good cycles.
     - 7
   * - ``cover_sync_transition_tentative_to_listening``
     - SYNC_TIMERS.TENTATIVE bad cycles, a clique, a restart or a
       refused load.
     - 2
   * - ``cover_sync_transition_stable_to_listening``
     - Clique or restart.
     - 17
   * - ``cover_sync_tentative_moves_time_line``
     - An acknowledge while tentative (time line taken again).
     - 3
   * - ``cover_sync_restart_from_stable``
     - RESTART written while stable.
     - 4
   * - ``cover_sync_load_refused``
     - A time line load refused while TT is enabled.
     - 2

Egress classes at the guard
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 46 14

   * - Cover point
     - Hit when
     - Hits
   * - ``cover_guard_pcf_meets_tt``
     - A PCF held at the guard by a protected TT launch.
     - 10,852
   * - ``cover_guard_race_meets_tt``
     - A race copy held by a protected TT launch.
     - 14,868
   * - ``cover_guard_rc_meets_tt``
     - An RC frame held by a protected TT launch.
     - 2,337
   * - ``cover_guard_be_meets_tt``
     - A BE frame held by a protected TT launch.
     - 584,253
   * - ``cover_guard_race_meets_pcf_window``
     - A race copy held by the PCF dispatch window (timely block).
     - 1,970
   * - ``cover_guard_rc_meets_pcf_window``
     - An RC frame held by the PCF dispatch window.
     - 4,745
   * - ``cover_guard_be_meets_pcf_window``
     - A BE frame held by the PCF dispatch window.
     - 2,562

Cover properties of the designers' checkers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 46 14

   * - Cover point
     - Hit when
     - Hits
   * - ``c_event``
     - The schedule engine presents an event
       (``als_timing_checker``).
     - 11,936
   * - ``c_switch``
     - A schedule bank switch takes effect (``als_sched_checker``).
     - 77

Resets in mid-frame
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 46 14

   * - Cover point
     - Hit when
     - Hits
   * - ``cover_reset_core_in_receive_frame_1g``
     - Core reset falls while a GMII port receives a frame.
     - 4
   * - ``cover_reset_core_in_transmit_frame_1g``
     - Core reset falls while a GMII port sends a frame.
     - 25
   * - ``cover_reset_receive_in_frame_1g``
     - A GMII receive reset falls inside a frame.
     - 12
   * - ``cover_reset_transmit_in_frame_1g``
     - A GMII transmit reset falls inside a frame.
     - 38
   * - ``cover_reset_core_in_receive_frame_10g``
     - Core reset falls while an XGMII port receives a frame.
     - 2
   * - ``cover_reset_core_in_transmit_frame_10g``
     - Core reset falls while an XGMII port sends a frame.
     - 3
   * - ``cover_reset_receive_in_frame_10g``
     - An XGMII receive reset falls inside a frame.
     - 5
   * - ``cover_reset_transmit_in_frame_10g``
     - An XGMII transmit reset falls inside a frame.
     - 3
   * - ``cover_reset_core_in_host_frame_in``
     - Core reset falls inside a frame from the host.
     - 1
   * - ``cover_reset_core_in_host_frame_out``
     - Core reset falls inside a frame to the host.
     - 1
