Synthesis
=========

Each design unit is synthesized alone, and the whole top once, at the
slow corner of the ASAP7 PDK, against the clocks of the requirements: the core clock of 360 MHz (2,778 ps)
and, in the port blocks, the 125 MHz GMII clocks (8,000 ps) or the
156.25 MHz XGMII clocks (6,400 ps). ``make synth`` runs every unit, writes
the reports and netlist of each to ``build/synth/UNIT/`` and gathers the
figures below in ``build/synth/summary.txt``. ``make synth
SYNTH_UNITS=als_fwd`` runs one unit. The units take about a minute each on
eight cores and the whole top about three.

Setup
-----

The cells are the RVT cells of the slow corner (SS, 0.63 V, 100 C) in NLDM
form. The cells that the platform keeps out of its own flow are barred
(``*x1p*``, ``*xp*``, scan flip-flops and integrated clock gates).

The RAM wrappers are built with ``ALS_ASAP7_MACROS`` defined, so every
array over 4,096 bits becomes fakeram or fakeregfile macros, timed by the
platform's Liberty models of those macros. Smaller arrays are flops. The
macro counts per unit agree with the RAM map in the RAM wrapper document.
If the wrappers lacked the macro mapping, the run would leave them as
black boxes instead, so that the logic around them is still timed.

The constraints are in ``syn/``:

=====================  ==========================================================
file                   units
=====================  ==========================================================
``als_core.sdc``       ``als_cls``, ``als_bufsys``, ``als_regs``, ``als_host``,
                       ``als_fwd``, ``als_timing``, ``als_sync``: one core clock
                       on ``clk``
``als_port_1g.sdc``    ``als_port_1g``: core, ``gmii_rx`` and ``gmii_tx``
``als_port_10g.sdc``   ``als_port_10g``: core, ``xgmii_rx`` and ``xgmii_tx``
``als_top.sdc``        ``als_top``: every clock of the switch
=====================  ==========================================================

Times are in picoseconds, the unit of the ASAP7 libraries. The clocks of
one block are unrelated and meet only in synchronizers, in the read side
of the asynchronous FIFOs and in the port time copies. Every path from one
clock to another is given a maximum delay of one period of the faster of
the two, counted as cell and wire delay alone, so the bits of a gray-code
pointer reach their synchronizer within one period of each other and FIFO
data is settled before the pointer that announces it. The time samples
that the port time copies take from the time base are held from one
toggle to the next and read two port edges after their toggle at the
earliest, so they are given one port period. Hold is not checked across a
crossing, because the two clocks' edges have no fixed distance. Synthesis
writes the worst path of each crossing to ``crossing_FROM_TO.txt`` and
the summary, and the layout checks each one at both corners.

Every data port is given at most a fifth of the period of its own clock
outside the unit and at least a twentieth, as maximum and minimum input or
output delay, so setup is timed against the first and hold against the
second. The GMII and XGMII data pins are timed to their receive or
transmit clock. Every other port of a port block is timed to the core
clock.

The reset inputs of a unit get no delay in its synthesis, because their
nets are not buffered before placement, and the layout adds them (below).
In the whole top, ``rst_n`` passes one reset synchronizer on ``clk``, whose
output ``core_rst_n`` is the reset of every core unit and of the port
blocks' core side. The reset pins of the top drive only reset
synchronizers, so each gets the same fifth and twentieth of its own clock
as the data ports. The net ``core_rst_n`` drives 40,745 cell pins in the
netlist of ``make synth SYNTH_UNITS=als_top`` and is not buffered by
synthesis. Timed as it stands, from one cell, its recovery would miss by
far and relax the whole core clock, so ``als_top.sdc`` sets it as an ideal
network, and its recovery and removal are timed in the layout of each
unit instead.

Results
-------

The figures below come from ``make synth`` on commit c8d9e45. The
gate-level step of ``make pnr`` on the same commit (``tools/gate.sh``,
the same synthesis on three threads) gave the same whole-top figures.
The constraint files set a clock uncertainty of a tenth
of each period, so every slack below is what is left beyond that tenth,
and a unit that shows zero or more keeps the margin that placement,
routing and clock skew need. ``build/synth/UNIT/sources.txt`` lists the
blob id of every file that a unit read. Cells include the macros, and
the area is the Liberty cell area in square micrometres, with the share
of the macros in parentheses.

==================  =======  ==========  ====================  ======================================
unit                cells    flip-flops  area (macros)         worst slack beyond the tenth (ps)
==================  =======  ==========  ====================  ======================================
``als_cls``          78,004      12,455  35,533 (23,821)       core 59.9
``als_bufsys``       73,912      19,591  63,337 (51,787)       core 128.8
``als_port_1g``      14,435       3,365  2,161 (0)             core 1,102.8, gmii_rx 2,192.4,
                                                               gmii_tx 2,192.4
``als_port_10g``     25,243       5,575  3,742 (0)             core 1,047.1, xgmii_rx 1,115.9,
                                                               xgmii_tx 1,303.6
``als_regs``         49,652      10,474  32,566 (25,501)       core 142.7
``als_host``          2,868         766  696 (275)             core 547.7
``als_fwd``          39,429       8,529  38,986 (33,023)       core 39.4
``als_timing``       83,864      23,143  31,121 (16,511)       core 128.3
``als_sync``         18,529       2,994  3,406 (734)           core 23.8
``als_top``         500,271     114,564  229,653 (151,652)     core -17.8, every port clock met
==================  =======  ==========  ====================  ======================================

The synchronization unit, its configuration registers included, has 2,994
flip-flops against the limit of 3,000 for sixteen masters, and ``make
synth`` prints that count beside the limit. The whole top holds 287
macros. The policer's summary RAM of 1,024 x 127 bits takes four
fakeram_256x128. No unit has a latch. The whole top leaves one
warning OUT-015: the pattern ``*tb_sample_rate*`` of its constraints
finds no register, because no port block reads the published rate and
synthesis removes those registers. ``als_timing`` and the whole top
leave three warnings OUT-027: bit 0 of a kept half sum of the time base's
divider step is one net with bit 0 of another, and its name goes.

Every unit keeps the tenth alone, and every unit meets both corners in
layout, which times the same paths with placed wires and a propagated
clock. The whole top meets every port clock and misses the core clock by
17.8 ps in the synchronization unit's correction sequencer
(``u_sync.u_ctrl.u_sequencer.u_corr.product[0]`` to ``product[32]``, 40
cells, most of them one carry chain of adder cells); the next worst
path, -1.6 ps, is the same chain to ``product[33]``. Whole-top synthesis
sizes the design to its own estimate of the layout, by which the core
clock is met with 12 ps to spare, and builds sums as carry chains of
adder cells where that
estimate finds time; this report, with longer wires and no repair, finds
the longest of those chains short. It leaves the buffering of high
fan-out nets to layout and draws its cells anew on every run, so its
worst core path moves between units from one RTL change to the next
(with an uncommitted earlier form of the policer, the worst was -117.6
ps, from the redundancy filter's event queue into a receive counter
lane). The time base's divider step and the policer window's rank less
the gap are written as blocks kept as nets of their own, the policer's
other wide adds as a parallel prefix of carries, and the buffer's access
address is taken by the arbiter's granted index, because synthesis had
built each as one long chain. The miss is listed in the
known issues.

Clock-domain crossings
----------------------

The worst path of each kind of crossing, from the same run. Slack is
what is left of the crossing's maximum delay after the tenth of the
capturing clock.

==================  ======================  ==========================================================  ========
unit                crossing                worst path (start to end)                                   slack ps
==================  ======================  ==========================================================  ========
``als_port_1g``     core to gmii_rx         ``tb_sample_toggle`` to the toggle synchronizer             2,192.4
``als_port_1g``     core to gmii_tx         ``tb_sample_toggle`` to the toggle synchronizer             2,192.4
``als_port_1g``     gmii_rx to core         receive FIFO storage to ``rd_head_data``                    2,479.3
``als_port_1g``     gmii_tx to core         read phase to its synchronizer                              2,561.3
``als_port_10g``    core to xgmii_rx        ``tb_sample_local`` to ``sample_error_small_s1``            1,390.5
``als_port_10g``    core to xgmii_tx        ``tb_sample_local`` to ``sample_error_small_s1``            1,641.9
``als_port_10g``    xgmii_rx to core        receive FIFO storage to ``rd_head_data``                    2,488.7
``als_port_10g``    xgmii_tx to core        read phase to its synchronizer                              2,578.1
``als_top``         core to xgmii8_tx       ``tb_sample_local`` to ``sample_error_small_s1``            1,739.7
``als_top``         core to xgmii9_rx       ``tb_sample_local`` to ``sample_error_small_s1``            1,341.2
``als_top``         core to xgmii9_tx       ``tb_sample_local`` to ``sample_error_small_s1``            1,390.8
==================  ======================  ==========================================================  ========

The receive and transmit clocks of one port share no path. The read side
of each port FIFO copies the entries' end marks into its own clock before
the transmit MAC's start decision uses them (port blocks page), so the
FIFO storage reaches only registers of the port clock, and every data
crossing keeps more than a nanosecond.

Worst paths
-----------

The endpoint of least slack in each unit, from the same run. The depth
counts the cells between the launching register or port and the
capturing register.

================  ============================================================================  ========================================================  ========  =====
unit              start                                                                         end                                                       slack ps  depth
================  ============================================================================  ========================================================  ========  =====
``als_cls``       ``u_flow.u_police.window_head[3]``                                            ``u_flow.u_police.u_summary.g_macros.hold_q[21]``         59.9      30
``als_bufsys``    ``g_ingress[6].u_ingress.u_receive.assembly_full``                            ``g_ingress[6].u_ingress.u_receive.assembly_data[132]``   128.8     17
``als_port_1g``   ``rx_queue_ready``                                                            ``u_core.u_rx_fifo.rd_head_data[0]``                      1,102.8   7
``als_port_10g``  ``u_core.u_tx_fifo.u_write_pointer_sync.sync_out[5]``                         ``u_core.u_tx_fifo.fifo_storage[15][0]``                  1,047.1   16
``als_regs``      ``u_counters.g_stream_bank[2].u_bank.g_region[0].u_ram.g_macros.bank_q[0]``   ``u_counters.g_stream_bank[2].u_bank.write_word_s2[34]``  142.7     35
``als_host``      ``tx_queue_data[67]``                                                         ``tx_buffer[0][68]``                                      547.7     10
``als_fwd``       ``u_qm.refill_queue[3]``                                                      ``u_qm.u_entry_ram.g_macros.side_q[0]``                   39.4      22
``als_timing``    ``u_sched.u_visit.visit_offset_s3[1][0]``                                     ``u_sched.u_visit.visit_launch_low_s4[1][31]``            128.3     62
``als_sync``      ``pcf_capture_data[73]``                                                      ``lost_log[1]``                                           23.8      36
``als_top``       ``u_sync.u_ctrl.u_sequencer.u_corr.product[0]``                               ``u_sync.u_ctrl.u_sequencer.u_corr.product[32]``          -17.8     40
================  ============================================================================  ========================================================  ========  =====

Flip-flops
----------

The requirements put least area first, so the flip-flops of every unit
were counted by register group and state that is read one entry at a
time was moved into the RAM wrappers where that saves flops. The figures
after come from the run above. Those before are from ``make synth`` on
commit 9505c96 for ``als_cls`` and the whole top, whose RTL changed with
the policer window, and from the release before that for the other units,
whose RTL has not changed since. The groups were counted on earlier runs,
so a unit's groups need not add up to its count after. The policer window
costs as many flip-flops as the rest of the lookup engine, because every
entry is compared with every lookup in one cycle, and its summary RAM
takes four macros where the two kept frames took eight, so the engine's
area grew by 1,979 um2.

==================  ========  ========  =====================================================
unit                before    after     where they go now, and what changed
==================  ========  ========  =====================================================
``als_port_1g``     3,349     3,365     FIFO storage 1,680 (receive 8 and transmit 16
                                        entries), receive packer 104, each time copy about
                                        200; the read side's copies of the end marks add 16
``als_port_10g``    5,533     5,575     FIFO storage 3,360, the transmit line stage 103, the
                                        lane-4 delay and the deficit count 43, the packer's
                                        held stamp and its state 65; the receive MAC's
                                        registered CRC lane masks and the end-mark copies
                                        are new
``als_bufsys``      19,591    19,591    eleven ingress blocks 14,339 (assembly words 2,816,
                                        commit request headers 2,717, header bytes 2,464,
                                        lookup results 1,868), RAM wrapper registers 4,192
``als_cls``         6,081     12,455    the policer window 6,080 (32 entries of 190 bits,
                                        counted from the RTL) and its pipeline replace the
                                        two kept frames' pipeline; time unit 1,622, hash
                                        stage and its overflow CAM 1,013
``als_fwd``         8,529     8,529     queue heads and tails 2,464, held cells 528, command
                                        FIFOs 730, event queue 634
``als_timing``      22,913    23,143    egress guard pipelines 5,822, word FIFOs 3,598, TT
                                        request queues 3,008, time base 2,964; the grid's
                                        offset and length, the derivation's offset and the
                                        schedule engine's split adds are new
``als_regs``        10,470    10,474    counter banks in RAM macros; the RAM wrapper
                                        registers (at least 2,824) are most of what is left
``als_host``        766       766       the PCF receive-time FIFO's wrapper and the 64-bit
                                        time in each output beat
``als_sync``        2,994     2,994     frame side 1,498 (slot keys 425, sender ports 160,
                                        near flags of the relay lead 17), control side
                                        1,496 (median 192, time points about 400)
``als_top``         108,191   114,564   whole top
==================  ========  ========  =====================================================

The egress word FIFOs and TT request queues were not cut, because a buffer
read returns a whole 256-bit word and a 24-cycle launch spacing allows six
requests of one port within the 128-cycle lead.

Layout
------

``make pnr`` takes every unit through layout on its own: synthesis as
above, the stock OpenROAD flow of the ASAP7 platform on the router, a check
of the flow's reports, and a proof that the routed netlist equals the RTL.
It then runs the gate-level test of the whole top (below). The settings
are in ``syn/layout``: one ``config.mk`` for each kind of unit (``core``
for the seven units on the core clock alone, ``port_1g`` and
``port_10g``), the settings they share in ``common.mk``, and the
constraint file of the kind from ``syn``. Every result lands in
``build/pnr/UNIT``, and ``build/pnr/times.txt`` logs the run time of each
step. ``make pnr PNR_UNITS=als_fwd`` runs one unit.

Every unit went through whole, at the full sizes of the design. The four
units past 40,000 cells (``als_bufsys``, ``als_regs``, ``als_fwd`` and
``als_timing``) took 2.6 to 4.8 minutes each on three threads of a
loaded machine, so none had to be reduced or split.

The floorplan is square, with the cells and macros at 40% of the core
area in the core units and 50% in the port blocks. The macro placer puts
the RAM macros with a halo of 2 um. The flow then places the cells, builds
the clock tree, repairs setup, slew and hold, routes globally and in
detail, and fills the rows. Every step times both corners of the platform,
WC (slow, 0.63 V, 100 C) and BC (fast, 0.77 V, 25 C). The macros have one
Liberty view, which serves both. The constraint files still hold the
setup uncertainty of a tenth of each period, so a layout slack of zero
keeps that tenth in hand beyond the propagated clock tree. Hold repair
aims at 10 ps, because the first layout of ``als_sync`` came out of
routing with -0.2 ps into a macro's data pin, where the flow had repaired
to zero on estimated wires.

Two settings depart from the platform's defaults:

- The macro LEF files are copies that ``syn/layout/macro_lefs.py`` writes
  into the build folder, in which each macro's M4 supply rectangles and
  M4 blockage begin 0.1 um from the edge that holds the pins instead of
  0.048 um. In the platform's views every signal pin lies 24 nm from a
  96 nm wide supply rectangle on the same layer, closer than the 72 nm
  that M4 asks beside wide metal, so every wire into a pin was a
  violation (347 in ``als_host``, which holds one macro). With the copies
  every unit routes without one. Nothing else of the views changes, and
  the macros stay empty in the GDS (``GDS_ALLOW_EMPTY``).
- ``als_bufsys`` has 7,807 ports. With the 2 um halo the macro placer put
  a column of its register files 6.5 um from the die's edge, and global
  routing could not take the ports behind it through that gap (1,567 nets
  over 1,195 tracks). Its macros get a 10 um halo, and it routes.

Just before the clock tree is built, once placement has buffered the
reset nets, the flow reads ``syn/als_resets.sdc`` (``PRE_CTS_TCL`` in
``common.mk``). It gives each reset input a maximum delay of a fifth and a
minimum delay of a twentieth of the period of the clock that releases it,
as for the data ports:

==================  ============  ==============
reset input         clock         max / min (ps)
==================  ============  ==============
``rst_n``           core          555.6 / 138.9
``gmii_rx_rst_n``   ``gmii_rx``   1,600 / 400
``gmii_tx_rst_n``   ``gmii_tx``   1,600 / 400
``xgmii_rx_rst_n``  ``xgmii_rx``  1,280 / 320
``xgmii_tx_rst_n``  ``xgmii_tx``  1,280 / 320
==================  ============  ==============

A unit's ``rst_n`` comes from the core reset synchronizer at the top, so
it is launched by a flop on ``clk``. With these delays the router's timer
checks recovery and removal at every asynchronous clear and preset, and
the repairs after the clock tree and after global routing fix them as they
fix setup and hold. The flow writes the constraints it holds into the SDC
of each later step, so the final report times them at both corners. In a
port block the core reset and the port resets reach only the block's own
reset synchronizers. Some of these take a reset of another clock (a port
reset into a synchronizer on ``clk``, and the reverse), and such a path is
held to the maximum delay of its crossing.

``syn/layout/check_layout.py`` fails a unit on an unrouted net, a DRC
violation left by the router, a negative setup or hold slack at either
corner, a port without a minimum or a maximum delay, a recovery or removal
check at either corner that is missing, unparsed or negative, or a missing
report or field. The recovery and removal checks are read twice, as the
worst over every asynchronous pin and as the worst from each reset input,
and the check prints each of them. The flow's final report runs
``syn/layout/final_checks.tcl``, which writes the worst path of every
clock at each corner, the worst recovery and removal checks, the ports
that lack a delay and the figures of the routed design. In the table,
cells are the standard cells and macros after layout, buffers and hold
cells included and fill, tap and decap cells left out. The area is their
cell area in square micrometres (macros in parentheses), and utilisation
is that area over the core area. Slacks are the worst of every clock of
the unit, in ps. The run time is that of the flow alone (synthesis takes
under a minute, and the proof is in the next table).

The figures below come from ``make pnr`` with ``PNR_GATE=no``, each call
from a clean clone of its commit. Five units were laid out on commit
6a35cf2 in two calls side by side, ``als_fwd`` on commit 76bd8aa,
``als_bufsys`` on commit 103c36c, ``als_timing`` on commit 9505c96, and
``als_cls`` on commit c8d9e45 alone. Each unit's RTL is the same at its
commit and at c8d9e45. Every net of every unit is routed and the router left no
DRC violation. Every setup, hold, recovery and removal slack is positive
at both corners. Every clock-domain crossing meets its maximum delay at
both corners. The worst at WC are the port resets into the core-clock
synchronizers of the port blocks (1,160.2 ps in ``als_port_1g``, 1,439.9
ps in ``als_port_10g``), because their input delay takes a fifth of the
port period out of a crossing limit of one core period. Of the crossings
from the core the worst keeps 2,088.8 ps (core to xgmii_rx).

================  =======  =======  ===============  =======  ========  =======  ========  =======  =============  =======
unit              commit     cells  area (macros)    util. %  WC setup  WC hold  BC setup  BC hold  unrouted, DRC  minutes
================  =======  =======  ===============  =======  ========  =======  ========  =======  =============  =======
``als_cls``       c8d9e45   93,058  37,209 (24,206)     41.6     293.7     50.3   1,044.4     16.3  0, 0               2.2
``als_bufsys``    103c36c  138,566  69,742 (52,569)     43.5      20.8     58.8     819.7     15.9  0, 0               3.2
``als_port_1g``   6a35cf2   15,045  2,202 (0)           52.6   1,160.2     49.4   1,164.6     19.9  0, 0               1.0
``als_port_10g``  6a35cf2   26,749  3,870 (0)           52.7   1,228.9     60.5   1,467.6     23.1  0, 0               1.0
``als_regs``      6a35cf2   74,796  35,151 (26,030)     42.6     738.7     49.5   1,113.0     12.0  0, 0               3.4
``als_host``      6a35cf2    3,706  768 (281)           44.2   1,028.2     69.4   1,290.0     18.1  0, 0               0.7
``als_fwd``       76bd8aa   78,971  42,647 (33,708)     43.1     176.1     57.1     899.5      8.0  0, 0               4.8
``als_timing``    9505c96  117,928  34,387 (16,854)     43.8     372.7     41.8     895.7     17.1  0, 0               2.6
``als_sync``      6a35cf2   21,752  3,663 (749)         43.1     356.6     50.1   1,179.5     14.3  0, 0               1.0
================  =======  =======  ===============  =======  ========  =======  ========  =======  =============  =======

The recovery and removal checks of the same runs, worst over every
asynchronous pin of the unit, in ps:

================  ===========  ==========  ===========  ==========
unit              WC recovery  WC removal  BC recovery  BC removal
================  ===========  ==========  ===========  ==========
``als_cls``             793.9       148.8      1,425.6       105.3
``als_bufsys``          214.7       158.5      1,143.0       106.3
``als_port_1g``       1,160.2        61.2      1,164.6        22.6
``als_port_10g``      1,439.9        61.5      1,467.6        23.1
``als_regs``          1,235.1       102.2      1,631.9        89.3
``als_host``          1,855.8        89.5      1,915.1       103.0
``als_fwd``           1,070.8       280.5      1,557.0       163.4
``als_timing``          765.2       136.4      1,387.4       108.9
``als_sync``          1,649.8        62.2      1,821.3        76.5
================  ===========  ==========  ===========  ==========

The flow ran with three threads a unit on a shared 8-core machine, with
two layouts and several simulations running beside each, so the run
times are those of a loaded machine.

Equivalence
~~~~~~~~~~~

Each routed netlist (``6_final.v``, without fill and tap cells) is proved
equal to the RTL of its unit by the equivalence checker. The reference is
written by synthesis from the same sources in the same run, with the
macros as black boxes that the proof compares at their pins, and the
inner stages of that synthesis guide the proof. The proof claims that
every power-up state of the netlist behaves as some power-up state of the
RTL, and registers may be merged or copied. Only a proof that finds the
two equal passes; a difference, an undecided proof or a proof that runs
past its budget of an hour fails the unit. In the port blocks, which have
three clocks, the check for glitches on clocks and resets is off, so
neither glitches nor the clock crossings are part of their proof. Every
proof of the run above found the unit equal to its RTL.

================  =======  ======  =======
unit              commit   result  seconds
================  =======  ======  =======
``als_cls``       c8d9e45  equal        26
``als_bufsys``    103c36c  equal        16
``als_port_1g``   6a35cf2  equal         6
``als_port_10g``  6a35cf2  equal         8
``als_regs``      6a35cf2  equal        29
``als_host``      6a35cf2  equal         2
``als_fwd``       76bd8aa  equal        26
``als_timing``    9505c96  equal        33
``als_sync``      6a35cf2  equal        11
================  =======  ======  =======

Gate level
~~~~~~~~~~

The last step of ``make pnr`` synthesizes the whole top flat, as ``make
synth`` does, and runs ``dv/tests/test_gate_top.py`` on that netlist in
the simulator, with the platform's RVT cell models and our RAM macro
models. No register, cell or macro model is given a start value, so the
run starts from unknowns everywhere, and the models run without their
timing. The test brings the switch up as the top-level tests do, with an
integration cycle of 5,000 ns to keep the run short, and sends one
TT frame each from a 1G port (port 0) to a 10G port (port 8), from port 8
to port 0, and from the host to port 0 and the host. The schedule
launches them on ports 0 and 8, and the test checks the frames and the
flow and transmit counters against the model. From the release of the
last reset to the end of the test it checks at every falling core clock
edge that each of these 26 outputs is 0 or 1: ``gmii0_tx_en`` to
``gmii7_tx_en``, ``gmii0_tx_er`` to ``gmii7_tx_er``, ``xgmii8_txc`` and
``xgmii9_txc`` (every lane), ``s_axis_tready``, ``m_axis_tvalid``, the
five handshake outputs of the register port (``s_axil_awready``,
``wready``, ``bvalid``, ``arready``, ``rvalid``) and ``irq``.

The test passed on the whole-top netlist of commit c8d9e45, run by
``tools/gate.sh`` as ``make pnr`` runs it but given the netlist of a
whole-top synthesis of the same RTL (``GATE_NETLIST``), which is byte for
byte the netlist of ``make synth`` on that commit: 26,026 ns of simulated
time in 37 minutes on a machine shared with a CI run and three long
random seeds, and 9,284 samples with every output known. The same test takes 8 seconds on the RTL.

Not done
--------

The units are laid out one by one, never the whole top, so the paths
between units are timed only through the port delays of each unit's
constraints. The router's own DRC check is the only one; there is no DRC
or LVS sign-off deck for ASAP7 beyond the flow's. ``make pnr`` is not part
of CI.
