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
   * - buffer_line_rate_bounds
     - No transmit FIFO of a network port runs dry inside a frame and no
       receive FIFO is full when a beat is due, in every top-level test.
       Bound assertions, with the arbiter's share, repay and taker rules.
     - dv/checkers/als_bm_checker.sv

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
logs how many decisions were left to the switch.

``make test`` runs each seed in its short form, 120 us of traffic, to keep
CI near ten minutes. The long form, ``make test-top-random-long``, runs
each seed in a target of its own, so ``make -j3`` runs them side by side.
It sends traffic for 2.5 ms and then until every stored length from 60
to 1,518 bytes untagged and to 1,522 bytes tagged, and 1,532 bytes both
ways (2,924 lengths), has been sent, for 3.5 ms at most, and fails if a
length is missing. The long form is not part of ``make test``. Its last
run, on commit 0cb7706 (the final RTL of this release) in a clean clone,
with the three seeds side by side and CI running on the same 8-core
machine, gave:

.. list-table::
   :header-rows: 1

   * - Make target
     - Result
     - Run time
     - Frames left to the switch (charges, queue copies)
   * - ``test-top-random-long-101``
     - pass
     - 32 min
     - 210 of 4,877, 0 of 8,489
   * - ``test-top-random-long-202``
     - pass
     - 31 min
     - 0 of 4,928, 0 of 8,637
   * - ``test-top-random-long-303``
     - pass
     - 32 min
     - 659 of 4,862, 3 of 8,432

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
where a size would make a proof intractable, two at a time. Any result but
a pass fails the target, a time-out or an undecided proof included. A
harness in ``dv/formal`` drives the module's inputs freely within the
rules of its neighbours, which it states as assumptions, and keeps ghost
state of its own. Each property is also a concurrent assertion in the
unit's bound checker, so every simulation checks it, and so are the
rules that the median, state machine and frame table proofs assume about
their neighbours. A cover task for each harness shows
that the situations named below are reached. The times below are those
of one ``make formal`` with two proofs at a time on the shared machine,
4 min 0 s in all.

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
       pool fills.
     - ``als_qm``, ``POOL_W`` = 2 (four entries), 44 queues, command
       FIFOs of 8
     - abc bmc3
     - bounded, depth 11 from reset; depth 12 with every admission of
       the tracked queue's type
     - pass, 67 s and 129 s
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
       list through the link table.
     - ``als_bm_alloc`` with the link table of ``als_bm``,
       ``CELL_ADDR_W`` = 2 (four cells)
     - abc bmc3
     - bounded, depth 26 from reset
     - pass, 66 s
   * - A commit request taken with no other commit or schedule event in
       the pipeline gives ``ref_valid`` exactly five cycles later, as the
       commit stage page's latency table states, whatever its verdict,
       copies and table state.
     - ``als_rfilt``, ``FLOW_W_P`` = 1 (two flows)
     - abc pdr
     - proved
     - pass, 9 s
   * - A copy of a flow is accepted only as the first after reset or when
       its sequence number lies 1 to W ahead of the last accepted one,
       modulo 2^16, so no number is accepted twice, across the
       wraparound too. A reference window per flow, moved by every accept
       in commit order, is compared with each accept of the judge stage.
     - ``als_rfilt``, ``FLOW_W_P`` = 1 (two flows), 16-bit sequence
       numbers
     - abc bmc3
     - bounded, depth 13 from reset
     - pass, 39 s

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
  time. The other ports stay idle, quotas are open and reserves zero.
  Class charges and commits are not driven, because the frame table
  proof covers the references. The allocator's properties are asserted
  in simulation by ``a_alloc_free_cell``, ``a_chain_in_use`` and
  ``a_free_count`` of ``als_bm_checker``.
* Commit stage: one port asks at a time and only once the previous commit
  has left the pipeline, no schedule event or table access comes, every
  ready is high and the command FIFOs have room for four. The flow number
  keeps its unused bits zero. ``a_commit_latency`` of
  ``als_rfilt_checker`` asserts the latency in simulation for every commit
  with no other commit or event four cycles either side.
* Filter window: any port commits any fields, the configuration holds
  still with W below 2^15, and no sweep pulse, schedule event or table
  access comes, so a flow is resynchronized only by its first copy after
  reset. The accept is observed at the judge stage's signals that
  ``als_rfilt_checker`` also binds. ``a_accept_ahead`` there asserts in
  simulation that an accept of a flow in step is never on and never
  behind the last accepted number (the checker has no W).
* Queue manager: admissions come after ``init_done`` and only with room
  in the command FIFOs, a release (``enqueue_go_valid``) only for a
  written command of its FIFO, and pops only of non-empty queues. To keep
  the proof within its time, admissions go to the tracked port and one
  other, every frame is one cell, the pool reserves are zero and the
  queues' cell limits are open, so the pool is what fills a queue.

The queue order proof is bounded. Its cover task reaches a push and a pop
of the tracked queue in one cycle at step 6, the tracked queue holding the
whole pool at step 7, the second marked entry popped after the first at
step 8 and an entry handed out again from the free list at step 9, so the
depth of 11 checks each of these for at least one cycle. The second run
keeps every admission to the tracked queue's type, which leaves the other
command FIFO idle, and reaches one step further in about the same time. A
command FIFO that keeps appending the same port (its remaining-port mask
not updated) is caught there at step 11 and not by the first run. Neither
depth covers the longest sequence of the unit: a command FIFO of eight
commands to up to eleven ports takes up to 88 cycles of appends, and an
entry handed out again reaches the head only at the end of the window. One
more step took more than three minutes in either run. The known issues list
this shortfall and the proofs not yet written.

The cell accounting of the buffer manager is proved in two parts, the
frame table's references and the allocator's free list, so the
allocator's free of a committed frame (``release_free_*``) is taken from
the frame table proof and not driven in the allocator's harness. The
allocator proof is bounded. Its cover task hands out the first cell at
step 5, frees the first chain at step 13 and hands out a freed cell again
from the free list at step 16, so depth 26 checks ten more steps after
the first reuse. It does not reach a full splice queue (``link_block``),
class charges, quota or reserve refusals, or more than two asking ports.

The filter window proof is bounded too. Its cover task reaches an accept
across the wraparound and one exactly W ahead at step 7, so depth 13 sees
six more cycles of commits judged one a cycle on either flow, enough for
an original, its clone after the next original and duplicates in
consecutive cycles. It does not
cover a resynchronization by the sweep or a table write, or the
hold-to-release path, because the harness sends no schedule event.

The proofs were also run against changed copies of the RTL: a median that
drops one value too few at k = 5, a state machine that goes from waiting
for acknowledge to tentative at a cycle start, the command FIFO above,
a frame table that frees only when the count is below the released
references, and an allocator that splices the chain's head plus one, each
failed, and so did a filter window whose lower bound compare is off by
one, and the commit latency proof when its harness expected four cycles
instead of five.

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

The hits below are those of one run of ``make coverage COVERAGE_JOBS=3
BUILD=build/cover`` on the shared 8-core machine, which took 46 minutes
for 69 suite runs of 397 tests, none failing. It hit 94 of the 96
points. The two with no hit could be reached by a test and are listed as
known misses in ``dv/coverage/known_misses.txt`` and in the known
issues. No point is listed as unreachable.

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
     - 0, known miss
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
     - 18
   * - ``cover_error_rx_symbol``
     - RX_SYMBOL counted.
     - 18
   * - ``cover_error_rx_runt``
     - RX_RUNT counted.
     - 26
   * - ``cover_error_rx_giant``
     - RX_GIANT counted.
     - 23
   * - ``cover_error_rx_abort``
     - RX_ABORT counted.
     - 17
   * - ``cover_error_rx_drop``
     - RX_DROP counted.
     - 25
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
     - 18579
   * - ``cover_error_flow_maxlen``
     - FLOW_MAXLEN counted.
     - 7
   * - ``cover_error_flow_window``
     - FLOW_WINDOW counted.
     - 95
   * - ``cover_error_flow_policed``
     - FLOW_POLICED counted.
     - 269
   * - ``cover_error_flow_dup``
     - FLOW_DUP counted.
     - 38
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
     - 3035
   * - ``cover_error_hash_full``
     - HASH_FULL logged.
     - 2
   * - ``cover_error_tt_miss``
     - TT_MISS counted.
     - 509
   * - ``cover_error_tx_late``
     - A port launches more than half a port cycle late (TX_LATE).
     - 16
   * - ``cover_error_tx_abort``
     - A port cuts a frame on the wire (TX_ABORT from the port).
     - 11
   * - ``cover_error_tx_abort_in_egress``
     - Egress drops a picked frame or a launch request of a port in
       transmit reset (TX_ABORT from egress).
     - 3
   * - ``cover_error_counter_lost``
     - A counter event lost to CNT_LOST.
     - 144
   * - ``cover_error_log_overflow``
     - An error log entry dropped to ELOG_OVERFLOW.
     - 1664
   * - ``cover_error_corr_refused``
     - An offset step refused (CORR_REFUSED).
     - 2
   * - ``cover_sync_clique_synchronous``
     - SYNC_CLIQUE counts a synchronous clique.
     - 4
   * - ``cover_sync_clique_asynchronous``
     - SYNC_CLIQUE counts an asynchronous clique.
     - 1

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
     - 89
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
     - 42
   * - ``cover_sync_transition_disabled_to_listening``
     - EN set.
     - 68
   * - ``cover_sync_transition_enabled_to_disabled``
     - EN cleared in any enabled state.
     - 12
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
     - 34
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
     - 16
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
     - 4835
   * - ``cover_guard_race_meets_tt``
     - A race copy held by a protected TT launch.
     - 7803
   * - ``cover_guard_rc_meets_tt``
     - An RC frame held by a protected TT launch.
     - 1382
   * - ``cover_guard_be_meets_tt``
     - A BE frame held by a protected TT launch.
     - 600518
   * - ``cover_guard_race_meets_pcf_window``
     - A race copy held by the PCF dispatch window (timely block).
     - 1788
   * - ``cover_guard_rc_meets_pcf_window``
     - An RC frame held by the PCF dispatch window.
     - 0, known miss
   * - ``cover_guard_be_meets_pcf_window``
     - A BE frame held by the PCF dispatch window.
     - 2562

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
     - 11851
   * - ``c_switch``
     - A schedule bank switch takes effect (``als_sched_checker``).
     - 61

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
     - 7
   * - ``cover_reset_core_in_transmit_frame_1g``
     - Core reset falls while a GMII port sends a frame.
     - 14
   * - ``cover_reset_receive_in_frame_1g``
     - A GMII receive reset falls inside a frame.
     - 12
   * - ``cover_reset_transmit_in_frame_1g``
     - A GMII transmit reset falls inside a frame.
     - 24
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
