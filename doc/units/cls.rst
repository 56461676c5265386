Lookup engine
=============

``als_cls`` is the one lookup engine of the switch. Every ingress port and
the host send it a lookup request once the first 24 bytes of a frame are
in, and it returns the frame's class, egress masks and flow fields on the
broadcast response bus. It owns three tables: the hash table that maps a
destination MAC and VLAN ID to a result, the flow table with the per-flow
configuration in two banks, and the policer state. The field positions
below are in ``rtl/include/als_cls_tables.vh``.

Issue slots and timing
----------------------

The engine works in issue slots. A slot starts when the arbiter takes a
lookup request (the ``lookup_request_valid`` and ``lookup_request_ready`` handshake), a table
command or a policer scrub step, and two slot starts are always at least
four cycles apart. There is no other stall, so the response of a lookup
taken in cycle ``t`` is on ``lookup_result_valid`` in cycle ``t + 8`` exactly, and
``table_done`` of a command whose slot starts in cycle ``t`` is high in
cycle ``t + 4``.

When several sources want the next slot, the arbiter grants in this order:

1. requests of ports 8 and 9,
2. a policer scrub step that is due,
3. requests with ``LKQ_ENDED`` set,
4. a pending table command,
5. every other request,
6. the policer scrub.

Within levels 1, 3 and 5 the grant goes round robin, to the first
requesting port after the port granted last. A 10G request therefore waits
at most eight cycles (the slot in progress and the other 10G port).
Requests are not taken before ``init_done``.

The scrub takes every slot that nobody else wants, so after ``init_done``
a slot starts every four cycles. It also has a share of one slot in 16
(``CLS_SCRUB_SHARE``): once 15 slots in a row have gone to lookups and
commands, the next step is due and goes ahead of everything except 10G
requests. A port has at most one lookup outstanding and asks again at the
earliest ten cycles after its grant (``CLS_REQUEST_GAP``), so a 10G port
never takes two slots of any three, and a due step waits at most two
slots. Lookups therefore get at least 15 slots in 16, about 84 million a
second, which is twice the 42 million minimum-size frames a second of all
ports and the host.

The request gap is a rule for the requesters, not something the engine
enforces, because holding a port back inside the engine would count
against its own 10G wait. The ingress keeps it by asking only after the
result of its previous lookup. The assertion ``a_request_gap`` in the
engine's bound checker checks it on every port in every test that holds
the engine, the unit tests of ``make test-cls`` and every top-level test,
and the unit testbench keeps to it.

Within its slot a lookup reads the hash table in the second cycle and
the flow table and the policer summary in the fourth. Every slot can
release a policer window entry, which reads the summary in the fifth
cycle and writes it in the seventh, and a policed lookup updates the
policer window in the eighth. A command reads the hash table in the
second cycle and writes any table in the fourth. A slot that starts
four cycles after another therefore sees every write of the one before,
and no table needs a bypass.

Hash table
----------

The table holds 2,048 entries in two banks of 256 buckets with four ways,
and an overflow CAM of eight entries. Bank 0 is indexed by ``h0`` and
bank 1 by ``h1``, both buckets are read in the same cycle and all
sixteen keys are compared with the request's. The key is 60 bits,
``key = {VID, DMAC}`` (VID in bits 59:48). With ``byte[i] = key[8i+7:8i]``
for ``i`` from 0 to 7 (``byte[7]`` holds only bits 59:56), the bucket
numbers are

.. code-block:: python

   h0 = byte[0] ^ byte[1] ^ ... ^ byte[7]
   h1 = rotl8(byte[0], 0) ^ rotl8(byte[1], 1) ^ ... ^ rotl8(byte[7], 7)

where ``rotl8(b, n) = ((b << n) | (b >> (8 - n))) & 0xFF``. A frame without a
VLAN tag has VID 0.

.. list-table:: Hash entry in the table data word
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 47:0
     - ``HE_DMAC``
     - destination MAC, first byte on the wire in bits 47:40, as in
       ``LKQ_DMAC`` and ``cfg_switch_mac``
   * - 59:48
     - ``HE_VID``
     - VLAN ID
   * - 60
     - ``HE_VALID``
     - entry in use
   * - 62:61
     - ``HE_CLASS``
     - ``CLASS_BE``, ``CLASS_RC`` or ``CLASS_TT``
   * - 73:63
     - ``HE_MASK``
     - egress port mask
   * - 74
     - ``HE_FLOW_VALID``
     - the entry names a critical flow
   * - 84:75
     - ``HE_FLOW``
     - flow index
   * - 86:85
     - ``HE_REASON``
     - host delivery reason when the mask includes port 10
   * - 107:96
     - ``HE_LOC``
     - place of the entry, in responses only

Every other bit is written as zero and reads as zero. A place is the
table index used by the read and write commands: index ``i`` below 2,048
is bank ``i[10]``, bucket ``i[9:2]``, way ``i[1:0]``, and 2,048 to 2,055
are CAM entries 0 to 7.

When several valid entries match (only possible after a write by index),
the first in the order bank 0 ways 0 to 3, bank 1 ways 0 to 3, CAM 0 to 7
is used.

Flow table
----------

The flow table has one 112-bit entry per bank and flow at address
``{bank, flow}`` (bank in address bit 10). Every field is banked, so a
schedule change can move windows, masks and limits together. A flow is
either time-triggered or rate-constrained, according to the class of the
hash entry that names it, and the two kinds share bits 50:11.

.. list-table:: Flow entry in the table data word
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 10:0
     - ``FE_MAX_LEN``
     - maximum stored frame length in bytes, passed on in ``LKR_MAX_LEN``
   * - 42:11
     - ``FE_WIN_START``
     - TT: receive window start, ns from the start of the flow's period
   * - 74:43
     - ``FE_WIN_END``
     - TT: receive window end, ns from the start of the period, inclusive
   * - 77:75
     - ``FE_PERIOD_LOG2``
     - TT: ``k``, period of ``2^k`` integration cycles
   * - 78
     - ``FE_LAG``
     - TT: dispatch lag of 0 or 1 period
   * - 89:79
     - ``FE_TT_MASK``
     - TT: ports that get the scheduled copy, held for the port's
       dispatch or release entry
   * - 100:90
     - ``FE_RACE_MASK``
     - TT: ports that get a race copy at once
   * - 111:101
     - ``FE_RESERVED``
     - reserved, stored and read back with no effect
   * - 42:11
     - ``FE_GAP``
     - RC: minimum frame gap in ns
   * - 50:43
     - ``FE_BURST``
     - RC: burst allowance in frames (0 acts as 1)

The policer state of a flow is described under Policing below. It is not
visible through the table commands, and a flow table write does not
change it.

Table commands
--------------

The register block starts a command with a one-cycle pulse on
``table_req_valid`` for target ``TBL_HASH`` or ``TBL_FLOW``; the fields are
taken in that cycle. It must not start another command for these targets
before ``table_done``. Requests for other targets are ignored. A command
that arrives during the sweep waits for its end.

.. list-table::
   :header-rows: 1

   * - target and op
     - action
     - status and ``table_rdata``
   * - ``TBL_HASH`` ``READ``
     - read the entry at index ``addr``
     - OK and the entry with ``HE_LOC``, ERROR for an index above 2,055
   * - ``TBL_HASH`` ``WRITE``
     - write ``wdata`` bits 86:0 at index ``addr``, without any check
     - OK with ``HE_LOC``, ERROR for an index above 2,055
   * - ``TBL_HASH`` ``INSERT``
     - write the entry for the key in ``wdata``
     - OK with ``HE_LOC``, or FULL
   * - ``TBL_HASH`` ``DELETE``
     - clear the valid bit of the entry with the key in ``wdata``
     - OK with the old entry and ``HE_LOC``, or NOT_FOUND
   * - ``TBL_HASH`` ``SEARCH``
     - find the key in ``wdata``
     - OK with the entry and ``HE_LOC``, or NOT_FOUND
   * - ``TBL_FLOW`` ``READ``
     - read the flow entry at ``addr``
     - OK and the entry, ERROR for an address above 2,047
   * - ``TBL_FLOW`` ``WRITE``
     - write ``wdata`` bits 111:0 at ``addr``
     - OK, ERROR for an address above 2,047
   * - any other op
     - none
     - ERROR

The response word is zero wherever the table above gives none. Insert
and delete look for the key in the same places and order as a lookup.
Insert of a key that is present rewrites that entry in place. Otherwise it
counts the valid ways of the two buckets and takes the lowest free way of
bank 0 when bank 0 has no more valid ways than bank 1, else the lowest free
way of bank 1. When both buckets are full it takes the lowest free CAM
entry, and when all eight CAM entries are taken as well it writes nothing,
answers FULL and sends ``EEV_HASH_FULL`` (port 0, flow 0). Insert always
writes the valid bit as one.

A command and a lookup of the same entry are ordered by their slots. A
lookup taken before the command's slot sees the old contents of both
tables and one taken after it sees the new, which means every lookup taken
in or after the cycle of ``table_done`` sees the new entry and every lookup
taken eight or more cycles before ``table_done`` sees the old one. No lookup
is taken in between.

Arrival cycle and bank
----------------------

Every lookup works out the integration cycle in which its frame started,
on the grid that the time base has in force. With the request's local
timestamp ``TS``, the arrival time in cluster time is
``A = TS + tb_grid_offset`` (48.16, modulo 2^64). With
``N = tb_cycle_num``, ``S = tb_cycle_start`` and ``L = tb_grid_length``,
the engine compares ``A`` with the starts of cycle ``N`` and the three
cycles before it, ``S - k * L * 2^16`` for ``k`` from 0 to 3, and takes the
latest start that is not after ``A``. With differences taken as signed
64-bit values, the arrival cycle is ``c = N - k`` and
``d = A - S + k * L * 2^16`` for the smallest ``k`` that gives ``d >= 0``.

The frame is far when ``d`` is ``2^48`` or more (over ``2^32`` ns), which
only a timestamp ahead of the current cycle can give. ``LKR_CYCLE`` holds
``c`` modulo ``2^16``. For example, with ``L`` = 100,000 ns, ``S`` at
cycle 10 and a frame that started 1,000 ns into cycle 8, ``k`` = 2 and the
frame gets cycle 8 with ``d`` = 1,000 ns.

A frame that started before the start of cycle ``N - 3`` is old. Its
response has ``LKR_DROP_BIT`` set with ``LKR_DROP_WHY`` none, so the
ingress drops it whole and counts RX_DROP of its port. The engine sends no
counter or error event for it (no lookup miss, window or policer event),
does not police it, and it carries the cycle and bank of ``N - 3``. A frame
from a network port can be old only after its start waited in its receive
FIFO for three integration cycles, which happens only while its ingress
has no spare cell. A host frame takes its timestamp with its header beat,
so it is also old when the host stalls that long before its 24th byte.

The four inputs always describe one grid in one time line. After a step,
a load or a length write the time base keeps the old grid's number,
start, offset and length until it has derived the new cycle, and then
moves all four in the same core cycle (see the timing unit page). The
engine must not take ``tb_offset``, which moves first. After a backward
step of several cycles the old starts would then lie several cycles in
the future in local time until the derived cycle lands, and a frame that
had just started would be judged old and dropped.

Inside the engine the snapshot of the time base keeps the four local
starts ``S - k * L * 2^16 - tb_grid_offset``, and each request subtracts
all four from its timestamp in parallel. The multiples of ``L`` are
formed from the input in the same cycle as the offset, so a snapshot
never pairs the new offset with the old length. The grid inputs are
those of the third cycle before the handshake, and the configuration
inputs are read while the lookup is in the pipeline. Note that the
arrival cycle is right only if the time base moves ``tb_cycle_start`` and
``tb_cycle_num`` to a new cycle before any frame that starts in it is
looked up, which holds because a request leaves the ingress at least 24
byte times after the frame's start. The exception is a derivation, during
which the time base crosses no boundary. A frame that starts after the
old grid's next boundary and is looked up before the derived cycle lands
gets the old cycle with ``d`` of ``L`` or more. This needs a derivation
that ends within 64 core cycles of a boundary, which only a step, load or
length write with TT disabled can give, because with TT enabled a
derivation starts at a correction point, half a cycle from either
boundary.

The flow fields come from bank ``b``. The schedule engine publishes
``schedule_bank_switch_cycle`` when a switch takes effect, together with the new
``schedule_bank_active``. With ``D = (schedule_bank_switch_cycle - c) mod 2^32``, ``b
= not schedule_bank_active`` when ``1 <= D <= 256`` (the frame arrived before the
switch that has just taken effect, and is looked up after it), and ``b =
schedule_bank_active`` otherwise, which includes every frame looked up while a
switch is still pending. ``LKR_BANK`` carries ``b``.

Class and masks
---------------

The rules are applied in this order to the request of ingress port ``p``.

1. PCF, when ``LKQ_ETYPE`` equals ``cfg_pcf_etype``: class ``CLASS_PCF``,
   mask ``HE_MASK`` of a hit entry or empty on a miss (a PCF is never
   flooded), plus port 10 with reason ``HOST_REASON_PCF`` when
   ``cfg_pcf_to_host`` is set (``HE_REASON`` of a hit otherwise).
2. Local, when the destination MAC equals ``cfg_switch_mac``: class
   ``CLASS_BE``, mask port 10 only, reason ``HOST_REASON_LOCAL``.
3. Hit: class ``HE_CLASS`` and mask ``HE_MASK``, reason ``HE_REASON``. A
   TT entry without ``HE_FLOW_VALID``, and an entry with class
   ``CLASS_PCF``, are taken as BE. A TT flow takes its
   mask from ``FE_TT_MASK`` instead of ``HE_MASK``, and its race mask
   from ``FE_RACE_MASK``. The race mask keeps only switch-facing ports
   (``cfg_port_es`` clear). The commit stage holds a TT frame of a flow
   for every network port of ``LKR_MASK``.
4. Miss: class ``CLASS_BE``, mask ``cfg_flood_mask`` of port ``p``
   without port ``p``, reason ``HOST_REASON_TABLE``, and one
   ``CEV_LOOKUP_MISS`` (index ``p``).

Ports disabled in ``cfg_port_en`` are then removed from both masks.
``LKR_FLOW_VALID`` and ``LKR_FLOW`` are set only for TT and RC hits whose
entry names a flow. ``LKR_MAX_LEN`` is ``FE_MAX_LEN`` for those and
``MAX_FRAME_STORED`` for every other frame, and the race mask,
``LKR_LAG`` and ``LKR_PERIOD_LOG2`` are zero except for TT flows.
``LKR_HIT_BIT`` shows a hash hit. ``LKR_HOST_REASON`` is zero unless set
above.

A request from a port that is disabled in ``cfg_port_en`` is answered with
``LKR_DROP_BIT`` and ``LKR_DROP_DISABLED``, and it is neither counted nor
policed. An old frame from an enabled port is answered as the arrival
cycle section above says, whatever its class.

Receive window
--------------

An original TT frame (``LKQ_KIND_BIT`` clear, which includes frames without
a redundancy tag) of a flow is checked against the window of bank ``b``.
Clones are never checked. The offset of the frame in its period is

.. code-block:: python

   offset = (d >> 16) + (c % 2**k) * L

in whole ns, and the frame is inside when it is not far, ``offset`` is
below ``2^32`` and ``WIN_START <= offset <= WIN_END``. A window with
``WIN_END < WIN_START`` wraps through the end of the period and holds
``offset >= WIN_START`` or ``offset <= WIN_END``. A frame outside is
dropped (``LKR_DROP_WINDOW``) and sends ``CEV_FLOW_WINDOW`` (index the
flow) and ``EEV_WINDOW`` (the port and flow).

For example, with ``L`` = 100,000 ns and ``k`` = 2, a frame that starts
30 ns into integration cycle 7 has ``c % 4 = 3`` and an offset of 300,030
ns, so it passes a window from 300,000 to 300,500.

Policing
--------

An RC frame of a flow is policed on local time, ``t = TS >> 16`` in whole
ns, with gap ``G`` and burst ``B``. The tolerance is ``tau = (max(B, 1) -
1) * G``. Each frame is judged in its place in start order among the
flow's passed frames, as the interface specification's Policing section
defines. We work in a rank form of the theoretical arrival time rule.
Number the passed frames of a flow in start order and give frame ``i``,
which started at ``s_i``, the value ``u_i = s_i - i * G``. Two passed
frames ``i < j`` keep the rule when ``u_j + tau >= u_i``. A new frame at
``t`` that comes after the passed frames up to ``p`` takes number ``p +
1``, so ``u = u_p + (t - s_p) - G``, and every passed frame after it moves
up one number, which lowers its ``u`` by ``G``. With ``U-`` the largest
``u`` of the passed frames before the new one and ``U+`` the smallest ``u``
of those after it, the new frame passes when

* ``u + tau >= U-`` (it conforms in its place), and
* ``max(u, U-) + G <= U+ + tau`` (every later frame still keeps the rule
  once moved up).

Only differences of ``u`` values of one flow are used, and they stay far
below ``2^42`` ns, so the engine keeps them as 43-bit values modulo
``2^43``.

Window
~~~~~~

The engine keeps the latest passed RC frames of all flows in a window of
32 entries (``CLS_WINDOW``), in lookup order, and for each flow a summary
of its passed frames that have left the window, one RAM word per flow.

.. list-table:: Window entry
   :header-rows: 1

   * - field
     - meaning
   * - ``flow``
     - flow index
   * - ``start``
     - ``s`` modulo ``2^16``
   * - ``prev``, ``next``
     - start modulo ``2^16`` of the flow's kept neighbours in start order
       when the links were made, each with a valid bit
   * - ``rank``
     - ``u``
   * - ``high``
     - the largest ``u`` of the flow's passed frames up to this one
   * - ``low``
     - the smallest ``u`` of the flow's kept frames from this one on

.. list-table:: Flow summary word
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 0
     - ``PS_VALID``
     - the summary is in use
   * - 43:1
     - ``PS_START``
     - start of the latest released frame in start order, ``s_L``,
       modulo ``2^43``
   * - 86:44
     - ``PS_RANK``
     - its ``u``, ``u_L``
   * - 126:87
     - ``PS_EXCESS``
     - the largest ``u`` of all released frames and of the frames before
       them, less ``u_L``, at most ``2^40 - 1``

A lookup finds its neighbours among the kept frames of its flow by the
links alone: the entry ``p`` with ``start <= t`` and ``next`` after ``t``
(or none), and the entry ``q`` after ``t`` with ``prev`` not after ``t``
(or none). Then ``U-`` is ``high`` of ``p``, which counts every frame
up to ``p`` and so the summary too, or without ``p`` the summary's largest
``u`` when the summary is less than ``2^41`` ns old. ``U+`` is ``low`` of
``q``, and ``u`` comes from
``p`` when there is one, else from the summary, else from ``q`` (``u_q +
t - s_q``, because the new frame takes ``q``'s number), else it is ``t``.
A frame that passes goes in at the tail with links to ``p`` and ``q``.
Entries of the flow after it lower ``rank``, ``high`` and ``low`` by
``G`` and raise ``high`` to the new frame's ``high`` where that is larger.
Entries before it lower ``low`` to the new frame's ``low``.

In every slot, the entry looked up first is released into its flow's
summary when 31 or more entries are kept or when it started 4,096 ns or
more before ``tb_local`` of the slot's fourth cycle (a start after the
local time is not old). It stays when the slot's lookup is policed, of
the entry's flow and started before the entry, or when the slot is a
scrub step that clears a summary. A release reads the summary in the fifth
cycle and writes it in the seventh. The released frame becomes the latest
released one when it started after ``s_L`` or the summary is not valid or
is ``2^41`` ns or more old. Because a slot starts every four cycles, an
idle window empties within 4,096 ns and 32 slots, so every kept start lies
within ``2^15`` ns of the local time and 16 bits of it are enough.

A frame is judged against stale state in three cases, and is then
dropped (it passes when ``G = 0``, without going in): its start lies
4,096 ns or more before ``tb_local`` of the slot's third
cycle (a difference taken modulo ``2^43``, of which a start after the
local time gives a negative one, which is not late),
it started before ``s_L`` of a valid summary that is less than ``2^41``
ns old, or the window holds 32 entries and none is released in its slot.
A frame that does not pass is dropped (``LKR_DROP_POLICED``) and sends
``CEV_FLOW_POLICED`` and ``EEV_POLICED``.

The scrub steps through the flows in index order, one summary per step,
and clears a summary when ``s_L`` lies ``2^41`` ns or more before
``tb_local`` of the step's fourth cycle. A summary therefore never
reaches ``2^42`` ns of age, and its age modulo ``2^43`` always reads
right. Two scrub steps are at most 18
slots (72 cycles) apart under any load the ports can offer, so every
summary is checked at least once every 1,024 x 72 = 73,728 cycles (204.8
us at 360 MHz).

Pipeline
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - cycle
     - lookup
     - release
   * - 4
     - reads the summary, lateness by ``tb_local`` of the third cycle
     -
   * - 5
     - compares ``t`` with every entry's ``start``, ``prev`` and ``next``
       (16 bits each), the summary's age and base ``u_L + t - s_L``
     - picks the head entry and reads its flow's summary
   * - 6
     - selects ``p`` and ``q`` by their one-hot flags, the base of ``u``,
       ``U-``, ``U+ - G`` and the tolerance product in two halves
     - the summary's age, the order of the two starts and the candidate
       excesses
   * - 7
     - the verdict
     - writes the summary
   * - 8
     - updates the window
     -

The next slot's fifth cycle comes after the update, so a lookup always
sees the window of every lookup before it, and a release's write comes
before the next slot's read. The sums of several terms go through 3:2
compressors and one parallel-prefix add, written out, because synthesis
builds the ``+`` operator as a chain of adder cells that does not fit in
a cycle after a RAM read or the one-hot select. The assertions of
``als_cls_police_checker`` check that the summary RAM sees one access a
cycle, that the window holds exactly the entries from its head, that
``high`` and ``low`` bound every entry's ``rank``, and that a lookup
judged against fresh state finds at most one ``p`` and one ``q``.

RAMs
----

Every table RAM is single-port behind ``als_ram_sp``. A bucket of four
ways is one row, so a command that changes one way writes back the row it
read two cycles before, and no write mask is needed.

.. list-table::
   :header-rows: 1

   * - RAM
     - words by bits
   * - hash bank 0, hash bank 1
     - 256 by 348 each
   * - flow table, both banks
     - 2,048 by 112
   * - policer flow summaries
     - 1,024 by 127

The CAM (8 by 87 bits) and the policer window (32 entries) are in flops.

Events and reset
----------------

Counter and error events leave together with the response, in the cycle
of ``lookup_result_valid``, and ``EEV_HASH_FULL`` four cycles after ``table_done``.
A lookup sends at most one of each. ``CEV_VALUE`` is zero.

After reset the engine clears the hash table, both flow banks and the
policer state by writing zero to every word (2,048 cycles), and the CAM
is cleared by the reset. ``init_done`` rises when the sweep is finished
and stays high until the next reset.
