Synchronization unit
====================

``als_sync`` is the only module of the unit that the top level sees. Its
frame side takes the PCFs that the commit stage captures, checks them,
holds each in its sender's slot until its permanence point and then hands
it to the control side (``als_sync_ctrl``), which runs the state machine,
the compression and the clock correction. Relays of received PCFs and the
control side's own frames are built here as directed PCFs and sent through
the host ingress, so they reach the buffer and the transmit MACs like any
other PCF. The unit's registers (0x800 to 0x8FF) and the ``TBL_SYNC``
reads are also on the frame side. The frame side comes first below, then
the control side.

The ports of ``als_sync`` are listed in ``doc/unit_interfaces.rst``.
Fields and widths named here are defined in ``rtl/include/als_sync.vh``,
``als_if.vh`` and ``als_frame.vh``.

Data path
---------

A captured PCF passes through these blocks in order.

====================  =========================================================
Module                Job
====================  =========================================================
``als_sync_filter``   reject rules in the order of the reasons, slot write,
                      relay decision, permanence point (two stages)
``als_sync_perm``     17 sender slots, release to the control side, slot RAM,
                      ``TBL_SYNC`` reads
``als_sync_relay``    queue of 32 relays in arrival order
``als_sync_build``    receive FIFO beats of relays and own frames
``als_sync_regs``     registers 0x800 to 0x8FF
====================  =========================================================

The unit takes PCFs only while ``SYNC_CTRL.EN`` is set, ``sys_ready`` is
high and the slot RAM has been cleared after reset (64 cycles). This
condition is registered once, because it reaches nearly every flop of the
unit, and the registered flag also drives ``sync_en`` towards the commit
stage, so a PCF is never taken away from its hash entry's mask while the
unit can't see it.
Clearing EN empties the slots, the relay queue and the pending relay losses
at once. A frame that the builder has started is finished, because the
host ingress can't take half a frame.

Filter
------

The first stage checks every rule of the specification's table at once and
keeps the first one that fails. An accepted PCF is written to its slot RAM
row and asks for its relay in the same cycle. A sender equal to ``SYNC_ID.CM`` on a
switch that is not a compression master is the compression master, whatever
its number, and uses slot 16. Any other sender below 16 uses the slot of its
number, and the rest have slot 31. That number goes into the log entry,
also for a rejected frame. The DUPLICATE rule looks at the slot's held bit,
which is set in the cycle after the accept, so two PCFs of one sender on
consecutive cycles are handled in order. The AGE and CYCLE
compares are split in halves so that no 32-bit carry chain follows the
capture.

The permanence point ``P = R + D - TC`` is added over both stages, and
only its bits 40:0 are kept. The first stage subtracts the fraction of TC
from that of R, which goes into the RAM row, and the whole ns of TC from
those of R apart. The second stage adds D, which has no fraction, and the
fraction's borrow, and writes the result to the slot's key. An accepted PCF
has a transparent clock below 2^40. The second stage also holds the
counter and log event of the PCF. With the whole point in the first stage,
its carry chain from the capture did not fit the core clock.

A PCF that passes is relayed when it is a coldstart or an acknowledge, or
an integration frame on a switch that is not the compression master. The
relay goes to ``SYNC_PORTS`` without the ingress port. When that leaves
no port, no relay is queued and nothing is counted.

Permanence slots
----------------

Each of the 17 slots keeps a held bit and a 25-bit key in flops. The key is
bits 40:16 of P, its whole ns modulo 2^25. Every cycle the key plus one is
subtracted from local time (bits 40:16), and the slot is reached when the
difference is not negative, that is once local time has passed the whole
ns of P. Because D is below 2^24 ns, a held key is never more than 2^24 ns
from local time, so the sign of a 25-bit difference is enough. A slot is
therefore never released before P, and at most about 1 ns after it (one
cycle at most), which saves a fraction flag per slot. The key is written a
cycle after the slot became held, so the slot's compare of that cycle is
ignored. The fraction of P is
kept in the slot RAM. The bits above the key are not kept at all: when a
row is read they are taken from local time, moved by one when the key and
local time lie on two sides of a 2^25 ns boundary. The control side reads
only bits 31:0 of ``permanent_point`` at present, so the synthesis of the whole
unit removes the logic behind the upper bits.

Release runs in batches. When no batch is open, the set of held slots that
were reached in the previous cycle becomes the batch, and one slot of it
is released per cycle, the lowest number first. Slots reached while a
batch is open wait for the next one, so a PCF is never overtaken by one
whose point came later. The release reads the slot's RAM row, and
``permanent_valid`` with the row's fields reaches the control side in the next
cycle. From local time reaching P to ``permanent_valid`` takes at most
``SYNC_PERM_LAG_CYCLES`` (20) cycles: one for the compare in whole ns, two
to find the slot due, up to sixteen behind other slots of the same batch
and one for the RAM read. While the control side takes a time line
(``release_hold``), no slot is released, so the PCFs that fall due in that
time wait in their slots and are looked at once the load is through. A
second PCF of such a sender meanwhile is a duplicate.

PCFs that were already released when a load starts are not dropped. The
control side hands back every PCF that reaches its stage 1 or stage 3
during the load (``return_slots``), except the one that took the line, and
the slot is held again, so the PCF is released once more after the load and
looked at on the new line, or in listening when the load was refused. These are at most the three PCFs released just
before the load. The control side also hands back a PCF that reaches its
stage 1 while a window close waits for its median (see Window close). A
returned PCF whose sender has meanwhile had a second PCF accepted (the
slot was free for those few cycles) is dropped and counted as DUPLICATE,
without a log entry (see Counters and log).

The slot RAM is ``als_ram_1r1w`` with 64 rows of 70 bits, of which rows 0
to 16 are used. It is deeper than the slots need so that it maps to macros
instead of flops.

==========  ======================================================
Bits        Field
==========  ======================================================
31:0        integration cycle
47:32       membership bits 15:0
49:48       type bits 1:0
53:50       ingress port
69:54       bits 15:0 of P
==========  ======================================================

The write port serves the clear after reset (64 cycles), then the filter.
The clear leaves the fraction alone, because only held slots use it. The
read port serves a release first, then the relay builder, then table
reads.

The control side's deviations go to a second ``als_ram_1r1w`` of 128 rows
of 33 bits, one row per slot: the deviation and a flag that it lay within
AW/2. It has ports of its own, so a deviation is written in the cycle it
comes.

Relay queue
-----------

The queue has 32 places in arrival order but stores nothing in them. A
relay must start well before the PCF's permanence point, and until then
the PCF is still in its slot, so each slot only keeps a live bit and the
place of its relay. The head place belongs to the slot whose live relay
sits there, found by comparing the 17 places with the head pointer, or to
nobody when that relay has died. A dead place leaves the head without a
frame, one per cycle. A live head starts when the builder is idle, no own
frame waits and its slot is not near. A relay that finds 32 places taken,
dead ones included, is counted RELAY_FULL. A slot has at most one live
relay, because a second PCF of its sender is a duplicate until the first
is released.

A slot is near once local time is less than the relay lead
(``SYNC_RELAY_LEAD_NS``, 712 ns or 256 core cycles) before its point. Each
slot compares its key with local time plus the lead every cycle, beside the
compare for its release, and the relay takes these near flags a cycle old,
to keep local time off the read port's address. A slot whose key is being
written starts no relay for two cycles, and its near flag is cleared then,
so it is not reported late for them either. A head
whose slot is near is read out at once, whether the builder is free or not,
and reported RELAY_LATE with the port from its row instead of being built.
A relay whose slot is released while it still waits behind the head is
killed by the release and reported RELAY_LATE then.

The lead is there because a relay is handed to the buffer through the host
ingress, and a host frame in progress can hold it back. The bridge takes a
frame of the unit at the next frame boundary ahead of any host frame, and
cuts a host frame that a frame of the unit has waited for during 224
cycles (see the host bridge below), so once the builder has started a relay
its first beat is taken within this budget:

======================================================  ======
Step                                                    Cycles
======================================================  ======
near flags a cycle old, key in whole ns                      2
builder: slot row, transparent clock in three parts          5
wait behind the host frame, at most                        224
cut beat, then the relay's header beat                       2
left for cycles in which the ingress takes no beat          23
======================================================  ======

The 224 cycles cover the longest host frame (1,532 stored bytes, 192 data
beats) at one beat a cycle with 32 cycles to spare, so a host that sends
its frames without gaps is never cut when the buffer keeps up. For
example, behind a 1,522-byte host frame whose header went in just before
the relay's header was offered, the relay waits 191 cycles (531 ns) and
goes in 2 cycles later, still about 158 ns before its point.

Host bridge
-----------

``als_host`` (in ``rtl/regs``) turns AXI4-Stream frames of the host into
receive beats of port 10 and merges the unit's frames into them. Its
receive side has a two-beat buffer. A frame of the unit that is offered at
a frame boundary goes first, and then holds the buffer until its last
beat, so the host is stalled meanwhile. A host frame in progress is
finished first, unless one of two cuts ends it: a stall of the host of
more than 64 cycles in a row while a unit frame waits, or 224 cycles of a
unit frame waiting, whatever the host does. A cut ends the host frame
with an aborted end beat (RX_ABORT on port 10), the host beat offered in
that cycle is not taken, and the rest of the host frame is discarded
between the unit's frames. The worst delay that a frame of the unit sees
from host traffic is therefore 226 cycles (the wait, the cut beat and its
own header), plus any cycles in which the ingress takes no beat because
the buffer has not granted the host a write.

Frame builder
-------------

The builder takes an own frame first. It latches the frame's fields, and
for a relay it reads the slot row (one cycle). For either kind it then
computes the transparent clock field in three parts of about 21 bits (three
cycles), because one 32-bit subtract behind the state decode did not fit
the core clock. It sends nine beats on ``pcf_frame_*``.

=========  ==================================================================
Beat       Contents
=========  ==================================================================
0          host header: port mask (10:0), ``HRX_DIRECTED``, ``HRX_TC_READY``
1 to 8     the 60-byte PCF, 8 bytes a beat, the last with 4 bytes
=========  ==================================================================

The PCF has ``SYNC_DMAC``, ``SWITCH_MAC``, ``PCF_ETYPE``, the integration
cycle, the membership (bits 31:16 zero), ``SYNC_ID``'s priority and domain,
the type, the sender, and zero padding. The sender of a relay is its slot
number, or ``SYNC_ID.CM`` for slot 16. An own frame has sender
``SYNC_ID.OWN`` and goes to all of ``SYNC_PORTS``.

The transparent clock field is written so that the transmit MAC's add of
the frame's start time gives the right value. For an own frame it is minus
``own_reference_local``. For a relay it is the received value minus the receive
time, and since ``P = R + D - TC`` this equals ``D - P``, so the slot does
not need to keep R or TC. This assumes that D does not change while the
unit is enabled, which the specification requires. For example, a PCF
received at R = 1,000 ns with TC = 300 ns and D = 10,000 ns has P =
10,700 ns and gets the field -700 ns. Sent at 1,500 ns, it leaves with 800
ns, its 300 ns plus a stay of 500 ns.

Registers and table reads
-------------------------

A register write is decoded in its cycle and answers ``reg_wr_error`` for
an address that the register map does not list, including one with bits
1:0 set. A write to a read-only register is ignored without an error. A
read keeps its address and answers data and error from it in the next
cycle. ``SYNC_CTRL.RESTART`` gives a one-cycle pulse to the control side
and reads as zero.

``TBL_SYNC`` accepts READ of slots 0 to 16 and answers other operations and
addresses with ERROR in the next cycle. A read takes the slot row, when no
release or relay read needs the slot RAM, together with the deviation row,
and answers in the next cycle. After reset both rows read as zero until the
slot takes a PCF or a deviation. Bit 72 (in schedule) is ``seen_in`` of the
control side for a master. For slot 16 it is the window flag of the last
deviation.

Counters and log
----------------

Stream 0 of ``counter_event_*`` carries SYNC_ACCEPT by slot and SYNC_REJECT by reason
from the filter, one event per PCF. Relay losses (RELAY_FULL from the
filter, RELAY_LATE from a release or from a near head) wait in a queue of
two and use the cycles without a filter event. A loss that finds the queue
full is counted in a small count of its reason, which goes to SYNC_REJECT
with that count as its value in a cycle with no other event. Returned PCFs
that found their slot taken are counted the same way as DUPLICATE. Each
reject, relay losses included, is logged as PCF_REJECT with the ingress
port and the slot and reason in the FLOW field. The log entries of the
filter and of the control side share the unit's ``error_event_*``. When both come
in one cycle, one waits in a hold register.

Log entries can still be lost in a burst: that of a loss that finds the
loss queue full, that of a returned DUPLICATE, and a third entry in a cycle
that finds the hold register taken. Each is counted as SYNC_REJECT index
12 (LOG_LOST), so every entry is either in the log or counted. The small
counts have five bits and saturate at 31. They wait only while filter
events and queued losses come back to back, which the ports keep to a few
cycles, so none has come near its limit in any test. Both streams leave
without a register of their own, because their sources are registers.

Flip-flops
----------

The unit must hold no more than 3,000 flip-flops for sixteen masters, its
registers included, and ``make synth`` prints the count of ``als_sync``
beside that limit. The synthesis page gives the count of the whole unit
and of each side (Results and Flip-flops). On the frame side most of them
go to the slot keys, the registers (``SYNC_SENDER_PORTS`` above all), the
write and read registers of the two RAM wrappers, the builder, the relay
queue and the filter's second stage. The unit's worst path in synthesis
runs from the captured PCF into the small count of lost log entries
(``lost_log``).

Several paths were shortened to meet the tenth of the period without new
pipeline registers. The saturation flags of the relative time no longer
take a whole 32-bit difference of cluster time: the high half is split at
bit 18, and only the flags that tell whether the top 14 bits of the
difference, less the low part's borrow, are zero or all ones are
registered. The line offset is
taken off the relative time in two halves, each for both borrows. The
median adds its halved sum in two 16-bit parts over two cycles, so
``median_valid`` comes two cycles after the take. The hand-back of PCFs
during a load no longer waits for the return to listening, which took the
acknowledge decision of stage 3 into the lost-entry counts.

Verification
------------

``make test-sync-frame`` runs eleven directed tests of the frame side on
the whole unit: every filter reason in order with its log entry, a
permanence release with its point and the relay frame's bytes, a late
relay with the table reads, the registers and their fields, the filter's
split arithmetic against plain arithmetic on 600 random and boundary
values, relay order and a full relay queue, five relay losses on
consecutive cycles that overflow the loss queue, each of which must be
counted and either logged or counted as LOG_LOST, the relay lead (a relay
with less than the lead left is never offered and is counted RELAY_LATE,
one with more is sent), table reads during releases, and points on both
sides of a 2^25 ns boundary. The own frames of the control side and the
hand-back of PCFs during a load are not exercised there; the top-level
tests send own frames, and ``make test-sync-ctrl`` checks the hand-back.

``make test-host`` checks the host bridge, among others the 64-cycle stall
cut and the 224-cycle wait cut: a gapless host frame of 1,532 bytes is not
cut, and one whose beats come 40 cycles apart is cut so that the unit's
frame is taken within 226 cycles.

``dv/checkers/als_sync_checker.sv`` checks the builder and own-frame
handshakes, the frame shape, that a slot is taken only when free and
released only once its point has passed and one at a time, and that the
relay queue stays within its depth, takes no relay when full and holds at
most one live relay per slot, and that the builder starts a relay only
while the relay lead (less 4 ns) is left before its point. ``dv/checkers/als_host_checker.sv`` checks
both cuts of the host bridge and that no host beat is taken once a unit
frame has waited 224 cycles.

Control side
------------

``als_sync_ctrl`` takes the permanent PCFs from the frame side, one per
core cycle in permanence order, and decides what they mean: which
integration frames are in schedule, what the median is, when the state
changes, which step, load and rate go to the time base, and which frames
of its own the unit sends. ``als_sync_ctrl`` itself keeps the time line,
makes the decisions of stage 1 and runs the window close. The rest is in
these modules.

==========================  ====================================================
Module                      Job
==========================  ====================================================
``als_sync_deviation``      frame stages 0 to 2 and the relative time
``als_sync_judge``          stage 3: window check, in and out sets, the median
                            (``als_sync_median``) and the slot diagnostics
``als_sync_fsm``            the state machine
``als_sync_sequencer``      time line loads, steps and rate (``als_sync_corr``),
                            own frames, dispatch window and reference fold on
                            the 64-bit point unit (``als_sync_point``)
``als_sync_events``         counter and log events
==========================  ====================================================

Time line
~~~~~~~~~

Everything the control side does is measured against one time line: the
scheduled receive point ``S`` of the cycle ``line_number`` that it is
collecting, in cluster time. We keep ``S`` as a 64-bit reference
``line_reference`` plus a signed offset ``line_offset`` of 34 ns bits and 16
fraction bits. The frequent changes (the next cycle, a new candidate) are
then short adds, and only the rare ones touch 64 bits. For a compression
master ``S = n*L + D``; for a switch that follows, ``S = n*L + 2*D + AW/2
+ CD``, the scheduled receive point of the compressed frame. A master's
coldstart or acknowledge is expected at ``n*L + D`` on either kind of
switch, that is ``S`` minus a fixed shift of 0 (compression master) or ``D
+ AW/2 + CD`` (following switch). AW/2 is ``AW >> 1`` in whole ns.

Cluster time minus the reference is formed in one stage: the low and the
high half are subtracted side by side, the high half for either borrow of
the low one, and the borrow is chosen in the next cycle. The frame sums
take the high half without the borrow and take the borrow off the age
instead, which is formed in the same cycle. Cluster time comes late in the
cycle, so the first stage keeps only flags of the top 14 bits of the high
half's difference, which tell in the second stage whether the relative time
must saturate. The line offset is taken off, in two halves, in
whole ns in a second stage. This relative time drives
every trigger: the window close and the dispatch point of the compressed
frame. After any change of the reference or the offset the triggers wait
three cycles (``SYNC_HOLD_CYCLES``) for it to catch up. While no line is
kept (listening without a candidate, coldstart sent, waiting for
acknowledge) the reference is reloaded with the cycle start at every
``tb_cycle_pulse``. After a window close the offset has grown by ``L``,
and ``als_sync_point`` folds it into the reference in a quiet moment.

Frame pipeline
~~~~~~~~~~~~~~

A frame goes through four stages. Stages 0 to 2 are in
``als_sync_deviation``, the decisions of stage 1 are made in
``als_sync_ctrl``, and stage 3 is ``als_sync_judge``.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - What happens
   * - 0
     - The slot RAM's row is taken into flops, because the RAM output comes
       late in the cycle. The membership's count is compared with INT_MIN.
   * - 1
     - The age of the frame (local time of this cycle minus its permanence
       point), the cycle number check against ``line_number``, and
       every line change that type, sender and state decide alone: a new
       candidate, a coldstart or acknowledge taken, a compressed frame
       that integrates a following switch. ``line_number`` and the state
       change here.
   * - 2
     - The frame's deviation from ``S``: the relative time minus the age
       minus the line offset, a four-operand sum built as two carry-save
       stages and a carry-select add. A frame that set the line in stage 1
       writes ``line_offset`` here, so the frame right behind it already
       sees the new line.
   * - 3
     - In or out of schedule, the first in-schedule frame of a sender into
       the median, the in and out sets, SYNC_WINDOW events, the slot
       diagnostics, and the acknowledge decisions that need the deviation.

A frame is in schedule when its integration cycle is ``line_number`` and its
deviation lies in ``-AW/2`` to ``+AW/2``, both ends included, compared at
the full 2^-16 ns. The deviation kept for the median and the diagnostics is
truncated to 2^-8 ns afterwards.

Compression and the median
~~~~~~~~~~~~~~~~~~~~~~~~~~

The median of k values uses ``v[f]`` and ``v[k-1-f]`` with ``f`` at most
2, so only the three smallest and the three largest values are ever
needed. ``als_sync_median`` keeps them in two sorted register arrays of
three entries. Each new value is compared with all six entries at once,
the entries it displaces move one place, and it takes the free one, so an
insert takes one cycle and every count from 1 to 16 is served. A take
picks ``smallest[f]`` and ``largest[f]`` and halves their sum as ``(a >>>
1) + (b >>> 1) + (a & b & 1)``, which equals the sum shifted right and
cannot overflow. The sum is added in two 16-bit halves over the take
cycle and the next, so the result comes two cycles after the take. The
arrays must not change in those two cycles: the control side takes the
median only in a cycle in which no frame is in its pipeline, so no insert
can come then, and ``als_sync_ctrl_checker`` asserts that neither an
insert nor a second take follows a take. The count stops at 16; more
values (which 16 masters cannot send) still drop two at each end.

.. list-table::
   :header-rows: 1

   * - k
     - f
     - median
   * - 1, 2
     - 0
     - ``(v[0] + v[k-1]) >>> 1``
   * - 3, 4
     - 1
     - ``(v[1] + v[k-2]) >>> 1``
   * - 5 to 16
     - 2
     - ``(v[2] + v[k-3]) >>> 1``

For example, the deviations -200, -160, -144.5 and -109.75 ns (k = 4)
give ``(-160 + -144.5) / 2 = -152.25`` ns.

Window close
~~~~~~~~~~~~

When the relative time passes ``S + AW/2`` the close is armed, and it is
taken ``SYNC_CLOSE_MARGIN`` (24) core cycles later, in a cycle in which no
frame is in the pipeline, so every PCF with its permanence point at or
before the compression point is in. At the close the median is taken, the
in and out sets are copied to SYNC_SEEN and cleared, and the state machine
runs its checks. In the next cycle the line moves on by ``L``. An
integration frame that becomes permanent after a close counts in the
checks of the next close, so every frame falls in exactly one check.

The median comes three cycles after the close starts, and the line moves
then. A PCF that reaches stage 1 in those cycles is handed back to its
slot and released again a few cycles later, because the line change it
may make (an acknowledge off the line, a coldstart, a compressed frame
that integrates) would otherwise be overwritten by that move. For example,
an acknowledge of another cycle number that becomes permanent one cycle
after a tentative switch starts a close is released again four cycles
later, and the switch then loads that acknowledge's line.

A compression master that has a median while tentative or stable requests
the step ``-m`` and schedules its compressed frame: type 3, cycle
``line_number`` of the closed window, membership the in-schedule senders plus
the own bit when SYNC_ID.OWN is below 16. The frame is offered on
``own_*`` when the relative time reaches ``AW/2 + CD + m``, and
``own_reference_local`` is the exact local time of that point, so a frame that
goes out a few cycles late still carries a correct transparent clock. A
following switch requests ``-m`` where ``m`` is the deviation of the
compressed frame. Its checks count the compressed frame's membership bits
as ``in``, and ``out`` is 1 when the compressed frame was seen only out of
schedule.

Correction, load and rate
~~~~~~~~~~~~~~~~~~~~~~~~~

``als_sync_corr`` sends a regular step at once as a signed 48.16 value
(``-m`` shifted left by 8). At most one regular step goes out per
integration cycle of the time base. It then waits four cycles for a
refusal from the time base; if none comes, the step shows in
SYNC_LAST_CORR and, with RATE_EN, the negated median is shifted to 2^-32
ns per core cycle (``(-m << 24) >>> SHIFT``), saturated, added to the
adjustment and clipped to plus or minus ``TB_RATE >> 12``. A refused step
changes neither.

Taking a time line is a load, which ``als_sync_sequencer`` runs. It also
grants the point unit's other operations one at a time, in this order:
the load's line point, the own acknowledge, the own coldstart, the
compressed frame's dispatch point, the two ends of the dispatch window and
the fold of the offset into the reference. ``als_sync_point`` gives the
line point in local time (``line_reference + line_offset - tb_offset``), and ``als_sync_corr``
works out the new offset ``c*L + Sched - point`` and the cycle start
``c*L``, with a shift-and-add multiplier of 32 cycles on the same 33-bit
adder. ``sync_load_valid`` carries the offset, the cycle ``c`` and its
start. The unit then waits four cycles for a refusal (a refused load
returns it to listening), for ``tb_offset`` to show the new offset (63
cycles at most, in case a register step moved it as well) and for
``tb_cycle_num`` to be ``c``. Until then it looks at no frame and runs no
close, check, timer or own frame. The line then goes on from
``tb_cycle_start``: in cycle ``c`` itself when a frame took the line,
because that cycle's window is still open, and in cycle ``c+1`` after a
candidate's close.

Steps and loads need CORR_EN. Without it the unit never steps and never
loads the time base: it takes each time line in its own terms, where the
frames put it, and runs its states, checks and own frames on it, but
cluster time is never moved and no load can be refused.

A switch counts good and bad cycles from the cycle after the one in which
it took a line or sent its own acknowledge, as the protocol model counts
them. So the first close after a coldstart, an acknowledge or a compressed
frame has given the line, and the first close after the own acknowledge
has gone out, run no clique check and count no good or bad cycle
(``fresh_line``), with CORR_EN set or clear. Such a window holds
acknowledges and no integration frames, or only the compressed frame that
gave the line, and without CORR_EN it may have been entered part way.
The close still updates SYNC_SEEN, takes the median and schedules the
compressed frame. For example, with TENTATIVE 3 a switch whose own
coldstart went out in cycle 0 and was acknowledged in cycle 1 checks
cycles 2, 3 and 4 first, and with one master left it listens again at the
close of cycle 4. A compression master that integrates on a candidate is
still listening at the candidate's close, so its next close is checked.

Integration
~~~~~~~~~~~

A compression master in listening (or coldstart sent, or waiting for
acknowledge) opens a candidate with the first permanent
integration frame from a master: the candidate is a line whose ``S`` lies
``AW/2`` after that frame, so its window runs from the frame to ``AW``
after it. Frames of the same cycle number up to the window's end join it,
one per sender. PCFs that fall due in one cycle are released in slot order,
so a frame with an earlier point than the first can follow it by a few
core cycles; it joins too, as in the protocol model. At the candidate's close, ``SYNC_THRESH.INT_MIN`` members or more
integrate: the line point moves to the median, the load puts it on ``c*L
+ D``, the switch becomes stable and sends the compressed frame of cycle
``c`` once the load is in. With fewer members the candidate is dropped,
and the next frame opens a new one, so a master that is early or on
another cycle number does not block integration.

The members of an integrating candidate are the in-schedule set of cycle
``c`` and nothing else: SYNC_SEEN shows them after that close, and the
compressed frame of cycle ``c`` carries exactly their membership bits
plus the own bit. A frame of cycle ``c`` whose point lies more than AW
after the first one's is not a member, even when it lies within AW/2 of
the median. The candidate's close comes ``SYNC_CLOSE_MARGIN`` cycles
after the window's end, like any close, so a frame of cycle ``c`` that
falls due between the two is looked at while the switch still listens and
is not counted. One that falls due after the close is handed back during
the load and judged against the line of cycle ``c+1``, where it is out of
schedule. For example, with points at 0, 300, 310, 320 and 450 ns
after the first one's scheduled point, the first four integrate (median
305 ns) and the compressed frame carries four bits.

A listening switch that follows integrates on one compressed frame from
SYNC_ID.CM whose membership has INT_MIN bits or more.

States
~~~~~~

``als_sync_fsm`` holds the state of the table in the interface
specification. The control side reports what happened and the state
machine moves.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Event
     - Effect
   * - coldstart (CS_EN) in listening, coldstart sent, waiting for
       acknowledge or tentative
     - acknowledged, with a load to the coldstart's time line
   * - acknowledge in listening
     - tentative, with a load to the acknowledge's time line
   * - acknowledge on the own time line in waiting for acknowledge
     - tentative on the own time line
   * - acknowledge off the line in tentative (another cycle number, seen
       in stage 1, or the line's number and a deviation beyond AW/2, seen in
       stage 3)
     - stays tentative on the acknowledge's time line (load), counters
       cleared
   * - integration
     - stable
   * - cycle start in acknowledged
     - the own acknowledge (the new cycle's number, own bit), tentative
   * - close with checks
     - asynchronous clique when out > in, synchronous clique when stable
       and in < SYNC_MIN; both go to listening. In tentative, in >=
       SYNC_MIN is a good cycle (STABLE good cycles in a row make it
       stable), any other a bad one (TENTATIVE bad cycles go to listening)
   * - cycle start
     - listen timer (CS_EN: LISTEN cycles, then the own coldstart and
       coldstart sent); coldstart sent to waiting for acknowledge; waiting
       for acknowledge to listening
   * - refused load, RESTART while enabled
     - listening
   * - EN clear
     - disabled

Timers of 0 act as 1. A write of RESTART while EN is clear, or in the
write that sets EN, does nothing: the restart pulse comes before the
registered enable, and a disabled unit ignores it. An acknowledge is on a time line when its cycle is
the line's and its permanence point lies within ``AW/2`` of that cycle's
``n*L + D``. The own coldstart opens the switch's time line: at the cycle
start that ends the listen time the unit loads that start as cluster time
0 of cycle 0, and once the load is in, the coldstart (cycle 0, own bit)
leaves with its transparent clock counted from that cycle start. The
unit takes the local time of a cycle start, for the own coldstart and
the own acknowledge, as ``tb_cycle_start - tb_grid_offset``. While the
time base derives the cycle after a step, ``tb_offset`` already has the
new offset and ``tb_cycle_start`` is still the old cycle's, so the grid's
own offset is used to keep the two in one time line.
Acknowledges of cycle 1 within ``AW/2`` of ``L + D`` then make the switch
tentative. Their cycle number is compared with 1 and not with
``tb_cycle_num``, because without CORR_EN the time base keeps its own
numbering while the line counts from the coldstart. A refused load returns
it to listening and no coldstart is sent.

Every change of state pulses ``state_pulse``; changes into states 1 to 6
are counted in SYNC_STATE. Cliques are counted in SYNC_CLIQUE and logged as
SYNC_CLIQUE (FLOW bit 0 the kind), and out-of-schedule frames are counted
in SYNC_WINDOW and logged as SYNC_WINDOW (FLOW bits 4:0 the slot) while
tentative or stable. A SYNC_WINDOW event goes out in its cycle; state and
clique events wait behind it in a two-entry queue.

Dispatch window
~~~~~~~~~~~~~~~

While tentative or stable, the window ``n*L - AW/2`` to ``n*L + 2*D + AW +
CD`` of the line's cycle is published in whole ns. It moves on to the next
cycle once the published one has ended. ``pcf_win_valid`` is low for the
few cycles in which its two ends are replaced, and after a change of time
line until the new one is ready.

Decisions where the specification is silent
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Only the first in-schedule frame of a sender in a window enters the
  median; a second one is neither in nor out.
* An integration frame counts in the checks of the first close at or
  after its permanence point.
* Frames that fall due while a load is computed or waits for the time base
  wait in their slots and are looked at afterwards, and so do those that
  were already released when it started (see Permanence slots).
* Integration frames are taken in coldstart sent and waiting for
  acknowledge as in listening; while a candidate is open there, an
  acknowledge is not checked against the own time line.
* The first acknowledge or coldstart decides a time line; a tentative
  switch moves to the line of any acknowledge off its own.
* The rate adjustment is cleared by RESTART and disable, not by a clique.
* The compressed frame of a cycle is dropped when the previous own frame
  has not been taken yet, and a line change cancels a compressed frame
  that has not gone out.
* A following switch shows the membership of its compressed frame in
  SYNC_SEEN bits 15:0 and nothing in bits 31:16; the slot diagnostics get
  the deviation of the frames that a window judges, while tentative or
  stable.

Size and checks
~~~~~~~~~~~~~~~

About half of the unit's flip-flops are on the control side (synthesis
page, Flip-flops). Most of them hold the smallest and largest
deviations, the 64-bit time points (line reference, own frame,
dispatch window, load and step) and the stage registers and relative time
of ``als_sync_deviation``. The sequencer, with the offset correction and
the point unit, holds more of them than the judge and ``als_sync_ctrl``.

.. list-table::
   :header-rows: 1

   * - Make target
     - What it checks
   * - ``make test-sync-median``
     - every count 1 to 16, random, equal, extreme and negative values,
       more than 16 values, against an independent implementation of the
       table, with the result two cycles after the take
   * - ``make test-sync-ctrl``
     - integration and compression, out-of-schedule frames and an
       asynchronous clique, a following switch in and out of schedule,
       the own coldstart and its acknowledges, a coldstart of another
       master, the frames behind a load handed back, the membership of
       the integration cycle's compressed frame, a coldstart of another
       master in coldstart sent, waiting for acknowledge and tentative,
       a coldstart that finds no acknowledge, RESTART while
       acknowledged, acknowledges to stable, a tentative switch
       following other time lines, the first counted cycle after each
       way into tentative and after a following switch integrates, the
       own coldstart's acknowledges without CORR_EN, an acknowledge off the
       line one to three cycles behind the start of a close, integration
       while a coldstart waits, the rate, refused loads and steps, a restart
       before a dispatch point, and 14 random cycles (deviations, window
       edges at and 2^-16 ns beyond ``AW/2``, early frames, wrong cycle
       numbers, missing masters) whose in and out sets, SYNC_WINDOW
       events and dispatch points are compared exactly with the rules
       above, with the bound checker ``als_sync_ctrl_checker`` and a
       time base written in the testbench
