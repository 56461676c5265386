Time base, schedule engine and egress
=====================================

``als_timing`` holds the time base (``als_tbase``), the schedule engine
(``als_sched``) and the egress scheduler (``als_egress``). The time base
keeps local time and the cluster offset, the schedule engine turns the
active schedule bank into dispatch and release events for the commit
stage, and egress moves frames from the queues and the TT launch requests
into the transmit FIFOs of all eleven ports. Field positions and constants
are in ``rtl/include/als_timing_tables.vh``.

Time base
---------

Local time is 48 bits of ns with a 16-bit fraction (``tb_local``). It
starts at zero after core reset and advances in every core cycle by the
rate, ``cfg_tb_rate`` (ns per core cycle with 32 fraction bits) plus the
signed adjustment ``sync_rate_adj`` of the synchronization unit, added
modulo 2^40. The accumulator keeps all 32 fraction bits, so a rate change
of one LSB is not lost, and ``tb_local`` shows the upper 16 of them. Local
time is never stepped. ``als_timing`` registers ``cfg_icycle_len`` and
``cfg_sc_tt_en`` on entry, and adds the rate and the adjustment in halves
over two stages. A rate applied in cycle t is first added at the end of
cycle t + 1 while the adjustment is zero and at the end of cycle t + 2
otherwise, and an adjustment applied in cycle t at the end of cycle t + 3.
The schedule lead follows ``cfg_tb_rate`` alone.

Integration cycles
~~~~~~~~~~~~~~~~~~

Integration cycle ``n`` begins at cluster time ``n * cfg_icycle_len`` ns.
``tb_cycle_num`` is the number of the current cycle and ``tb_cycle_start``
its start as a 48.16 cluster time with a zero fraction. Whenever cluster
time has reached ``tb_cycle_start + cfg_icycle_len``, the time base moves
to the next cycle, one cycle per core cycle at most, and raises
``tb_cycle_pulse`` for one core cycle. A cluster cycle is ``2^K``
integration cycles (``K = cfg_cluster_k``, at most 7), and a TT period of
``2^k`` cycles begins at every cycle number whose low ``k`` bits are zero.
``cfg_icycle_len`` must be at least ``TB_MIN_ICYCLE_NS`` (4,096 ns), and
``cfg_icycle_len`` and ``cfg_cluster_k`` are changed only while
``cfg_sc_tt_en`` is low.

Deriving the cycle again
~~~~~~~~~~~~~~~~~~~~~~~~

Moving one boundary at a time only works while cluster time stays near the
current cycle. A new length puts the boundaries somewhere else, and a large
step can leave cluster time many cycles ahead of the cycle start or behind
it. So after every change of ``cfg_icycle_len`` (as registered by
``als_timing``) and every applied step, the time base derives the cycle
from cluster time again:

#. One core cycle after the step's compare (from a register, for timing),
   it stops boundary crossings and waits five core cycles, until the step
   is in ``tb_cluster``.
#. It takes a snapshot ``T`` of cluster time in whole ns and divides it by
   the length with a non-restoring divider, one quotient bit per core
   cycle (``TB_DERIVE_QUOTIENT_W``, 36 bits, because the length is at
   least 2^12 ns). A negative partial remainder is corrected once at the
   end, and the start ``T`` minus the remainder is subtracted in two
   cycles of 24 bits each, so every step is one adder. Each quotient bit
   is the sign of the registered partial remainder, taken a cycle after
   its step.
#. It loads ``n = T // cfg_icycle_len`` into ``tb_cycle_num`` and
   ``T - T % cfg_icycle_len`` into ``tb_cycle_start`` through the same
   registers as a time line load. ``tb_cycle_pulse`` is raised only when
   the number or the start changes, and ``tb_cycle_jump`` with it.
#. Crossings resume ``TB_DERIVE_HOLD_CYCLES`` (4) core cycles later and
   take the boundary that cluster time may have passed meanwhile.

The derived cycle is on ``tb_cycle_num`` 44 core cycles after the first
cycle in which ``tb_cluster`` shows the step, or 48 core cycles after a
new ``cfg_icycle_len`` reaches the input of ``als_timing``. A boundary
that cluster time passed meanwhile is crossed five core cycles after
that, so the number and start follow the rule within 53 core cycles in
every case (``make test-tbase`` measures the first figures). A new step or length during a derivation starts it again, and
a time line load cancels it, because the load brings its own number and
start (the synchronization unit computes the start as the number times the
length).

For example, with a 10,000 ns cycle and TT disabled, a write of 16,000 ns
at cluster time 35,000 ns gives cycle 2 from 32,000 ns about 130 ns later,
and cycle 3 then begins at 48,000 ns.

Small steps while TT is enabled never leave the current cycle, so their
derivation finds the cycle unchanged and raises no pulse. Its only effect
is that no boundary is crossed in the 50 core cycles after a correction
point, half a cycle away from the next boundary.

The grid in force
~~~~~~~~~~~~~~~~~

While a derivation runs, ``tb_offset`` already holds the new offset but
``tb_cycle_start`` and ``tb_cycle_num`` still describe the old cycle, and
after a length write ``cfg_icycle_len`` is ahead of them in the same way.
A consumer that subtracts ``tb_offset`` from ``tb_cycle_start`` then gets
a local start that belongs to neither grid. So the time base gives the
offset and length that go with the cycle registers as outputs of their
own.

.. list-table::
   :header-rows: 1

   * - output
     - value
   * - ``tb_cycle_num``
     - number of the current cycle of the grid in force
   * - ``tb_cycle_start``
     - its start in cluster time, 48.16 with a zero fraction
   * - ``tb_grid_offset``
     - the offset of the time line in which that grid was found, so
       ``tb_cycle_start - tb_grid_offset`` is the cycle's start in local
       time
   * - ``tb_grid_length``
     - the cycle length of that grid in ns

While no derivation or load is under way, ``tb_grid_offset`` equals
``tb_offset`` and ``tb_grid_length`` is the length the last derivation
or load used, which is ``cfg_icycle_len`` as registered by
``als_timing``. From the cycle that starts a derivation (a step applied
while TT is disabled, or a new length) or a load, the two hold their
values, and the old grid's number and start stay frozen with them because
no boundary is crossed until the derived cycle is loaded. We freeze the old grid rather than let
it advance, because its boundaries would have to be compared with cluster
time in the old time line, which no longer exists once the step has
reached stage 6. In the cycle that the derived number and start are
loaded, ``tb_grid_offset`` takes the offset of the snapshot they were
derived from and ``tb_grid_length`` the length they were divided by. A
load of the synchronization unit sets them to the load's offset and the
length in force in the cycle that its number and start are loaded, four
core cycles before ``tb_offset`` shows that offset. They follow
``tb_offset`` again once ``TB_DERIVE_HOLD_CYCLES`` (4) core cycles after
a derivation, or 8 after a load, have passed. A step during a derivation
starts it again and keeps them holding until it lands. A load during a
derivation cancels it, and they take the load's offset and length with
its number and start.

A step applied while TT is enabled is smaller than a quarter of a cycle
and lands at the correction point, half a cycle after the start, so it
cannot move the grid. The time base still derives the cycle after it and
holds the crossings meanwhile, but ``tb_grid_offset`` follows
``tb_offset`` throughout, so the lookup engine uses the new offset from
the cycle in which it takes effect. A derivation that started while the
grid could move keeps holding if such a step restarts it.
``test_grid_small_steps_with_tt`` checks that the grid's offset takes
steps of 300 and 1,000 ns in both directions in the same cycle as
``tb_offset``.

For example, with 4,096 ns cycles, an offset of 0 and cycle 400 in force,
a step of -40 cycles and 300 ns applied at the correction point leaves
``tb_cycle_num`` at 400, ``tb_cycle_start`` at 1,638,400 ns and
``tb_grid_offset`` at 0 until the derived cycle lands, 44 core cycles
after ``tb_offset`` shows the step, so the local start of the current
cycle stays 1,638,400 ns. Cluster time is then 1,748 ns into cycle 360,
the three outputs move together to 360, 1,474,560 ns and -164,140 ns, and
the local start becomes 1,638,700 ns, the start of cycle 360 in the new
time line. ``make test-tbase`` checks this for steps, loads, length
writes and a step during a derivation.

The lookup engine turns the grid into the local starts of its arrival
cycles from these outputs, and the synchronization unit takes the local
start of the current cycle from them. The schedule engine and egress
work in cluster time from ``position_*``, which holds no offset, and the
port time copies take no cycle start, only the ``tb_sample_*`` values. The
schedule engine adds ``cfg_icycle_len`` to the frozen start for its
lookahead, which is wrong during a length write's derivation, but a
length is written only while TT is disabled, when no schedule event is
issued.

Offset correction
~~~~~~~~~~~~~~~~~

Steps of the offset come from two sources: the register block
(``cfg_tb_corr_valid`` with the signed 48.16 step ``cfg_tb_corr_offset``)
and the synchronization unit (``sync_corr_valid`` with
``sync_corr_offset``). Each integration cycle has one correction point,
cluster time ``tb_cycle_start + (cfg_icycle_len >> 1)`` ns measured with
the offset in force at the cycle start. In local time that is

.. code-block:: python

   eff = tb_cycle_start + ((icycle_len >> 1) << 16) - offset_old   # mod 2**64

``tb_offset`` changes to ``offset_old + step`` in the first cycle whose
``tb_local`` is at or past ``eff``, so the offset changes at most once per
integration cycle.

A register step requested before the cycle of ``tb_cycle_pulse`` waits
for that pulse, and one requested in that cycle or later waits for the
next one. A synchronization step waits in the same way, except that one
requested in the first quarter of the current cycle is applied at the
correction point of that same cycle. The first quarter runs from the cycle
of ``tb_cycle_pulse`` for as long as ``tb_cluster_ns`` two core cycles
before the request was below ``tb_cycle_start + cfg_icycle_len / 4``. All
steps that wait for one correction point add up and are applied together. A step that reaches
the next cycle start without having been applied, which only a shorter
``cfg_icycle_len`` can cause, is applied at the new cycle's correction
point, and the steps that waited for that cycle start wait one cycle more.
A derived cycle that raises ``tb_cycle_pulse`` arms like any cycle start.
When cluster time is already past its correction point, the steps armed
there are applied at once.

For example, with a 100,000 ns cycle that starts at cluster time
5,000,000 ns and an offset of +20 ns, a register step of -300 ns requested
in the cycle before and a synchronization step of -200 ns requested 5,000
ns into the cycle are applied together when local time reaches
5,049,980 ns, and cluster time then goes on from 5,049,500 ns.

Limits
~~~~~~

The time base refuses a request, of either source, when

* ``cfg_sc_tt_en`` is set and the step that would then wait for the
  request's correction point (the steps already waiting plus this one) is
  a quarter of an integration cycle or more in magnitude, compared exactly
  in 48.16, or
* it comes less than two core cycles after the previous request of either
  source, refused or not. When both sources request in the same cycle the
  synchronization step is taken (unless it is itself too soon) and the
  register step is refused.

A refused request changes nothing at the outputs. Each refusal raises
``tb_corr_refused_valid`` for one core cycle with
``tb_corr_refused_source`` (0 register, 1 synchronization unit), two core
cycles after a request refused as too soon and four after one refused for
its size. When both sources are refused in the same
cycle the register's refusal follows one cycle later, and further
refusals of a source whose refusal is still waiting are reported once.
Large steps (the first integration) are taken with TT disabled. A step
that was taken with TT disabled is applied even if TT is enabled before
its correction point.

Inside, a request passes two adder stages, which split the 66-bit sums at
bit 26. The first stage also adds the upper part of the sum in two pieces
(bits 26 to 44 and 45 to 63), each with and without a carry in, so the
second stage only picks by the carries before it writes. The sum is
written to the waiting step at once and the limit is judged beside it. A
refused sum is undone in the next cycle from a copy,
and a request two cycles later adds to the copy. While a waiting step is
being added to or undone, the samples keep announcing the previous
``tb_sample_offset_next``.

Samples for the port time copies
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every ``TB_SAMPLE_PERIOD`` (32) core cycles the time base toggles
``tb_sample_toggle`` and, in the same cycle, loads a new sample, which then
stays stable for 32 cycles.

.. list-table::
   :header-rows: 1

   * - output
     - value
   * - ``tb_sample_local``
     - local time in the cycle of the toggle
   * - ``tb_sample_offset``
     - the offset in force in that cycle
   * - ``tb_sample_offset_next``
     - the offset after the armed step, or ``tb_sample_offset`` when none is armed
   * - ``tb_sample_offset_eff``
     - the local time ``eff`` of the current cycle's correction point, which
       the time base sets four core cycles after ``tb_cycle_pulse``
   * - ``tb_sample_rate``
     - the rate in force in that cycle, ``cfg_tb_rate`` plus ``sync_rate_adj``

A step is armed at the start of its integration cycle, half a cycle (at
least 2,048 ns, about 23 samples at the minimum cycle length) before it
takes effect, and a synchronization step of the first quarter at least a
quarter cycle (about 11 samples) before, so every port copy learns
``offset_next`` and ``eff`` before local time reaches ``eff``.
The port copies track local time and switch to the new offset at ``eff``
on their own, which keeps launches exact across a step. Residence and
age measurements use local time and never see the step.

What a step does
~~~~~~~~~~~~~~~~

A step of ``d`` ns moves cluster time by ``d`` at the correction point,
and every timed action below compares against cluster time and happens
once.

.. list-table::
   :header-rows: 1

   * - action
     - forward step (``d > 0``)
     - backward step (``d < 0``)
   * - integration cycle
     - the cycle is derived again, and ``tb_cycle_num`` moves on to the
       cycle that cluster time is in with one pulse
     - the cycle is derived again, and ``tb_cycle_num`` goes back to the
       cycle that cluster time is in with one pulse
   * - schedule event
     - every entry whose trigger point was jumped over is issued at the
       next visit of its list, in list order, with its own launch time
     - an issued entry is never issued again, and the next entries wait
       for their trigger points
   * - TT launch (port launch gate)
     - a waiting frame whose launch time was jumped over leaves at once
       and the port reports it late when it is more than half a port
       cycle late
     - a waiting frame waits until its launch time, and a frame that has
       left is gone from the FIFO
   * - receive window
     - each frame is judged once, against the grid in force at its
       lookup; a window edge is passed earlier in local time
     - each frame is judged once; the last ``|d|`` ns before the point are
       passed a second time in cluster time, so a window that ends there
       opens again for that long, and the sequence window rejects any copy
       already accepted

Schedules keep window edges and launches more than the largest step of
synchronized operation away from the correction point.

Schedule engine
---------------

Each of the two banks holds 2,048 dispatch entries and 1,024 release
entries. Each port (0 to 10) has a dispatch list and a release list in
every bank, given by a list descriptor (a base and a count in that bank's
dispatch or release region). The entries of a list are sorted by
integration cycle index, then by offset, and repeat in every cluster
cycle. An entry stands for a launch at cluster time

.. code-block:: python

   launch_ns = (c * 2**K + index) * icycle_len + offset   # c = cluster cycle

The event for the entry goes to the commit stage when cluster time reaches
``launch_ns - lead``, with ``lead = (cfg_tb_rate << 7) >> 32`` ns (the
whole ns of ``SCHED_LEAD_CYCLES`` core cycles). It carries the port of
its list, the flow, the kind (dispatch or release), ``SEV_CYCLE`` and
``SEV_LAUNCH``. ``SEV_LAUNCH`` is ``launch_ns`` modulo 2^40 and
``SEV_CYCLE`` is the low 16 bits of the period number ``P = m & ~(2^k -
1)``, where ``m = c * 2^K + index`` is the launch's integration cycle and
``k`` the entry's ``PLOG2`` field. ``PLOG2`` must equal the flow's period
in the flow table.

Lists, visits and timing
~~~~~~~~~~~~~~~~~~~~~~~~

Each list has a position (bank, entry address, end and cluster cycle),
and the entry at that position is its head. The engine visits the two
lists of one port per cycle in a round of ``SCH_SLOTS`` (12) cycles,
ports 0 to 10 and then one slot for table access, so every head is
checked every 12 cycles. The heads are not held in the engine: in the
cycle before a visit, both heads of the port are read from the dispatch
and release RAMs at the lists' positions, so they reach the visit with
the list state. A visit issues at most one event, the earlier of the
port's two heads when both are due, and moves that list on. With ``schedule_event_ready`` high, the event of a head that is
due in cycle ``t`` is on ``schedule_event_valid`` by cycle ``t + SCH_ISSUE_MAX_CYCLES``
(24), where "due" means that ``tb_cluster`` in whole ns plus ``lead`` has
reached ``launch_ns``, and never before ``t``. Launches of one port must
be at least 24 core cycles (one minimum frame on a 10G port) apart, which
keeps that bound for back-to-back minimum frames. Events of one port
leave in launch order.

While ``schedule_event_ready`` is low, a due head waits at its list and is offered
again at the next visit. Events then leave late, but none is lost or sent
twice, and each port's events still leave in launch order.

After its last entry a list goes on with its first entry of the next
cluster cycle, and a list with no entries waits at the next cluster
cycle. A list runs at most one cluster cycle ahead of the cluster cycle
that cluster time plus ``lead`` is in.

While ``cfg_sc_tt_en`` is low, heads that become due are passed over with
no event, so the lists stay in step with cluster time and start issuing
one core cycle after the bit rises. This holds for dispatch and release
entries alike.

After a jump
~~~~~~~~~~~~

A time line load or a derived cycle can move cluster time by any number
of cluster cycles, while the lists only know their cluster cycle modulo 8.
The time base raises ``tb_cycle_jump`` together with ``tb_cycle_pulse``
whenever a load or a derivation changes the cycle, and the engine then
places every list again:

#. ``SCH_JUMP_DELAY_CYCLES`` (5) core cycles after the pulse, when the
   lookahead shows the new cycle, the engine keeps the lookahead's
   cluster cycle ``J``, index and offset, and it marks every list in the
   next cycle.
#. At its next visit a marked list starts again at its first entry of
   cluster cycle ``J``, with the descriptor of the bank in force for
   ``J``.
#. From there the list passes over, without an event and one entry per
   visit, every entry of ``J`` at or before the kept index and offset.

The first event after a jump is therefore the first entry whose launch
lies after the kept position. After a backward jump the launches of the
repeated span are issued again, because the rule gives them again.
Launches whose trigger point lay between the step and the keeping are not
issued (the derivation lands 44 core cycles after the step reaches
``tb_cluster``). Large jumps are made with TT disabled, so those launches
are not owed. Passing over takes 12 core cycles per entry, for example
360 core cycles for a list with 30 entries before the kept position, and
TT should be enabled only after that. An entry due after the jump that
its list reaches late is issued late, but once.

Pending launch and protected launch
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When an event is issued, the engine latches its launch time as the port's
pending launch one core cycle later, together with a count of outstanding
events. Every
``event_done_valid`` for the port lowers the count, and the pending launch
clears when the count reaches zero. While more than one event is
outstanding the latch keeps the earliest launch of them.

The protected launch of port ``p`` is the earliest of

* the launch times of the port's two heads, or a lower bound when a head
  lies two or more integration cycles ahead (the start of that cycle),
* the pending launch,
* the launch time of every TT launch request of port ``p`` that waits in
  egress and whose frame has not yet been picked.

A head's launch time is recomputed at each visit and held until the next
visit of the list, so the value never goes missing between an issue and
the next visit, also in the cycle before the pending launch is latched. A held value that lies in the past is dropped
at the next visit. With ``cfg_sc_tt_en`` low only the pending launch and
the waiting requests count.

Bank switch
~~~~~~~~~~~

``schedule_bank_active`` is the bank in force after reset (bank 0) or after the
last switch. A rising edge of ``cfg_sc_switch_req`` with no switch pending
decides a switch and raises ``schedule_switch_pending``. It takes effect at the
first cluster-cycle boundary whose entries no list has reached yet:
with ``G`` the cluster cycle of cluster time plus ``lead``, that is the
start of cluster cycle ``G + 1`` when no list with entries has moved to
``G + 1``, and of ``G + 2`` otherwise. ``schedule_bank_switch_cycle`` shows the
integration cycle number of that boundary once the switch has taken
effect, together with the new ``schedule_bank_active``, so the lookup engine
gives a frame that arrives while the switch is pending the bank still in
force. Every
list that moves into that cluster cycle or later takes its descriptor
from the new bank, and a list waiting without entries reads its
descriptor again. In the cycle that ``tb_cycle_num`` reaches the decided
boundary, ``schedule_bank_active`` flips, ``schedule_bank_switch_cycle`` takes the
boundary and ``schedule_switch_pending`` falls.

A switch that is pending when the lists are placed again after a jump is
moved to the start of cluster cycle ``J + 1`` of the new grid, the first
boundary whose entries no list has reached. A rising edge of
``cfg_sc_switch_req`` that comes while a jump reaches the lookahead is
decided once it has, and no switch takes effect in between. For example,
with 40,000 ns cluster cycles, a switch decided for 120,000 ns and a
forward step that puts cluster time at 850,000 ns takes effect at
880,000 ns.

Dispatches pending across the boundary are not affected. Heads and events
of earlier cluster cycles are still issued from the old bank, even when
they leave after the boundary, pending launches stay latched until their
``ev_done``, and launch requests in egress are sent as usual. The first
entries of the new bank are never issued before the boundary's trigger
points.

Table access
~~~~~~~~~~~~

The engine serves ``TBL_SCHED`` with the one-cycle request pulse of the
table bus and answers with ``table_done`` within 16 cycles. A request that
arrives during the RAM sweep waits for its end.

.. list-table::
   :header-rows: 1

   * - address bits
     - field
   * - 15
     - zero
   * - 14
     - bank
   * - 13:12
     - kind: 0 dispatch entry, 1 release entry, 2 list descriptor
   * - 11:0
     - index: entry 0 to 2,047 (dispatch) or 0 to 1,023 (release);
       descriptor ``{list kind, port}`` with list kind in bit 4 (0
       dispatch, 1 release) and port 0 to 10 in bits 3:0

.. list-table:: Schedule entry
   :header-rows: 1

   * - bits
     - field
   * - 31:0
     - ``OFFSET``: launch offset in ns within the integration cycle, below ``cfg_icycle_len``
   * - 38:32
     - ``INDEX``: integration cycle index within the cluster cycle, below ``2^K``
   * - 48:39
     - ``FLOW``
   * - 52:49
     - ``PORT``: the port of the list that holds the entry
   * - 55:53
     - ``PLOG2``: period of the flow, ``k``

.. list-table:: List descriptor
   :header-rows: 1

   * - bits
     - field
   * - 11:0
     - ``BASE``: first entry of the list in the bank's region of its kind
   * - 23:12
     - ``COUNT``: number of entries, zero for an empty list

Bits of the data word above those listed are written as zero and read as
zero. ``READ`` returns OK with the entry or descriptor. ``WRITE`` returns
OK and writes it, or returns ``TBL_ERROR`` and writes nothing when the
address is out of range, the bank is the active bank, a switch is pending,
any list still reads that bank, or ``BASE + COUNT`` exceeds the region.
Any other op returns ``TBL_ERROR``. The engine does not check that a list
is sorted, that ``PORT`` matches the list, or that lists do not overlap.
After reset bank 0 is active and every descriptor is zero, so the first
schedule is written to bank 1 and switched in.

After reset the engine writes zero to every entry of both RAMs (4,096
cycles). ``init_done`` rises at the end of that sweep.

Egress
------

Egress serves every port on its own. A port takes one frame at a time: it
picks the frame, pushes the header beat, reads the frame's buffer words
and pushes its data beats, and it may pick the next frame once every read
of the current one has returned and its reference has been handed on. The picks of all ports share the one
queue pop per cycle in round-robin order.

Pick order and guard
~~~~~~~~~~~~~~~~~~~~

A network port takes classes in the order PCF, TT, race, RC, BE. A TT
launch request is taken as soon as the port can pick. Every other frame
is picked only when it passes the guard, and the first non-empty class
among PCF, race, RC and BE is the only one tried. When a PCF fails the
guard, a waiting TT request goes first. Otherwise a frame that fails
waits, together with every class below it.

Egress keeps a projected wire-free time ``F`` per port in cluster ns.
With the stored length ``len``, the frame's wire time is

.. code-block:: python

   wire_ns(len) = (max(len, 60) + overhead) * byte_ns
   # 1G:  overhead = 24 bytes (preamble 8, FCS 4, gap 12), byte_ns = 8
   # 10G: overhead = 12 + gap, byte_ns = 0.8

where the 10G gap is the longest that the transmit MAC's deficit rule on
the interface page can give after a frame of that length: 12 bytes when
the padded length is a multiple of 4, otherwise ``16 - k`` with ``k`` the
padded length modulo 4. Egress can't know the MAC's deficit count, so it
charges that bound, which is never shorter than the wire and at most 4
bytes longer for one frame. The 10G charge is the padded length rounded up
to a multiple of 4 plus 24 bytes, which is how egress forms it.
``byte_ns`` is held with a 16-bit fraction (``EG_BYTE_Q16_*``), and
``wire_ns`` is rounded up to whole ns. A 61-byte frame on a 10G port, for
example, is charged (61 + 12 + 15) * 0.8 = 70.4 ns, which is 71 ns after
rounding. The transmit MAC pads a shorter frame to 60 bytes, so the guard
charges the padded length for every frame, TT or not. A 14-byte host frame
on a 1G port, for example, takes (60 + 24) * 8 = 672 ns and not 304 ns.
A frame other than TT passes the guard when

.. code-block:: python

   start = max(F, now + EG_START_NS)     # now = tb_cluster ns, EG_START_NS = 512
   end = start + wire_ns(len)
   passes = end <= protected_launch      # or there is no protected launch

compared modulo 2^40. On a port in timely-block mode (``cfg_port_shuffle``
clear), while ``pcf_win_valid`` is high, a race, RC or BE frame must also
end at or before ``pcf_win_start``, or be picked when ``now`` is at or
after ``pcf_win_end``. The projected start can't stand for the real one
here, because a frame reaches the wire well before ``now + EG_START_NS``.
In shuffling mode a PCF that meets a frame in transmission waits for it,
and the transparent-clock field records the wait in both modes.

Every picked frame moves ``F``: a TT frame to ``max(F, launch) +
wire_ns(len)`` and any other frame to ``end``. ``F`` is never left more
than half the 2^40 range behind cluster time.

TT launch requests
~~~~~~~~~~~~~~~~~~

Each port holds up to ``EG_TTQ_DEPTH`` (4) launch requests in arrival
order, and ``launch_request_ready`` is low when the port of the offered request is
full. Requests of one port must arrive in launch order, which the
schedule engine's per-port order gives, so the oldest waiting request has
the earliest launch and is the one that the guard protects.

A request that has just become the oldest is picked four cycles later at
the earliest, once its launch time and length have passed the guard
stages. Its pick sets ``F`` from those values, and an earlier pick would
set it from the previous request. No frame of another class except a PCF
that passes the guard is picked while a request waits.

Header beat
~~~~~~~~~~~

Every frame is pushed as one header beat (``TXB_HDR`` set) and its data
beats. Data beats hold 8 bytes, except the last (``TXB_EOF`` set), and
``TXB_NB`` holds the number of valid bytes with 0 meaning 8.

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - ``TXH_LAUNCH``
     - launch time (cluster ns modulo 2^40) of a TT frame on a network
       port, else zero
   * - ``TXH_LAUNCH_EN``
     - set for a TT frame (dispatch or release) on a network port
   * - ``TXH_TAG_SET``, ``TXH_TAG_KIND``
     - ``QE_TAG_SET`` and ``QE_TAG_KIND`` of the entry, which the commit
       stage sets to clone for race copies and to original for TT copies
   * - ``TXH_TC_ADD``, ``TXH_VLAN``
     - ``QE_TC_ADD`` and ``QE_VLAN`` of the entry
   * - ``TXH_SRC_PORT``, ``TXH_REASON``
     - ``QE_SRC_PORT`` and ``QE_REASON`` of the entry

All other bits are zero.

Buffer reads and references
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A frame of ``len`` bytes takes ``ceil(len / 32)`` words from its cell
chain, word ``2j`` and ``2j + 1`` from the ``j``-th cell (halves 0 and 1),
and the next cell comes with ``rd_next`` of each half-1 response. A port
keeps a request on ``rd_req`` until ``rd_gnt`` and has at most as many
reads outstanding as it has free word buffers (two on ports 8 to 10, one
on ports 0 to 7). ``rd_first`` marks the first read of a frame and
``rd_race`` every read of a race copy. When the response of a frame's last
word has arrived, the port returns one reference (``REL_COUNT`` 1, head
cell) on ``egress_release_*``. The ports share that stream in round-robin order,
and a port whose previous reference is still waiting does not finish its
next frame.

Transmit reset
~~~~~~~~~~~~~~

While ``tx_queue_flush`` of a port is high, egress pushes nothing to it and
picks nothing from its queues, so queued frames are held. A frame that
had been picked and has pushed no beat yet is dropped. Its reads finish,
its reference is returned and it owes one abort. TT launch requests for
the port are taken and dropped the same way, each owing an abort, because
their launch times pass while the port is down.

A frame whose header beat was pushed belongs to the port block. Egress
stops pushing it and returns its reference as above, and the port block
reports it: with ``tx_abort_pulse`` when the reset cut it on the wire, or
in ``tx_queue_lost_count`` when the flush ends, together with every other
frame that it had taken and not started (port blocks page, Frames lost in
a transmit reset). Each frame in that count owes one abort too. A frame
that had already counted TX_OK keeps it and is counted as an abort as
well.

Host port
~~~~~~~~~

Port 10 has no wire time, no guard and no launch gate. It takes classes
in the order PCF, TT, race, RC, BE as they come, and a TT frame is pushed
with ``TXH_LAUNCH_EN`` clear. ``TXH_SRC_PORT`` and ``TXH_REASON`` give
``als_host`` the ingress port and the delivery reason.

Counters
~~~~~~~~

Egress has one counter stream per port (``counter_event_*`` slice ``p``). It sends
``CEV_TX_OK`` (index ``p``, value the frame's bytes as they leave: the
stored length padded to 60, plus 4, on network ports and the stored length
on the host port) in the
cycle the last beat is pushed, and ``CEV_TX_ABORT`` (index ``p``) once for
each abort owed.

Aborts are kept as a count of up to 127 (``TX_ABORT_OWED_W`` bits), and
one is sent only in a cycle without TX_OK after 16 cycles in which the
stream sent nothing (``TX_ABORT_QUIET``). The register block gives each
port stream a 2-entry event FIFO, sized on its page for one event every
8 cycles, and serves a waiting entry within 6 cycles. After 16 quiet
cycles that FIFO is empty, so an abort and a TX_OK right after it both
fit, and the TX_OK events that follow keep their own spacing. A TX_OK is
never delayed.

A burst of aborts is therefore sent one every 16 cycles while no frame
ends. The port block reports lost frames in the cycle after the flush
ends, the first abort follows about three cycles later when the stream was
quiet, and five frames lost in one reset are all sent within about 70
cycles (195 ns) of the end of the flush, later when TX_OK events of the
frames sent after the reset come in between. The flush ends when the FIFO
runs again after the release (port blocks page, Resets).
``test_transmit_reset_lost_frames`` (``make test-egress-cases``) reports
five lost frames on a 10G port with a dropped launch request, then three
while frames leave, and checks the count, the TX_OK values and the 16
quiet cycles ahead of every abort.

Synthesis
---------

The time base and the schedule engine split their wide time adds over two
stages or into halves, as below, to keep every carry chain short. The
synthesis page gives the unit's slack, cells and flip-flops (Results,
Worst paths and Flip-flops), with the commit they were measured on.

The divider step of the time base forms its sum and difference each as a
lower half of 17 bits and an upper half for both carries, and the half
sums are kept as nets of their own. Before the split, the step met the
tenth of the period in some runs of ``make synth SYNTH_UNITS=als_timing``
and missed it in others, with changes elsewhere in the unit.

The time base adds the offset steps in two stages split at bit 26, with
the upper part in two pieces of 19 bits, so that no carry chain of a
stage runs past about 40 bits, and the next cycle boundary in two halves
of 16 bits. The schedule engine splits its lookahead adds in
the same way. It adds the length to the lookahead's previous, next and
second-next cycle starts over two stages, the lower 16 bits one stage
ahead of the rest. The lookahead's offset plus the lead minus the cycle
length is reduced to a sum and a carry word and added in halves of 17
bits, and the next cycle start in halves of 16 bits, in each case with
the upper half formed with and without the carry and picked in the next
stage. The two cluster cycles after the lookahead's are registered beside
it, so a bank switch picks its boundary without an add.

Most flip-flops of the unit are in egress: the guard pipelines, the word
FIFOs (one 256-bit word per 1G port, two per 10G and host port) and the
TT request queues (four per port). The time base's cluster-time pipeline,
samples, steps and cycle registers come next. The list heads are not held
in flip-flops: they are read from the schedule RAMs in the cycle before
each visit. The word FIFOs hold the fewest words that keep each port at
line rate with the 256-bit buffer read, and a launch spacing of 24 cycles
allows six requests of one port within the lead, so neither was cut
further.

Top-level unit
--------------

``als_timing`` has exactly the ports listed in the unit interface
document under "Timing and egress". ``init_done`` is the schedule
engine's. The counter streams are egress's, one per port.
