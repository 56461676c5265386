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
one block are asynchronous groups, because they meet only in synchronizers
and asynchronous FIFOs. Every data port is given at most a fifth of the
period of its own clock outside the unit and at least a twentieth, as
maximum and minimum input or output delay, so setup is timed against the
first and hold against the second. Reset
ports get no delay and stay untimed, because resets are not buffered
before placement. The GMII and XGMII data pins are timed to their receive
or transmit clock. Every other port of a port block is timed to the core
clock.

Results
-------

The figures below come from one run of ``make synth`` over every unit and
the whole top on commit 0cb7706, in a clean clone of that commit, which
holds the final RTL of this release. The constraint files set a clock
uncertainty of a tenth of each period, so every slack below is what is
left beyond that tenth, and a unit that shows zero or more keeps the
margin that placement, routing and clock skew need.
``build/synth/UNIT/sources.txt`` lists the blob id of every file that a
unit read. Cells include the macros, and the area is the Liberty cell
area in square micrometres, with the share of the macros in parentheses.

==================  =======  ==========  ====================  ======================================
unit                cells    flip-flops  area (macros)         worst slack beyond the tenth (ps)
==================  =======  ==========  ====================  ======================================
``als_cls``          20,911       4,942  24,526 (21,069)       core 213.9
``als_bufsys``       74,953      19,833  63,473 (51,787)       core 90.4
``als_port_1g``      13,706       3,305  2,102 (0)             core 1,231.9, gmii_rx 2,326.2,
                                                               gmii_tx 2,453.3
``als_port_10g``     23,778       5,448  3,572 (0)             core 1,088.9, xgmii_rx 1,171.4,
                                                               xgmii_tx 1,336.6
``als_regs``         49,526      10,468  32,552 (25,501)       core 133.6
``als_host``          2,868         766  696 (275)             core 547.7
``als_fwd``          37,477       8,539  38,793 (33,023)       core 61.5
``als_timing``       81,465      22,719  30,742 (16,511)       core -30.4
``als_sync``         18,667       2,994  3,421 (734)           core 69.2
``als_top``         439,526     106,443  217,791 (148,900)     core 55.1, every port clock met
                                                               (least 486.6, xgmii8_rx)
==================  =======  ==========  ====================  ======================================

The synchronization unit, its configuration registers included, has 2,994
flip-flops against the limit of 3,000 for sixteen masters, and ``make
synth`` prints that count beside the limit. The whole top holds 287
macros. No unit has a latch, and no synthesis warning was left.

Every clock of the whole top keeps the tenth. To get there, the port
time copy, the register block's read mux and lost-event sum, the
synchronization unit and the time base's undo select were changed so
that no late or widely fanned-out select sits ahead of a wide sum.
Whole-top synthesis builds such sums as ripple chains where its own
layout estimate finds time, and leaves the buffers of high fan-out nets
to layout, so these paths had missed the tenth there while every unit
met it alone.

``als_timing`` alone misses the tenth by 30.4 ps, from
``cfg_icycle_len_q[2]`` to ``u_sched.lookahead_next[37]`` (36 cells).
That schedule path was not changed, and the unit's synthesis built it
again as a ripple chain after the time base's change. Splitting that sum
into kept halves made ``als_timing`` meet with 118.9 ps, but the whole
top then missed by 60.3 ps elsewhere (``u_sync.u_regs.accept_q[1]`` to
``u_sync.u_ctrl.status_members[14]``), so the split was not kept. The
miss is listed in the known issues. The layout of ``als_timing`` below
meets both corners.

Worst paths
-----------

The endpoint of least slack in each unit, from the same run. The depth
counts the cells between the launching register or port and the
capturing register.

================  ============================================================================  ========================================================  ========  =====
unit              start                                                                         end                                                       slack ps  depth
================  ============================================================================  ========================================================  ========  =====
``als_cls``       ``u_flow.u_police.g_macros.read_q``                                           ``u_flow.police_excess_high_borrow_s5[23]``               213.9     30
``als_bufsys``    ``rd_req[9]``                                                                 ``u_bm.access_address_s1[0]``                             90.4      32
``als_port_1g``   ``u_core.u_tx_fifo.u_write_pointer_sync.sync_out[4]``                                ``u_core.u_tx_fifo.fifo_storage[8][0]``                   1,231.9   15
``als_port_10g``  ``u_core.u_tx_fifo.u_write_pointer_sync.sync_out[5]``                                ``u_core.u_tx_fifo.fifo_storage[8][0]``                   1,088.9   15
``als_regs``      ``u_counters.g_stream_bank[2].u_bank.g_region[0].u_ram.g_macros.bank_q[0]``   ``u_counters.g_stream_bank[2].u_bank.write_word_s2[34]``  133.6     35
``als_host``      ``txq_data[67]``                                                              ``tx_buffer[0][68]``                                      547.7     10
``als_fwd``       ``u_rfilt.u_issue.hit_s2_s1``                                                 ``u_rfilt.u_judge.word_s2[128]``                          61.5      32
``als_timing``    ``cfg_icycle_len_q[2]``                                                       ``u_sched.lookahead_next[37]``                            -30.4     36
``als_sync``      ``tb_cluster[0]``                                                             ``u_ctrl.u_deviation.relative_low_r1[31]``                69.2      33
``als_top``       ``u_timing.u_sched.u_visit.visit_offset_s3[1][0]``                            ``u_timing.u_sched.u_visit.visit_launch_low_s4[1][31]``   55.1      62
================  ============================================================================  ========================================================  ========  =====

Flip-flops
----------

The requirements put least area first, so the flip-flops of every unit
were counted by register group and state that is read one entry at a
time was moved into the RAM wrappers where that saves flops. The figures
before are those of the previous release's ``make synth``, and those after
come from the run above. The groups were counted on earlier runs, so a
unit's groups need not add up to its count after.

==================  ========  ========  =====================================================
unit                before    after     where they go now, and what changed
==================  ========  ========  =====================================================
``als_port_1g``     4,878     3,305     FIFO storage 1,680 (receive 8 and transmit 16
                                        entries, halved), receive packer 104, each time
                                        copy about 200
``als_port_10g``    5,169     5,448     FIFO storage 3,360; the transmit line stage adds 103,
                                        the packer's held stamp and its state 65
``als_bufsys``      21,893    19,833    eleven ingress blocks 14,339 (assembly words 2,816,
                                        commit request headers 2,717, header bytes 2,464,
                                        lookup results 1,868), RAM wrapper registers 4,192;
                                        a 1G port keeps one write-queue word instead of a
                                        whole queue
``als_cls``         4,406     4,942     time unit 1,622 (844 before it kept four arrival
                                        cycle starts), flow stage 741, hash stage and its
                                        overflow CAM 1,013, RAM wrapper registers 866
``als_fwd``         8,402     8,539     queue heads and tails 2,464, held cells 528, command
                                        FIFOs 730, event queue 634; the copy of the queue
                                        limits and the list counts went (1,056)
``als_timing``      22,604    22,719    egress guard pipelines 5,822, word FIFOs 3,598, TT
                                        request queues 3,008, time base 2,964; the 22 list
                                        heads (1,144) now come from the schedule RAMs
``als_regs``        18,485    10,468    counter banks moved into RAM macros; the RAM
                                        wrapper registers (at least 2,824) are most of what
                                        is left
``als_host``        331       766       the PCF receive-time FIFO's wrapper and the 64-bit
                                        time in each output beat
``als_sync``        (new)     2,994     frame side 1,498 (slot keys 425, sender ports 160,
                                        near flags of the relay lead 17), control side
                                        1,494 (median 192, time points about 400)
``als_top``         120,147   106,443   whole top
==================  ========  ========  =====================================================

The egress word FIFOs and TT request queues were not cut, because a buffer
read returns a whole 256-bit word and a 24-cycle launch spacing allows six
requests of one port within the 128-cycle lead. The macro area of the
whole top grew from 139,818 to 148,900 square micrometres, mostly by the
read copies of the counter banks and the wider flow-state words.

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

Every unit went through whole, at the full sizes of the design. The three
units past 40,000 cells (``als_bufsys``, ``als_regs`` and ``als_timing``)
took 2.5 to 10 minutes each on three or four threads, so none had to be
reduced or split.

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

``syn/layout/check_layout.py`` fails a unit on an unrouted net, a DRC
violation left by the router, a negative setup or hold slack at either
corner, or a missing report or field. The flow's final report runs
``syn/layout/final_checks.tcl``, which writes the worst path of every
clock at each corner and the figures of the routed design. In the table,
cells are the standard cells and macros after layout, buffers and hold
cells included and fill, tap and decap cells left out. The area is their
cell area in square micrometres (macros in parentheses), and utilisation
is that area over the core area. Slacks are the worst of every clock of
the unit, in ps. The run time is that of the flow alone (synthesis takes
under a minute, and the proof is in the next table).

The figures below come from ``make pnr``, run from an export of commit
3f59f7d in two calls side by side (``PNR_UNITS`` with five and four units,
``PNR_GATE=no``). The units whose RTL changed after that commit were laid
out again from exports of later commits. Their rows name the last commit
that changed the RTL of the unit, and the other rows name 3f59f7d.
Every net of every unit is routed and the router left no DRC violation.
Every setup and hold slack is positive at both corners.
The hold repair added most of the cells beyond those of synthesis: 43,747
hold buffers in ``als_bufsys`` and up to 14,917 in each other unit with
macros, mostly on the paths into macro pins, which the macros' Liberty
views give a hold time of 50 ps.

================  =======  =======  ===============  =======  ========  =======  ========  =======  =============  =======
unit              commit     cells  area (macros)    util. %  WC setup  WC hold  BC setup  BC hold  unrouted, DRC  minutes
================  =======  =======  ===============  =======  ========  =======  ========  =======  =============  =======
``als_cls``       3f59f7d   30,663  25,656 (21,397)     41.4     588.2     55.3   1,006.3     17.9  0, 0               2.2
``als_bufsys``    3f59f7d  140,799  70,015 (52,569)     43.6      20.0     65.2     848.2     22.5  0, 0               9.8
``als_port_1g``   0350f52   14,534  2,152 (0)           52.8   1,312.2     61.6   1,621.9     23.3  0, 0               0.6
``als_port_10g``  0350f52   25,217  3,694 (0)           52.7   1,188.9     59.6   1,568.0     24.1  0, 0               1.3
``als_regs``      a2e7b28   75,051  35,140 (26,030)     42.5     703.2     51.8   1,095.7     12.2  0, 0               2.5
``als_host``      3f59f7d    3,706  768 (281)           44.2   1,028.2     69.4   1,290.0     18.1  0, 0               1.4
``als_fwd``       3f59f7d   76,526  42,470 (33,708)     43.1      87.2     55.8     867.8     17.0  0, 0               5.5
``als_timing``    bb2eb0a  108,901  33,352 (16,854)     43.0     445.6     41.5     938.2     15.1  0, 0               2.5
``als_sync``      6a93234   21,853  3,678 (749)         43.0     354.7     46.5   1,179.0     11.7  0, 0               0.7
================  =======  =======  ===============  =======  ========  =======  ========  =======  =============  =======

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
``als_cls``       3f59f7d  equal        30
``als_bufsys``    3f59f7d  equal        72
``als_port_1g``   0350f52  equal         3
``als_port_10g``  0350f52  equal        12
``als_regs``      a2e7b28  equal        27
``als_host``      3f59f7d  equal         4
``als_fwd``       3f59f7d  equal        24
``als_timing``    bb2eb0a  equal        25
``als_sync``      6a93234  equal         8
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

The test passed on the netlist of the working tree just after commit
23085ff, with changes to the port time copy, the time base and the
schedule engine then in progress, run by ``tools/gate.sh`` on that netlist
as ``make pnr`` runs it: 26,020 ns of simulated time in 43 minutes, and
9,282 samples with every output known. It passed again on the netlist of
``make synth`` on commit 3f59f7d, in 46 minutes, with every output
known. The same test takes 8 seconds on the RTL.

Not done
--------

The units are laid out one by one, never the whole top, so the paths
between units are timed only through the port delays of each unit's
constraints. The router's own DRC check is the only one; there is no DRC
or LVS sign-off deck for ASAP7 beyond the flow's. ``make pnr`` is not part
of CI.
