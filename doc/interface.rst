Interface specification
=======================

Alshain-TTS is a ten-port time-triggered Ethernet switch with a host port.
Ports 0 to 7 are 1 Gb/s GMII ports, ports 8 and 9 are 10 Gb/s XGMII
uplinks and port 10 is a 64-bit AXI4-Stream host port in the core clock.
Tables, status and counters sit behind a 32-bit AXI4-Lite slave. This page
gives everything that can be seen at those pins, and it is the reference
for the testbench and its transaction-level model. Where a unit page under
``doc/units`` gives more detail, the two agree, and a difference is a bug
in one of them.

Clocks and resets
-----------------

.. list-table::
   :header-rows: 1

   * - Clock
     - Frequency
     - Reset (active low, asynchronous)
     - Used by
   * - ``clk``
     - 360 MHz
     - ``rst_n``
     - core, AXI4-Lite, host AXI4-Stream
   * - ``gmii<p>_rx_clk``, ``gmii<p>_tx_clk``
     - 125 MHz
     - ``gmii<p>_rx_rst_n``, ``gmii<p>_tx_rst_n``
     - GMII port p (0 to 7), one per direction
   * - ``xgmii<p>_rx_clk``, ``xgmii<p>_tx_clk``
     - 156.25 MHz
     - ``xgmii<p>_rx_rst_n``, ``xgmii<p>_tx_rst_n``
     - XGMII port p (8, 9), one per direction

The clocks are unrelated. Each reset may be asserted and released at any
time with respect to its clock, because the block synchronizes its
release. The core leaves reset at the second rising edge of ``clk``
after ``rst_n`` rises, or at the third when ``rst_n`` rises close to an
edge. An AXI4-Lite or AXI4-Stream transfer offered in the first cycle
after the release is therefore taken one cycle later than in normal
operation, or two.

Top-level ports
---------------

GMII ports 0 to 7
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``gmii<p>_rxd``
     - in
     - 8
     - receive data, sampled on the rising edge of ``gmii<p>_rx_clk``
   * - ``gmii<p>_rx_dv``
     - in
     - 1
     - receive data valid, high from the first preamble byte to the last
       FCS byte
   * - ``gmii<p>_rx_er``
     - in
     - 1
     - receive error; with ``rx_dv`` it marks the frame bad, and without
       ``rx_dv`` (false carrier) it is ignored
   * - ``gmii<p>_txd``
     - out
     - 8
     - transmit data, driven on the rising edge of ``gmii<p>_tx_clk``
   * - ``gmii<p>_tx_en``
     - out
     - 1
     - transmit enable, preamble to FCS
   * - ``gmii<p>_tx_er``
     - out
     - 1
     - high on the last byte of a frame that was cut

XGMII ports 8 and 9
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``xgmii<p>_rxd``, ``xgmii<p>_rxc``
     - in
     - 64, 8
     - eight lanes, lane i in ``rxd[8i+7:8i]`` with control flag
       ``rxc[i]``, sampled on the rising edge of ``xgmii<p>_rx_clk``
   * - ``xgmii<p>_txd``, ``xgmii<p>_txc``
     - out
     - 64, 8
     - the same for transmit on ``xgmii<p>_tx_clk``

Idle is 0x07 with its control flag, start 0xFB, terminate 0xFD and error
0xFE. Frames start with the start character in lane 0 or lane 4 in both
directions. The gap between two frames is counted in bytes from the
character that ended the frame before (terminate or error, included) up
to the next start character (excluded). With the end character in lane
``t`` of word ``w`` and the next start in lane ``s`` of word ``w'``, the
gap is ``8 * (w' - w) + s - t``.

Transmit
^^^^^^^^

The MAC keeps the average gap at 12 bytes with a deficit count ``dic``
from 0 to 3, as 10G MACs do. Let ``k`` be the padded frame length
(stored length, at least 60, without FCS) modulo 4, the number of bytes
by which a 12-byte gap would pass the last start lane before it.

.. list-table::
   :header-rows: 1

   * - Case
     - Gap after the frame
     - New ``dic``
   * - ``k = 0``
     - 12
     - ``dic``
   * - ``k > 0`` and ``dic + k <= 3``
     - ``12 - k``
     - ``dic + k``
   * - ``k > 0`` and ``dic + k > 3``
     - ``16 - k``
     - ``dic + k - 4``

Every gap is therefore 9 to 15 bytes, and the average over any run of
back-to-back frames is within 3 bytes of 12 times their number. A frame
that is not ready to start when the gap ends (the transmit FIFO does not
hold its first beat, or its launch time has not come) starts in the first
lane 0 or lane 4 at which it is, and ``dic`` returns to 0. ``dic`` is 0
after a transmit reset. A TT frame starts in the lane 0 or lane 4 nearest
its launch time, so it may start in either half of a word.

Receive
^^^^^^^

Outside a frame, sequence ordered sets are ignored and nothing is
counted. A received frame ends at its terminate character. Any other control
character inside a frame ends it too, with a symbol error, and the port
then ignores the lanes up to the next terminate or idle character or the
next start. A start character in lane 0 or lane 4 inside a frame ends
that frame with a symbol error (counted RX_SYMBOL) and begins a new frame,
which is received. Whichever character ended the frame before, the gap
decides what happens to the next frame:

.. list-table::
   :header-rows: 1

   * - Start of the next frame
     - Outcome
   * - a gap of 5 bytes or more, start in lane 0 or lane 4
     - received
   * - lane 4 of the word that ended the frame in lanes 0 to 3 (a gap of 1
       to 4 bytes)
     - received
   * - lane 0 of the word after a terminate in lanes 4 to 7 (a gap of 1
       to 4 bytes)
     - received, or dropped whole and counted RX_DROP; either outcome
       is correct

A frame whose terminate a PHY has replaced by an error character in lane
0 and idles in lanes 1 to 3, with the next start in lane 4 of that word,
is counted RX_SYMBOL, and the next frame is received. The rules under
Errors still apply to a frame of any row. When the frame before holds
four bytes or fewer after its delimiter, the next frame may also be
dropped whole and counted RX_DROP. Every frame is dropped whole and
counted RX_DROP when the receive FIFO is full in the receive cycle of
its delimiter. A frame that starts in lane 4 of the word that ended the
frame before or in lane 0 of the next word, or that cuts a frame, has
its header written one cycle later, as has a frame that starts while the
end beat of the frame before waits for room. Such a frame is also
dropped that way when the FIFO is full in that later cycle.

Host AXI4-Stream
~~~~~~~~~~~~~~~~

Both directions are in the core clock, 64 bits wide, frame byte k at
``tdata[8k+7:8k]``. Every beat but the last has ``tkeep`` all ones, and the
last keeps bytes 0 to n-1. The frames carry no FCS.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``s_axis_tdata``, ``s_axis_tkeep``
     - in
     - 64, 8
     - frame from the host
   * - ``s_axis_tvalid``, ``s_axis_tready``, ``s_axis_tlast``
     - in, out, in
     - 1
     - handshake and end of frame
   * - ``s_axis_tuser[10:0]``
     - in
     - 11
     - egress port mask of a directed frame, sampled on the first beat
   * - ``s_axis_tuser[11]``
     - in
     - 1
     - directed: skip the lookup and send to the mask as best effort, or
       as a PCF when the EtherType is the PCF EtherType
   * - ``m_axis_tdata``, ``m_axis_tkeep``
     - out
     - 64, 8
     - frame to the host
   * - ``m_axis_tvalid``, ``m_axis_tready``, ``m_axis_tlast``
     - out, in, out
     - 1
     - handshake and end of frame
   * - ``m_axis_tuser[3:0]``
     - out
     - 4
     - ingress port of the frame, on every beat
   * - ``m_axis_tuser[5:4]``
     - out
     - 2
     - delivery reason: 0 table, 1 local (addressed to the switch), 2 PCF
       copy, 3 diagnostic
   * - ``m_axis_tuser[15:6]``
     - out
     - 10
     - zero
   * - ``m_axis_tuser[79:16]``
     - out
     - 64
     - receive time of a PCF copy (reason 2), the local time of its
       first preamble byte at the receive pins as a 48.16 value; zero
       for every other frame

``s_axis_tready`` is low in reset, until ``sys_ready``, in the cycle in
which a header beat is formed and while the host ingress is full. A host
that holds ``m_axis_tready`` low stops only port 10 of egress.

AXI4-Lite slave and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``s_axil_awaddr``, ``s_axil_awprot``, ``s_axil_awvalid``, ``s_axil_awready``
     - in, in, in, out
     - 16, 3, 1, 1
     - write address (byte address, word aligned); prot ignored
   * - ``s_axil_wdata``, ``s_axil_wstrb``, ``s_axil_wvalid``, ``s_axil_wready``
     - in, in, in, out
     - 32, 4, 1, 1
     - write data with byte lanes
   * - ``s_axil_bresp``, ``s_axil_bvalid``, ``s_axil_bready``
     - out, out, in
     - 2, 1, 1
     - OKAY (0) or SLVERR (2)
   * - ``s_axil_araddr``, ``s_axil_arprot``, ``s_axil_arvalid``, ``s_axil_arready``
     - in, in, in, out
     - 16, 3, 1, 1
     - read address
   * - ``s_axil_rdata``, ``s_axil_rresp``, ``s_axil_rvalid``, ``s_axil_rready``
     - out, out, out, in
     - 32, 2, 1, 1
     - read data and response
   * - ``irq``
     - out
     - 1
     - high while any bit is set in both IRQ_STATUS and IRQ_ENABLE

The slave handles one write and one read at a time. ``awready`` and
``wready`` rise in the cycle after ``awvalid`` and ``wvalid`` are both
high, and ``arready`` in the cycle after ``arvalid``, while that channel
has no response waiting. The response follows in the next cycle.

Frames
------

Frames on the network ports are Ethernet frames of 64 to 1,536 bytes from
the first destination byte to the end of the FCS. Frames are stored
without FCS, so a stored frame is 60 to 1,532 bytes, and every length in
the registers, tables and counters is a stored length unless it says
otherwise. A longer frame is a giant and a shorter one a runt. A frame
from the host may be shorter than 60 bytes; every transmit MAC pads a
frame shorter than 60 bytes with zero bytes to 60 before its FCS. Multi-byte
fields are big-endian on the wire, and the switch writes a fresh FCS on
every frame it sends. Byte offsets below count from the first destination
byte.

Untagged and VLAN-tagged frames
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bytes
     - Untagged
     - VLAN-tagged
   * - 0 to 5
     - destination MAC
     - destination MAC
   * - 6 to 11
     - source MAC
     - source MAC
   * - 12 to 13
     - EtherType (or redundancy tag)
     - 0x8100
   * - 14 to 15
     - payload
     - TCI, VLAN ID in bits 11:0
   * - 16 to 17
     - payload
     - EtherType (or redundancy tag)

A frame without a VLAN tag has VLAN ID 0 for the lookup.

Redundancy tag
~~~~~~~~~~~~~~

Critical (TT) frames carry our redundancy tag right after the source MAC,
or after the VLAN tag when there is one. Its EtherType is the register
RTAG_ETYPE (0x88B5 after reset). The inner EtherType follows the tag.

.. list-table::
   :header-rows: 1

   * - Tag bytes
     - Field
     - Content
   * - 0 to 1
     - TPID
     - RTAG_ETYPE
   * - 2 to 3
     - CTRL
     - bit 15 copy kind (0 original, 1 clone), bits 14:8 zero, bits 7:0
       source period
   * - 4 to 5
     - SEQ
     - sequence number of the flow, modulo 2^16
   * - 6 to 7
     - EtherType
     - inner EtherType

The source period is the low 8 bits of the number of the integration
cycle that begins the TT period in which the source sent the frame. A
sender keeps the source period and the sequence number of a frame in both
its copies. The switch rewrites only the copy kind on transmit: race
copies leave as clones, TT dispatch and release copies as originals, and
every other frame leaves as it came.

For example, a flow with a period of 4 integration cycles that sends
sequence number 0x1234 in integration cycle 0x1_0206 puts source period
0x04 (cycle 0x1_0204 begins the period) and SEQ 0x1234 in both copies,
with CTRL 0x0004 in the original and 0x8004 in the clone.

Protocol control frame
~~~~~~~~~~~~~~~~~~~~~~

A PCF is untagged and has the EtherType PCF_ETYPE (0x88B6 after reset). It
is 64 bytes on the wire (60 stored).

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - Content
   * - 12 to 13
     - EtherType
     - PCF_ETYPE
   * - 14 to 17
     - integration cycle
     - number of the integration cycle the frame belongs to
   * - 18 to 21
     - membership
     - bit i set for master i (0 to 15); bits 31:16 zero
   * - 22
     - priority
     - synchronization priority of the sender
   * - 23
     - domain
     - synchronization domain
   * - 24
     - type
     - 1 coldstart, 2 coldstart acknowledge, 3 integration; others
       invalid
   * - 25
     - sender
     - master number 0 to 15, or the switch's own number for a
       compressed frame
   * - 26 to 27
     - reserved
     - zero
   * - 28 to 35
     - transparent clock
     - residence time accumulated so far, a 64-bit two's-complement value
       of ns in bits 63:16 and a 16-bit fraction in bits 15:0
   * - 36 to 59
     - padding
     - zero

The switch keeps the transparent clock exact at port resolution. The
ingress subtracts the local time of the frame's start, as stamped by the
receive MAC, from the field before the frame is stored, and the transmit
MAC adds the local time of the frame's start on the wire. Both are modulo
2^64. Local time is never stepped, so a PCF that is stored across an
offset correction still records its true residence. The time in the field
counts from the first preamble byte at the receive pins to the first
preamble byte at the transmit pins. Both are clock edges at which the byte
is driven onto the pins: on receive the edge at which the sending PHY
drove it, one port cycle before the receive MAC samples it, and on
transmit the edge at which the MAC drives it. Every receive time of the
switch (frame timestamps, receive windows, PCF receive times) names that
driving edge.

Time
----

Local time is 48 bits of ns with a 16-bit fraction. It starts at zero at
core reset, advances by TB_RATE ns every core cycle and is never stepped.
Cluster time is local time plus an offset. Timestamps and the transparent
clock use local time, and launch times, receive windows and integration
cycles use cluster time.

An offset step written to TB_CORR and applied with TB_CORR_CTRL is armed
at the next integration cycle start and takes effect at the correction
point, half an integration cycle later in cluster time. The cluster
offset therefore changes at most once per integration cycle. Integration
cycle n begins at cluster time n x ICYCLE_LEN ns. After a write of
ICYCLE_LEN and after a step or load of any size, ICYCLE_NUM and the cycle
start follow that rule again within 64 core cycles of the last of them,
and every later step is applied at its own correction point. While TT is enabled a
step must be smaller than a quarter of an integration cycle, and launches
and window edges are kept further than the largest step from the
correction point. The effect of a step on each timed action is given in
the timing unit page.

The synchronization unit requests its steps in the first quarter of an
integration cycle, and they take effect at the correction point of that
same cycle. Steps from the register and from the unit that meet before
one correction point add up. The time base refuses a request, whichever
its source, that would make the step to be applied a quarter of an
integration cycle or more while SC_CTRL.TT_EN is set, or that comes less
than two core cycles after the previous request of the same source. A
load of the synchronization unit (a new offset with a cycle number) is
applied at once and refused on the same terms. A refused request
changes nothing, is logged as CORR_REFUSED (port field 0 for the register,
1 for the synchronization unit) and sets IRQ_STATUS.CORR_REFUSED.

Cluster time runs at TB_RATE plus the rate adjustment of the
synchronization unit (zero while the unit does not correct the rate).
The port time copies follow both the offset and the rate.

The arrival cycle of a received frame is the integration cycle in which
its start lies, on the cycle grid in force at its lookup. Its start in
cluster time is its timestamp plus the cluster offset that goes with that
grid. After a step made while TT is disabled, a load or a write of
ICYCLE_LEN, the grid in force stays the one from before it, with its
offset and cycle length, until the time base has derived the new cycle
number and start. The new offset, length and grid then take over
together. A step made while TT is enabled is smaller than a quarter of an
integration cycle and takes effect at the correction point, so it leaves
the grid where it is, and its offset is used from the cycle in which it
takes effect. The switch tells the arrival
cycle for a frame that started in the current integration cycle or in
one of the three before it at the time of its lookup. A frame that
started earlier is dropped whole, whatever its class, and counted as
RX_DROP of its port. With TB_RATE at the core clock's period, this can
happen on a network port only when its start waited in the receive FIFO
for three integration cycles, and on the host port only when the host
paused that long before the frame's first 24 bytes were in.

Timing parameters
-----------------

.. list-table::
   :header-rows: 1
   :widths: 26 22 52

   * - Parameter
     - Range
     - Where it is set and what it means
   * - integration cycle
     - 4,096 ns to 2^32 - 1 ns, 1 ms after reset
     - ICYCLE_LEN; changed only while TT is disabled
   * - cluster cycle
     - 2^K integration cycles, K = 0 to 7
     - CLUSTER_K; the schedule repeats every cluster cycle
   * - TT period
     - 2^k integration cycles, k = 0 to 7
     - flow entry ``FE_PERIOD_LOG2`` and schedule entry ``PLOG2``, which
       must agree; a period begins at every cycle number whose low k bits
       are zero
   * - receive window
     - start and end in ns from the start of the period, 32 bits each
     - flow entry; an original outside is dropped; a window with end below
       start wraps through the period end
   * - dispatch lag
     - 0 or 1 period
     - flow entry ``FE_LAG``; a frame is due in its source period plus
       the lag
   * - dispatch and release entries
     - 2,048 and 1,024 per bank
     - schedule; launch at (c x 2^K + index) x ICYCLE_LEN + offset ns
   * - schedule lead
     - 128 core cycles
     - an event leaves this long before its launch time
   * - launch spacing
     - at least 24 core cycles per port
     - between two launches of one port
   * - guard band
     - 512 ns plus the frame's wire time
     - a frame other than TT starts only if it ends before the next
       protected launch when started no earlier than 512 ns from now
   * - launch accuracy
     - within one port cycle
     - target, measured by the port and top-level tests
   * - sequence window W
     - 1 to 32,767, 16 after reset
     - SEQ_WINDOW
   * - resynchronization
     - 1 to 255 integration cycles, 8 after reset, 0 off
     - SEQ_RESYNC; must exceed the longest flow period in integration
       cycles
   * - maximum transmission delay D
     - 1 to 2^24 - 1 ns, 24,000 ns after reset
     - SYNC_MAX_DELAY; the largest time from a PCF's dispatch to its
       arrival, transparent clock included; a PCF with a larger
       transparent clock is rejected
   * - permanence point
     - receive time plus D minus the transparent clock
     - a PCF is held until local time reaches it, so its age, transparent
       clock included, is D when it is used
   * - acceptance window AW
     - 0 to 2^24 - 1 ns, 1,000 ns after reset
     - SYNC_ACCEPT; the whole width, centred on the scheduled receive
       point ``n*L + D`` of cycle n; an integration frame whose permanence
       point falls outside is out of schedule, excluded and counted
   * - compression delay CD
     - 0 to 65,535 ns, 256 ns after reset
     - SYNC_COMP_DELAY; from the end of the acceptance window to the
       dispatch point of a median of zero
   * - PCF dispatch window
     - ``n*L - AW/2`` to ``n*L + 2*D + AW + CD``
     - published to egress while synchronized; protected on ports of
       SYNC_PORTS in timely-block mode
   * - parameter limits
     - ``D + 3*AW/2 + CD < L/4`` (compression master), ``2*D + 3*AW/2 +
       CD < L/4`` (other switches)
     - so that every correction is requested in the first quarter of
       its cycle

Forwarding
----------

Class and masks
~~~~~~~~~~~~~~~

The lookup key is the destination MAC and VLAN ID. The rules apply in this
order.

1. A frame whose EtherType (after the VLAN and redundancy tags) equals
   PCF_ETYPE is a PCF. It goes to the host with reason PCF when
   HOST_CTRL.PCF_TO_HOST is set. While the synchronization unit is
   disabled it also goes to the mask of its hash entry, or to no port on
   a miss (PCFs are never flooded). While the unit is enabled, a PCF from
   a network port goes to the unit instead, which relays it (see
   "Synchronization unit").
2. A frame addressed to SWITCH_MAC goes to the host only, as best effort
   with reason local.
3. A hash hit gives the class and mask of the entry. A TT entry with a
   flow takes its masks from the flow entry of the frame's bank.
4. A miss floods as best effort to FLOOD_MASK of the ingress port, which
   never includes that port, and counts LOOKUP_MISS.

Disabled ports are removed from every mask. Copies already queued for a
port when its PORT_EN bit clears are still sent. Frames received on a
disabled port are dropped at their start and counted RX_DISABLED.

Policing
~~~~~~~~

An RC frame of a flow is policed on the local time t of its start, in
whole ns, with the flow's minimum gap G and burst B. The tolerance is
tau = (max(B, 1) - 1) x G. The frames of a flow that pass must keep
within the gap and burst: taken in start order, two passed frames with
k - 1 passed frames between them start at least k x G - tau apart. For
frames looked up in start order this is the theoretical arrival time
rule, in which a frame at t conforms when t + tau >= TAT and then sets
TAT = max(t, TAT) + G.

Lookups end in start order for the frames of one port, but a frame can be
looked up after later-started frames of its flow from other ports: a 1G
frame's first 24 bytes take about 260 to 310 ns to come in, a 10G frame's
about 30, and a host frame's as long as the host takes to send them. Each
frame is therefore judged in its place in start order among all the
passed frames of its flow, whatever the order of the lookups:

* Let A be the TAT that the passed frames that started before t (or at
  t) leave, taken in start order, and take A as t when there is none. The
  frame conforms in its place when t + tau >= A.
* It passes when it conforms in its place and every passed frame that
  started after t still keeps the rule with the frame put in its place,
  that is when the rule above holds for all passed frames with this one
  added. It then counts as passed from here on.

A late frame that conforms in its place but would leave a passed frame
after it short of its gap is dropped. That frame has been forwarded by
then, so the switch cannot drop it instead as judging in start order
would, and the passed frames still keep within the gap and burst. No
other order of lookups changes a verdict, within these limits of the
state that the switch keeps:

* The switch keeps the latest passed RC frames of all flows, at least the
  30 looked up last, and a summary of each flow's older passed frames (see
  the lookup engine page). A frame that started before a passed frame of
  its flow that is no longer kept is dropped. So is a frame whose lookup
  finds 32 frames kept, none of which can leave in its slot.
* A frame whose lookup comes 4,096 ns or more after its start is dropped.
  A network frame is looked up far sooner unless its ingress waits for a
  free cell, and a host frame waits that long only when the host pauses
  before its 24th byte.

The summary of a flow is cleared once the latest frame in it started 2^41
ns (about 37 minutes) ago, longer than G + tau can be. With G = 0 every
frame passes. A frame that does not pass is dropped, counted
FLOW_POLICED and logged POLICED.

For example, take G = 10,000 ns and B = 3, so tau = 20,000 ns, and a flow
that has been idle for 40 us. A 1G frame X starts at t = 1,000, and 10G
frames Y and Z at 1,050 and 1,112. Y and Z are looked up first and pass
(TAT 11,050, then 21,050). X is looked up next. Before 1,000 the flow has
no recent frame, so A = 1,000 and X conforms. Put in its place, X leaves
TAT 11,000, Y then conforms (1,050 + 20,000 >= 11,000) and leaves 21,000,
and Z conforms (1,112 + 20,000 >= 21,000), so X passes. With G = 40 ns
and B = 1 instead, X at 0, Y at 65 and Z at 130 all pass in any order of
lookups, because every two neighbours start more than 40 ns apart and X
and Z more than 80 ns apart. With G = 100 ns and B = 1, frames at 0 and
200 pass, and a frame at 20 looked up after both is dropped: it does not
conform in its place (20 < 100).

Copies
~~~~~~

.. list-table::
   :header-rows: 1

   * - Class
     - Copies
   * - PCF
     - one in the PCF queue of each port in the mask
   * - RC, BE
     - one in the RC or BE queue of each port in the mask
   * - TT
     - the TT mask: held in one of the flow's two hold slots and sent by
       the port's dispatch entry, or by its release entry on an
       end-system port with hold; the race mask (switch-facing ports
       only): a race copy at once; end-system ports without hold: a race
       copy at once when admitted, otherwise the dispatch
   * - host copies
     - in the host's queue of the frame's class

Egress takes classes in the order PCF, TT, race, RC, BE. A TT frame
leaves within one port cycle of its launch time. Every other frame is
picked only when it passes the guard. On a port in timely-block mode the
guard also protects the PCF dispatch window. In shuffling mode a PCF that
meets a frame in transmission waits for it. The transparent clock records
the wait in both modes.

Redundancy filter
~~~~~~~~~~~~~~~~~

The window, the hold slots and the events follow these rules, checked
at commit in commit order. L is the last accepted sequence number of the
flow and d = (S - L) mod 2^16 for a copy with number S.

* The first copy after reset or a resynchronization is accepted.
* d = 0 is a duplicate and 1 <= d <= W is accepted. Any other d is stale.
* The due period of an accepted copy is its source period plus the lag,
  where the source period is the latest period not after the commit's
  period whose low 8 bits equal the tag's source period. A copy whose due
  period has passed, whose due period's dispatch has been handled, or
  whose due period is already held is late. A duplicate, stale or late
  copy is dropped, counted and leaves the window as it was.
* An accepted TT frame takes a free hold slot or one whose due period has
  passed. A slot that is given up with ports still pending counts its
  frame overdue.
* A race copy to an end-system port without hold is made only when the
  flow's other slot does not still owe that port an older frame, and no
  launch request for that port was decided in the last 255 core cycles.
  An older frame is therefore never overtaken there, neither while it
  waits for its dispatch nor between its dispatch and its launch.
* A dispatch or release event takes only the slot whose due period
  matches the event's period. A dispatch of a pending port sends the
  frame, a dispatch without a matching slot counts a miss, and a release
  sends the frame and marks the port served, so the dispatch that
  follows sends nothing and counts nothing.
* A flow that accepts nothing for SEQ_RESYNC integration cycles
  resynchronizes on its next copy.

An accepted frame is therefore delivered at most once and in sequence
order on every port between resynchronizations, including across the
wrap from 65,535 to 0. With W = 4 and L = 65,534, the numbers 65,535, 0,
1 and 2 are accepted, and a clone of 65,535 that arrives after the
original of 0 is stale.

Admission
~~~~~~~~~

Every queue copy is admitted at commit against the exact state of the
queues. A copy is refused, and counted QUEUE_FULL for its queue, when the
cells held by its queue plus the frame's cells would exceed the queue's
QLIM, or when the entry pool has no room for its class. PCF and race
copies can use the pool reserves POOL_RSV_PCF and POOL_RSV_RACE, and RC
and BE copies cannot. A refused copy never holds a reference, so no
refusal can leak a frame. A stalled host or a port in transmit reset fills
only its own queues up to their limits, and queued frames of a port in
transmit reset are held and sent when it runs again.

Register map
------------

Every register is 32 bits at a word-aligned byte address. Writes take
effect per byte lane. Bits not listed read as zero and ignore writes. An
address not listed answers SLVERR and reads zero. A write to a read-only
register is ignored and answered OKAY. RW is read and write, RO read only,
W1C write one to clear, WO write only (reads zero), WC cleared by any
write. Reset values are hexadecimal.

.. list-table::
   :header-rows: 1
   :widths: 10 18 46 8 18

   * - Offset
     - Name
     - Fields
     - Access
     - Reset
   * - 0x000
     - ID
     - 31:0 block identifier
     - RO
     - 414C5301
   * - 0x004
     - SYS_STATUS
     - 0 READY, 1 CNT_CLEAR, 4:2 INIT (lookup, commit, timing)
     - RO
     - 0
   * - 0x008
     - IRQ_STATUS
     - 0 ELOG, 1 ELOG_OVF, 2 TBL_DONE, 3 CNT_LOST, 4 SYNC_STATE,
       5 CORR_REFUSED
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
     - 10:0 port enabled
     - RW
     - 7FF
   * - 0x104
     - PORT_ES
     - 10:0 port faces an end system
     - RW
     - 0
   * - 0x108
     - PORT_HOLD
     - 10:0 hold and release on an end-system port
     - RW
     - 0
   * - 0x10C
     - PORT_SHUFFLE
     - 10:0 1 shuffling, 0 timely block
     - RW
     - 0
   * - 0x110
     - HOST_CTRL
     - 0 PCF_TO_HOST
     - RW
     - 0
   * - 0x140 + 4p
     - FLOOD_MASK(p), p = 0 to 10
     - 10:0 egress mask of a miss from port p; bit p is ignored
     - RW
     - 3FF without bit p
   * - 0x180
     - SWITCH_MAC_LO
     - 31:0 switch MAC bits 31:0
     - RW
     - 0
   * - 0x184
     - SWITCH_MAC_HI
     - 15:0 switch MAC bits 47:32 (bits 47:40 are the first byte on the
       wire)
     - RW
     - 200
   * - 0x188
     - RTAG_ETYPE
     - 15:0 redundancy tag EtherType
     - RW
     - 88B5
   * - 0x18C
     - PCF_ETYPE
     - 15:0 PCF EtherType
     - RW
     - 88B6
   * - 0x200 + 4c
     - QUOTA(c), c = BE, RC, TT, PCF
     - 11:0 cells the class may hold
     - RW
     - 400, 400, 400, 100
   * - 0x210
     - RSV_TT
     - 11:0 cells kept for TT
     - RW
     - 100
   * - 0x214
     - RSV_PCF
     - 11:0 cells kept for PCF
     - RW
     - 40
   * - 0x218
     - POOL_RSV_PCF
     - 11:0 queue entries kept for PCF copies
     - RW
     - 100
   * - 0x21C
     - POOL_RSV_RACE
     - 11:0 queue entries kept for race copies
     - RW
     - 200
   * - 0x300 + 4q
     - QLIM(q), q = port x 4 + queue (0 PCF, 1 race, 2 RC, 3 BE)
     - 11:0 cells the copies in queue q may hold
     - RW
     - 10, 40, 80, 80 by queue type
   * - 0x400
     - TB_RATE_LO
     - 31:0 rate fraction, ns per core cycle
     - RW
     - C71C71C7
   * - 0x404
     - TB_RATE_HI
     - 7:0 rate whole ns
     - RW
     - 2
   * - 0x408
     - ICYCLE_LEN
     - 31:0 integration cycle in ns
     - RW
     - F4240
   * - 0x40C
     - CLUSTER_K
     - 2:0 K
     - RW
     - 0
   * - 0x410
     - TB_CORR_LO
     - 31:0 offset step bits 31:0 (ns 15:0 and fraction)
     - RW
     - 0
   * - 0x414
     - TB_CORR_HI
     - 31:0 offset step bits 63:32, two's complement
     - RW
     - 0
   * - 0x418
     - TB_CORR_CTRL
     - 0 APPLY: writing 1 requests the step
     - WO
     - 0
   * - 0x420
     - SC_CTRL
     - 0 TT_EN, 1 SWITCH (writing 1 requests a bank switch, reads 0)
     - RW
     - 0
   * - 0x424
     - SC_STATUS
     - 0 BANK active, 1 PENDING switch
     - RO
     - 0
   * - 0x430
     - SEQ_WINDOW
     - 15:0 sequence window W
     - RW
     - 10
   * - 0x434
     - SEQ_RESYNC
     - 7:0 integration cycles before a flow resynchronizes, 0 never
     - RW
     - 8
   * - 0x500
     - FREE_CELLS
     - 11:0 free buffer cells
     - RO
     - 0
   * - 0x504
     - POOL_FREE
     - 12:0 free queue entries
     - RO
     - 0
   * - 0x510 + 4c
     - CLASS_CELLS(c)
     - 11:0 cells held by class c
     - RO
     - 0
   * - 0x520
     - CLUSTER_NS_LO
     - 31:0 ns bits 31:0 of the cluster time at the edge that accepts
       the read address; the read latches bits 63:32
     - RO
     - 0
   * - 0x524
     - CLUSTER_NS_HI
     - 31:0 ns bits 63:32 latched by the last CLUSTER_NS_LO read
     - RO
     - 0
   * - 0x528
     - ICYCLE_NUM
     - 31:0 integration cycle number
     - RO
     - 0
   * - 0x600 + 4i
     - TBL_DATA(i), i = 0 to 3
     - 31:0 table data bits 32i+31 to 32i
     - RW
     - 0
   * - 0x610
     - TBL_ADDR
     - 15:0 entry address or counter number
     - RW
     - 0
   * - 0x614
     - TBL_CMD
     - 2:0 TARGET, 6:4 OP, 31 GO (write 1 to start, reads as busy)
     - RW
     - 0
   * - 0x618
     - TBL_STATUS
     - 0 BUSY, 1 DONE, 5:4 RESULT (0 OK, 1 NOT_FOUND, 2 FULL, 3 ERROR),
       6 TIMEOUT
     - RO
     - 0
   * - 0x700
     - ELOG_STATUS
     - 5:0 entries in the log
     - RO
     - 0
   * - 0x704, 0x708
     - ELOG_TIME_LO, ELOG_TIME_HI
     - cluster time ns of the head entry, bits 31:0 and 63:32
     - RO
     - 0
   * - 0x70C
     - ELOG_INFO
     - 3:0 CODE, 7:4 PORT, 17:8 FLOW, 31 VALID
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
   * - 0x800
     - SYNC_CTRL
     - 0 EN, 1 CM (compression master), 2 CS_EN (may start a coldstart
       itself), 3 CORR_EN (correct the switch's own offset), 4 RATE_EN
       (and rate), 5 RESTART (writing 1 returns to listening, reads 0)
     - RW
     - 0
   * - 0x804
     - SYNC_ID
     - 7:0 OWN (sender number of the switch's own frames), 15:8 DOMAIN,
       23:16 PRIORITY, 31:24 CM (sender number of the compression master,
       for a switch that is not one)
     - RW
     - 10000010
   * - 0x808
     - SYNC_PORTS
     - 9:0 ports towards synchronization masters, where relays and
       compressed frames go
     - RW
     - 0
   * - 0x80C
     - SYNC_MEMBERS
     - 15:0 masters that exist
     - RW
     - 0
   * - 0x810
     - SYNC_MAX_DELAY
     - 23:0 D, ns
     - RW
     - 5DC0
   * - 0x814
     - SYNC_ACCEPT
     - 23:0 AW, ns
     - RW
     - 3E8
   * - 0x818
     - SYNC_COMP_DELAY
     - 15:0 CD, ns
     - RW
     - 100
   * - 0x81C
     - SYNC_THRESH
     - 4:0 INT_MIN (senders to integrate), 12:8 SYNC_MIN (members in
       schedule to stay synchronized)
     - RW
     - 202
   * - 0x820
     - SYNC_TIMERS
     - 7:0 LISTEN, 15:8 TENTATIVE, 23:16 STABLE, in integration cycles
     - RW
     - 20302
   * - 0x824
     - SYNC_RATE
     - 5:0 SHIFT of the rate correction
     - RW
     - 14
   * - 0x828, 0x82C
     - SYNC_DMAC_LO, SYNC_DMAC_HI
     - destination MAC of the PCFs the switch sends, bits 31:0 and 47:32
       (47:40 first on the wire)
     - RW
     - 1, 300
   * - 0x830
     - SYNC_CM_PORTS
     - 9:0 ports the compression master's frames may arrive on
     - RW
     - 3FF
   * - 0x840 + 4i
     - SYNC_SENDER_PORTS(i), i = 0 to 15
     - 9:0 ports the frames of master i may arrive on
     - RW
     - 3FF
   * - 0x880
     - SYNC_STATUS
     - 2:0 STATE (0 disabled, 1 listening, 2 coldstart sent, 3 waiting
       for acknowledge, 4 acknowledged, 5 tentative, 6 stable), 15:8 GOOD
       (good cycles while tentative), 31:16 MEMBERS (membership of the last
       compressed frame sent or followed)
     - RO
     - 0
   * - 0x884
     - SYNC_SEEN
     - 15:0 masters in schedule, 31:16 masters only out of schedule, in
       the last cycle checked
     - RO
     - 0
   * - 0x888
     - SYNC_LAST_CORR
     - 31:0 last offset step requested by the unit, ns with 8 fraction
       bits, two's complement
     - RO
     - 0
   * - 0x88C
     - SYNC_RATE_ADJ
     - 31:0 rate adjustment in force, 2^-32 ns per core cycle, two's
       complement
     - RO
     - 0

Other addresses from 0x800 to 0x8FF answer SLVERR. A write to a
synchronization register answers like the other registers.

The register reset values give a 1 ms integration cycle, a rate of
2.777... ns per core cycle (0x2_C71C71C7 in 8.32 fixed point), every port
enabled in timely-block mode, no end-system ports, a sequence window of 16
and resynchronization after 8 idle integration cycles. Every queue limit
is at most an eighth of its class quota, so a stalled host and six ports
in transmit reset (seven blocked queues per class) leave an eighth of
every quota to the ports that still run.

Tables
------

A table entry is staged in TBL_DATA(0) to TBL_DATA(3) and TBL_ADDR, and
a write of TBL_CMD with GO set starts the command. When it ends, BUSY
falls, DONE rises, RESULT holds the status and IRQ_STATUS.TBL_DONE is
set. A read or search loads the result into TBL_DATA. While a command is
busy, a write that sets GO or writes TBL_DATA or TBL_ADDR answers SLVERR
and changes nothing. A command that gets no answer within 4,096 cycles
ends with ERROR and TIMEOUT. Every table owner writes an entry in one RAM
write, so the datapath never sees half an entry.

.. list-table::
   :header-rows: 1
   :widths: 14 22 64

   * - Target
     - Address
     - Operations
   * - 0 HASH
     - place 0 to 2,055 (READ, WRITE)
     - READ, WRITE by place; INSERT, DELETE, SEARCH by the key in the data
       word; FULL when insert finds no free way or CAM entry
   * - 1 FLOW
     - {bank, flow}, 0 to 2,047
     - READ, WRITE
   * - 2 SEQ
     - flow 0 to 1,023
     - READ the flow state word; WRITE bits 37:0 (hold slots unchanged)
   * - 3 SCHED
     - bit 14 bank, 13:12 kind (0 dispatch, 1 release, 2 list
       descriptor), 11:0 index
     - READ, WRITE; a write to the active bank or while a switch is
       pending is refused with ERROR
   * - 4 COUNTER
     - code x 1,024 + index
     - READ (count in bits 47:0, sum in 111:64), WRITE
   * - 5 SYNC
     - sender slot 0 to 16 (16 the compression master)
     - READ the slot's diagnostics: 31:0 deviation of its last permanent
       integration frame from the scheduled receive point (ns with 8
       fraction bits, two's complement), 63:32 integration cycle of its
       last PCF, 67:64 type, 71:68 ingress port, 72 in schedule in the
       last cycle checked, 73 held for permanence now, 111:96 membership
       bits 15:0; all zero for a slot that has seen nothing since reset

Targets 6 and 7 have no owner, so a command to them ends with ERROR and
TIMEOUT. An operation that a target does not support, or an address out
of range, ends with ERROR. Operations are READ 0, WRITE 1, INSERT 2,
DELETE 3 and SEARCH 4.

Hash entry
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 47:0
     - destination MAC, first byte on the wire in 47:40
   * - 59:48
     - VLAN ID
   * - 60
     - valid
   * - 62:61
     - class: 0 BE, 1 RC, 2 TT
   * - 73:63
     - egress mask
   * - 74
     - flow valid
   * - 84:75
     - flow index
   * - 86:85
     - host reason when the mask includes port 10
   * - 107:96
     - place of the entry (responses only)

Place i below 2,048 is bank i[10], bucket i[9:2], way i[1:0], and places
2,048 to 2,055 are the eight overflow CAM entries. The two bucket numbers
of a key are given in the lookup engine page.

Flow entry
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - TT flow
     - RC flow
   * - 10:0
     - maximum stored length
     - maximum stored length
   * - 42:11
     - receive window start, ns in the period
     - minimum frame gap, ns
   * - 74:43
     - receive window end, ns, inclusive
     - 50:43 burst in frames (0 acts as 1)
   * - 77:75
     - period k
     -
   * - 78
     - dispatch lag
     -
   * - 89:79
     - TT mask
     -
   * - 100:90
     - race mask
     -
   * - 111:101
     - reserved, stored and read back with no effect
     - reserved, stored and read back with no effect

Flow state word
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 15:0
     - last accepted sequence number
   * - 16
     - window synchronized
   * - 24:17
     - integration cycles without an accepted copy, saturating at 255
   * - 27:25
     - period k of the last accepted copy
   * - 28, 37:29
     - latest dispatch period handled, valid bit and period
   * - 82:38, 127:83
     - hold slots 0 and 1: valid, due period (9 bits), pending ports (11),
       head cell (11), length (11), tag flag, VLAN flag, from the low bit

A host write of bits 37:0 with the synchronized bit clear forces a
resynchronization without leaking held frames.

Schedule entry and list descriptor
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: Schedule entry
   :header-rows: 1

   * - Bits
     - Field
   * - 31:0
     - launch offset in ns within the integration cycle, below ICYCLE_LEN
   * - 38:32
     - integration cycle index within the cluster cycle, below 2^K
   * - 48:39
     - flow
   * - 52:49
     - port of the list that holds the entry
   * - 55:53
     - period k of the flow

.. list-table:: List descriptor
   :header-rows: 1

   * - Bits
     - Field
   * - 11:0
     - first entry of the list in the bank's region of its kind
   * - 23:12
     - number of entries, zero for an empty list

A descriptor is addressed by kind 2 and index {list kind in bit 4 (0
dispatch, 1 release), port in bits 3:0}. The entries of a list are sorted
by cycle index and offset, and the host keeps them sorted. After reset
bank 0 is active with empty lists, so the first schedule is written to
bank 1 and switched in. A bank switch takes effect at the first cluster
cycle boundary whose entries no list has prefetched yet, and
SC_STATUS.PENDING is high until then.

Counters
~~~~~~~~

Counter number = code x 1,024 + index. Port counters are 48 bits with a
48-bit sum of the values, and flow counters are 32 bits. The sums hold
bytes for RX_OK and TX_OK: the stored length, except that TX_OK of a
network port counts the frame as sent, padded to 60 bytes, with its FCS.
The sums of the other port counters are not defined. Counters wrap.
RX_OK counts a frame when it is committed to the buffer. RX_OK also
counts a TT copy that the redundancy filter then drops as a duplicate,
stale or late. TX_OK counts when egress hands its last beat to the port,
before a network port has sent it. TX_LATE counts when a late frame
starts, and TX_ABORT when egress cuts or drops a frame. A TT original
outside its receive window and an RC frame that does not conform are
dropped by the lookup, so they count under their flow (FLOW_WINDOW,
FLOW_POLICED) and under no port counter.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Index
   * - 0 to 5
     - RX_OK, RX_FCS, RX_SYMBOL, RX_RUNT, RX_GIANT, RX_ABORT
     - port 0 to 10
   * - 6
     - RX_NOCELL
     - class 0 to 3
   * - 7
     - RX_DISABLED
     - port 0 to 10
   * - 8 to 14
     - FLOW_MAXLEN, FLOW_ACCEPT, FLOW_DUP, FLOW_STALE, FLOW_WINDOW,
       FLOW_POLICED, FLOW_OVERDUE
     - flow 0 to 1,023
   * - 15
     - QUEUE_FULL
     - queue 0 to 43
   * - 16
     - TT_MISS
     - port 0 to 10
   * - 17 to 19
     - TX_OK, TX_LATE, TX_ABORT
     - port 0 to 10
   * - 20
     - LOOKUP_MISS
     - port 0 to 10
   * - 21
     - FLOW_LATE
     - flow 0 to 1,023
   * - 22
     - RX_DROP
     - port 0 to 10
   * - 23
     - SYNC_REJECT
     - reject reason 0 to 11, and 12 for lost log entries (LOG_LOST)
   * - 24
     - SYNC_STATE
     - state entered 1 to 6
   * - 25
     - SYNC_CLIQUE
     - 0 synchronous, 1 asynchronous
   * - 26
     - SYNC_WINDOW
     - sender slot 0 to 16
   * - 27
     - SYNC_ACCEPT
     - sender slot 0 to 16

A counter number outside these ranges ends a READ or WRITE with ERROR
and changes no counter.

Error log
~~~~~~~~~

The log holds 32 entries of cluster time, code, port and flow. Codes are
1 WINDOW, 2 POLICED, 3 TT_MISS, 4 LATE_LAUNCH, 5 OVERDUE, 6 FLOW_LATE, 7
HASH_FULL, 8 PCF_REJECT, 9 SYNC_WINDOW, 10 SYNC_CLIQUE and 11
CORR_REFUSED. For the synchronization codes the FLOW field holds the
reject reason in bits 3:0 and the sender slot in bits 8:4 (PCF_REJECT,
31 for a sender that has no slot), the sender slot (SYNC_WINDOW) or the
clique kind (SYNC_CLIQUE). The port field holds the ingress port for
PCF_REJECT and is 0 for SYNC_WINDOW and SYNC_CLIQUE. An entry that finds the log full is dropped, counted in
ELOG_OVERFLOW and sets IRQ_STATUS.ELOG_OVF. Every entry written sets
IRQ_STATUS.ELOG.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 36 34 30

   * - Error
     - Action
     - Counted and logged
   * - FCS error, symbol error, runt, giant, receive FIFO overflow
     - frame dropped
     - RX_FCS, RX_SYMBOL, RX_RUNT, RX_GIANT, RX_ABORT by port
   * - frame dropped whole by the receive MAC (start of frame while its
       FIFO is full or flushing, before the port time copy has its first
       sample, or an XGMII start that the rules under XGMII ports 8 and 9
       drop)
     - dropped at its start
     - RX_DROP by port
   * - frame whose start lies before the oldest arrival cycle that the
       switch tells (see Time)
     - dropped whole
     - RX_DROP by port
   * - frame on a disabled port
     - dropped at its start
     - RX_DISABLED by port
   * - frame while ``sys_ready`` is low
     - dropped at its start
     - not counted
   * - no cell for the frame's class (quota or reserve)
     - frame truncated and freed
     - RX_NOCELL by class
   * - length above the flow's maximum
     - dropped
     - FLOW_MAXLEN by flow
   * - lookup miss
     - flooded
     - LOOKUP_MISS by port
   * - TT original outside its receive window
     - dropped
     - FLOW_WINDOW by flow, logged WINDOW
   * - RC frame that does not conform
     - dropped
     - FLOW_POLICED by flow, logged POLICED
   * - duplicate, stale copy
     - dropped
     - FLOW_DUP, FLOW_STALE by flow
   * - late copy
     - dropped, window unchanged
     - FLOW_LATE by flow, logged FLOW_LATE
   * - queue full (cell limit or pool)
     - that copy not made
     - QUEUE_FULL by queue
   * - held frame with ports pending when its slot is given up
     - references returned
     - FLOW_OVERDUE by flow, logged OVERDUE
   * - dispatch without a matching frame
     - nothing sent
     - TT_MISS by port, logged TT_MISS
   * - launch more than half a port cycle late
     - sent at once
     - TX_LATE by port, logged LATE_LAUNCH
   * - frame cut by a FIFO reset or a dry FIFO
     - ended with an error on the wire
     - TX_ABORT by port
   * - hash insert with no free place
     - nothing written, FULL
     - logged HASH_FULL
   * - counter event lost
     - not counted
     - CNT_LOST, IRQ_STATUS.CNT_LOST
   * - PCF rejected by the synchronization unit's filter, or its relay
       copy lost
     - dropped
     - SYNC_REJECT by reason, logged PCF_REJECT
   * - integration frame out of schedule
     - not used for the median
     - SYNC_WINDOW by sender, logged SYNC_WINDOW
   * - clique detected
     - the unit returns to listening
     - SYNC_CLIQUE by kind, logged SYNC_CLIQUE
   * - offset step refused (too large while TT is enabled, or too soon)
     - nothing changes
     - logged CORR_REFUSED, IRQ_STATUS.CORR_REFUSED

Resets
------

No port accepts a transfer while the logic behind it is in reset.

.. list-table::
   :header-rows: 1
   :widths: 16 36 22 26

   * - Reset alone
     - Lost
     - Counted
     - Traffic resumes
   * - core (``rst_n``)
     - every stored frame, queue, table and counter; the frame being
       received on each port; the frame on the wire of each transmit port
       is cut with an error
     - TX_ABORT for each frame cut on the wire, once the counter clear
       has ended
     - host registers from the first cycle after reset; table commands
       and frames once SYS_STATUS.READY is set (the table sweeps take
       4,096 cycles)
   * - port receive
     - the frame being received; the core drops the frame it had begun.
       Number the rising edges of the receive clock from the first one
       after the reset input rises (edge 1). The MAC samples the pins
       from edge 3 and receives a frame whose delimiter it samples at
       edge 23 or later. Every other frame that starts at edge 1 or later
       is dropped whole: on GMII the MAC sees its delimiter, and on XGMII
       a frame that starts at edge 1 or 2 is recognised by its words of
       eight data bytes or its terminate word. When the release falls in
       the synchronizer's setup and hold window of edge 1, both edges may
       move on by one, so a frame whose delimiter is sampled at edge 23 is
       either received or dropped and counted, and never lost without a
       count. A frame that started before edge 1 is lost, and counted if
       the MAC samples any of its bytes (GMII), or one of its words of
       eight data bytes or its terminate word (XGMII), from edge 3 on.
     - RX_ABORT for a frame the core had begun; RX_DROP once for every
       frame dropped whole after the release
     - with the first frame whose delimiter is sampled at edge 23 (at most
       184 ns after the release at 1G, 147 ns at 10G), or edge 24 when the
       release meets edge 1
   * - port transmit
     - the frame on the wire ends with the interface's error code (GMII
       ``tx_er``, XGMII error control character), and the beats in the
       transmit FIFO are lost; TT launch requests for the port are
       dropped; queued frames are held
     - TX_ABORT for a frame egress had picked and for each dropped launch
       request
     - with the next queued frame once the FIFO runs again

A reset of one domain never changes the other domain's half of a FIFO at
an arbitrary point: the reset crosses through a synchronizer and both
halves isolate, clear and restart in steps.

When requests meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Requests
     - Outcome
   * - table write and a lookup of the same hash or flow entry
     - ordered by the lookup engine's slots: a lookup taken in or after the
       cycle of ``table_done`` sees the new entry, one taken eight or more
       cycles before sees the old one, and none is taken in between
   * - bank switch and pending dispatches
     - events of cluster cycles before the switch are issued from the old
       bank even after the boundary, pending launches stay latched and
       queued launch requests are sent; no entry of the new bank is issued
       before the boundary. A frame keeps the bank that was active when it
       arrived
   * - two copies of one flow committing in the same cycle
     - taken one after the other in arbitration order (PCF and TT first,
       then round robin among ports); the first is judged against the
       stored window and the second against the window the first left, so
       an original and its clone give one accept and one duplicate
   * - a commit and an event of the same flow in the same cycle
     - an event waiting 4 cycles goes first, otherwise the commit; a copy
       that commits before its period's dispatch starts is sent by it
   * - release and dispatch of the same frame and port
     - in the order issued: the release sends and marks the port served,
       the dispatch then sends nothing and counts no miss
   * - a host write of the flow state word and a commit of the flow
     - in the order they start in the commit stage
   * - counter read and an increment
     - the read returns the count with every event that entered the
       counter's bank before it and none after; a write replaces the count
       and only later events add to it
   * - AXI4-Lite access in the first cycle after reset
     - taken and answered normally; a table command (GO) answers SLVERR
       until SYS_STATUS.READY is set
   * - admission and a pop of the same queue in one cycle
     - the pop's cells are counted after the admission
   * - offset step and timed actions
     - each timed action happens once; details in the timing unit page
   * - error log write and ELOG_POP
     - the pop removes the old head, the new entry is kept
   * - a status bit set and cleared (W1C) in the same cycle
     - stays set
   * - offset steps from TB_CORR and from the synchronization unit before
       one correction point
     - added and applied together; each request is checked against the
       limits with the steps already waiting
   * - an offset step and a compressed or relayed PCF stored in the buffer
     - the PCF's transparent clock counts in local time, which is never
       stepped, so its residence is exact
   * - a bank switch and a compressed PCF
     - independent: PCFs use no schedule entry
   * - two PCFs of one sender before the first's permanence point
     - the second is rejected as DUPLICATE
   * - a PCF becomes permanent and the compression point in one cycle
     - the PCF is taken first when its permanence point is at or before
       the compression point

Synchronization unit
--------------------

The switch takes part in the two-step synchronization scheme of the
reference "Reliable Synchronization for Multi-Hop Networks and its
Realization in FPGA" (sections "Two-Step Clock Synchronization Service",
"Single-Hop Synchronization Flow", "Multi-Hop Synchronization Flow" and
"Four-Step Startup/Restart Service"). Synchronization masters are end
systems with clocks of their own. They send integration frames at the
start of every integration cycle. A switch configured as compression
master (SYNC_CTRL.CM) holds each frame until its permanence point,
takes the fault-tolerant median of the permanence points that fall in its
acceptance window, corrects its own clock by it and sends one compressed
frame to every port facing a master. A switch that is not the compression
master relays the masters' frames towards it, relays the compressed frame
back, and corrects its own clock from the compressed frame. Coldstart and
coldstart acknowledge frames are relayed by every switch to every other
synchronization port.

The unit is enabled by SYNC_CTRL.EN. While it is disabled, a PCF is a
frame like any other: it goes to the mask of its hash entry (see "Class
and masks") with the transparent clock updated, and nothing reaches the
unit. While it is enabled, a PCF received on a network port never goes
to its hash entry's mask. It reaches the unit when its commit is good
(FCS correct, length within limits, cells stored), and the unit alone
decides what is relayed. A PCF copy to the host (HOST_CTRL.PCF_TO_HOST)
is made in both cases. A PCF that the host sends directed (``s_axis_tuser``
bit 11) goes to its mask without passing the unit, and its transparent
clock gains the residence like that of every PCF, so the host can send a diagnostic
PCF to any port. The unit never sees PCFs from the host.

Every time below is in ns. D is the maximum transmission delay
(SYNC_MAX_DELAY), AW the acceptance window (SYNC_ACCEPT), CD the
compression delay (SYNC_COMP_DELAY) and L the integration cycle
(ICYCLE_LEN). AW/2 means ``AW >> 1`` in whole ns. The configuration must
keep ``D + 3*AW/2 + CD`` below ``L/4`` on a compression master and ``2*D +
3*AW/2 + CD`` below ``L/4`` on a switch that is not one, so that every
correction is requested in the first quarter of its cycle.

D must cover the worst wait of a PCF on each hop: the wire time of the
longest frame that can be in transmission when it is ready (12,336 ns for
a 1,522-byte frame at 1G in shuffling mode, or the TT frames that a
schedule places in the dispatch window), the PCFs queued ahead of it (672
ns each at 1G), the wait behind a host frame at the host ingress (up to
226 core cycles, 628 ns, see "Reset and configuration changes") and the
switch latency. A relay also starts only while the relay lead (712 ns, see
"Relay") is left before the permanence point, so at each switch D less the
transparent clock that a PCF brings must exceed the lead plus the time to
receive and capture the PCF (about 640 ns at 1G), or its relay is lost as
RELAY_LATE. Schedules keep TT launches on
SYNC_PORTS out of the PCF dispatch window. When synchronization is used,
RSV_PCF must be at least 11 x QLIM(PCF) + 32 cells, so that PCFs held by
ports in transmit reset and by a stalled host never take the last cell of
a compressed frame. The reset values (RSV_PCF 0x40, QLIM(PCF) 0x10) do
not meet this rule, so software that enables the unit raises RSV_PCF.

Filter
~~~~~~

A captured PCF is checked in this order, and the first rule that fails
is its reject reason. A rejected PCF is dropped, counted in SYNC_REJECT
by reason and logged as PCF_REJECT with its port, reason and sender.

.. list-table::
   :header-rows: 1
   :widths: 8 18 74

   * - Reason
     - Name
     - Rejected when
   * - 0
     - LENGTH
     - the stored length is not 60 bytes or the frame is VLAN-tagged
   * - 1
     - TYPE
     - the type is not 1, 2 or 3
   * - 2
     - DOMAIN
     - the domain differs from SYNC_ID.DOMAIN
   * - 3
     - PRIORITY
     - the priority differs from SYNC_ID.PRIORITY
   * - 4
     - SENDER
     - a sender equal to SYNC_ID.CM on a compression master; otherwise a
       sender other than SYNC_ID.CM that is 16 or more or whose bit is
       clear in SYNC_MEMBERS. A sender equal to SYNC_ID.CM (on a switch
       that is not a compression master) is the compression master for
       every type, whatever its number, and uses slot 16
   * - 5
     - PORT
     - the ingress port is clear in SYNC_SENDER_PORTS of the master, or in
       SYNC_CM_PORTS for the compression master
   * - 6
     - MEMBERSHIP
     - from a master, the membership is not exactly the sender's own bit;
       from the compression master, an integration frame's membership is
       zero or has a bit outside SYNC_MEMBERS
   * - 7
     - AGE
     - the transparent clock is negative or above D
   * - 8
     - CYCLE
     - the unit is tentative or stable, the type is integration and the
       frame's integration cycle is outdated: ``(n - c) mod 2^32`` is 1
       to 2^31 for the current cycle n and the frame's cycle c
   * - 9
     - DUPLICATE
     - the sender already has a PCF held for permanence
   * - 10
     - RELAY_LATE
     - (relay copy only) the relay could not start at least the relay
       lead (712 ns) before the frame's permanence point; the frame itself
       is kept
   * - 11
     - RELAY_FULL
     - (relay copy only) the relay queue was full; the frame itself is
       kept
   * - 12
     - LOG_LOST
     - not a reason of a PCF: counts the unit's error-log entries
       (PCF_REJECT, SYNC_WINDOW, SYNC_CLIQUE) that a burst left no room
       for, so every entry is either logged or counted

A PCF that passes is counted in SYNC_ACCEPT by sender slot (masters 0 to
15, slot 16 for the compression master).

Permanence
~~~~~~~~~~

The permanence point of a PCF received at local time R with transparent
clock TC is ``P = R + D - TC`` in local time. The unit holds the PCF in
its sender's slot until local time reaches P, and only then does the state
machine or the compression see it, in the order of their permanence
points (PCFs that become permanent in one core cycle are taken in slot
order, one per cycle). The slot is held until then, so a second PCF of the
same sender in that time is a duplicate. A core reset empties every slot.
PCFs that become permanent while the unit takes a time line (see "Clock
correction") are looked at after the load, on the new line (in listening
when the load is refused), and none is dropped. The only exception is a
PCF released in the few core cycles before a load or the close of a
cycle whose sender has meanwhile had a second PCF accepted: it is
dropped and counted as DUPLICATE.

Relay
~~~~~

A PCF that passes the filter is relayed to every port of SYNC_PORTS other
than its ingress port when it is a coldstart or coldstart acknowledge
frame, or when this switch is not the compression master and it is an
integration frame. The relay copy is a new frame built by the unit from
the PCF's fields and sent through the buffer with the PCF reserves. It
carries the same integration cycle, membership, priority, domain, type and
sender, the destination address SYNC_DMAC, the source address SWITCH_MAC,
and a transparent clock of the received value plus the residence time from
the receive pins to the transmit pins, so a relayed PCF records its stay
exactly at port resolution. Relay copies wait in a queue of 32 in arrival
order. A relay copy starts only while local time is at least the relay
lead of 712 ns (256 core cycles) before the frame's permanence point. One
that has not started by then is dropped (RELAY_LATE), and one that finds
the queue full is dropped (RELAY_FULL). The lead covers the longest wait of
a started relay behind a host frame (see "Reset and configuration
changes"), so every relay that starts is handed to the buffer before the
permanence point. Each counts once per frame, whatever the number of ports of
the relay. A relay copy that waits in egress
past the permanence point is still sent, but its transparent clock then
exceeds D and every receiver rejects it (AGE), so no PCF takes effect
outside its dispatch window.

Compression and the median
~~~~~~~~~~~~~~~~~~~~~~~~~~

In integration cycle n, the scheduled receive point of the masters'
integration frames is ``S = n*L + D`` in cluster time, and the acceptance
window is ``S - AW/2`` to ``S + AW/2``, both ends included. An integration
frame from a master whose permanence point P (in cluster time, at its full
resolution) lies in the window and whose integration cycle is n is in
schedule, and its deviation is ``P - S``, truncated to 2^-8 ns. Any other integration frame that becomes permanent while the
unit is tentative or stable is out of schedule, is counted in SYNC_WINDOW
by sender and logged as SYNC_WINDOW, and never moves the median. A sender
that is in schedule counts only as in schedule in that cycle, even when a
second frame of it is out of schedule.

At the compression point ``S + AW/2`` the compression master takes the
fault-tolerant median. The median is taken 24 core cycles after the
compression point, once every PCF whose permanence point is at or before
it has been released (one per cycle, 17 slots at most); membership and
deviation come from P, never from the release cycle. It takes the
fault-tolerant median of the k deviations in schedule, sorted as
``v[0] <= ... <= v[k-1]``. It drops ``f`` values at each end and averages
the two middle extremes:

.. list-table::
   :header-rows: 1

   * - k
     - f
     - median
   * - 1, 2
     - 0
     - ``(v[0] + v[k-1]) / 2``
   * - 3, 4
     - 1
     - ``(v[1] + v[k-2]) / 2``
   * - 5 to 16
     - 2
     - ``(v[2] + v[k-3]) / 2``

The division by two is an arithmetic shift of the sum and rounds towards
minus infinity at 2^-8 ns, the resolution of deviations. With k = 0
nothing is compressed or sent. Otherwise the switch sends the compressed
frame at its dispatch point ``S + AW/2 + CD + m`` in cluster time, where
m is the median. It is an integration frame of cycle n with sender
SYNC_ID.OWN, the union of the memberships in schedule (plus the switch's
own bit when SYNC_ID.OWN is below 16), SYNC_ID's domain and priority, and a
transparent clock that counts from the dispatch point to the frame's
start on each transmit port. It goes to every port of SYNC_PORTS.

In the cycle c in which a compression master integrates (see "States"),
the senders of the candidate it integrates on are the senders in schedule,
and only they: the compressed frame of cycle c carries exactly their
membership bits (plus the own bit), and SYNC_SEEN shows them. A frame of
cycle c whose permanence point lies more than AW after the candidate's
first one is not among them, even when it lies within AW/2 of the median.
The candidate is decided at its close, which the switch takes 24 core
cycles after the end of its window, or later in the first core cycle in
which no PCF is on its way from the slots to the decision. A frame of
cycle c that becomes permanent between the window's end and the close is
looked at while the switch still listens, so it is neither a member nor
counted. One that becomes permanent after the close is judged on the time
line of cycle c + 1 once the load is in, so it is out of schedule there.

A switch that is not the compression master takes, instead of a median,
the deviation of the compressed frame from SYNC_ID.CM: its scheduled
receive point is ``n*L + 2*D + AW/2 + CD``, its window AW wide around
that. It only relays the masters' frames and never judges, counts or logs
them. For its clique checks, ``in`` is the number of membership bits of
the compressed frame in schedule, and ``out`` is 1 when the compression
master's frame is out of schedule (counted SYNC_WINDOW in slot 16) and 0
otherwise. Its checks run at the end of that window. A switch that is
not a compression master must not set CS_EN.

Clock correction
~~~~~~~~~~~~~~~~

With SYNC_CTRL.CORR_EN set, the unit steps the cluster offset by minus the
median (compression master) or minus the deviation of the compressed
frame (other switches) in every tentative or stable cycle in which it has
one. The request is made at the compression point, which lies in the first
quarter of the cycle, and the time base applies it at the correction point
of the same cycle, half an integration cycle after its start.
SYNC_LAST_CORR shows the last step requested.

With SYNC_CTRL.RATE_EN also set, each such step that the time base takes
also moves the rate (integration steps and refused steps never do): the
rate adjustment becomes ``A + ((-m * 2^24) >>> SYNC_RATE.SHIFT)`` in units
of 2^-32 ns per core cycle, where ``-m`` is the step in units of 2^-8 ns,
clipped to plus or minus ``TB_RATE >> 12`` (about 244 ppm). The time base
runs at TB_RATE plus the adjustment. SYNC_RATE_ADJ shows it. A shift near
``log2(L / 2.78) + 1`` gives a loop gain of about one half. A restart or
disable clears the adjustment.

Taking a time line (integrating, or following a coldstart or
acknowledge) loads the time base at once, whatever the phase of the
switch's own cycle: a new offset such that the permanence point of the
frame (or the median of the frames, for the compression master) lands at
its scheduled receive point, together with the frame's integration cycle
number c and that cycle's start ``c*L``. The unit then runs no
compression, clique check, timer or frame of its own until it sees the
time base in cycle c. A load is refused like a step while TT is enabled,
and a refused load returns the unit to listening. Loads need CORR_EN like
steps: with CORR_EN clear the unit takes each time line in its own terms,
where the frames put it, and runs its states, checks and frames on it,
but it never steps or loads the time base, so cluster time is never moved
and SYNC_LAST_CORR keeps its value. The first close after a coldstart, an
acknowledge or a compressed frame has given the time line, with CORR_EN
set or clear, runs no clique check and counts no good or bad cycle,
because its window may have been entered part way. The same holds for
the close of the cycle in which the switch sends its own acknowledge.
Such a close updates SYNC_SEEN, and the compression master takes its
median and sends its compressed frame as usual. A
compression master's integration on a candidate skips nothing. The cycle start
``c*L`` must stay below 2^48 ns (78 hours at L = 1 ms); masters number
their cycles from 0 at each coldstart.

States
~~~~~~

The state machine runs one of the states below. Coldstart sent, waiting
for acknowledge and acknowledged are used only when SYNC_CTRL.CS_EN lets
the switch start the network itself, as a master would. Timers count
integration cycles of the switch's own cluster time.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - State
     - What the switch does
   * - listening
     - Relays coldstart and acknowledge frames. The first permanent
       integration frame opens a candidate time line, and the frames of
       the same integration cycle number whose permanence points lie no
       more than AW after the first join it (also one released later
       with a point a little before the first one's). At the end of that window (AW after
       the first permanence point), with SYNC_THRESH.INT_MIN senders or
       more, the compression master integrates on the median of all of
       them and becomes stable; otherwise the candidate is dropped and the
       next frame opens a new one. A switch that is not the compression
       master integrates on one compressed frame with that many
       membership bits. Otherwise a permanent acknowledge frame makes
       it tentative on the acknowledge's time line. With CS_EN, a
       permanent coldstart frame makes it acknowledged, and after
       SYNC_TIMERS.LISTEN cycles without one it sends a coldstart frame
       of its own and goes to coldstart sent.
   * - coldstart sent
     - Sent its coldstart frame in this cycle. Goes to waiting for
       acknowledge at the next cycle start. A coldstart from another
       sender makes it acknowledged; integration frames as in listening.
   * - waiting for acknowledge
     - An acknowledge on its own time line makes it tentative. A
       coldstart from another sender makes it acknowledged. At the end of
       the cycle without either it returns to listening.
   * - acknowledged
     - Has taken the time line of the coldstart it acknowledges, drops
       further coldstart frames, sends an acknowledge frame at the next
       cycle start and becomes tentative.
   * - tentative
     - Compresses (compression master) or follows the compressed frame.
       A newer coldstart (CS_EN) makes it acknowledged, and an acknowledge
       on another time line moves it to that time line. At each
       compression point it runs the clique checks, becomes stable after
       SYNC_TIMERS.STABLE good cycles in a row (at least SYNC_MIN members
       in schedule), and returns to listening after SYNC_TIMERS.TENTATIVE
       bad cycles (fewer than SYNC_MIN members in schedule), as the
       protocol model counts them.
   * - stable
     - Compresses or follows. Drops coldstart and acknowledge frames after
       relaying them. Runs the clique checks.

An acknowledge frame is "on a time line" when its permanence point lies
within AW/2 of that time line's scheduled receive point for the frame's
integration cycle. The clique checks at each compression point use the
senders in schedule (``in``) and the senders seen only out of schedule
(``out``) in the cycle. With ``out > in`` the switch has found an
asynchronous clique, and with ``in < SYNC_MIN`` while stable a synchronous
clique. Either is counted in SYNC_CLIQUE and logged as SYNC_CLIQUE, and
the switch returns to listening. When both hold, only the asynchronous
clique is counted and logged. A write of SYNC_CTRL.RESTART returns it to
listening too. While EN is clear a write of RESTART does nothing, and a
write that sets EN and RESTART together only enables the unit. Every
change of state is counted in SYNC_STATE by the state entered and sets
IRQ_STATUS.SYNC_STATE.

What the switch sends:

.. list-table::
   :header-rows: 1

   * - State
     - Frames sent by the switch itself
   * - listening, coldstart sent, waiting for acknowledge
     - relays; a coldstart frame (type 1, cycle 0, membership as for a
       compressed frame) when the listen time ends, with CS_EN
   * - acknowledged
     - relays; one acknowledge frame (type 2) at the next cycle start
   * - tentative, stable
     - relays; the compressed frame of each cycle (compression master)

The frames of the switch itself leave through the buffer like relayed
ones, with the transparent clock counted from the moment the unit decides
to send them. They go to every port of SYNC_PORTS.

Dispatch window
~~~~~~~~~~~~~~~

While the unit is tentative or stable, it publishes the PCF dispatch
window of each integration cycle n, ``n*L - AW/2`` to ``n*L + 2*D + AW +
CD`` in cluster time, to egress. On a port of SYNC_PORTS in timely-block
mode no frame other than a PCF or TT frame starts unless it ends before
the window opens. In shuffling mode a PCF waits for the frame in
transmission, and the transparent clock records the wait.

Reset and configuration changes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A core reset returns the unit to disabled with every slot, the relay
queue, the median and the rate adjustment cleared. A PCF being relayed
when the core reset comes is lost with the rest of the buffer. Clearing
SYNC_CTRL.EN has the same effect on the unit's state, and setting it
starts listening. A frame that the unit has begun to hand to the buffer
is always finished, but after EN is cleared or RESTART is written no
frame is sent whose dispatch point has not come, and a step already
armed in the time base is still applied. The timing parameters and
SYNC_PORTS may change only while EN is clear.

The unit's frames share the host ingress with the host's own frames. A
frame of the unit is taken at the next frame boundary ahead of any host
frame. The host should present each frame without gaps, because a host
frame in progress is cut, dropped and counted RX_ABORT on port 10 when it
stops in mid-frame for more than 64 core cycles while a frame of the unit
waits, or when a frame of the unit has waited 224 core cycles for it,
whatever the host does. The rest of a cut host frame is still taken from
the host, up to its last beat, and discarded, so it makes no frame. The
unit frame's first beat goes in within 2 core cycles of a cut while the
ingress has room. A host frame of up to
1,532 bytes sent without gaps is therefore never cut while the ingress
takes a beat every cycle.
The worst delay that host traffic adds to a frame of the unit is 226 core
cycles (628 ns): the wait, the cycle of the cut and that of its own first
beat, plus any cycles in which the buffer grants the host ingress no
write. The relay lead (see "Relay") is budgeted on it.

Synchronization protocol
------------------------

The switch is a compression master in the two-step scheme of the
reference "Reliable Synchronization for Multi-Hop Networks and its
Realization in FPGA" (sections "Two-Step Clock Synchronization Service",
"Four-Step Startup/Restart Service" and "Multi-Hop Synchronization
Flow"). Masters send integration frames, the switch holds each for its
permanence time and compresses those in its acceptance window into one
frame with the union of the membership bits and the fault-tolerant median
of the permanence points, and sends it to every master. An intermediate
switch also forwards PCFs and adds its residence time.

Coldstart takes four steps: masters send coldstart frames, the switches
relay them to every other port, each master that receives one answers
with a coldstart acknowledge, and the switches relay every acknowledge.
Masters and switch then run tentatively and become stable after good
integration cycles. A node detects a synchronous clique when fewer than
the configured members are in schedule, and an asynchronous clique when
more senders are seen only out of schedule than in schedule, and it then
restarts and integrates or coldstarts again.

The protocol model fixed what each state of a master does with every
frame type, as the table below gives it. The switch follows its own
"States" table above (for example, a listening switch becomes tentative
on an acknowledge, where a listening master drops it). A
state never ignores a frame silently by omission, and the model treats a
frame that a state has no rule for as an error.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - State
     - Coldstart
     - Acknowledge
     - Integration
     - Nothing
   * - listening
     - acknowledge it
     - drop
     - integrate when one time line alone has enough members
     - coldstart after the listen time
   * - coldstart sent
     - acknowledge the other one
     - drop
     - as listening
     - wait for acknowledges
   * - waiting for acknowledge
     - acknowledge the other one
     - tentative on its own time line
     - as listening
     - listen again
   * - acknowledged
     - drop, tentative next cycle
     - drop
     - drop
     - tentative next cycle
   * - tentative
     - follow the newer coldstart
     - switch: follow when on another time line; master: drop
     - clique checks, stable after good cycles, restart after the
       tentative time
     - as integration with no members
   * - stable
     - drop
     - drop
     - clique checks
     - restart

Decisions made with the model:

* A listening node drops an acknowledge, because it answers someone
  else's coldstart.
* An acknowledged node keeps the coldstart it acknowledged.
* A tentative node follows a newer coldstart. Without this rule, restarts
  that fall in different integration cycles stay staggered for ever and
  the system never synchronizes.
* When both time lines of one cycle are seen, a sender seen on both counts
  for the receiver's own time line and never as out of schedule.
* The switch must never relay a PCF outside its dispatch window. The
  model shows that a switch that shifts frames in time can keep one
  master stable in a clique of its own for ever.
* A coldstart and an acknowledge that become permanent in our switch in
  one cycle end in acknowledged on the coldstart's time line in either
  order, because the acknowledge first makes it tentative and the newer
  coldstart then makes it acknowledged.
* In waiting for acknowledge, integration frames are handled as in
  listening, as they are in coldstart sent.
* When both time lines of a cycle lie within one permanence time, the
  duplicate rule keeps only the first copy of a sender. The rule that a
  sender seen on both counts for the receiver's own time line applies
  when they lie further apart.

Protocol models
---------------

Two Murphi models in ``model/`` are checked with rumur by ``make model``
(outside CI). The last run gave:

.. list-table::
   :header-rows: 1

   * - Model
     - Result
     - States
     - Time
   * - ``sync.m``
     - no error found
     - 31,937
     - 24 to 186 s
   * - ``commit.m``
     - no error found
     - 5,828,799
     - 172 to 200 s

``sync.m`` has four masters, our switch and a faulty switch. One step is
one integration cycle. The faulty switch may stay silent or relay every
frame to any subset of the masters. Coldstart frames open one of two time
lines. With ``SW_CS_EN`` (set in the checked model) our switch runs the
states coldstart sent, waiting for acknowledge and acknowledged as in the
state table, and sends its own coldstart and acknowledge frames to every
master. Every receiver takes one PCF per sender per permanence time. In
each cycle the model may place the two time lines within one permanence
time, and then a master takes only the copy on the earlier time line.
Our switch relays coldstart and acknowledge frames only before their
permanence point, so always on the time line they came on.

The model checks that a stable system never restarts, that a clique of
correct nodes is resolved within three integration cycles (a bound of two
fails), and that every state can reach stable synchronization of all
correct nodes. It leaves out real clock values, the median, the order of
frames inside one cycle, the time a step takes to reach the time base,
more than two time lines, a faulty switch that drops single frames, a
faulty master, and a line of two switches (a relay switch between masters
and the compression master). Its constants give variants that are not
part of ``make model``:

.. list-table::
   :header-rows: 1

   * - Constant changed
     - Result
     - States
     - Time
   * - ``SW_CS_EN`` = 0
     - no error found
     - 28,676
     - 18 s
   * - ``TIMING_FAULTS`` = 1 (the faulty switch shifts frames by one phase)
     - the clique bound fails
     - 13,443 when stopped
     - 8 s
   * - ``LATE_RELAY`` = 1 (our switch may relay after the permanence point)
     - no error found
     - 35,831
     - 493 s

Late coldstart and acknowledge relays of a correct compression master
therefore break none of the model's properties. The rule that the switch
never relays a PCF after its permanence point rests on the timing-fault
trace, where integration frames moved to another time line keep a master
in a clique of its own, and on relay switches, which the model leaves
out.

``commit.m`` has one TT flow with a period of one integration cycle and a
dispatch lag of one period, 3-bit sequence numbers with a window of 2,
2-bit source periods, two end-system ports (one with hold, one without)
and a race queue of one entry that other traffic can fill. Originals
arrive in their own cycle, clones up to two cycles late, and either copy
can be lost. The commit stage has three stages with one operation started
per clock. The model checks that every sequence number leaves each port at
most once and in order, that every reference is held by a slot port or a
queue entry, that no slot outlives its period by more than two cycles, and
that the stage always drains. It keeps every number relative to the
current integration cycle, so every comparison crosses the wrap. It
leaves out more than one flow, switch-facing race ports, the host copy,
lag 0, periods longer than one cycle, table writes and the pool reserves.
The two forwarding paths of the decide stage are modelled as giving it
the latest word, so a missing forwarding path is not caught here and is
left to the commit stage's unit tests. A TT frame leaves its port in the
cycle its event is decided, so the wait between a dispatch and its launch,
which the 255-cycle launch guard covers, is not modelled either.

The commit model found that a sweep step decided after an integration
cycle pulse frees the slot of a dispatch of the previous period that is
still behind it in the stage. Every event of a period must therefore
start in the commit stage before the pulse that ends the period. The
schedule lead and the event priority give this, and the integration
cycle must be longer than two sweep passes. The model also assumes that
a race copy leaves its port before the flow's next dispatch there. With
the end-system ordering rule removed, or with the due period taken from
the arrival instead of the source period, the model reports a
counterexample. The cases are listed in the test plan.
