Microarchitecture
=================

Alshain-TTS is a store-and-forward switch built around one single-port
frame buffer in the 360 MHz core clock. Ten network ports and the host
port write frames into the buffer, and a shared lookup engine, one commit
stage, one queue manager, one schedule engine and one egress scheduler
decide where each frame goes and when it leaves. The port MACs run in
their own clocks and meet the core at asynchronous FIFOs. Time-triggered
(TT) frames leave at times taken from the schedule, and every other class
fits around them.

This page is the map for the team. What is seen at the pins and
registers is in the interface specification (``interface.rst``), and each unit has its own page under
``doc/units``.

Clock domains
-------------

.. list-table::
   :header-rows: 1

   * - Domain
     - Clock
     - Contains
   * - core
     - 360 MHz (``clk``)
     - every unit below except the MACs, including AXI4-Lite and the host
       stream
   * - 1G receive, 1G transmit (ports 0 to 7)
     - 125 MHz, one per direction
     - GMII MAC, port half of its FIFO, port time copy
   * - 10G receive, 10G transmit (ports 8, 9)
     - 156.25 MHz, one per direction
     - XGMII MAC, port half of its FIFO, port time copy

Each domain has its own active-low asynchronous reset, released through a
reset synchronizer. A FIFO is reset as one unit from either side's reset,
with a handshake described in the port page.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - Block (file)
     - Job
     - RAMs
   * - ``als_port_1g``, ``als_port_10g``
     - receive and transmit MACs, FCS, start-of-frame stamps, launch
       gate, tag and transparent-clock edits, two port time copies, two
       asynchronous FIFOs
     - none
   * - ``als_bufsys``: ``als_ingress`` (11), ``als_bm``
     - ingress packs beats into 256-bit words and cells, sends the lookup
       and commit requests. The buffer manager arbitrates the buffer,
       keeps links, free list, frame table, quotas and reserves
     - buffer 4,096 x 256 (1RW), links 2,048 x 11 (1R1W), frame table
       2,048 entries (1RW)
   * - ``als_cls``
     - hashed lookup, receive window, policer, class and masks, arrival
       period and bank
     - hash 2 x 256 x 348, flow 2,048 x 112, policer summary 1,024 x
       127 (1RW)
   * - ``als_fwd``: ``als_rfilt``, ``als_qm``
     - commit stage with the redundancy filter, hold slots, admission and
       schedule events; queue manager with 44 queues
     - flow state 1,024 x 128 (1R1W); entry pool, links and free FIFO
       4,096 deep (1R1W)
   * - ``als_timing``: ``als_tbase``, ``als_sched``, ``als_egress``
     - local time and offset, integration cycles, time samples; schedule
       banks and events; class order, guard and buffer reads for all
       ports
     - schedule: 2 banks of 2,048 dispatch and 1,024 release entries,
       list descriptors (1RW)
   * - ``als_regs``, ``als_host``
     - AXI4-Lite, configuration, table commands, counters, error log,
       interrupt; host AXI4-Stream bridge to port 10
     - counters in 1R1W banks, one per event stream with a read copy;
       PCF receive times
   * - ``als_sync``
     - PCF filter, permanence slots, relays and its own frames through the
       host ingress, median and compression, state machine, corrections,
       its own registers
     - slot fields and slot diagnostics

Every RAM sits behind ``als_ram_sp`` or ``als_ram_1r1w``, which map an
array of more than 4,096 bits to the ASAP7 fakeram or fakeregfile macros
and keep smaller ones in flops. Valid bits in RAM have no reset, so every
table is cleared by a sweep after core reset, and ``sys_ready`` waits for
all of them.

Frame path
----------

A receive MAC stamps the start of frame with its port's local time,
checks and strips the FCS, and writes a header beat and 64-bit data beats
into the receive FIFO. ``als_ingress`` packs eight bytes a beat into
256-bit words and writes them into 64-byte cells. It always holds one
spare cell, so the link to the next cell is written once, with the first
word of that cell. Once 24 bytes are in, it sends a lookup request. At the
end of the frame, after the last write has been granted, it sends the
commit request, or frees the chain of a bad frame.

The lookup engine takes one request every four cycles and answers
exactly eight cycles later on a bus that all ingress ports watch. The
commit stage takes one commit per cycle, checks the sequence window,
admits each copy against the exact queue state, writes the frame's
reference count to the buffer manager and hands the admitted entries to
the queue manager. TT frames go into one of the flow's two hold slots and
leave when a schedule event finds them.

Egress picks the next frame for each port, pushes a transmit header word
(launch time, tag kind, transparent-clock add, VLAN flag, source port and
reason) and the frame's words into the transmit FIFO, and returns one
reference when the last word has been read. The transmit MAC edits the
tag and the transparent-clock field, appends a fresh FCS and, for a TT
frame, waits for its launch gate.

What passes between units
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 20 22 58

   * - Stream
     - From, to
     - Content and rate
   * - ``rxq``, ``txq``
     - port, core
     - header beat and data beats (``RXB_*``, ``TXB_*``), one per cycle
   * - ``lkq`` / ``lkr``
     - ingress, lookup
     - key, EtherType, copy kind, local timestamp / class, three masks,
       flow fields, arrival period, bank; one per 4 cycles
   * - ``cmq``
     - ingress, commit
     - lookup result, head and tail cell, length, tag fields (kind,
       sequence number, source period), PCF fields; one per cycle
   * - ``ref`` / ``rel``
     - commit and egress, buffer manager
     - frame table write with reference count / returned references
   * - ``sev`` / ``ev_done``
     - schedule, commit
     - dispatch or release event with port, flow, period and launch time
       / the event is finished
   * - ``ttq``, ``queue_head`` / ``q_pop``
     - commit, egress
     - TT launch requests; head entry of each of the 44 queues / one pop
       per cycle
   * - ``rd_*``
     - egress, buffer manager
     - one read request per port, grant, response 3 cycles after grant
   * - ``table_*``
     - registers, table owners
     - one command at a time, 128-bit data word
   * - ``counter_event_*``, ``error_event_*``
     - every unit, registers
     - 27 counter streams and 3 error streams, never back-pressured
   * - ``tb_sample_*``
     - time base, port copies
     - a time sample every 32 core cycles, announced by a toggle

The exact ports of every block follow.

.. include:: unit_interfaces.rst
   :start-line: 3

Pipelines
---------

Lookup engine
~~~~~~~~~~~~~

A lookup slot starts at most every fourth cycle. The hash banks are read
in cycle 2, the flow table and policer in cycle 4, the policer is written
in cycle 7 and the response leaves in cycle 8. A slot that starts four
cycles after another sees all of its writes, so no table needs a bypass.
The arbiter serves ports 8 and 9 first, then requests whose frame has
ended, then table commands, then the other ports in round robin, and last
a policer scrub step.

Commit stage
~~~~~~~~~~~~

The commit stage starts one operation per cycle (a commit, a schedule
event, a table access or a sweep step) into three stages: read the flow
state word, decide, write. Every word written is forwarded to the
operations behind it, so operations on one flow take effect in the order
they start. Events that have waited four cycles go first, then commits
(PCF and TT ahead of RC and BE, round robin among ports), then events,
table accesses and sweep steps. The sweep visits one flow in every free
cycle after each integration cycle pulse, which ages idle windows and
frees slots whose due period has passed.

Admission runs in the decide stage against the queue manager's exact
state, with the copies of one commit in port order. Admitted entries wait
in two command FIFOs until the buffer manager has taken the frame's
reference count, so egress can never return a reference that is not yet
counted. An entry for an empty queue goes straight into its head
register, so every race copy of a frame is visible to egress in the same
cycle.

Schedule engine and egress
~~~~~~~~~~~~~~~~~~~~~~~~~~

The schedule engine visits the two lists of one port per cycle in a round
of 12 cycles (11 ports and one slot for table access), issues at most one
event per visit and prefetches the list's next entry. An event leaves
when cluster time plus the lead (128 core cycles) reaches its launch
time. The engine latches the port's pending launch until the commit stage
reports the event done.

Egress serves every port on its own and shares one queue pop per cycle
and one reference return stream. A port picks its next frame once every
read of the current one has returned.

Arbiters
--------

.. list-table::
   :header-rows: 1

   * - Resource
     - Arbitration
   * - buffer (one access per cycle)
     - 40-slot calendar (10G ports five writes and five reads, 1G ports one
       of each, host two of each); above it a latency tier for TT and PCF
       last writes and race first reads, then other last writes and first
       reads. The tier takes a slot whose owner is idle, or a 1G or host
       slot whose owner asks, and the taker then hands the owner its own
       next slot; a 10G slot whose owner asks is never taken. Unused slots
       go round robin
   * - lookup slots
     - 10G, ended frames, table command, other ports, scrub
   * - commit stage
     - aged events, PCF and TT commits, RC and BE commits, events, table,
       sweep
   * - queue pops, reference returns
     - round robin over ports
   * - counter banks
     - one event per bank per cycle; port streams in lanes of at most six
       with round robin, unit streams on their own code banks

Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 28 12 60

   * - Path
     - Target
     - Budget in core cycles
   * - race clone on an idle 1G port, last byte in to first preamble out,
       every other port busy
     - 64
     - receive MAC and FIFO 9, commit request 1, wait behind other TT and
       PCF commits 11, commit 4, enqueue 2, egress pick and entry 4, first
       read in the latency tier 4k + 1 with k other top requests ahead,
       plus 2, transmit FIFO and MAC 16. The sum stays under 64 with up to
       three top requests ahead; ``make test-top-targets`` measures 59.9
       cycles
   * - lookup
     - 8 per frame
     - one slot per 4 cycles, response after 8, a 10G request waits at
       most 8
   * - commit
     - 8 per frame
     - one operation per cycle
   * - TT launch
     - one port cycle
     - copy within a quarter cycle, gate at the nearest edge
   * - synchronization unit
     - 3,000 flip-flops
     - relative per-sender times, per-sender fields in RAM; the count
       of ``make synth`` is on the synthesis page (Results)

The buffer is loaded to about 34% by writes and 34% by reads at worst
packing (65-byte frames at line rate on every port), and the host adds up
to 10%. Every pipeline stage fits 2.78 ns at the slow corner, where a
32-bit add takes 1.1 ns, so time compares and adds wider than 48 bits are
split or precomputed.

Changes from the plan
---------------------

The plan stands except where a review case or a model showed a fault.
The review cases are listed in the design review (``design_review.rst``).

Local time and cluster time
   The plan kept one cluster time and stepped it by the offset correction.
   A PCF stored across a step then had a residence time made of two
   offsets, and port copies that filter samples followed the step late.
   Local time is now never stepped. Cluster time is local time plus an
   offset that changes once per integration cycle at a defined point, and
   the port copies learn the new offset and its effective local time half
   a cycle ahead. Timestamps, residence and ages are local time, and
   launches and windows are cluster time.

Per-queue cell limits
   Quotas per class let a stalled host or a port in transmit reset hold
   every cell of a class, and then PCFs were lost before synchronization
   saw them. Every queue now has a limit on the cells its copies hold,
   checked at commit, and queued frames of a port in reset are held.

Tag source period
   A late clone used to be tagged with the period of the receive window
   after its arrival. The redundancy tag now carries the low 8 bits of
   the sending period, the due period is computed from it, and a copy
   whose dispatch has passed is rejected as late without moving the
   window.

End-system ports without hold
   A frame races to such a port only when the flow's other slot has no
   older frame still pending for it, so a refused race copy cannot be
   overtaken by the next frame.

Protected launch
   Every TT launch request waiting in egress stays in the protected
   launch until its frame is picked, not only the pending launch that the
   schedule engine latches.

FIFO reset
   A reset reaches the other side of a FIFO only through a synchronizer,
   and both halves step through isolate, cleared and ready before traffic
   resumes.

Event and sweep order
   The commit model showed that a sweep step decided after an integration
   cycle pulse, ahead of a dispatch of the previous period, frees that
   dispatch's slot. The schedule lead and the event priority keep every
   event of a period ahead of the pulse that ends it, and the integration
   cycle is longer than two sweep passes, so this order holds by timing.

Coldstart rules
   The synchronization model showed that restarts falling in different
   integration cycles can stay staggered for ever. A tentative node
   therefore follows a newer coldstart. The other decisions are in the
   interface specification.
