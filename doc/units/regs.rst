Register block and host port
============================

The host sees the switch through a 32-bit AXI4-Lite slave (``als_regs``)
and a 64-bit AXI4-Stream pair (``als_host``). ``als_regs`` holds every
configuration register of the core, reads the status of the buffer, the
queues, the time base and the schedule, passes the synchronization
registers on to the synchronization unit, runs table commands on the
table bus, counts the events of every unit in RAM and keeps the error log.
The same names are used in ``rtl/include/als_regmap.vh`` and, with an
``ALS_`` prefix, in ``sw/include/als_regs.h``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Contents
   * - ``als_regs``
     - AXI4-Lite channels, address decode and read data, synchronization
       register forwarding, status, interrupt, lost-event count
   * - ``als_regs_config``
     - configuration registers and IRQ_ENABLE, with their read values
   * - ``als_regs_table``
     - TBL_DATA, TBL_ADDR and TBL_CMD, the table bus request and its end
   * - ``als_regs_counters``
     - counter engine: the stream banks and their input stages, and the
       instances below
   * - ``als_regs_counter_lanes``
     - event FIFOs of the port streams and pending counts of the pulses
   * - ``als_regs_counter_bank``
     - one counter bank: arbiter, RAM and read-modify-write pipeline
   * - ``als_regs_counter_update``
     - new value of a counter word for an increment or a table write
   * - ``als_regs_counter_access``
     - table access to the counters across the banks
   * - ``als_regs_error_log``
     - error log
   * - ``als_regs_event_fifo``
     - small event FIFO in flops
   * - ``als_host``
     - host AXI4-Stream bridge to port 10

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

Addresses 0x800 to 0x8FF belong to the synchronization unit, which keeps
its own registers. A write there is passed on as a one-cycle
``sync_reg_wr_valid`` in the cycle that takes the write, with the low
eight address bits, the data and the strobes, and the unit answers
``sync_reg_wr_error`` in the same cycle. We issue a read as a one-cycle
``sync_reg_rd_valid`` in the cycle before the read address is accepted,
because the unit registers its read data and the response must still
come two cycles after the address. An error of the unit answers SLVERR.
The unit decides which of its offsets exist, so an unused offset in that
range answers SLVERR from the unit.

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
       2 TBL_DONE (table command ended), 3 CNT_LOST (counter event lost),
       4 SYNC_STATE (``sync_state_pulse``), 5 CORR_REFUSED
       (``tb_corr_refused_valid``)
     - W1C
     - 0
   * - 0x00C
     - IRQ_ENABLE
     - 5:0 one enable per IRQ_STATUS bit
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
     - 0 BANK (``schedule_bank_active``), 1 PENDING (``schedule_switch_pending``)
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
     - 11:0 free buffer cells (``status_free_cells``)
     - RO
     - 0
   * - 0x504
     - POOL_FREE
     - 12:0 free queue entries (``status_pool_free``)
     - RO
     - 0
   * - 0x510 + 4c
     - CLASS_CELLS(c)
     - 11:0 cells held by class c (``status_class_cells``)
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
     - 31:0 entry bits 32i+31 to 32i (``table_req_wdata``)
     - RW
     - 0
   * - 0x610
     - TBL_ADDR
     - 15:0 entry address or counter number (``table_req_addr``)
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
   * - 0x800 to 0x8FC
     - synchronization registers
     - held by the synchronization unit, fields as in the register map of
       the interface specification
     - unit
     - unit

``irq`` is high while any bit is set in both IRQ_STATUS and IRQ_ENABLE. A
status bit that is set and cleared in the same cycle stays set.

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
``table_req_valid`` for one cycle with the target, the operation, the
address and the 128-bit data, and holds all of them stable until the
command ends. The owner of the target (lookup engine for ``TBL_HASH`` and
``TBL_FLOW``, commit stage for ``TBL_SEQ``, timing for ``TBL_SCHED``,
synchronization unit for ``TBL_SYNC``) answers with a one-cycle
``table_*_done`` and its status and read data. Target ``TBL_COUNTER`` goes
to the counter engine inside the block instead of the bus. The owner
writes the whole entry in one RAM write, so the datapath never sees half
an entry.

When the command ends, BUSY falls, DONE rises, RESULT takes the owner's
status and IRQ_STATUS.TBL_DONE is set. A read or search loads the read
data into TBL_DATA. Other operations leave TBL_DATA unchanged. A command
that gets no answer within 4,096 cycles ends with ``TBL_ERROR`` and
TIMEOUT set.

While a command is busy, a write that sets GO, or a write to TBL_DATA or
TBL_ADDR, answers SLVERR and changes nothing, so the request never
changes under the owner.

The counter engine takes READ and WRITE only. A counter command with any
other operation never reaches the engine. BUSY falls one cycle after the
edge that takes the GO write, RESULT is ``TBL_ERROR``, and the counters
and TBL_DATA are left as they were.

Counters
--------

Every counter event (``counter_event_*``) names a code, an index and a 16-bit
value. The counter number used with target ``TBL_COUNTER`` is
``code * 1024 + index``. A read returns the event count in TBL_DATA bits
47:0 and the sum of the event values in bits 111:64. For ``CEV_RX_OK``
and ``CEV_TX_OK`` these are the frame count and the byte count of port p.
Flow counters are 32 bits and have no value sum. A QUEUE_FULL event
carries a number of refused copies in its value, and its count adds the
value instead of one, so the commit stage can report a whole queue's
refusals in one event. A write sets the count and the sum. Counters wrap:
flow counters at 2^32, the other counts and the sums at 2^48. A written
value wraps the same way, so writing 2^32 + 9 to a flow counter keeps 9.

Every code has its own index range, given in the table below. A read or
write of a counter number outside it (RX_OK index 11, RX_NOCELL index 4,
QUEUE_FULL index 44, or a code above 27) ends with ``TBL_ERROR`` and
changes no counter, and a read loads zero into TBL_DATA. The banks have
more words than these ranges, so the check is made on the code's range
and never on the bank depth.

The counter streams are, in order, the eleven ingress streams (0 to 10),
the lookup engine (11), the two commit-stage streams (12 and 13), the
eleven egress streams (14 to 24) and the two streams of the
synchronization unit (25 and 26). Each code comes from the streams listed
below and no other, because every stream that may report in every cycle
has a bank of its own and only that bank holds its codes.

.. list-table::
   :header-rows: 1
   :widths: 30 16 34 10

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
     - ingress streams, commit stream 0
     - 32
   * - FLOW_ACCEPT, FLOW_DUP, FLOW_STALE, FLOW_LATE
     - flow 0 to 1,023
     - commit stream 0
     - 32
   * - FLOW_WINDOW, FLOW_POLICED
     - flow 0 to 1,023
     - lookup engine
     - 32
   * - FLOW_OVERDUE
     - flow 0 to 1,023
     - commit stream 1
     - 32
   * - QUEUE_FULL
     - queue 0 to 43
     - commit stream 1
     - 48
   * - TT_MISS
     - port 0 to 10
     - commit stream 0, egress stream of that port
     - 48
   * - LOOKUP_MISS
     - port 0 to 10
     - lookup engine
     - 48
   * - TX_OK, TX_LATE, TX_ABORT
     - port 0 to 10
     - egress stream of that port; ``tx_late_pulse[p]`` and
       ``tx_abort_pulse[p]`` count TX_LATE and TX_ABORT of port p
     - 48 and sum
   * - RX_DROP
     - port 0 to 10
     - ingress stream of that port; ``rx_drop_pulse[p]`` of ports 0 to 9
     - 48
   * - SYNC_REJECT
     - reason 0 to 11, 12 for lost log entries
     - synchronization stream 0
     - 48
   * - SYNC_ACCEPT
     - sender slot 0 to 16
     - synchronization stream 0
     - 48
   * - SYNC_STATE
     - state 1 to 6
     - synchronization stream 1
     - 48
   * - SYNC_CLIQUE
     - 0 synchronous, 1 asynchronous
     - synchronization stream 1
     - 48
   * - SYNC_WINDOW
     - sender slot 0 to 16
     - synchronization stream 1
     - 48

RX_DROP of a port counts the frames that are dropped whole, and on a
network port they come from two places. The port raises
``rx_drop_pulse[p]`` for a frame that its receive side drops at the
start, for example while the receive FIFO is full or in the frames after
a receive reset is released, and the pulse lane counts it. The ingress
commit stage sends ``CEV_RX_DROP`` on the port's ingress stream for a
frame whose start lies before the oldest arrival cycle that the lookup
engine tells, and the port's receive lane counts it. A read adds both.
The host port has no drop pulse, so RX_DROP[10] counts only the events of
ingress stream 10, which come for a host frame that the host stalled for
three integration cycles before its 24th byte.

An event with a code that its stream does not report, or with an index
out of range, is not counted but adds one to CNT_LOST, and so does an
event that finds its FIFO or pending count full. The commit stage reports
the refused copies that it could not hold for a QUEUE_FULL event as a
count on ``fwd_counter_event_lost`` (up to 11 a cycle), which is added to CNT_LOST
with the engine's own lost events. Events that arrive before the counter
clear has ended are not counted, because the ports discard frames until
``sys_ready``. The exception is ``tx_abort_pulse``:
a core reset cuts the frames on the wire, and the aborts that come before
the clear has ended are held, one per port, and counted after it.

Counter engine
~~~~~~~~~~~~~~

The counters sit in twelve banks. Each bank is a RAM with its own
read-modify-write pipeline that takes one operation per cycle. An event is
picked, registered, reads its counter word, adds one to the count (and
the value to the sum) in the next cycle and writes in the cycle after.
The two writes still in flight are forwarded, so back-to-back events on
one counter are never lost. We form the new word from each of the three
possible old words (the RAM and the two writes in flight) and pick one
afterwards, because the forwarding select fans out across the whole word
and would otherwise sit in front of the adders. Wide adds are split in
24-bit halves with a carry select. Flow counters are
packed two to a 64-bit word (flow f in the low half for even f), and the
wide counters take one word each.

.. list-table::
   :header-rows: 1
   :widths: 20 40 20 20

   * - Bank
     - Inputs and codes
     - Words
     - Read copy
   * - RX_LO, RX_HI
     - ingress streams 0 to 5 and 6 to 10, codes 0 to 7 and RX_DROP
     - 128 x 96
     - no
   * - TX_LO, TX_HI
     - egress streams 0 to 5 and 6 to 10, codes 16 to 19
     - 64 x 96
     - no
   * - PULSE
     - 30 pulses, TX_LATE, TX_ABORT, RX_DROP
     - 128 x 64
     - no
   * - MAXLEN_LO, MAXLEN_HI
     - FLOW_MAXLEN of ingress streams 0 to 5 and 6 to 10
     - 512 x 64
     - no
   * - LOOKUP
     - lookup engine: FLOW_WINDOW, FLOW_POLICED, LOOKUP_MISS
     - 1,040 x 64
     - yes
   * - COMMIT0
     - commit stream 0: FLOW_MAXLEN, FLOW_ACCEPT, FLOW_DUP, FLOW_STALE,
       FLOW_LATE, TT_MISS
     - 2,576 x 64
     - yes
   * - COMMIT1
     - commit stream 1: FLOW_OVERDUE, QUEUE_FULL
     - 576 x 64
     - yes
   * - SYNC_FRAME
     - synchronization stream 0: SYNC_REJECT, SYNC_ACCEPT
     - 128 x 64
     - yes
   * - SYNC_STATE
     - synchronization stream 1: SYNC_STATE, SYNC_CLIQUE, SYNC_WINDOW
     - 128 x 64
     - yes

A counter can be held in more than one bank (RX_NOCELL in both receive
lanes, RX_DROP in both receive lanes and the pulse lane, TX_OK in both
transmit lanes, TX_LATE and TX_ABORT in the transmit lanes and the pulse
lane, TT_MISS in the transmit lanes and COMMIT0, FLOW_MAXLEN in both
MAXLEN lanes and COMMIT0). A read adds the banks. A
write sets the first bank that holds the counter and clears the others.
Each bank wraps on its own, so the counter is the sum of its banks modulo
its width. The sum is formed in 48 bits, which is right for the wide
counters, and a flow counter's read keeps its low 32 bits. For example,
FLOW_MAXLEN written to 2^32 - 2 in MAXLEN_LO and then counted three times
from port 7 in MAXLEN_HI adds 2^32 - 2 and 3 and reads 1.

The lookup engine, the commit streams and the synchronization streams may
report in every cycle. Each of them has a stream bank that holds every
code it reports, so the bank takes its event in the cycle after it comes
(one input register and one placing register in front), and nothing
waits. Losslessness at line rate therefore needs no FIFO for these
streams, whatever codes and counters they hit.

The port streams report at most one event every 8 cycles. Each has a
2-entry event FIFO whose head asks its lane bank, or its lane's MAXLEN
bank for a flow too long at ingress. A lane of at most six streams is busy
at most 6 of every 8 cycles, and its round robin reaches a waiting stream
within 5 cycles, 6 when a table access takes a cycle. One FIFO entry
covers that wait, because the next event comes 8 cycles later, and the
second absorbs two events that arrive closer than 8 cycles once. The two
MAXLEN banks take ingress FLOW_MAXLEN events of their lane, so the
FLOW_MAXLEN of all eleven ingress streams and of commit stream 0 in every
cycle are all counted.

The lanes serve a stream's events whatever their codes, so an ingress
stream's RX_DROP events are covered by the same bound. An RX_DROP event
and a drop pulse of one port in the same cycle go to different banks (the
port's receive lane and the pulse lane), and both are counted.

A receive lane word is the low three code bits times 16 plus the index.
RX_DROP (code 22) would land on the row of RX_NOCELL, whose four classes
use only words 96 to 99, so it fills that row from the top down instead.
Port p takes word 111 - p (the index inverted), so port 9 takes word 102
and the host port word 101, and word 100 stays free between the two
codes. The FIFO entry holds this word and the upper six index bits, which
together still give the flow of a FLOW_MAXLEN event.

In the pulse lane RX_DROP of port p sits at word 96 + p, as the other
pulse codes do. Word 106 (RX_DROP[10]) gets no pulse, like the host
port's TX_LATE and TX_ABORT words, and changes only by the counter clear
and by a write of RX_DROP[10], which clears it. A read still visits it
and adds zero.

The thirty pulses (``tx_late_pulse``, ``tx_abort_pulse``,
``rx_drop_pulse``) set 2-bit pending counts, and the pulse lane serves one
per cycle in round robin. A port reports at most one late launch, one
abort and one receive drop per frame. At line rate that is one of each
every 24 cycles on a 10G port and every 242 cycles on a 1G port (a
minimum frame of 84 byte times), 0.35 pulses per cycle over all ports, so
a pending count never reaches its limit of 3.

A table access visits the banks that hold the counter one at a time,
lowest bank first, one per cycle. A lane bank gives the access the next
cycle ahead of its events, which its inputs absorb as above. A stream
bank reads through a second copy of its RAM, which every write of the
bank also writes, with the same forwarding from the two writes in
flight. A read therefore never waits for a free cycle: it returns the
count with every event that entered the bank before it and none after,
and TBL_STATUS.BUSY falls within ``CNT_READ_BOUND`` = 12 cycles of the
edge that takes the GO write, whatever the event load. No counter is
held in more than three banks. A bound assertion in the checker holds
every counter read to that bound, counted from the start of the counter
command. The results of the banks are merged, then
added in two 24-bit halves, the high half one cycle after the low half
with its carry.

A write to a stream bank needs the bank's pipeline and takes a cycle in
which its stream reports nothing, so it waits while the stream reports in
every cycle. Writes to lane banks take the next cycle like reads.

After reset every bank writes zero to all of its words, 2,576 cycles for
COMMIT0, and then sets SYS_STATUS.CNT_CLEAR. The table owners take 4,096
cycles for their own sweeps, so ``sys_ready`` is not delayed by it.

RAM and flip-flops
~~~~~~~~~~~~~~~~~~

The RAM wrappers turn an array of more than 4,096 bits into register-file
macros and a smaller one into flip-flops. Every counter array is sized
past that limit, because one macro is smaller than the flops and read
multiplexers of a 3,072-bit array. A stream bank's RAM is split into
regions of up to 512 words, each with its own write enable, so its
delayed write address drives only the macros of one region. A last
region of fewer than 128 words is padded to 128 words (the 16 TT_MISS and
LOOKUP_MISS counters, the 64 QUEUE_FULL counters, the 64-word transmit
lanes). The error log RAM has 64 entries for the same reason, of which
the log uses 32.

Before this design the small counter arrays, the pulse lanes and the
error log were flop arrays, and they held most of the unit's
flip-flops. With every counter array in macros ``als_regs`` has far fewer
flip-flops and a somewhat larger area, because the read copies of the
stream banks take 37 of its 93 macros. They are what a bounded read costs
when a stream may report in every cycle, because a read-modify-write RAM
with one read port has no free read cycle at that load.

Most of the flip-flops left sit in the lane banks' pipelines and in the
RAM wrappers, which keep a delayed write word and a read word of every
macro region in flops (``rtl/common``), and in the configuration
registers, which drive the core in parallel. ``als_host`` holds the
receive-time FIFO (one macro and its wrapper registers) and the 64-bit
time carried in every beat of its output buffer. The synthesis page gives
the cells, flip-flops, area and slack of both units (Results and
Flip-flops).

Error log
---------

The log keeps 32 entries of cluster time (64-bit ns), code, port and
flow. It is written from the error streams of the lookup engine, the
commit stage and the synchronization unit, from ``tx_late_pulse`` (code
``EEV_LATE_LAUNCH``, the port, flow 0) and from
``tb_corr_refused_valid`` (code ``EEV_CORR_REFUSED``, port field
``tb_corr_refused_source``, 0 for the register and 1 for the unit, flow
0). Each error stream has a 4-entry FIFO, each late pulse and the refusal
a pending bit, and the log takes one of them per cycle in round robin.
The time is the cluster time when the entry is written, at most a few
cycles after the event. The head entry is shown in ELOG_TIME_LO,
ELOG_TIME_HI and ELOG_INFO, and ELOG_POP removes it. An entry that finds
the log full, or its FIFO or pending bit full, is dropped, counted in
ELOG_OVERFLOW (one cycle later) and sets IRQ_STATUS.ELOG_OVF. Every entry
written sets IRQ_STATUS.ELOG.

Host port
---------

The host sends frames on ``s_axis_*`` in 64-bit beats, byte k of the
frame at ``tdata[8k+7:8k]``. Every beat but the last has ``tkeep`` all
ones, and the last keeps bytes 0 to n-1. ``als_host`` puts a header beat
in front of each frame (``RXB_HDR`` set, ``HRX_MASK`` from ``tuser[10:0]``
and ``HRX_DIRECTED`` from ``tuser[11]`` of the first beat) and passes the
data beats to the host ingress. The byte count of the last beat is its
number of bytes modulo 8 (0 means 8). The host may send frames shorter
than 60 bytes, which the transmit MACs pad, so only a frame shorter than
its 14-byte Ethernet header ends with ``RXERR_RUNT``. A frame longer than
1,532 bytes is cut at the beat that passes the limit, which ends with
``RXERR_GIANT``, and the rest is discarded. A ``tkeep`` pattern other
than the above ends the frame with ``RXERR_SYMBOL``. ``s_axis_tready`` is
low in reset, until ``sys_ready``, in the cycle that sends a header beat,
while the host ingress is full and while a frame of the synchronization
unit is taken.

The synchronization unit sends its PCFs on ``pcf_frame_*`` as receive beats
with their own host header beat (``HRX_TC_READY`` set). A frame of the
unit starts only at a frame boundary of the host ingress, ahead of a host
frame that waits there, and is then taken whole before the host goes on.
So the host ingress always sees whole frames, each behind its header.

The host must send each frame without gaps. We count the cycles in which
a host frame has begun, ``s_axis_tvalid`` is low and ``pcf_frame_valid`` is
high, and restart the count whenever one of them fails. In the 65th such
cycle in a row, or the first later one in which the host ingress has
room, the host frame is cut. ``als_host`` then sends a last beat with
``RXB_EOF`` set, byte count 0 and ``RXERR_ABORT``, so the ingress drops
the frame and counts RX_ABORT on port 10. The unit's frame goes next. The
rest of the host frame is then taken on ``s_axis_*`` and discarded up to
its ``tlast``, between the unit's frames. For example, a host that stops
for 64 cycles with a unit frame waiting keeps its frame, one that stops
for 65 loses it, and one that stops for 500 cycles with no unit frame
waiting keeps it. A unit frame that arrives in the middle of a stall waits
its own 65 cycles before the cut. The tail of a giant is discarded in the
same way, so it never holds back a frame of the unit.

Frames for the host leave port 10 of egress. ``als_host`` drops the
transmit header word, keeps its source port and reason, and presents the
data beats on ``m_axis_*`` with ``tuser[3:0]`` the ingress port,
``tuser[5:4]`` the reason and, for reason ``HOST_REASON_PCF``,
``tuser[79:16]`` the receive time of the PCF, on every beat. The time is
zero for every other reason. The launch, tag and transparent-clock fields
of the header are not applied on the host port. While
``cfg_pcf_to_host`` is low, frames with reason ``HOST_REASON_PCF`` are
discarded here as well. A host that holds ``m_axis_tready`` low stops
only egress port 10. Its queues then fill to their limits, and the other
ports go on.

The receive times come from the commit stage, one ``host_pcf_push_valid``
with ``host_pcf_push_time`` for each admitted host copy of reason PCF, in the
order the copies enter the host's PCF queue. They wait in a FIFO of 128
entries, and every PCF frame that reaches ``als_host``, also one that is
discarded here, takes the oldest. The FIFO is a RAM wrapper of 128 x 64
bits, which maps to one register-file macro. That macro is no larger than
a 16-entry flop array, and with 128 entries the FIFO never limits the PCF
queue below its reset limit of 16 cells. ``host_pcf_room`` is high while at
least four entries are free, and the commit stage refuses host PCF copies
while it is low. The oldest time is read from the RAM into a head
register, so a time must be pushed at least three cycles before the
header beat of its frame is taken on ``tx_queue_*``. A frame that comes
sooner goes out with a time of zero and leaves its time to the next PCF
frame, and the bound checker flags it.

Unit tests
----------

The testbenches in ``dv/unit/regs`` drive ``als_regs`` and ``als_host``
alone, with the checkers of ``dv/checkers`` bound in. The register model
is written from this page and takes its constants from
``sw/include/als_regs.h``. ``test_regs`` checks the reset value and access
of every register, an access held through reset and taken in the first
cycle after it, the synchronization registers against a model of the unit
(forwarded address, data and strobes, SLVERR from the unit, the response
time of a local register), table commands against a model of the four
table owners (including a timeout and refused shadow writes), every
counter after 3,000 cycles with all 27 streams and random pulses, reads
of a counter under load, the synchronization counters and their index
ranges, events from the wrong stream, aborts held over the counter clear,
the error log with overflow and the refused-step entry, the interrupt
bits, and the worst case of the counter engine.

The worst case runs 4,000 cycles in which every stream reports one
counter in every cycle it can at line rate: all eleven ingress streams
every 8 cycles in the same cycle (FLOW_MAXLEN of one flow, then RX_NOCELL
of one class), every egress stream every 8 cycles, the lookup, commit and
synchronization streams in every cycle (commit stream 0 on the same
FLOW_MAXLEN counter as the ingress), and the pulses of every port at its
minimum frame time. Hot counters are read during the load, each read
must have ended ``CNT_READ_BOUND`` cycles after its GO, and afterwards
CNT_LOST must be zero and every counter must equal the test's own count
of what it drove.

``test_rx_drop_from_ingress`` sends RX_DROP on all eleven ingress
streams, first one event a port and then for 2,400 cycles on every other
turn of a load in which all eleven ingress streams report every 8 cycles
in the same cycle, with RX_NOCELL and the other receive codes between.
Each network port's ``rx_drop_pulse`` comes at about its minimum frame
time (every 24 cycles on ports 8 and 9, every 248 on the others), always
in a cycle of its own ingress event. RX_DROP must equal the events plus
the pulses, every other receive counter must match, and CNT_LOST must
stay zero. A written RX_DROP of 2^48 - 1 with one event and one pulse in
the same cycle must read 1. RX_DROP[10] must read back a written
0x9876543210FE and then 2^48 - 1, and two host events on top must make
it read 1 with CNT_LOST still zero, while RX_DROP of every port,
RX_NOCELL of every class and the receive codes of port 10 keep the test's
own count.

``test_host`` sends frames both ways with random back-pressure on both
sides and long host stalls, short frames around 14 bytes, the runt, giant
and keep errors, PCF discard, a reset in mid-frame, frames of the
synchronization unit merged with host frames, the PCF receive times in
``tuser`` (with a discarded PCF in the middle) and ``host_pcf_room`` over a
full FIFO. Its gap test stalls a host frame mid-frame for 64 and 65
cycles with a unit frame waiting, for 65 and 500 cycles with none, and
for 364 and 365 cycles with a unit frame that arrives 300 cycles in, and
checks that a cut frame ends with ``RXERR_ABORT`` after the beats taken
before the stall, that the unit's frame comes next and that none of the
discarded tail is passed on.

.. code-block:: sh

   make test-regs test-host BUILD=build/regs
   make test-regs test-host SIM=verilator BUILD=build/regs
