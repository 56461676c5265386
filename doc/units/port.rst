Port blocks
===========

Each network port is one ``als_port_1g`` (ports 0 to 7) or
``als_port_10g`` (ports 8 and 9). A port block holds a receive MAC and a
transmit MAC, each in its own port clock domain with its own copy of the
time base, and two asynchronous FIFOs that carry 64-bit beats between the
MACs and the core. The pins are listed in the unit interfaces page, and
the beat and header formats are those of ``rtl/include/als_frame.vh``.
The port's own constants are in ``rtl/include/als_port.vh``.

Both blocks are built the same way. ``als_port_core`` holds everything
that crosses a clock domain (reset synchronizers, the two port time
copies, the FIFOs, the event pulse synchronizers and the count of frames
started), and the block adds
only its two MACs and pins. Every domain's reset passes through its own
reset synchronizer there, so the block can take raw resets.

FIFOs
-----

.. list-table::
   :header-rows: 1

   * - FIFO
     - direction
     - depth (beats)
     - width
   * - receive, 1G
     - port to core (``rx_queue_*``)
     - 8
     - ``RXB_W`` (72)
   * - receive, 10G
     - port to core (``rx_queue_*``)
     - 16
     - ``RXB_W`` (72)
   * - transmit, 1G
     - core to port (``tx_queue_*``)
     - 16
     - ``TXB_W`` (69)
   * - transmit, 10G
     - core to port (``tx_queue_*``)
     - 32
     - ``TXB_W`` (69)

Both are gray-pointer FIFOs with a first-word-fall-through read register.
A beat written by the port side is visible to the core 3 to 4 core cycles
later, and a beat written by the core is visible to the MAC 3 to 4 port
cycles later. In every beat, data byte ``k`` is frame byte ``8i + k``, and
``NB`` holds the number of valid bytes modulo 8 (0 means eight). Only the
end beat of a frame may be partly filled.

The transmit MAC must know whether a frame's end beat is already in the
FIFO before it starts a short frame. The read side therefore copies the
end mark of every entry into the port clock on each edge and counts a
copy once the synchronized write pointer covers its entry. That pointer
leaves its synchronizer at least one port cycle after the write, so the
copy has settled by then, and the start decision reads no flop of the
core domain.

A 1G port moves a beat every 64 ns, ten times slower than a 10G port, so
its FIFOs have half the entries and still ride out a core stall five
times as long as the 10G FIFOs do (512 ns against 102 ns on receive).
The 1G transmit FIFO still holds the eight data beats that a frame needs
before it starts, plus the header and the read register.

Receive
-------

The receive MAC finds the preamble and delimiter, checks the FCS over the
whole frame and strips it, and writes one header beat followed by the
data beats. The header beat carries the start-of-frame local time. The
end beat carries the error code (``RXERR_*``) and the frame ends there.

Start of frame is the first preamble byte at the pins, as a local time
taken from the port's receive copy at full port resolution:

* GMII: the rising edge at which the delimiter is sampled, minus 7 byte
  times and one port cycle (64 ns), so a shortened preamble does not
  move the stamp and the stamp names the edge at which the PHY drove the
  first byte.
* XGMII: the rising edge at which the start character is sampled, minus
  one port cycle, plus 0.8 ns for every lane before it (3.2 ns for a start
  in lane 4).

Both ends of the transparent clock are therefore driving edges: the
transmit MAC's edge on one side and the sending PHY's edge on the other,
so the clock counts the whole residence and only the wire between two
pins is left out.

The MAC does not touch the transparent-clock field. ``als_ingress``
subtracts the header's stamp.

Error codes
~~~~~~~~~~~

Frame length counts from the first destination byte to the end of the
FCS. Only the first matching row applies.

.. list-table::
   :header-rows: 1

   * - condition
     - code
     - end beat
   * - more than 1,536 bytes
     - ``RXERR_GIANT``
     - written as soon as byte 1,537 arrives; the rest of the frame is dropped
   * - ``rx_er`` with ``rx_dv`` (GMII), or a control character other than
       terminate inside the frame, a start included (XGMII)
     - ``RXERR_SYMBOL``
     - at the end of the frame; an XGMII frame ends at that character
   * - fewer than 64 bytes
     - ``RXERR_RUNT``
     - at the end of the frame
   * - FCS mismatch
     - ``RXERR_FCS``
     - at the end of the frame
   * - the receive FIFO is full when a header or data beat is due
     - ``RXERR_ABORT``
     - written as soon as there is room; the rest of the frame is dropped

The end beat never needs the FIFO at once, because the packer holds it
until there is room. A frame whose header and data beats all fit therefore
ends with its own code even when the FIFO is full as it ends.

A frame whose delimiter arrives while the FIFO is full or flushing,
within the start delay after a receive reset (see Resets), or before the
receive time copy has taken its first sample, is dropped whole and never
reaches the core. An XGMII start must be in lane 0 or lane 4.

On XGMII the delimiter of a frame can arrive in a cycle in which the
packer has an end beat to write. That happens for a start in lane 4 of
the word that ended the frame before or in lane 0 of the next word (the
end beat of the frame before), for a lane-0 start inside a frame (the end
beat of the frame it cuts, written at once), and after a giant or abort
beat that the packer held back a cycle. The FIFO takes one beat a cycle,
so the packer writes the end beat and then, in the next cycle, the new
frame's header with the stamp it kept. That cycle has no data beat of its
own, because the new frame holds at most 12 bytes by then and a data beat
goes out only at 13. Such a frame is dropped whole and counted if the FIFO
has no room in either cycle. A start whose delimiter arrives in the late
header's own cycle is dropped and counted as well, which can happen only
when the frame with the late header holds four bytes or fewer after its
delimiter. A lane-4 frame that ends in its delimiter word takes the same
path and is received as a runt. The 1G packer takes no late start, so a
GMII delimiter in an end beat's cycle is dropped and counted as before.

For example, a 96-byte wire frame that starts in lane 0 fills twelve
data words and has its terminate in lane 0 of the next word. A frame that
starts in lane 0 of the word after that (a gap of 8 bytes) has its
delimiter in the cycle in which the packer writes the end beat of the
first frame. Its header follows a cycle later and its first data beat a
cycle after that.

``make test-port-rx10g`` sends frames back to back with the terminate in
every lane and the next start in lane 0 and in lane 4 at the shortest
legal gap, starts inside frames (cut frames of 8 to 1,604 bytes, in
chains and right after an end), lane-0 starts after an end in lanes 4 to
7, two random streams of 250 frames, short gaps into a full FIFO and
starts right after a broken lane-4 start. It compares every frame, stamp
and drop with a model of the receive rules of the interface page
(``xgmii_rx_outcomes`` in ``port_model.py``). ``make test-port`` adds the
lane-4 cases (``test_rx_lane4_start_in_end_word`` and
``test_rx_lane4_start_in_end_word_fifo_full``).

The MAC also drops a frame that it gives up before the delimiter. On GMII
that is a burst whose preamble holds another byte or ``rx_er``, or that
ends before the delimiter. On XGMII it is a start in lane 0 or 4 whose
delimiter is not in its place, and a word of eight data bytes outside a
frame, which belongs to a frame whose start the MAC did not see (one that
started while the MAC was in reset, for example). The MAC then skips to
the end of that frame. A terminate outside a frame is the end of such a
frame, of which the MAC saw nothing else, and is counted the same way.
In a word that also starts a frame in lane 4, only a terminate in lanes
0 to 3 counts. ``test_rx_broken_starts`` sends three such frames on each
port.

The MAC also skips after a frame that a control character other than
terminate has ended. A skip ends at the next terminate or idle, and also
at a start in lane 0 or lane 4, which begins the next frame. A frame whose
terminate word a PHY has replaced by error characters is therefore
followed by the next frame as usual (``test_rx_error_block_then_start``).

A start in lane 0 or lane 4 inside a frame ends that frame with a symbol
error and begins the next one. A lane-4 start ends the frame in the word
of the start character, and the new frame's delimiter follows in the next
word as after a terminate. A lane-0 start carries its delimiter in the
same word, so the MAC hands the packer the old frame's eof and the new
frame's sof in one cycle with ``push`` low. The packer tells this from a
lane-4 frame that ends in its delimiter word, whose eof and sof come with
``push`` high. When a lane-4 start's delimiter is missing because the
next word starts again in lane 0, and that start also lacks its
delimiter, the MAC gives up both in one cycle and counts two drops.

Every frame dropped whole raises ``rx_drop_pulse`` for one core cycle
(counted RX_DROP). On 10G up to three frames can be dropped in one port
cycle (a start in a late header's cycle, the header refused, and a start
given up), so the packer keeps a count of drops owed and raises its pulse
once a cycle until the count is zero. The pulse crosses through a toggle
that only a reset of both the core and the receive domain clears, so
frames dropped while the core alone is in reset still send their pulses,
which reach the core while it is held in reset.
The FIFO drains at the core clock, so it fills only while the core stops
reading (``rx_queue_ready`` low). A stall of 16 beats at 10G is 100 ns.

Transmit
--------

The core writes a header beat (the transmit header word, ``TXH_*``) and
the frame's data beats, without FCS. The MAC takes the header off the
FIFO and loads the first data word. It starts the frame once eight data
beats are in hand or the frame's end beat is already in the FIFO, the gap
after the previous frame has passed and, for a scheduled frame, the launch
gate has fired. It then sends the preamble, the edited frame and a fresh
FCS. The core must keep the rest of the frame coming at line rate.

A frame stored with fewer than 60 bytes (one from the host, for example)
is padded with zero bytes to 60, and the FCS covers the padded frame. A
14-byte frame, for example, leaves as its 14 bytes, 46 zero bytes and
the FCS of all 60. Bytes of the end beat past ``NB`` are ignored.

On GMII the gap is 12 byte times. On XGMII a frame starts in lane 0 or
lane 4, and the gap after it follows the deficit idle count of the
interface page (XGMII ports 8 and 9), so gaps are 9 to 15 bytes and 12 on
average. A 10G port therefore sends minimum frames back to back at 67.2 ns
a frame, the line rate.

The XGMII MAC works in two stages. The frame stage takes words from the
editor and decides starts, ends and gaps, and the line stage one cycle
later runs the CRC and builds the wire words, so the editor's 64-bit add
and the CRC never share a cycle. The line stage builds every word as if
the frame had started in lane 0. A frame that starts in lane 4 leaves
through a four-byte delay, so each word on the pins holds the upper half
of the word before and the lower half of the current one. The four bytes
that the delay repeats or drops where the start lane changes between two
frames are always idles, because no gap is shorter than 9 bytes.

The frame stage keeps the deficit count. With the last word of a frame it
adds the padded length modulo 4 (the last word's byte count modulo 4) to
the count. The low two bits are the new count, and the carry lengthens the
gap by four bytes. A frame stored with 61 bytes after a count of 0, for
example, is followed by a gap of 11 bytes and leaves a count of 1, and one
of 63 bytes after it gets a gap of 13 and leaves 0. The earliest next
start is then two or three words after the last word, in lane 0 or lane 4.
The editor takes the next header together with the last word of a frame,
so that a frame whose beats are in the FIFO is ready two words after the
last word of the frame before.

A frame that starts at the earliest start keeps the new count. A later
start (the frame was not ready, or its launch time had not come) clears
it, as does a transmit reset. Readiness is decided once a word, so a frame
other than TT that was not ready starts in lane 0 of the first word in
which it is ready.

Edits
~~~~~

.. list-table::
   :header-rows: 1

   * - header bit
     - edit
   * - ``TXH_TAG_SET``
     - CTRL bit 15 of the redundancy tag (byte 14, or 18 with
       ``TXH_VLAN``, bit 7) is set to ``TXH_TAG_KIND``
   * - ``TXH_TC_ADD``
     - the start-of-frame local time is added, modulo 2^64, to the 64-bit
       big-endian transparent-clock field at byte 28 (32 with ``TXH_VLAN``)

The start-of-frame local time on transmit is the time of the rising edge
at which the first preamble byte (the start character on XGMII) is driven,
from the port's transmit copy, plus 3.2 ns for a start in lane 4 as on
receive.

Launch gate
~~~~~~~~~~~

A frame with ``TXH_LAUNCH_EN`` waits at the head until the gate fires.
In each cycle the gate compares the cluster time of the port edge at
which the first preamble byte would be driven (the next edge on GMII, the
one after it on XGMII, because of the line stage), with the launch time
(``TXH_LAUNCH``, cluster ns, low 40 bits, compared modulo 2^40). On GMII
it fires at the first edge no earlier than half a port period before the
launch time, which is the edge nearest to it.

On XGMII the start character can be driven in lane 0 at that edge or in
lane 4, 3.2 ns later, so the possible starts are half a period apart. The
gate takes lane 0 once the edge is no earlier than a quarter period
before the launch time, and otherwise lane 4 once lane 4 is. That is the
start nearest to the launch time. Lane 0 is passed over when the gap ends
in lane 4 of that word.

If the chosen start is already more than half a period after the launch
time, because the launch time had passed when the frame reached the head
or the gap was not over, the frame is sent at once and ``tx_late_pulse``
is raised once. With the copy held within a quarter period, a launch is
within three quarters of a port period of its time on GMII and within
half a period on XGMII.

Cut frames
~~~~~~~~~~

If the transmit FIFO is flushed while a frame is on the wire (a core
reset), runs dry inside a frame, or the transmit domain is reset, the MAC
ends the frame with the interface's error code, drops what is left of
the frame, and raises ``tx_abort_pulse`` once. The error code is one byte
time with ``tx_er`` and ``tx_en`` both high on GMII, and one word of
error characters (0xFE, every ``txc`` bit set) on XGMII, after which the
wire is idle. For a frame that started in lane 4, that word also takes the
place of the four bytes that the delay held back.

For a flush or an underrun the pulse is raised when the FIFO runs again,
so a frame cut by a core reset is reported only after the core reset has
been released. The pulse toggle is cleared only by a reset of both the
core and the transmit domain, so the core reset alone does not lose it.
For a transmit reset, the synchronized reset request reaches the MAC two
port cycles before the MAC's own reset does. The MAC uses those cycles to
put the error code on the wire and raise the pulse at once. The frames
behind the one on the wire are reported as lost at the end of a transmit
reset (next section). A core reset loses them without a report.

Frames lost in a transmit reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A transmit reset also loses every frame whose header beat the core has
pushed and that the MAC has not started: frames whole or partly in the
FIFO, and a frame held at the MAC for its launch time. The port block
counts them on the core side and hands the number to egress, which counts
one TX_ABORT for each.

The core side counts the header beats it pushes. The transmit side counts
the frames that the MAC starts and sends the count into the core in gray
code through a synchronizer. A frame counts as started once its first
preamble byte (GMII) or its start character (XGMII) is on the pins, and
from then on the MAC either sends it whole or reports it with
``tx_abort_pulse``. On XGMII the count is taken when the line stage drives
the start word, one cycle after the frame stage decides the start, so a
start that the reset request overtakes in that cycle leaves the wire idle
and counts as lost. Both counts are kept modulo 64 (``TX_LOST_W`` bits),
more than the frames a 10G FIFO can hold, and only the pair reset clears
them, so they stay in step through a reset of either domain alone.

When ``tx_queue_flush`` falls, the difference of the two counts is the
number of frames lost. The block raises ``tx_queue_lost_valid`` for one
core cycle with that number in ``tx_queue_lost_count`` (never zero) and
takes the start count as its new header count. The start count has
settled by then, because the MAC starts nothing while the FIFO is flushed
and a frame can start only after the core has pushed it. A flush caused by
a core reset reports nothing, since a core reset counts only the frame cut
on the wire.

.. list-table::
   :header-rows: 1

   * - signal
     - direction
     - meaning
   * - ``tx_queue_lost_valid``
     - to egress, core clock
     - one cycle, in the cycle after ``tx_queue_flush`` falls at the end
       of a transmit reset that lost frames
   * - ``tx_queue_lost_count``
     - to egress, core clock
     - frames lost, valid with ``tx_queue_lost_valid``: at least 1, and
       at most 18 on a 10G port and 10 on a 1G port (two beats a frame,
       the read register and the frame held at the MAC), which the bound
       checker asserts

For example, a 10G port that sends a 1,000-byte frame followed by
60-byte frames, reset six beats before the end of the long frame, cuts the
long frame on the wire (one abort pulse) and loses the four frames behind
it, three of them whole in the FIFO (``tx_queue_lost_count`` 4).
``test_reset_tx_frames_waiting`` (``make test-port``) makes such a reset on
both ports and then resets 60 to 100 core cycles after a frame of 300 to
1,000 bytes starts, held for 5 to 100 port cycles. It counts the header
beats it pushes and the frames that leave whole, and expects the abort
pulses and lost counts together to equal the difference.

Port time
---------

``als_port_time`` keeps local time and cluster time in a port domain.
Local time (48.16 ns, with 16 more fraction bits inside) advances every
cycle by a per-cycle step, nominally 8 ns at 1G and 6.4 ns at 10G. The
copy takes a sample at every toggle of ``tb_sample_toggle``. The toggle is
synchronized and the sample bus, stable for at least
``SAMPLE_HOLD_CYCLES``, is captured without a synchronizer of its own.
The toggle reaches the copy between one and two port periods after the
core edge, so the expected local time is the sample plus 1.5 periods and
a single sample is off by up to half a period. Because the two clocks are
unrelated, that error sweeps over successive samples and the filter
averages it out.

The filter is a second-order loop with error ``e`` = copy minus
expected. For each sample:

* the copy moves by ``-e/32`` (phase),
* the per-cycle step moves by ``-e/4096`` (frequency).

While the copy is not locked, or ``|e|`` exceeds four port periods, the
copy is loaded with the sample instead. The first sample after reset
locks the copy, and ``time_valid`` rises then. ``tb_sample_rate`` is not
used, because rate corrections and clock differences both show up as a
frequency error that the loop removes. The gains suit the time base's
sample period of 32 core cycles. Much longer sample periods raise the
loop gain of the frequency term, and the copy error grows.

Cluster time is local time plus the captured ``tb_sample_offset``, or plus
``tb_sample_offset_next`` once local time has reached ``tb_sample_offset_eff``.
The switch happens at most one port cycle after local time reaches that
value.

Resets
------

Each FIFO is reset as a whole by either side's reset. A side's reset
reaches the other side only through a synchronizer. Both halves then
step through four phases (run, isolate, cleared, ready), each half
moving on only once the other half has reached its phase. A half stops
using the other half's pointer on entering isolate, clears its own
pointers only once the other half has isolated, and runs again only once
both halves are cleared and both resets are released. The resetting
side's pointers therefore hold until the other side has stopped looking
at them. ``rx_queue_flush`` and ``tx_queue_flush`` (and the port-side flush levels)
are high from the moment a reset is seen until the FIFO runs again, and
no beat moves while they are high. Traffic resumes about 12 cycles of the
slower clock after the later reset release; this figure comes from the
handshake steps and was not measured.

.. list-table::
   :header-rows: 1

   * - reset alone
     - receive direction
     - transmit direction
   * - receive domain
     - the frame being received is lost, and the core sees ``rx_queue_flush``
       and drops the frame it had begun. Frames that start after the
       release follow the rule below.
     - unaffected
   * - transmit domain
     - unaffected
     - the frame on the wire ends with the error code and is reported by
       ``tx_abort_pulse``, and the beats in the transmit FIFO are lost.
       Egress sees ``tx_queue_flush`` and pushes nothing. The frames pushed
       and not started are reported on ``tx_queue_lost_count`` when the
       flush ends.
   * - core
     - the MAC drops the frame in progress and every frame that starts
       before the FIFO runs again
     - the frame on the wire ends in error and is reported by
       ``tx_abort_pulse`` after the core is back; the FIFO contents are
       lost

A port domain in reset sends idle and ignores its inputs. The event
pulses cross through toggles that are reset only when both domains are
in reset, so a reset of one side alone cannot fake an event.

After a receive reset the packer takes no frame for ``RX_START_DELAY``
(21) cycles after the MAC leaves reset. Without the delay, whether a
frame right after the release is received would depend on the phase of
the time base's samples. Counting a sample every 32 core cycles and the
synchronizer steps, the receive copy becomes valid at most 17 cycles (1G)
or 19 cycles (10G) after the MAC leaves reset, one more when the sample
toggle meets its synchronizer's edge, and the FIFO of a receive reset
alone runs again a few cycles after the release. With the delay the
outcome depends only on the edge at which the frame's delimiter arrives.
``test_rx_reset_window`` checks after every release that the copy is
valid before the packer opens.

Counting the receive clock's rising edges from the first one after the
receive reset input rises (edge 1), the reset synchronizer releases the
MAC after edge 2, so the MAC samples the pins from edge 3. The packer
opens after 21 more cycles, so a frame is received when its delimiter is
sampled at edge 23 or later. A frame that starts at edge 1 or later with
its delimiter before edge 23 is dropped whole and counted. On GMII the MAC always sees the delimiter of a frame that
starts at edge 1 or later, because it is eight bytes in. On XGMII the
start character and the delimiter of a lane-0 start share a word, so a
frame that starts at edge 1 or 2 is seen only by its data words and its
terminate word, which is why both count as a drop outside a frame. If
the release falls in the setup and hold window of edge 1, the
synchronizer may take it at edge 2, and every edge above moves on by
one.

.. list-table::
   :header-rows: 1

   * - first byte (GMII) or start word (XGMII) sampled at
     - delimiter sampled at
     - outcome
   * - before edge 1, with a byte (GMII), or a data word or the
       terminate word (XGMII), at edge 3 or later
     - any
     - dropped, counted
   * - edge 1 or later
     - edge 22 or earlier
     - dropped, counted
   * - edge 1 or later
     - edge 23
     - received, or dropped and counted when the release met edge 1
   * - edge 1 or later
     - edge 24 or later
     - received

``make test-port`` (``test_rx_reset_window``) places 37 frames at
offsets from the release, with lane-0 and lane-4 starts on XGMII and
resets of 40 cycles and of one cycle, and compares each outcome with this
table. It releases the reset half a cycle before edge 1, so it does not
reach the late case. ``test_rx_reset_terminate_word`` lets the XGMII MAC
sample only the terminate word of a frame, with the terminate in five
lanes after lane-0 and lane-4 starts and once in a word that also starts
the next frame in lane 4, and expects one drop for each frame.

The transmit MAC's own reset follows the transmit reset request by two
clocked steps, so it takes effect only while the transmit clock runs.
When the core and the transmit domain are reset together, the pair reset
resets the MAC at once and the wire goes idle with no error code. The
receiver still sees a frame that is too short or has a bad FCS. We keep
it that way because the joint reset is the same event as a power-up
reset, and the flops that would have to carry the frame's end past the
reset edge are cleared by it like every other control flop in the
domain. Ending the frame with the error code would need a flop in the
transmit domain without an asynchronous clear, and the MAC would then
not be reset while its clock is stopped. ``test_reset_tx_joint`` checks
that the wire goes idle at once and stays idle, that no abort pulse is
raised and that the next frame leaves intact.

Measured figures
----------------

The unit testbench ``dv/unit/port/test_port.py`` measured these on the
simulator with seed 1 (``make test-port``, tests ``test_launch``,
``test_port_time``, ``test_rx_lengths_*`` and ``test_tx_frames``). Port
clocks ran at 8.002, 7.998, 6.398 and 6.402 ns against a 2.778 ns core
clock, with samples every 32 core cycles.

.. list-table::
   :header-rows: 1

   * - figure
     - 1G
     - 10G
     - target
   * - launch error, 72 launches across an offset step of -500 ns
     - 3.93 ns (0.49 cycle)
     - 1.64 ns (0.26 cycle)
     - one port cycle
   * - port copy error over 120 us with a +200 ppm rate step, largest of
       the receive and transmit copies
     - 0.43 ns
     - 0.57 ns
     - a quarter port cycle (2.0 ns, 1.6 ns)
   * - receive stamp error
     - 0.39 ns
     - 0.36 ns
     - a quarter port cycle
   * - transparent-clock add error
     - 0.20 ns
     - 0.09 ns
     - a quarter port cycle

``make test-port-tx10g`` (``dv/unit/port/test_port_tx10g.py``, seed 1) sends
every wire length from 64 to 1,518 bytes and six short frames back to back
through the 10G MAC and compares every gap with the interface page's table.
The 1,460 gaps between the 1,461 frames measured 9 to 15 bytes with a mean
of 11.999, and 716 frames started in lane 0 and 745 in lane 4. Over 64 launches, 28 in lane 0
and 36 in lane 4, the launch error was at most 1.64 ns (0.26 port cycle).
