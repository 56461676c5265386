Synthesis
=========

Each design unit is synthesized alone, at the slow corner of the ASAP7 PDK,
against the clocks of the requirements: the core clock of 360 MHz (2,778 ps)
and, in the port blocks, the 125 MHz GMII clocks (8,000 ps) or the
156.25 MHz XGMII clocks (6,400 ps). ``make synth`` runs every unit, writes
the reports and netlist of each to ``build/synth/UNIT/`` and gathers the
figures below in ``build/synth/summary.txt``. ``make synth
SYNTH_UNITS=als_fwd`` runs one unit. The whole run takes about a minute on
eight cores.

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
                       ``als_fwd``, ``als_timing``: one core clock on ``clk``
``als_port_1g.sdc``    ``als_port_1g``: core, ``gmii_rx`` and ``gmii_tx``
``als_port_10g.sdc``   ``als_port_10g``: core, ``xgmii_rx`` and ``xgmii_tx``
``als_top.sdc``        ``als_top``: every clock of the switch (not run here)
=====================  ==========================================================

Times are in picoseconds, the unit of the ASAP7 libraries. The clocks of
one block are asynchronous groups, because they meet only in synchronizers
and asynchronous FIFOs. Every data port is given a fifth of the period of
its own clock outside the unit, as input delay or output delay. Reset
ports get no delay and stay untimed, because resets are not buffered
before placement. The GMII and XGMII data pins are timed to their receive
or transmit clock. Every other port of a port block is timed to the core
clock.

Results
-------

The figures were measured by one run of ``make synth`` over every unit,
on the RTL of the last commit with timing changes.
``build/synth/UNIT/sources.txt`` lists the blob id of every file that a
unit read. Cells include the macros, and the area is the Liberty cell area in
square micrometres, with the share of the macros in parentheses.

Two slack figures are given. The worst slack per clock comes from the
static timing report after synthesis, with ideal clocks and wire loads by
fan-out alone, so a net of high fan-out that placement would buffer shows
its full load. The estimate is the synthesis tool's own figure, which adds
an estimate of the layout (wires, clock tree and port buffers) and takes
such nets as buffered. Synthesis trades every spare picosecond for area,
so an estimate close to zero means that the clock was just met, not that
the unit is marginal. A negative timing report under a met estimate marks
a path that depends on buffering in layout.

==================  ======  ==========  ===================  ==============================  ============
unit                cells   flip-flops  area (macros)        worst slack per clock (ps)      estimate, ps
==================  ======  ==========  ===================  ==============================  ============
``als_cls``         19,267       4,406  24,186 (21,069)      core 40                         met, 27
``als_bufsys``      81,014      21,893  64,483 (51,787)      core 17                         met, 10
``als_port_1g``     18,991       4,878  2,895 (0)            core 1,347, gmii_rx 3,936,      met, 1,232
                                                             gmii_tx 3,499
``als_port_10g``    22,559       5,169  3,371 (0)            core 1,370, xgmii_rx 1,567,     met, 1
                                                             xgmii_tx 82
``als_regs``        70,209      18,485  30,036 (19,630)      core 15                         met, 9
``als_host``         1,275         331  182 (0)              core 1,175                      met, 1,282
``als_fwd``         36,392       8,402  36,505 (30,821)      core 24                         met, 7
``als_timing``      81,510      22,604  30,720 (16,511)      core 14                         met, 6
==================  ======  ==========  ===================  ==============================  ============

No unit has a latch. The macros are 13 in ``als_cls``, 33 in
``als_bufsys``, 72 in ``als_regs``, 112 in ``als_fwd`` and 24 in
``als_timing``.

Worst paths
-----------

These are the five endpoints of least slack in each unit, over all its
clocks, from the same timing report. The depth counts the cells between
the launching register or port and the capturing register.

================  =======================================  ======================================================  ========  =====
unit              start                                    end                                                     slack ps  depth
================  =======================================  ======================================================  ========  =====
``als_cls``       ``u_flow.u_config.g_macros.read_q``      ``u_flow.window_part_lo_s5[34]``                        40.0      43
``als_cls``       ``u_flow.u_config.g_macros.read_q``      ``u_flow.window_part_lo_s5[35]``                        43.1      43
``als_cls``       ``u_flow.u_config.g_macros.read_q``      ``u_flow.window_part_hi_s5[34]``                        45.8      51
``als_cls``       ``u_flow.u_config.g_macros.read_q``      ``u_flow.window_part_hi_s5[33]``                        65.8      50
``als_cls``       ``u_flow.u_config.g_macros.read_q``      ``u_flow.window_part_hi_s5[32]``                        91.1      50
``als_bufsys``    ``g_ingress[5].u_ingress.f_beat[0]``     ``g_ingress[5].u_ingress.asm_data[7]``                  17.0      37
``als_bufsys``    ``g_ingress[5].u_ingress.f_beat[0]``     ``g_ingress[5].u_ingress.asm_data[71]``                 17.0      37
``als_bufsys``    ``g_ingress[5].u_ingress.f_beat[0]``     ``g_ingress[5].u_ingress.asm_data[199]``                17.0      37
``als_bufsys``    ``g_ingress[5].u_ingress.f_beat[0]``     ``g_ingress[5].u_ingress.asm_data[135]``                17.0      37
``als_bufsys``    ``rxq_data[600]``                        ``g_ingress[8].u_ingress.tc_lo_borrow``                 28.6      35
``als_port_1g``   ``u_tx_fifo.u_wr_ptr_sync.sync_out[5]``  ``u_tx_fifo.fifo_mem[4][0]``                            1365.8    17
``als_port_1g``   ``u_tx_fifo.u_wr_ptr_sync.sync_out[5]``  ``u_tx_fifo.fifo_mem[4][1]``                            1365.8    17
``als_port_1g``   ``u_tx_fifo.u_wr_ptr_sync.sync_out[5]``  ``u_tx_fifo.fifo_mem[4][2]``                            1365.8    17
``als_port_1g``   ``u_tx_fifo.u_wr_ptr_sync.sync_out[5]``  ``u_tx_fifo.fifo_mem[4][3]``                            1365.8    17
``als_port_1g``   ``u_tx_fifo.u_wr_ptr_sync.sync_out[5]``  ``u_tx_fifo.fifo_mem[4][4]``                            1365.8    17
``als_port_10g``  ``u_tx_mac.u_edit.cur_index[2]``         ``u_tx_mac.xgmii_txd[57]``                              81.5      119
``als_port_10g``  ``u_tx_mac.u_edit.cur_index[2]``         ``u_tx_mac.xgmii_txd[49]``                              76.2      120
``als_port_10g``  ``u_tx_mac.u_edit.cur_index[2]``         ``u_tx_mac.xgmii_txd[41]``                              84.5      120
``als_port_10g``  ``u_tx_mac.u_edit.cur_index[2]``         ``u_tx_mac.tail_data[28]``                              94.7      120
``als_port_10g``  ``u_tx_mac.u_edit.cur_index[2]``         ``u_tx_mac.xgmii_txd[48]``                              95.9      119
``als_regs``      ``u_cnt.u_tx_hi.fwd2_s1``                ``u_cnt.u_tx_hi.wr_word_s2[95]``                        15.4      47
``als_regs``      ``u_cnt.u_tx_hi.fwd2_s1``                ``u_cnt.u_tx_hi.wr_word_s2[94]``                        21.9      47
``als_regs``      ``u_cnt.u_tx_hi.fwd2_s1``                ``u_cnt.u_tx_hi.wr_word_s2[93]``                        60.7      46
``als_regs``      ``u_cnt.sum_index[3]``                   ``u_cnt.sum_value[47]``                                 78.0      47
``als_regs``      ``u_cnt.u_tx_hi.fwd2_s1``                ``u_cnt.u_tx_hi.wr_word_s2[92]``                        85.2      46
``als_host``      ``s_axis_tkeep[3]``                      ``rx_buffer[0][69]``                                    1175.1    22
``als_host``      ``s_axis_tkeep[3]``                      ``rx_buffer[1][69]``                                    1175.1    22
``als_host``      ``s_axis_tkeep[3]``                      ``rx_buffer[0][70]``                                    1224.0    21
``als_host``      ``s_axis_tkeep[3]``                      ``rx_buffer[1][70]``                                    1224.2    21
``als_host``      ``s_axis_tkeep[3]``                      ``rx_dropping``                                         1268.5    20
``als_fwd``       ``q_pop_queue[4]``                       ``u_qm.room_big[5]``                                    24.2      33
``als_fwd``       ``q_pop_queue[4]``                       ``u_qm.room_big[12]``                                   24.2      33
``als_fwd``       ``q_pop_queue[4]``                       ``u_qm.room_big[23]``                                   24.2      33
``als_fwd``       ``q_pop_queue[4]``                       ``u_qm.room_big[28]``                                   24.2      33
``als_fwd``       ``q_pop_queue[4]``                       ``u_qm.room_big[39]``                                   24.2      33
``als_timing``    ``u_sched.u_table.tq_wdata[0]``          ``u_sched.u_table.u_ram_dispatch.g_macros.hold_q[33]``  14.4      28
``als_timing``    ``u_sched.u_table.tq_wdata[0]``          ``u_sched.u_table.u_ram_dispatch.g_macros.hold_q[34]``  14.4      28
``als_timing``    ``u_sched.u_table.tq_wdata[0]``          ``u_sched.u_table.u_ram_dispatch.g_macros.hold_q[35]``  14.4      28
``als_timing``    ``u_sched.u_table.tq_wdata[0]``          ``u_sched.u_table.u_ram_dispatch.g_macros.hold_q[37]``  14.4      28
``als_timing``    ``u_sched.u_table.tq_wdata[0]``          ``u_sched.u_table.u_ram_dispatch.g_macros.hold_q[38]``  14.4      28
================  =======================================  ======================================================  ========  =====

In the first run ``als_cls``, ``als_bufsys``, ``als_fwd`` and
``als_timing`` missed the clock, and were changed as follows.

- ``als_cls`` (first -85 ps): the policer subtracted the flow time from
  the 48-bit TAT straight off the RAM wrapper's read mux, whose select
  drives 52 loads, and the window product and the policer's tau multiplied
  the configuration read data in the same way. The TAT difference is now
  taken in two halves with the upper half chosen by the borrow a cycle
  later, tau is multiplied from registered configuration, and the window
  product is taken in two parts that are summed with the offset. The
  policer still reads and writes its state within the four cycles of a
  slot. The round-robin pick of the slot arbiter, which came close to the
  clock on ``lkq_ready`` in one run, was rewritten as a mask.
- ``als_bufsys`` (first -226 ps): the ingress rewrote the time-stamp word
  (a 32-bit difference with a borrow choice) in the cycle the data
  arrived. The borrow is now registered and the upper half of the field is
  patched in the held first word one cycle later. Behind it, the buffer
  manager's reserves and quotas entered its accounting sums straight from
  the input ports (-133 ps). They are now registered on entry, and the free
  count no longer waits for the charge arithmetic.
- ``als_fwd`` (first -688 ps): the read enable and address of the
  flow-state RAM followed from the commit queue data through the arbiter
  in one cycle. A commit request is now registered after the arbiter and
  starts one cycle after its handshake, the queue room checks are
  registered, and an event starts no earlier than its second cycle of
  valid, so no input port reaches the RAM address through a select. The
  queue limits of the queue manager are registered on entry. After that the
  queue manager still added the admitted cells to ``held_cells`` behind the
  admission decision (-86 ps), and its refill check (``refill_fix``, -30
  ps) and link RAM write address (-16 ps) went through a 44-way select of
  the appended queue. The admitted cells are now added one cycle later,
  and the check of that cycle adds them to the frame's cells, against a
  room per queue (limit less cells) kept in registers. The pool counts
  take in an admission one cycle later as well, and a command is written
  into its FIFO whether or not a copy is granted, with only the pointer
  waiting for the grant. The appended port stays one-hot, so the tail of
  its queue is picked per port.
- ``als_timing`` (first -137 ps): the time base added ``cfg_tb_rate`` to
  the 40-bit accumulator straight from the input port, and
  ``cfg_icycle_len`` entered wide sums in the time base (``eff_base``, -95
  ps) and the schedule engine (``l2_start``, -95 ps). Both are now
  registered on entry, with ``cfg_sc_tt_en``, which reached the table RAM
  address. The paths that came up behind them were changed too. The next
  cycle boundary is no longer an adder behind the crossing decision, the
  cycle position takes its upper half a cycle late, the egress wire-free
  time and frame registers no longer wait for the pop grant, a head's
  launch offset is masked a stage early, and the schedule table read
  address is formed for both outcomes of ``sev_ready`` and chosen last.

Not done
--------

These results come from synthesis alone. There was no place and route,
so the slacks rest on estimated wires and ideal clocks. Hold time was
not analysed. The netlists were not checked for equivalence with the RTL.
Only the slow corner was run. The whole top level (``als_top``) was not
synthesized, so the paths between units were not timed, and the port
delays of a fifth of the period are a budget, not a measurement of the
neighbouring units.
