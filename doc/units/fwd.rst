Commit stage and queue manager
==============================

``als_fwd`` holds the commit stage with its redundancy filter
(``als_rfilt``) and the queue manager (``als_qm``). Every frame that an
ingress port has stored ends in one commit request. The commit stage takes
one commit, schedule event, table access or sweep step per cycle into a
four-stage pipeline that reads and writes one flow state word per flow.
It decides which copies of the frame are admitted, writes the frame's
reference count to the buffer manager, holds TT frames for the schedule
and hands queued copies to the queue manager. The queue manager keeps 44
FIFO queues (PCF, race, RC and BE for each of the eleven ports) as linked
lists in a pool of 4,096 entries, and egress pops them.

The commit stage is split by pipeline stage, and each module registers
its results into the next stage.

========================  ======================================================
Module                    Contents
========================  ======================================================
``als_rfilt_issue``       stage 0: operation choice, commit arbiter
                          (``als_rfilt_arbiter``), table and sweep control,
                          queue room, checks of the request alone
                          (``als_rfilt_request``)
``als_rfilt_judge``       stage 1: forwarding of the flow state word, verdict
                          (``als_rfilt_verdict``), PCF capture
``als_rfilt_admit``       stage 2: admission, pending ports, launch decision,
                          write back
``als_rfilt_out``         stage 3: reference, release and event FIFOs
                          (``als_rfilt_event_queue``), queue-full counts
                          (``als_rfilt_queue_full``)
``als_qm``                queue manager, with the free list (``als_qm_free``)
                          and the command FIFOs (``als_qm_command_fifo``)
========================  ======================================================

``als_rfilt`` takes a parameter ``FLOW_W_P`` (flows as a power of two)
and ``als_qm`` a parameter ``POOL_W`` (pool entries as a power of two).
Only the formal proofs set them below their defaults of 1,024 flows and
4,096 entries, and ``als_fwd`` does not pass them on.

The ports of ``als_fwd`` are listed in ``doc/unit_interfaces.rst``. Fields
and widths named here are defined in ``rtl/include/als_fwd_tables.vh``,
``als_if.vh`` and ``als_params.vh``.

Flow state word
---------------

Each of the 1,024 flows has one 147-bit word in a 1R1W RAM. Its low 128
bits are the data word of table target ``TBL_SEQ``. After a core reset the
commit stage clears every word (1,024 cycles) before it raises
``init_done``.

=========  =================  ==================================================
Bits       Field              Meaning
=========  =================  ==================================================
15:0       ``FS_SEQ``         last accepted sequence number
16         ``FS_SYNC``        window synchronized; clear after reset and resync
24:17      ``FS_IDLE``        integration cycles without an accepted copy,
                              saturating at 255
27:25      ``FS_PLOG2``       period exponent k of the last accepted copy
28         ``FS_DISP_VALID``  ``FS_DISP`` holds a dispatch period
37:29      ``FS_DISP``        period of the latest dispatch event handled
82:38      slot 0             hold slot, layout below
127:83     slot 1             hold slot, layout below
131:128    ``FS_SRC0``        source port of the frame in slot 0
135:132    ``FS_SRC1``        source port of the frame in slot 1
146:136    ``FS_ES_QUEUED``   end-system ports whose race queue may still hold
                              a frame of the flow
=========  =================  ==================================================

A hold slot has these fields, counted from the slot's lowest bit.

=========  ================  ===================================================
Bits       Field             Meaning
=========  ================  ===================================================
0          ``HS_VALID``      slot holds a frame, or a frame whose ports were
                             all served and whose due period has not passed
9:1        ``HS_DUE``        due period
20:10      ``HS_PEND``       ports still waiting for a dispatch or release
31:21      ``HS_HEAD``       head cell of the frame
42:32      ``HS_LEN``        stored length in bytes
43         ``HS_TAG``        the frame carries a redundancy tag
44         ``HS_VLAN``       the frame carries a VLAN tag
=========  ================  ===================================================

Period numbers in the word are the low 9 bits of an integration cycle
number. A period P matches an event period E when their low 8 bits are
equal. P has passed at integration cycle C when ``(C - P) mod 512``, read
as a signed 9-bit number, is at least 2^k. The ninth bit keeps a slot due
one period ahead apart from one that has passed when k is 7.

``TBL_SEQ`` takes the flow index in ``table_req_addr[9:0]``. A read returns
bits 127:0 of the word. A write replaces bits 37:0 and leaves the rest as
it is, so the host can force a resynchronization (``FS_SYNC`` = 0) without
leaking the references of held frames. Any other operation, or an address
of 1,024 or more, completes with ``TBL_ERROR``. A request is taken when it
is valid and no earlier request is in progress. ``table_done`` follows two
cycles later for a refused request and at least four cycles later
otherwise, because the access waits for a cycle without a commit or event.
The register block keeps one request outstanding and drops
``table_req_valid`` no later than the cycle after ``table_done``. Requests for
other targets are ignored.

Sequence rules
--------------

The window is checked and moved at commit, in commit order. Let L be
``FS_SEQ``, S the copy's sequence number, W ``cfg_seq_window`` and
d = (S - L) mod 2^16.

* If ``FS_SYNC`` is clear, the copy is accepted whatever S is. This is the
  first copy after reset or after a resynchronization.
* If d = 0, the copy is a duplicate.
* If 1 <= d <= W, the copy is accepted.
* Otherwise the copy is stale.

An accepted copy sets ``FS_SEQ`` = S, ``FS_SYNC`` = 1 and ``FS_IDLE`` = 0.
A duplicate, stale or late copy changes nothing in the word. With W = 4
and L = 65,534, for example, the numbers 65,535, 0, 1 and 2 are accepted,
and a clone of 65,535 that arrives after the original of 0 gives
d = 65,535 and is stale.

Each ``tb_cycle_pulse`` starts a sweep pass over the 1,024 flows. The sweep
takes one flow in each cycle that no commit, event or table access uses,
so a pass takes at least 1,024 cycles and about 1,200 at the highest
frame rate of all ports. A pulse that comes while a pass is running starts
one more pass after it, and further pulses in that time are merged, so the
integration cycle must be longer than two passes for idle counts to be
exact.
A visit of flow f does the following:

* ``FS_IDLE`` is incremented up to 255. When ``cfg_seq_resync`` is not zero
  and the new count is at least ``cfg_seq_resync``, ``FS_SYNC`` is cleared,
  so the next copy resynchronizes the window. A value of zero disables
  resynchronization.
* ``FS_DISP_VALID`` is cleared when ``FS_DISP`` has passed.
* The lower valid slot whose due period has passed is freed, as described
  under hold slots.

``cfg_seq_resync`` must be larger than the flow's period in integration
cycles, or copies of one sequence number that arrive in two integration
cycles are both accepted.

Commit
------

A commit request that carries the lookup's drop flag writes the frame with
a reference count of zero and is not counted again. For any class, a frame
of a flow (``LKR_FLOW_VALID``) whose stored length is above a non-zero
``LKR_MAX_LEN`` is dropped the same way and counted ``CEV_FLOW_MAXLEN``.
Every other commit is handled by its class.

=====  ============================================================================
Class  Copies
=====  ============================================================================
PCF    one entry in the PCF queue of each port in ``LKR_MASK``, with
       ``QE_TC_ADD`` set
RC     one entry in the RC queue of each port in ``LKR_MASK``
BE     one entry in the BE queue of each port in ``LKR_MASK``
TT     hold slot ports, race copies and a host copy, below
=====  ============================================================================

Queue entries carry the head cell, length, VLAN flag, ingress port and the
lookup's host reason. PCF, RC and BE entries leave the tag as received
(``QE_TAG_SET`` = 0).

While ``cfg_sync_en`` is high, a PCF commit from a network port (0 to 9)
that is not marked as dropped keeps only the host bit of ``LKR_MASK``, and
the stage 1 register sends its fields, port, receive time, length and VLAN
flag to the synchronization unit as a one-cycle ``pcf_capture_valid``. The
decision and the capture use the same sample of ``cfg_sync_en``.

A host copy whose host reason is ``HOST_REASON_PCF`` is admitted only
while ``host_pcf_room`` is high in its admission cycle. Without room the copy
is refused and counted ``CEV_QUEUE_FULL`` like one to a full queue. Each
admitted copy of that reason gives a one-cycle ``host_pcf_push_valid`` in the
following cycle with the frame's receive time, so the host port can pair
the time with the frame it sends.

For a TT frame let H be ``LKR_MASK`` without the host when
``LKR_FLOW_VALID`` is set and empty otherwise, and R be
``LKR_RACE_MASK`` without the host and without end-system ports
(``cfg_port_es``). For a TT flow ``LKR_MASK`` is the flow's TT mask, so
every network port of it is held. Let E be the ports of H that face end
systems and have hold disabled (``cfg_port_hold`` clear).

1. A TT frame with ``LKR_FLOW_VALID`` clear has no flow state. Only its
   race and host copies are made.
2. If the frame has a redundancy tag (``CMQ_RTAG``), the sequence rules
   decide between accept, duplicate and stale. A frame without a tag is
   accepted without touching the window.
3. If H is not empty, the due period D is computed and the copy is
   rejected as late when D has passed, when a dispatch event of period D
   or later has been handled (``FS_DISP_VALID`` and D - ``FS_DISP`` <= 0
   as a signed 9-bit number), or when a valid slot whose due period has
   not passed already has due period D.
4. An accepted frame with H not empty takes a slot: the lower slot that is
   free or whose due period has passed. A slot freed this way with ports
   still pending returns their references and counts the frame overdue.
5. Race copies go to the race queues of R, of the ports of E and of the
   host if ``LKR_MASK`` has the host bit. A port of E is left out of the
   race, and kept for its TT dispatch, while the flow's other slot is valid
   and still has that port pending, or while a launch request for that port
   was decided in the last 255 cycles (``RF_LAUNCH_GUARD``), counted at the
   admission cycle. An older frame is therefore never overtaken on an
   end-system port, neither while it waits for its dispatch nor between
   its dispatch event and its launch, which follows at most about twice the
   schedule lead later. A bound assertion checks that each launch request
   to such a port is taken by egress within the 255 cycles. The time from
   there to the wire is not checked. A flow with a lag of one period whose
   race copy was once refused keeps using its dispatches as long as each
   frame arrives before the dispatch of the one before it.
6. The slot's pending ports are H without the ports of E whose race entry
   was admitted. A refused race copy therefore leaves its port in the slot.
7. Every port of E whose race entry was admitted is set in
   ``FS_ES_QUEUED``. A commit or event of the flow clears the bits of ports
   whose race queue holds no admitted entry (cells counted from admission
   to pop, with the last cycle's admissions).

The due period is computed from the tag's source period T, the flow's
period exponent k (``LKR_PERIOD_LOG2``) and lag (``LKR_LAG``). With C the
integration cycle number at the commit and P = C with its low k bits
cleared, the source period is S = P - ((P - T) mod 256), the latest period
not after P whose low 8 bits are T, and D = S + lag * 2^k. A frame without
a tag uses S = P. For example, with k = 3, lag 1, C = 0x1_0203 and T =
0xF8, P = 0x1_0200, S = 0x1_01F8 and D = 0x1_0200, so the frame is due in
the current period.

Race entries are sent as clones (``QE_TAG_SET`` = ``CMQ_RTAG``,
``QE_TAG_KIND`` = ``KIND_CLONE``), and the host copy travels in the host's
race queue with the same entry. The reference count written through
``reference_data`` is the number of admitted queue entries plus the number of
pending slot ports. A count of zero frees the frame at once. The count field has 5 bits,
which holds every copy a frame can have: eleven held ports and eleven
queued copies.

Counter events of a commit of a flow frame: ``CEV_FLOW_ACCEPT``,
``CEV_FLOW_DUP``, ``CEV_FLOW_STALE``, ``CEV_FLOW_LATE`` (also logged as
``EEV_FLOW_LATE``) or ``CEV_FLOW_MAXLEN``, indexed by flow.

Admission
---------

Every queue copy is admitted against the queue manager's exact state three
cycles after its commit request is taken, before the reference count is
written. The copies of one commit go in increasing port order, and copy p
is admitted when

* the cells of its queue plus the frame's cells (``ceil(len / 64)``) do not
  exceed ``cfg_qlim_cells`` of that queue (slice ``[q*12 +: 12]``, q = port
  * 4 + queue type), and
* the pool has room for one more entry of its class beyond the copies of
  the same commit already admitted.

With U the entries in use, Up and Ur the PCF and race entries in use,
Sp = max(0, ``cfg_pool_rsv_pcf`` - Up) and Sr = max(0,
``cfg_pool_rsv_race`` - Ur), the room of a class is 4,096 - U - Sr for a
PCF copy, 4,096 - U - Sp for a race copy and 4,096 - U - Sp - Sr for an RC
or BE copy. Best-effort and RC entries are therefore capped at the pool
minus both reserves, and PCF and race copies can still use their reserve
when the rest is taken.

To keep the reserve arithmetic out of the admission cycle, the room used
in cycle c is computed from the counts at the start of cycle c - 1, limited
to 31, less every copy admitted in cycle c - 1 (floor zero). The pool
counts take in the copies of an admission one cycle after it, and
``status_pool_free`` takes them off until then. Pops in cycle c - 1 therefore
count one cycle late, and an admission of a reserved class in cycle c - 2
or c - 1 is subtracted in full, so the room used is never larger than the
true room.

The cell counts of the queues are exact: a queue's cells count from
admission until its entry is popped, and a pop in the same cycle as an
admission is counted after it. The cells admitted in cycle c are added to
the queue's count at the end of cycle c + 1, and the check in cycle c + 1
adds them to the frame's own cells. The room per queue (limit less
cells) is kept in registers, so a change of ``cfg_qlim_cells`` applies from
the next cycle. The pool reserves are registered on entry and apply from
the second cycle after a change.
Each refused copy is counted ``CEV_QUEUE_FULL``, indexed by queue. A port
whose transmit side is stalled or in reset therefore fills only its own
queues up to their cell limits.

Hold slots and schedule events
------------------------------

A schedule event names a port, a flow, its kind and period E
(``SEV_CYCLE``) and its launch time. It finds the valid slot of the flow
whose due period matches E.

==========  ===================  =================================================
Event       Slot state           Action
==========  ===================  =================================================
dispatch    port pending         launch request, port cleared from the slot
dispatch    port pending, set    no launch, port cleared, reference returned
            in ``FS_ES_QUEUED``  through ``rel_*``, ``CEV_QUEUE_FULL`` for the
            and race queue not   port's race queue
            empty
dispatch    port not pending     nothing (already served or not in the mask)
dispatch    no matching slot     miss: ``CEV_TT_MISS`` by port, ``EEV_TT_MISS``
release     port pending         launch request, port cleared (served)
release     otherwise            nothing, and no miss
==========  ===================  =================================================

A launch request (``launch_request_*``) carries the port, the slot's frame as a queue
entry with its source port (``FS_SRC0`` or ``FS_SRC1``) and with the tag
rewritten to an original when the frame has a tag
(``QE_TAG_SET`` = ``HS_TAG``, ``QE_TAG_KIND`` = ``KIND_ORIGINAL``), the
event's launch time, and ``TTQ_RELEASE`` for a release. It hands one
reference to egress. It is not offered before every reference count
written ahead of it has been taken by the buffer manager, so egress never
returns a reference that the frame table does not hold yet. A dispatch
event also records its period in ``FS_DISP`` when it is later than the one
there. ``event_done_*`` names the
event's port in the cycle its launch request is taken, or in the cycle an
event without a launch leaves the commit stage's event queue, so events
finish in the order they were taken.

The second dispatch row keeps the frames of a flow in order on an
end-system port without hold whose race queue stays backed up for more
than a period. Frame N waits there as a race copy, the race copy of N+1
is refused and N+1 is held, so its dispatch would overtake N. Because the queue is
checked as a whole, a dispatch is also dropped when the queue holds only
other flows' frames, as long as the flow's bit has not been cleared since
its last race copy.

A slot stays valid after its last port is served until its due period has
passed, so the dispatch that follows a release of the same period finds
it and counts no miss. A slot whose due period has passed is freed by the
sweep, or by a commit that needs the slot. If ports are still pending, the
frame is overdue: their references are returned through ``rel_*`` (count
= pending ports), and it is counted ``CEV_FLOW_OVERDUE`` by flow and
logged as ``EEV_OVERDUE``. Each step frees at most one slot.

Ordering
--------

At most one operation starts in each cycle, chosen in this order:

1. a schedule event that has been waiting for 4 cycles or more,
2. a commit, with PCF and TT requests ahead of RC and BE ones and round
   robin among the ports of a group, starting after the port last granted,
3. a schedule event,
4. a table access,
5. a sweep step.

A commit request is taken into a register in the cycle of its handshake
and starts in the next cycle, because the arbiter and the flow state
address do not fit in one cycle. The commit stage takes a request only when
it can start in the next cycle: the release, reference and command queues
must have room for it with every operation in flight counted, and no event
may be about to reach its fourth cycle of waiting. A schedule event starts
no earlier than its second cycle of ``schedule_event_valid``, so an event offered with
a commit request waits for that commit, as the order above demands.

The flow state address comes straight from a register, because it drives
every macro of the RAM and the RAM's bypass compare. In each cycle that
register takes the flow of the operation that the next cycle's state will
pick: the commit being taken, the waiting event, the table access or the
sweep pointer. The event's flow is therefore read from ``schedule_event_data`` in the
cycle before the event starts, which the handshake keeps stable, and a
bound assertion checks the address of every operation that starts.

Operations on one flow take effect in the order they start, because the
pipeline forwards every word it writes to the operations behind it. Two
copies of one flow that request a commit in the same cycle are therefore
taken one after the other in arbitration order: the first is judged
against the stored window and the second against the window the first
left, so an original and its clone give one accept and one duplicate
whatever their ports. The same holds for two copies back to back. A
release and the dispatch of the same frame and port are handled in the
order the schedule engine issues them: the release launches the frame and
clears the port, and the dispatch then finds the port served and counts no
miss. A commit and an event of the same flow in the same cycle go in the
order above, so a copy that commits before its period's dispatch event
starts is sent by it.

Latency
-------

With no other traffic and every ready high, a commit request taken in
cycle t goes through the pipeline as follows. The integration cycle number
of cycle t + 1 is the one used for its due period and its slot checks.

==========  ==================================================================
Cycle       Step
==========  ==================================================================
t           request taken into the commit register
t + 1       due period and copy masks found, flow state word read
t + 2       sequence window, lateness and slot judged
t + 3       copies admitted, flow state word written
t + 4       reference count, release and launch request queued
t + 5       ``reference_valid`` high, command released to the queue manager
t + 6       entries written into empty queues' head registers
t + 7       ``queue_nonempty`` high
==========  ==================================================================

A schedule event taken in cycle t offers its launch request in cycle t + 4.
An event is taken one cycle after ``schedule_event_valid`` rises at the earliest.

Counter and error streams
-------------------------

``counter_event_valid[0]`` carries the commit verdicts and misses, and
``counter_event_valid[1]`` carries overdue frames and, in cycles without one, the
queue-full counts. The value field is 1 in every event except QUEUE_FULL.
``error_event_*`` carries at most one error per operation.

Refused copies are counted per queue in an 8-bit count
(``RF_QUEUE_FULL_COUNT_W``). In each cycle that stream 1 is free, the
next queue with a count after the one served last (round robin) leaves as
one QUEUE_FULL event whose value is the whole count, and the register
block adds the value to the counter. The count then restarts from the
refusal of that cycle, if any. A queue gains at most one refusal a cycle,
because one operation refuses at most one copy per queue, and it waits
for at most 43 other queues. Its count therefore stays below 45 as long as no
overdue frame takes the stream, and the design takes up to 11 refusals in
every cycle (one commit a cycle to eleven full queues) without a loss.

The worst storm at line rate is a minimum-size frame (84 byte times on
the wire) on every network port, each sent to all eleven ports into full
queues. That is 8 / 241.9 + 2 / 24.19 = 0.116 frames and 1.27 refusals a
core cycle, well inside the capacity above but more than the one event a
cycle that the stream takes. ``test_fwd::test_queue_full_burst``
(``make test-fwd``) runs that storm for 3,000 cycles and then eleven
ports back to back, and compares QUEUE_FULL of every queue with the
model. ``refusal_storm`` (``make test-top-load``) sends the same storm
through the whole switch and compares every counter. The commit stage's
checker keeps each queue's refusals less the values of its QUEUE_FULL
events, and fails on an event that takes more than its queue holds and
on a queue still owed refusals while the stream is quiet.

A refusal is lost only when its queue's count is at 255. That needs more
than 210 overdue events while one queue waits, that is, hundreds of held
frames that pass their due period with ports pending within a few hundred
cycles. The commit stage counts such refusals (at most 11 a cycle) and
gives the number on ``counter_event_lost`` two cycles later, and the register block
adds it to CNT_LOST.

Queue manager
-------------

Each queue is a head register in flops and a linked list in the pool,
with the list's head, tail and a flag that it holds entries in flops. A
refill that takes the list's tail clears the flag. ``queue_head`` and
``queue_nonempty`` show the head registers. A commit's admitted entries wait
in one of two command FIFOs, PCF and race before RC and BE, until the
frame's reference count has been accepted by the buffer manager, so
egress can never return a reference that is not yet counted. A command is
written into its FIFO in its admission cycle, and the FIFO's count takes
it in one cycle later, with the room given to the commit stage counting
it in between. A command
writes every target queue that is empty into its head register in one
cycle, and appends to the other queues one per cycle through the pool.
Which FIFO's head command is worked on is kept in two flops next to the
counts of commands whose reference count was taken, so the enqueue logic
starts from registers and the pop comes only at its end. A pop clears
the head register, and the next entry of the list is read from the pool
into it two cycles later. The pool has three 1R1W RAMs:
entries, links and a FIFO of free entries, which after reset hands out
never-used entries from a counter. ``status_pool_free`` is 4,096 minus the
admitted entries.

Interface between als_rfilt and als_qm
--------------------------------------

==========================  =========  ======================================================
Signal                      Direction  Meaning
==========================  =========  ======================================================
``admission_valid``         to qm      admission request of one commit
``admission_data``          to qm      entry, queue type and wanted ports (``ADMISSION_*``)
``admission_qtype_onehot``  to qm      queue type, one-hot, registered apart
``admission_cells``         to qm      cells of the frame
``admission_cells_pair``    to qm      cells of the frame and of the last cycle's frame
``race_empty``              from qm    race queues without an admitted entry
``admission_grant``         from qm    admitted ports, in the same cycle
``admission_room``          from qm    free places in the fuller command FIFO
``enqueue_go_valid``        to qm      reference count of the oldest waiting command accepted
``enqueue_go_high``         to qm      that command is PCF or race
==========================  =========  ======================================================
