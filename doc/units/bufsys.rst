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
free list, and counts the references of committed frames.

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
as exact ones. The status counts ``sts_free_cells`` and
``sts_class_cells`` are the base, so they show an operation one cycle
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
to its end, freed and counted.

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
   * - receive error code on the last beat, or ``rxq_flush`` in mid-frame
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

The lookup engine only logs window and policer drops. It sends no drop
without a reason, so ``CEV_RX_DROP`` from an ingress points to a fault. Lengths are stored lengths (wire length minus FCS).

Buffer access and latencies
---------------------------

The arbiter grants one access per cycle. A 40-slot calendar gives each
10G port five writes and five reads, each 1G port one of each and the host
two of each. Above the calendar a latency tier serves TT and PCF last
writes and race first reads first, then other last writes and first
reads. A slot whose owner does not ask goes round robin to any requester.

The read slots of the 10G ports are an exception. A 10G transmit FIFO
drains one word every 9.2 cycles and a 10G port's read slots come every
8, so a few slots lost in mid-frame would run the FIFO dry and cut the
frame. The owner therefore keeps its read slot against the lower part of
the tier, which loses at most two of every eight slots to them. When
the top of the tier takes a read slot that its 10G owner asked for, the
slot is owed, and the next slot whose owner does not ask goes to that
port's read ahead of the round robin.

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
   * - ``ref_data`` with count 0 to cells free
     - 1
   * - release to cells free
     - 2

Reset
-----

A core reset loses every stored frame, every count and the free list.
After reset cells come from a counter, so no RAM is swept and
``init_done`` rises one cycle after reset. ``rxq_flush`` on a port aborts
the frame in progress, frees its cells and counts ``CEV_RX_ABORT``. A frame
already received on that port is still committed.
