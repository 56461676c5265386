Buffer system
=============

The buffer system stores every received frame. It holds one ``als_ingress``
per port (port 10 is the host) and the buffer manager ``als_bm``. An
ingress packs the 64-bit receive beats into 256-bit words and writes them
into 64-byte cells, asks the lookup engine where the frame goes, and
finally sends the commit request or frees the frame. It has three parts:
the receive stage ``als_ingress_receive`` stores the frame and issues the
accounting requests, ``als_ingress_header`` holds the header bytes, and the
commit stage ``als_ingress_commit`` takes the finished frame, waits for its
lookup result and sends the commit request. The buffer manager
owns the 2,048 cells (4,096 words in sixteen 256 by 256 single-port
macros), grants one buffer access per cycle, keeps the cell links and the
free list, and counts the references of committed frames. Its parameter
``CELL_ADDR_W`` (by default ``CELL_W``) narrows every cell index and the
number of cells. Only the formal harness sets it; the data banks keep
their size and the counts their width.

Frames are stored without FCS, so a stored frame is 60 to 1,532 bytes and
fills at most 24 cells. A cell is two consecutive words, and frame byte
``k`` of a word sits at ``data[8k+7:8k]``.

Receiving a frame
-----------------

Every ingress always holds one spare cell. A frame starts in the spare,
and the ingress asks for a new spare at once. When the frame moves into
the next cell it moves into the spare and asks for another one. The link
from a cell to the next is written with the first word of the next cell,
so each link is written exactly once.

The lookup request goes out as soon as the first 24 bytes are in (the
destination MAC, VLAN tag, redundancy tag and EtherType all lie there).
``LKQ_ETYPE`` is the EtherType after the VLAN tag and after the redundancy
tag when there is one. ``LKQ_ENDED`` is set when the frame had already
ended at the time the request was raised, which happens when the previous
frame of the port still waited for its result. A port has at most one
lookup outstanding. Frames shorter than 24 bytes, and frames that end with
a receive error before 24 bytes, are never looked up.

A directed host frame (header flag ``HRX_DIRECTED_BIT``) is not looked up.
The ingress builds the lookup result itself once the EtherType is in:
class PCF when bytes 12 and 13 equal ``cfg_pcf_etype``, best effort
otherwise, egress mask ``HRX_MASK`` with disabled ports removed, all other
fields zero. The timestamp of a host frame is ``tb_local`` in the cycle its
header beat is taken.

For a PCF (bytes 12 and 13 equal ``cfg_pcf_etype``) the ingress subtracts
the frame's receive time from the transparent-clock field (bytes 28 to 35)
before the bytes are written, modulo 2^64. Both halves are taken from the
registered header bytes. The lower half is written into its word one
cycle after its beat, and the first word is held back until the upper half
has been patched with the borrow one cycle later. ``CMQ_PCF_TC`` carries
the field as received, before the subtraction, and ``CMQ_PCF_TYPE``
carries byte 24 when it is below 16 and zero otherwise.

A 10G port and the host queue a whole word for its write while the next
one is assembled. A 1G port delivers a beat every 23 cycles, far slower
than its write slots, so it keeps one word and parks at most one beat
while that word waits for its write. The buffer manager takes the write
data in the cycle after the grant, and the word stays unchanged until
then.

A frame is committed only after its last write has been granted. The
commit request is held until the commit stage takes it, while the next
frame of the port is already being received.

Cell accounting
---------------

Every cell in use is charged either to a class (BE, RC, TT, PCF) or, while
the class of its frame is not known, to the pre-class count of its
ingress port. Spares are pre-class cells. The counts obey these rules.

* ``free`` is the number of cells not in use. It reads 2,048 after reset
  and 2,037 once every ingress holds its spare.
* ``unused_tt = max(0, cfg_rsv_tt - cells_tt)``, likewise for PCF, and
  ``unused_pre`` is the sum over the ports of ``max(0, R_p - pre_p)`` with
  ``R_p`` = 2 for ports 0 to 7 and 4 for ports 8, 9 and 10.
* ``shared = free - unused_tt - unused_pcf - unused_pre``. It can only go
  negative when a reserve is raised while the buffer is full.

An ingress asks for one operation at a time, and the buffer manager
decides one operation per cycle against the counts left by the one
before.

.. list-table::
   :header-rows: 1

   * - Operation
     - Granted when
     - Otherwise
   * - new spare, old spare stays pre-class
     - ``pre_p < R_p`` and a free cell exists, or ``shared > 0``
     - waits for the lookup result
   * - new spare, old spare to class ``c``
     - ``cells_c < cfg_quota[c]``, and ``unused_c > 0`` (TT, PCF) or ``shared > 0``
     - refused: the frame is truncated
   * - move the frame's ``n`` pre-class cells to class ``c``
     - ``cells_c + n <= cfg_quota[c]`` and the move leaves ``shared >= 0``
     - refused: the frame is truncated
   * - free a chain
     - always
     -

The buffer manager registers its answer, so the decision of one
operation and the arithmetic of the next never share a cycle. It reads a
port's pre-class count when it picks the port's request, which is safe
because only that port's own operations change it, and works out there
how many of the operation's cells go back to the port's reserve.

No adder waits for a decision. Every count is kept as a base, one cycle
behind, plus the pending change of the cycle before, and a decision only
selects the next pending change. Because ``unused_c`` is the larger of 0
and ``cfg_rsv_c - cells_c``, ``shared`` is the least of four linear bounds:
``free - unused_pre``, less the TT reserve room, the PCF reserve room,
both, or neither. Each rule of the table is then a sign test of a
registered headroom (the quota room, a reserve room or a bound), the
pending change and a term of the operation. For example, a charge of
``n`` cells to TT passes the shared rule when every bound plus ``n`` covers
the cells that go back to the pre-class reserve, and the two bounds
without the TT room cover them alone. The headroom is registered clipped
to the range -256 to 255. A pending change and an operation term
together stay within 100 cells, so the clipped tests give the same answer
as exact ones. The status counts ``status_free_cells`` and
``status_class_cells`` are the base, so they show an operation one cycle
after its answer.

The pre-class reserve of a 10G port covers the bytes that arrive before
the class of its frame is charged. A 10G port delivers 3.5 bytes per core
cycle. From its 24th byte a frame waits at most 2 cycles for its request,
8 for a lookup slot and 8 for the response, then 1 to raise the charge,
and the charge is answered within 3 cycles plus one for each of the other
ten ports. That is at most 32 cycles, or 111 bytes, so the frame holds at
most 135 bytes (three cells) when it is charged, and with the spare it
uses four pre-class cells, which is ``R_p``. A 1G port takes 11 bytes in
the same time and needs two cells, its ``R_p``.

Best-effort and rate-constrained frames can therefore never take the last
``unused_tt`` TT cells, the last ``unused_pcf`` PCF cells, or the cells that
keep each port's pre-class reserve. A TT frame on a 10G port can take four
cells before its class is known, so it starts and is stored whole while
the rest of the buffer is full of best effort. A truncated frame is read
to its end, freed and counted. A frame refused or dropped after its last
beat drops a last word that still waits for its next cell, since no
cell is asked for once the frame is stopped.

The register reset values we suggest are a quota of 2,048 cells for every
class (no limit beyond the reserves), ``cfg_rsv_tt`` = 256 and
``cfg_rsv_pcf`` = 64. They are ``QUOTA_RESET``, ``RSV_TT_RESET`` and
``RSV_PCF_RESET`` in ``rtl/include/als_bufsys.vh``. The per-queue limit on
held cells is enforced by the commit stage, not here.

Drops and counters
------------------

Each ingress has its own counter stream. A frame gives exactly one event,
the first that applies in this order.

.. list-table::
   :header-rows: 1

   * - Case
     - Code
     - Index
   * - frame starts while ``sys_ready`` is low
     - none
     -
   * - frame starts while its port is disabled
     - ``CEV_RX_DISABLED``
     - port
   * - receive error code on the last beat, or ``rx_queue_flush`` in mid-frame
     - ``CEV_RX_FCS``, ``_SYMBOL``, ``_RUNT``, ``_GIANT``, ``_ABORT``
     - port
   * - longer than 1,532 bytes, or shorter than 60 bytes (14 bytes on the
       host port, whose short frames the transmit MACs pad)
     - ``CEV_RX_GIANT``, ``CEV_RX_RUNT``
     - port
   * - lookup drop for a disabled port (window and policer drops are
       counted by the lookup engine)
     - ``CEV_RX_DISABLED``
     - port
   * - lookup drop whose ``LKR_DROP_WHY`` is none
     - ``CEV_RX_DROP``
     - port
   * - flow valid and length above ``LKR_MAX_LEN``
     - ``CEV_FLOW_MAXLEN``
     - flow
   * - truncated for want of cells
     - ``CEV_RX_NOCELL``
     - class
   * - committed
     - ``CEV_RX_OK``, value = stored length
     - port

The lookup engine only logs window and policer drops. It sends a drop
without a reason only for a frame that is old for its arrival cycle (see
the lookup engine page), so any other ``CEV_RX_DROP`` from an ingress
points to a fault. Lengths are stored lengths (wire length minus FCS).

Buffer access
-------------

The arbiter grants one access per cycle from a 40-slot calendar of five
groups of eight slots. The even slots of every group belong to the 10G
ports (slot 0 a write of port 8, slot 2 a read of port 8, slots 4 and 6
the same for port 9). The odd slots go to two slower ports: slots 1 and 3
to the write and read of port ``2g``, slots 5 and 7 to port ``2g + 1`` in
group ``g`` of 0 to 3, and all four to the host in group 4. A round thus
gives each 10G port five writes and five reads, each 1G port one of each
and the host two of each.

Above the calendar a latency tier serves last writes and first reads of
frames first. Its top holds TT and PCF last writes and race first reads,
its lower part the other last writes and first reads. The tier may take
a slot only in these cases:

* the owner does not ask, in any slot;
* the owner asks in a 1G or host slot and the taker owes no slot. The
  taker then owes the owner this slot, and at the taker's own next slot
  the owner is served first if it still asks. The debt ends there, repaid
  or not.

A 10G slot whose owner asks is never taken. Each slot goes to the first
of these that applies:

#. the owner's creditor, when the owner owes a slot and the creditor asks;
#. the owner, when it asks in a 10G slot or asks at the top of the tier;
#. the top of the tier, round robin among those allowed to take the slot;
#. the owner, when it asks in the lower part of the tier;
#. the lower part of the tier, round robin likewise;
#. the owner;
#. any requester, round robin.

A debtor loses nothing by repaying. It got its access before its own
slot, and its own slot goes to the creditor, so each of its accesses is
granted no later than if it had only ever used its own slots. The repay
comes first so that its bound holds whatever the debtor asks.

Shares at line rate
~~~~~~~~~~~~~~~~~~~

A frame stored with ``L`` bytes takes ``L + 24`` byte times on the wire
(FCS, preamble and the minimum gap) and fills ``ceil(L/32)`` words. The
most words per time come with ``L = 65``, three words in 89 byte times:
one word per 8.54 core cycles at 10G and per 85.4 at 1G. Inside a frame
a 10G port moves a word every 9.22 cycles and a beat every 2.30, a 1G port
a word every 92.2 cycles and a beat every 23.0.

The repay bound is the longest time from a slot to the taker's own next
slot: 7 cycles for a 10G taker, 34 for the host and 39 for a 1G port,
whose own slots are 40 apart. A 1G port therefore has at most one slot
owed to it at a time. The host can have two, from its write slots in
cycles 33 and 37 of the round.

.. list-table::
   :header-rows: 1

   * - Port and direction
     - Slots owed per round
     - Needed at line rate
     - Slots the tier can take in a row
     - Repay bound
     - Longest wait of a word
     - FIFO depth, fill or drain rate
     - Margin
   * - 10G receive
     - 5 (every 8 cycles)
     - one per 8.54 cycles
     - 0
     - none
     - 8 cycles
     - 16 beats, one beat per 2.30 cycles
     - 8 beats
   * - 10G transmit
     - 5 (every 8 cycles)
     - one per 8.54 cycles
     - 0
     - none
     - 8 cycles, 15 for a read asked while the port owes a slot
     - 32 beats, one beat per 2.30 cycles
     - 10.4 cycles at the third word, growing 1.2 a word
   * - 1G receive
     - 1 (every 40 cycles)
     - one per 85.4 cycles
     - 1
     - 39 cycles
     - 79 cycles
     - 8 beats, one beat per 23.0 cycles
     - 3 beats
   * - 1G transmit
     - 1 (every 40 cycles)
     - one per 85.4 cycles
     - 1
     - 39 cycles
     - 79 cycles, 118 for a read asked while the port owes a slot
     - 16 beats, one beat per 23.0 cycles
     - 101 cycles at the third word
   * - host, each direction
     - 2 (cycles 33 and 37, or 35 and 39)
     - no line rate
     - 2
     - 39 cycles
     - 75 cycles, 77 for a request asked while the host owes a slot
     - no FIFO
     -

The rows are worked out as follows.

10G receive. The ingress queues one word for its write while it
assembles the next, and reads no beat while both are full. A queued word
is written within 8 cycles, because its slot is never taken and the
port never starts a write while it owes a slot (see the wait of a
request below). Inside a
frame a word takes 9.22 cycles to assemble, so the assembler never waits.
At the end of a frame a short last word can follow the one before at
once and wait up to 8 cycles for the queue, a stall of 4 beats. The cell
steps and the header beat add to that, and
``test_ingress::test_line_rate_receive_under_top_tier`` measures at most
6 beats waiting at line rate with the top of the tier busy. With the 2
beats in the clock crossing the FIFO holds 8 of its 16.

10G transmit. The MAC starts a frame with two words (8 beats) in hand.
The egress asks for the next word as soon as its word FIFO has room, and
at a cell boundary it has the link 4 cycles after the grant, before the
next slot. Word ``k`` of a frame (from 0) then reaches the MAC at most
``8(k - 1)`` cycles after the start decision. The MAC's editor reads one
beat ahead, so it needs the word at the FIFO head ``4k`` port cycles, or
``9.22k`` core cycles, after the decision. Word 2 has 10.4 cycles in
hand, and every later word 1.2 more.

1G receive. The ingress keeps one word and parks one beat while the word
waits. A word that just missed its slot waits up to 40 cycles, and when that
slot is taken, up to 39 more. A short last word behind it can lose the
next slot the same way, so the ingress stalls for at most 119 cycles, in
which at most 6 beats arrive. One is parked and 5 wait in the FIFO of 8.
The line-rate test above measures at most 2 beats waiting on a 1G port,
because it does not line up the taken slots this way.

1G transmit. A word is granted at most 79 cycles after the one before it
and needed 92.2 cycles after it. Word 2 is needed at the FIFO head
``(8 + 56) x 2.88`` = 184 cycles after the start decision (preamble and
seven beats) and has arrived by 83, with the link, so it has 101 cycles
in hand.

Host. The host has no line rate. Its share is its four slots a round,
two words each way per 40 cycles, and the AXI4-Stream input and output
are throttled by their handshakes, so no FIFO of the host runs dry or
over. A write that misses cycle 37 waits for cycle 33 of the next round
(36 cycles), and up to 39 more if that slot is taken.

For example, port 3 writes in cycle 13 of each round. If a TT last write
of port 8 takes that slot while port 3 asks, port 8 owes it, and in
cycle 16, port 8's next write slot, port 3 writes three cycles late.
Had port 0 taken the slot, port 3 would have waited for port 0's write
slot in cycle 1 of the next round, 28 cycles.

The cell supply and the pre-class reserve, not the calendar, decide when
an ingress gets a cell.

Wait of a request
~~~~~~~~~~~~~~~~~

A request's wait runs from the cycle it is raised to the cycle of its
grant, both counted. ``make formal`` proves the bounds below on the
full-size arbiter for every requester, whatever the others ask, as long
as each request is held until its grant and keeps its place in or out of
the tier and ``link_block`` is low. A requester that took a slot owes it until its own next slot,
and a request raised in that time loses that slot to the repay, so it
waits up to one more round of its own slots.

.. list-table::
   :header-rows: 1

   * - Requester
     - Raised while owing no slot
     - Raised while owing a slot
   * - 10G write or read
     - 8 cycles
     - 15 cycles
   * - 1G write or read
     - 79 cycles
     - 118 cycles
   * - host write or read
     - 75 cycles
     - 77 cycles

The egress asks for a frame's second word in the cycle after the grant
of its first read, so a first read that takes a slot makes the second
read wait longer. For example, port 0 asks to write in cycle 1 of the
round and the race first read of port 8 takes that slot. Port 8 asks for
the second word in cycle 2, which is its own read slot and goes to
port 0, so the read is granted in cycle 10 and waits 9 cycles. When the taken slot is the read slot of port 0 in cycle 3, the
second read is raised in cycle 4 and waits for cycle 18, 15 cycles. The
frame is not late, though, because each later word is granted in the
same own slot as if the first read had waited for its own, so the
margins above stand.

A network port's writes start owing nothing. The first word of the next
frame is complete at least 56 byte times after the last word of a frame
(FCS, gap, preamble and 32 bytes), 16 cycles at 10G and 161 at 1G, and
the proof shows that no write starts owing when a 10G port raises it at
least 8 cycles, and a 1G port at least 118 cycles, after the last write
of the frame before. At 10G the last write is raised at most 7 cycles
after its word is complete, which leaves 9 cycles. At 1G the gap holds
unless the ingress stalled for more than 43 cycles before it raised the
last write, and a write raised after such a stall has the 118-cycle
bound. A host frame can be a single word, so a host write can start
owing a slot.

A write that carries a cell link is not eligible while the free list's
splice queue holds 6 or more of its 8 chains (``link_block``). While it
is high the frame table takes no release or reference that would free a
frame, because it needs 5 or fewer, and no link write is granted, so the
queue drains one chain a cycle and only an ingress free refills it. The
queue holds at most 7 chains. ``make formal`` proves that a run of
``link_block`` lasts

``n <= 2 + F`` cycles, with ``F`` the ingress frees answered during the
run,

and reaches 2 cycles with no free. A write that carries a link waits for
the run and then its bound from the table above. Every ingress free drops
a whole frame, and each ingress has one accounting operation at a time,
which takes at least 3 cycles from pick to answer. With frames of at
least 64 bytes on the wire, a 10G port ends a frame at most every 24
cycles and a 1G port every 241, and the host has at most one operation
every 3 cycles, so all ports together answer at most
1/3 + 2/24 + 8/241 = 0.45 frees a cycle. If each ingress holds two ended
frames to free when a run starts (one in the commit stage and one in the
receive stage), ``F <= 22 + 0.45n`` and the run ends within
``(2 + 22) / 0.55`` = 43 cycles. Runts shorter than 64 bytes on the wire
raise the rate and so the bound.

Wait of the tier
~~~~~~~~~~~~~~~~

A top request whose requester owes no slot takes the next 1G or host
slot, at most one cycle away, or an earlier 10G slot whose owner is idle.
It loses such a slot only to a repay, to the owner's own top request or
to another top request that round robin serves first. With ``k`` other
top requests ahead of it and no slot owed, it is granted within
``4k + 1`` cycles: one slot for each request ahead and one for the repay
that its grant can cause. On an idle port a race clone's first read
waits one cycle at most when no other top request is pending. A
requester that owes a slot takes only idle slots until its own slot has
passed, within 7 cycles at 10G, 34 for the host and 39 at 1G. A 10G
port's next last write or first read comes a frame later, at least 24
cycles, and a 1G port's at least 241, so the tier's network requesters
never wait for a debt. A host frame can be a single word, so a host
request can wait up to 34 cycles for its debt to end.

Latencies
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Path
     - Cycles
   * - read grant to ``rd_valid`` (``RD_LATENCY``)
     - 3
   * - accounting request to result
     - 3 (one more per competing port)
   * - lookup result to commit request, frame ended
     - 3 (5 when the frame's cells must first be charged)
   * - ``reference_data`` with count 0 to cells free
     - 1
   * - release to cells free
     - 2

Reset
-----

A core reset loses every stored frame, every count and the free list.
After reset cells come from a counter, so no RAM is swept and
``init_done`` rises one cycle after reset. ``rx_queue_flush`` on a port aborts
the frame in progress, frees its cells and counts ``CEV_RX_ABORT``. A frame
already received on that port is still committed.
