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

Within its slot a lookup reads the hash table in the second cycle, the
flow table and the policer state in the fourth cycle, and writes the
policer state back in the seventh. A command reads the hash table in the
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
never pairs the new offset with the old length. The time inputs are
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
1) * G``. Lookups of one port come in start order, but a frame from a 1G
port can be looked up after a later-started frame of its flow from a 10G
port. We therefore judge every frame in its place in start order among the
flow's passed frames, and keep the two latest of them, as the interface
specification's Policing section defines.

The state of a flow is two words of the same layout, ``{S, valid, TAT}``,
one in each of two RAMs.

.. list-table:: Policer state word
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 47:0
     - ``PS_TAT``
     - TAT that the frame leaves, in ns
   * - 48
     - ``PS_VALID``
     - latest word: the state is in use; previous word: ``S0`` is kept
   * - 96:49
     - ``PS_START``
     - start of the frame, in ns

The latest word holds the latest passed frame in start order, ``S1`` and
``T1``. The previous word holds the one before it, ``S0`` and ``T0``,
where ``T0`` is the TAT against which the frame at ``S1`` was judged. A
frame is judged as follows.

* With the latest word not valid, the frame passes and writes ``S1 = t``,
  ``T1 = t + G`` and a previous word that is not valid.
* With ``t >= S1``, the frame passes when ``t + tau >= T1``. It then moves
  the latest word to the previous one and writes ``S1 = t`` and ``T1 =
  max(t, T1) + G``.
* With ``S0 <= t < S1``, or ``t < S1`` and no ``S0``, the frame passes when
  ``t + tau >= T0`` and ``S1 + tau >= max(t, T0) + G``, where ``T0``
  counts as ``t`` without ``S0``. It then writes ``S0 = t``, ``T0 =
  max(t, T0) + G`` and ``T1 = max(S1, T0) + G`` with the new ``T0``, and
  keeps ``S1``.
* With ``t < S0``, the frame is dropped.

With ``G = 0`` every frame passes, and one with ``t < S0`` leaves the
state as it is. A frame that does not pass leaves the state alone, is
dropped (``LKR_DROP_POLICED``) and sends ``CEV_FLOW_POLICED`` and
``EEV_POLICED``.

For example, with ``G`` = 10,000 ns and ``B`` = 2, a 10G frame that
started at 1,050 ns passes first (``S1`` = 1,050, ``T1`` = 11,050), and a
1G frame that started at 1,000 ns then passes as well. It is 50 ns before
``S1``, and 1,050 + 10,000 >= 1,000 + 10,000, so the flow keeps ``S0`` =
1,000, ``T0`` = 11,000 and ``T1`` = 21,000. With ``G`` = 100 ns and ``B``
= 1, frames at 0 and 200 ns leave ``S0`` = 0, ``T0`` = 100, ``S1`` = 200
and ``T1`` = 300, and a frame at 20 ns looked up after both is dropped,
because 20 < ``T0``.

Pipeline
~~~~~~~~

A lookup reads both words in the fourth cycle of its slot and writes both
in the seventh, so the next slot, four cycles later, reads what this one
wrote. The work is spread over the cycles between.

.. list-table::
   :header-rows: 1

   * - cycle
     - work
   * - 5 (read data)
     - ``T1 - t``, ``T0 - t``, ``S1 - t``, ``T0 - S1`` and the sign of ``t -
       S0``, each as a low part of 24 bits with its borrow and a high part
       both without and with a borrow from below; the age ``now - T1``
   * - 6
     - joins the parts by their borrows, the cases ``t < S1`` and ``t <
       S0``, whether ``t`` is before ``T0`` and ``S1 - t >= G``,
       ``T0 + G - S1``, the tolerance product in two halves, and the six
       candidate times ``t + G``, ``t + 2G``, ``T1 + G``, ``S1 + G``, ``T0 +
       G`` and ``T0 + 2G``
   * - 7 (write)
     - sums the product halves, compares ``T1 - t`` or ``T0 - t`` and ``T0 +
       G - S1`` with ``tau``, forms the verdict, picks the new words among
       the candidates and writes both words
   * - 8
     - the verdict goes out with the response

Comparing ``S1 + tau`` with ``t + G`` needs no product, because it holds
for any burst above 1 and needs ``S1 - t >= G`` otherwise. Every policed
lookup writes both words, the old ones when the state does not change, so
that the verdict drives the write data but not the RAM enables. The gap is
held in three registers in the sixth cycle, one for the product, one
loaded only by policed lookups for the compares, and one loaded by every
flow read for the sums. Synthesis merges registers that always hold the
same value, and one register would load the product's input with all of
them. ``T0 + G - S1`` adds the gap to both high parts of ``T0 - S1`` side
by side and picks one by the borrow and the low part's carry, so no add
follows the join.

The tests are ``test_policer_out_of_order``, ``test_policer_wide_times``,
``test_policer_late_slow_frame``, ``test_policer_late_after_two``,
``test_policer_late_leaves_latest_short``,
``test_policer_late_before_previous``,
``test_policer_late_without_previous``, ``test_policer_back_to_back`` and
``test_policer_idle_flow_previous`` (``make test-cls``), with times across
bits 24 and 36 and the second lookup of a pair in the next slot.

Age clear
~~~~~~~~~

The state holds 48 bits of ns and compares them modulo ``2^48``: ``t``
is before ``S`` when ``(t - S) mod 2^48`` is ``2^47`` or more. To keep
that right for a flow that stays idle for days, the scrub steps through
the flows (one flow per step) and clears a valid latest word whose ``T1``
lies ``2^46`` ns or more away from the local time of the current
integration cycle's start (``tb_cycle_start - tb_grid_offset``). The scrub
reads and clears the latest word only. A cleared state is not valid, so
the next frame of the flow is taken as the first and writes both words,
and the previous word is not read before that. ``S1`` lies at most
``tau + G`` (below ``2^40`` ns) before ``T1``. A frame is compared with
``S0`` and ``T0`` only when it started before ``S1``, and they came from
the latest word, which the scrub also checks, or from a late frame judged
against it, so the check of ``T1`` keeps every field of a live state in
range.

Two scrub steps are at most 18 slots (72 cycles) apart under any load the
ports can offer, so every flow's state is checked at least once every
1,024 x 72 = 73,728 cycles (204.8 us at 360 MHz). The bound rests on the
request gap above. A state can go wrong only after ``2^47`` ns (about 39
hours) without a check, so the margin is large. The unit test
``test_scrub_full_load`` (``make test-cls``) keeps every slot busy, with the
10G ports asking as often as an ingress can, and checks both the gap and
that an idle flow is cleared within the bound.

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
   * - policer latest word ``{S1, valid, T1}``
     - 1,024 by 97
   * - policer previous word ``{S0, valid, T0}``
     - 1,024 by 97

The CAM (8 by 87 bits) is in flops.

Events and reset
----------------

Counter and error events leave together with the response, in the cycle
of ``lookup_result_valid``, and ``EEV_HASH_FULL`` four cycles after ``table_done``.
A lookup sends at most one of each. ``CEV_VALUE`` is zero.

After reset the engine clears the hash table, both flow banks and the
policer state by writing zero to every word (2,048 cycles), and the CAM
is cleared by the reset. ``init_done`` rises when the sweep is finished
and stays high until the next reset.
