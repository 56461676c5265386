Register block and host port
============================

The host sees the switch through a 32-bit AXI4-Lite slave (``als_regs``)
and a 64-bit AXI4-Stream pair (``als_host``). ``als_regs`` holds every
configuration register of the core, reads the status of the buffer, the
queues, the time base and the schedule, runs table commands on the table
bus, counts the events of every unit in RAM and keeps the error log. The
same names are used in ``rtl/include/als_regmap.vh`` and, with an ``ALS_``
prefix, in ``sw/include/als_regs.h``.

Register access
---------------

Every register is 32 bits wide at a word-aligned byte address. Writes
take effect per byte lane, so a lane whose ``wstrb`` bit is low keeps its
old value. Bits not listed read as zero and ignore writes. A write to a
read-only register is ignored and answered with OKAY, except where the
table below gives the write an action. An address that is not in the
table answers SLVERR, and a read of it returns zero. ``awprot`` and
``arprot`` are ignored.

The slave handles one write and one read at a time. A write is taken when
both ``awvalid`` and ``wvalid`` are high, and the response follows two
cycles after the address. Reads answer two cycles after the address.
A read takes its value at the clock edge that accepts the read address,
so a read of CLUSTER_NS_LO returns the cluster time that the time base
presents in the cycle ending at that edge.

While ``rst_n`` is low no channel is ready and ``bvalid`` and ``rvalid``
are low, so no transfer is accepted in reset. From the first cycle after
reset every register can be read and written. The table RAMs and the
counter RAM are being cleared then, and ``sys_ready`` stays low until
every table owner reports ``init_done`` and the counter clear has ended.
Until ``sys_ready`` is high a write that sets ``TBL_CMD.GO`` answers
SLVERR and starts nothing. Configuration written during the clear is
kept.

Registers
---------

Reset values are given in hexadecimal. RW is read and write, RO read
only, W1C write one to clear, WO write only (reads zero), and WC means
that any write clears the register.

.. list-table::
   :header-rows: 1
   :widths: 8 18 40 6 12

   * - Offset
     - Name
     - Fields
     - Access
     - Reset
   * - 0x000
     - ID
     - Block identifier
     - RO
     - 414C5301
   * - 0x004
     - SYS_STATUS
     - 0 READY (``sys_ready``), 1 CNT_CLEAR (counter clear done),
       4:2 INIT (``init_done`` of lookup, commit, timing)
     - RO
     - 0
   * - 0x008
     - IRQ_STATUS
     - 0 ELOG (entry logged), 1 ELOG_OVF (entry lost),
       2 TBL_DONE (table command ended), 3 CNT_LOST (counter event lost)
     - W1C
     - 0
   * - 0x00C
     - IRQ_ENABLE
     - 3:0 one enable per IRQ_STATUS bit
     - RW
     - 0
   * - 0x010
     - CNT_LOST
     - 31:0 counter events lost, saturating
     - RO, WC
     - 0
   * - 0x100
     - PORT_EN
     - 10:0 port enabled (``cfg_port_en``)
     - RW
     - 7FF
   * - 0x104
     - PORT_ES
     - 10:0 port faces an end system (``cfg_port_es``)
     - RW
     - 0
   * - 0x108
     - PORT_HOLD
     - 10:0 hold and release on the end-system port (``cfg_port_hold``)
     - RW
     - 0
   * - 0x10C
     - PORT_SHUFFLE
     - 10:0 integration mode, 1 shuffling, 0 timely block
       (``cfg_port_shuffle``)
     - RW
     - 0
   * - 0x110
     - HOST_CTRL
     - 0 PCF_TO_HOST, copy received PCFs to the host (``cfg_pcf_to_host``)
     - RW
     - 0
   * - 0x140 + 4p
     - FLOOD_MASK(p), p = 0 to 10
     - 10:0 egress mask of a lookup miss from port p (``cfg_flood_mask``)
     - RW
     - 3FF without bit p
   * - 0x180
     - SWITCH_MAC_LO
     - 31:0 switch MAC bits 31:0 (``cfg_switch_mac``)
     - RW
     - 0
   * - 0x184
     - SWITCH_MAC_HI
     - 15:0 switch MAC bits 47:32, bit 47 is the first bit on the wire's
       first byte
     - RW
     - 200
   * - 0x188
     - RTAG_ETYPE
     - 15:0 redundancy tag EtherType (``cfg_rtag_etype``)
     - RW
     - 88B5
   * - 0x18C
     - PCF_ETYPE
     - 15:0 PCF EtherType (``cfg_pcf_etype``)
     - RW
     - 88B6
   * - 0x200 + 4c
     - QUOTA(c), c = CLASS_BE, RC, TT, PCF
     - 11:0 cells the class may hold (``cfg_quota``)
     - RW
     - 400, 400, 400, 100
   * - 0x210
     - RSV_TT
     - 11:0 cells kept for TT (``cfg_rsv_tt``)
     - RW
     - 100
   * - 0x214
     - RSV_PCF
     - 11:0 cells kept for PCF (``cfg_rsv_pcf``)
     - RW
     - 40
   * - 0x218
     - POOL_RSV_PCF
     - 11:0 queue entries kept for PCF copies (``cfg_pool_rsv_pcf``)
     - RW
     - 100
   * - 0x21C
     - POOL_RSV_RACE
     - 11:0 queue entries kept for race copies (``cfg_pool_rsv_race``)
     - RW
     - 200
   * - 0x300 + 4q
     - QLIM(q), q = port * 4 + queue type
     - 11:0 cells the copies in queue q may hold (``cfg_qlim_cells``)
     - RW
     - PCF 10, race 40, RC 80, BE 80
   * - 0x400
     - TB_RATE_LO
     - 31:0 rate fraction, ns per core cycle (``cfg_tb_rate[31:0]``)
     - RW
     - C71C71C7
   * - 0x404
     - TB_RATE_HI
     - 7:0 rate whole ns (``cfg_tb_rate[39:32]``)
     - RW
     - 2
   * - 0x408
     - ICYCLE_LEN
     - 31:0 integration cycle in ns (``cfg_icycle_len``)
     - RW
     - F4240
   * - 0x40C
     - CLUSTER_K
     - 2:0 cluster cycle is 2^K integration cycles (``cfg_cluster_k``)
     - RW
     - 0
   * - 0x410
     - TB_CORR_LO
     - 31:0 offset step bits 31:0, ns 15:0 and fraction
       (``cfg_tb_corr_offset``)
     - RW
     - 0
   * - 0x414
     - TB_CORR_HI
     - 31:0 offset step bits 63:32, two's complement
     - RW
     - 0
   * - 0x418
     - TB_CORR_CTRL
     - 0 APPLY, writing 1 raises ``cfg_tb_corr_valid`` for one cycle
     - WO
     - 0
   * - 0x420
     - SC_CTRL
     - 0 TT_EN (``cfg_sc_tt_en``), 1 SWITCH, writing 1 raises
       ``cfg_sc_switch_req`` for one cycle and reads zero
     - RW
     - 0
   * - 0x424
     - SC_STATUS
     - 0 BANK (``sc_bank_active``), 1 PENDING (``sc_switch_pending``)
     - RO
     - 0
   * - 0x430
     - SEQ_WINDOW
     - 15:0 sequence window W (``cfg_seq_window``)
     - RW
     - 10
   * - 0x434
     - SEQ_RESYNC
     - 7:0 integration cycles without an accepted copy before a flow
       resynchronizes (``cfg_seq_resync``)
     - RW
     - 8
   * - 0x500
     - FREE_CELLS
     - 11:0 free buffer cells (``sts_free_cells``)
     - RO
     - 0
   * - 0x504
     - POOL_FREE
     - 12:0 free queue entries (``sts_pool_free``)
     - RO
     - 0
   * - 0x510 + 4c
     - CLASS_CELLS(c)
     - 11:0 cells held by class c (``sts_class_cells``)
     - RO
     - 0
   * - 0x520
     - CLUSTER_NS_LO
     - 31:0 cluster time ns bits 31:0; the read latches bits 63:32
     - RO
     - 0
   * - 0x524
     - CLUSTER_NS_HI
     - 31:0 ns bits 63:32 latched by the last CLUSTER_NS_LO read
     - RO
     - 0
   * - 0x528
     - ICYCLE_NUM
     - 31:0 integration cycle number (``tb_cycle_num``)
     - RO
     - 0
   * - 0x600 + 4i
     - TBL_DATA(i), i = 0 to 3
     - 31:0 entry bits 32i+31 to 32i (``tbl_req_wdata``)
     - RW
     - 0
   * - 0x610
     - TBL_ADDR
     - 15:0 entry address or counter number (``tbl_req_addr``)
     - RW
     - 0
   * - 0x614
     - TBL_CMD
     - 2:0 TARGET (``TBL_*``), 6:4 OP (``TBL_OP_*``), 31 GO (write 1 to
       start, reads as busy)
     - RW
     - 0
   * - 0x618
     - TBL_STATUS
     - 0 BUSY, 1 DONE (set at the end, cleared by GO), 5:4 RESULT
       (``TBL_OK``, ``TBL_NOT_FOUND``, ``TBL_FULL``, ``TBL_ERROR``),
       6 TIMEOUT
     - RO
     - 0
   * - 0x700
     - ELOG_STATUS
     - 5:0 entries in the log, head included
     - RO
     - 0
   * - 0x704
     - ELOG_TIME_LO
     - 31:0 head entry cluster time ns bits 31:0
     - RO
     - 0
   * - 0x708
     - ELOG_TIME_HI
     - 31:0 head entry cluster time ns bits 63:32
     - RO
     - 0
   * - 0x70C
     - ELOG_INFO
     - 3:0 CODE (``EEV_*``), 7:4 PORT, 17:8 FLOW, 31 VALID
     - RO
     - 0
   * - 0x710
     - ELOG_POP
     - any write removes the head entry
     - WO
     - 0
   * - 0x714
     - ELOG_OVERFLOW
     - 31:0 entries lost, saturating
     - RO, WC
     - 0

The addresses 0x800 to 0x8FF are kept for the synchronization unit and
answer SLVERR until it exists. ``irq`` is high while any bit is set in
both IRQ_STATUS and IRQ_ENABLE. A status bit that is set and cleared in
the same cycle stays set.

Reset values
------------

The rate is 10^9 / (360 x 10^6) ns = 2.7777... ns per core cycle in 8.32
fixed point, 0x2_C71C71C7. The integration cycle is 1,000,000 ns and the
cluster cycle one integration cycle. A copy is accepted when it is 1 to
16 ahead of the last accepted sequence number, and a flow resynchronizes
after 8 integration cycles without an accepted copy. The switch MAC is
02:00:00:00:00:00, a locally administered address that no configured
station uses. Every port is enabled, none faces an end system, none holds
and every port is in timely block mode.

The buffer has 2,048 cells. TT keeps 256 and PCF 64 of them, which best
effort and rate-constrained frames never take. Each class may hold 1,024
cells, and PCF 256. The queue pool keeps 256 entries for PCF copies and
512 for race copies.

Every queue limit is at most an eighth of its class quota: 16 cells for a
PCF queue (of 256), 64 for a race queue (TT, of 1,024), and 128 for an RC
or BE queue (of 1,024). A copy counts its frame's cells against each queue
it sits in, and blocked queues can hold no more cells than the sum of
their limits, even when they share frames. A stalled host and six ports
held in transmit reset are seven blocked queues per class at most, so
they leave at least an eighth of every class quota to the ports that
still run. With sixteen masters a stalled host holds at most 16 PCF cells
and new PCFs are still stored. Software that raises a limit keeps this
rule.

Table commands
--------------

A table entry is staged in TBL_DATA(0) to TBL_DATA(3) and TBL_ADDR, and
a write of TBL_CMD with GO set starts the command. ``als_regs`` raises
``tbl_req_valid`` for one cycle with the target, the operation, the
address and the 128-bit data, and holds all of them stable until the
command ends. The owner of the target (lookup engine for ``TBL_HASH`` and
``TBL_FLOW``, commit stage for ``TBL_SEQ``, timing for ``TBL_SCHED``)
answers with a one-cycle ``tbl_*_done`` and its status and read data. The
owner writes the whole entry in one RAM write, so the datapath never sees
half an entry.

When the command ends, BUSY falls, DONE rises, RESULT takes the owner's
status and IRQ_STATUS.TBL_DONE is set. A read or search loads the read
data into TBL_DATA. Other operations leave TBL_DATA unchanged. A command
that gets no answer within 4,096 cycles ends with ``TBL_ERROR`` and
TIMEOUT set.

While a command is busy, a write that sets GO, or a write to TBL_DATA or
TBL_ADDR, answers SLVERR and changes nothing, so the request never
changes under the owner.

Counters
--------

Every counter event (``cev_*``) names a code, an index and a 16-bit
value. The counter number used with target ``TBL_COUNTER`` is
``code * 1024 + index``. A read returns the event count in
TBL_DATA bits 47:0 and the sum of the event values in bits 111:64. For
``CEV_RX_OK`` and ``CEV_TX_OK`` these are the frame count and the byte
count of port p. Flow counters are 32 bits and have no value sum. A write
sets the count and the sum. Counters wrap.

.. list-table::
   :header-rows: 1
   :widths: 24 18 30 10

   * - Code
     - Index
     - Reported by
     - Bits
   * - RX_OK, RX_FCS, RX_SYMBOL, RX_RUNT, RX_GIANT, RX_ABORT, RX_DISABLED
     - port 0 to 10
     - ingress stream of that port
     - 48 and sum
   * - RX_NOCELL
     - class 0 to 3
     - ingress streams
     - 48 and sum
   * - FLOW_MAXLEN
     - flow 0 to 1,023
     - ingress streams, lookup engine or commit stage
     - 32
   * - FLOW_ACCEPT, FLOW_DUP, FLOW_STALE, FLOW_WINDOW, FLOW_POLICED,
       FLOW_OVERDUE, FLOW_LATE
     - flow 0 to 1,023
     - lookup engine or commit stage
     - 32
   * - QUEUE_FULL
     - queue 0 to 43
     - lookup engine or commit stage
     - 48
   * - TT_MISS
     - port 0 to 10
     - commit stage or egress stream of that port
     - 48
   * - LOOKUP_MISS
     - port 0 to 10
     - lookup engine or commit stage
     - 48
   * - TX_OK, TX_LATE, TX_ABORT
     - port 0 to 10
     - egress stream of that port; ``tx_late_pulse[p]`` and
       ``tx_abort_pulse[p]`` count TX_LATE and TX_ABORT of port p
     - 48 and sum

A unit reports a code only from the streams listed. An event with any
other code, or with an index out of range, is not counted but adds one to
CNT_LOST. Events that arrive before the counter clear has ended are not
counted, because the ports discard frames until ``sys_ready``.

Counter engine
~~~~~~~~~~~~~~

The counters sit in sixteen banks, each a 1R1W RAM with its own
read-modify-write pipeline that takes one event per cycle. An event reads
its counter, adds one to the count and the value to the sum in the next
cycle, and writes in the cycle after. The two writes still in flight are
forwarded to the adder, so back-to-back events on one counter are never
lost.

The eleven ingress streams fill two lanes (ports 0 to 5 and 6 to 10), the
eleven egress streams two more, and the transmit pulses a fifth. A port
stream reports at most one event every 8 cycles. A lane of at most six
such streams is therefore busy at most 6 of every 8 cycles, and its round
robin reaches a waiting stream within 5 cycles. Each port stream has a
2-entry event FIFO. One entry covers the 5-cycle wait, because the next
event comes 8 cycles later, and the second absorbs two events that arrive
closer than 8 cycles once.

The lookup engine and the two commit streams may report in every cycle.
Their events go to eleven code banks, one per code they report. Each code
comes from one unit at most once per cycle, so a code bank keeps up with
it. These streams have 4-entry FIFOs, which cover two streams that report
the same code in the same cycles for up to four cycles. A stream that
reports in every cycle cannot make up a lost cycle later, so two of these
streams must not report one code in most cycles, or the FIFO fills and
events are lost (and counted in CNT_LOST).

The FLOW_MAXLEN bank also takes the ingress streams, which report a frame
longer than its flow allows. The lookup and commit streams go first there,
and an ingress event takes a cycle that they leave free. Such events come
at most once per frame, at most 49 million times a second over all ports
(one every 7 cycles), so a 2-entry FIFO holds them unless the lookup and
commit streams report FLOW_MAXLEN in nearly every cycle.

The twenty transmit pulses set 2-bit pending counts, and the pulse lane
serves one per cycle in round robin. A pulse therefore waits at most 20
cycles, and a port reports at most one late launch and one abort per
frame, at least 24 cycles apart on a 10G port.

A counter can be held in more than one bank (RX_NOCELL in both receive
lanes, TX_OK in both transmit lanes and the pulse lane, TT_MISS in those
and its code bank). A read adds the banks. A write sets the first bank
that holds the counter and clears the others.

A table command reaches a bank only in a cycle in which the bank takes no
event, so host accesses never delay events. Each bank's read passes
through the same pipeline as an increment and returns the count with
every event that entered the bank before it, and none after. A write
replaces the count and sum in the cycle it passes the bank, and only
events taken after that cycle count on top of it. Banks of one
counter are read in the same command, a few cycles apart at most. While a
bank has an event in every cycle the command stays busy.

After reset every bank writes zero to all of its entries, 1,024 cycles
for the largest, and then sets SYS_STATUS.CNT_CLEAR.

Error log
---------

The log keeps 32 entries of cluster time (64-bit ns), code, port and
flow. It is written from the lookup engine's and the commit stage's error
streams and from ``tx_late_pulse`` (code ``EEV_LATE_LAUNCH``, the port,
flow 0). Each error stream has a 4-entry FIFO and each late pulse a
pending bit, and the log takes one of them per cycle in round robin. The
time is the cluster time when the entry is written, at most a few cycles
after the event. The head entry is shown in ELOG_TIME_LO, ELOG_TIME_HI and
ELOG_INFO, and ELOG_POP removes it. An entry that finds the log full, or
its FIFO full, is dropped, counted in ELOG_OVERFLOW and sets
IRQ_STATUS.ELOG_OVF. Every entry written sets IRQ_STATUS.ELOG.

Host port
---------

The host sends frames on ``s_axis_*`` in 64-bit beats, byte k of the
frame at ``tdata[8k+7:8k]``. Every beat but the last has ``tkeep`` all
ones, and the last keeps bytes 0 to n-1. ``als_host`` puts a header beat
in front of each frame (``RXB_HDR`` set, ``HRX_MASK`` from ``tuser[10:0]``
and ``HRX_DIRECTED`` from ``tuser[11]`` of the first beat) and passes the
data beats to the host ingress. The byte count of the last beat is its
number of bytes modulo 8 (0 means 8). A frame shorter than 60 bytes ends
with ``RXERR_RUNT``. A frame longer than 1,532 bytes is cut at the beat
that passes the limit, which ends with ``RXERR_GIANT``, and the rest is
discarded. A ``tkeep`` pattern other than the above ends the frame with
``RXERR_SYMBOL``. ``s_axis_tready`` is low in reset, until ``sys_ready``,
in the cycle that sends a header beat and while the host ingress is full.

Frames for the host leave port 10 of egress. ``als_host`` drops the
transmit header word, keeps its source port and reason, and presents the
data beats on ``m_axis_*`` with ``tuser[3:0]`` the ingress port and
``tuser[5:4]`` the reason, on every beat. The launch, tag and
transparent-clock fields of the header are not applied on the host port.
While ``cfg_pcf_to_host`` is low, frames with reason ``HOST_REASON_PCF``
are discarded here as well. A host that holds ``m_axis_tready`` low
stops only egress port 10. Its queues then fill to their limits, and the
other ports go on.

Unit tests
----------

The testbenches in ``dv/unit/regs`` drive ``als_regs`` and ``als_host``
alone, with the checkers of ``dv/checkers`` bound in. The register model
is written from this page and takes its constants from
``sw/include/als_regs.h``. ``test_regs`` checks the reset value and access
of every register, an access held through reset and taken in the first
cycle after it, table commands against a model of the three table owners
(including a timeout and refused shadow writes), every counter after
3,000 cycles with all 25 streams and the transmit pulses at the rates
above, reads of a counter under load, the error log with overflow and the
interrupt. ``test_host`` sends frames both ways with random back-pressure
on both sides and long host stalls, the runt, giant and keep errors, PCF
discard and a reset in mid-frame.

.. code-block:: sh

   python3 tools/simrun.py --top als_regs --module test_regs \
       --pythonpath dv/unit/regs -f rtl/regs/regs.f \
       --source dv/checkers/als_regs_checker.sv --incdir rtl/include \
       --build build/regs/regs
   python3 tools/simrun.py --top als_host --module test_host \
       --pythonpath dv/unit/regs -f rtl/regs/regs.f \
       --source dv/checkers/als_host_checker.sv --incdir rtl/include \
       --build build/regs/host
