Unit interfaces
===============

The top level instantiates ten port blocks and seven core blocks. Their
ports are listed below exactly as ``rtl/als_top.v`` connects them, and a
unit that needs another port asks for a change to this page first. Widths
come from ``rtl/include/als_params.vh``; packed buses (``*_data``) are laid
out by ``rtl/include/als_if.vh`` and ``rtl/include/als_frame.vh``. Every
block runs on the core clock ``clk`` with the active-low asynchronous reset
``rst_n`` unless a port says otherwise. Per-port vectors hold port ``p`` at
bit ``p`` or at slice ``[p*W +: W]``.

Handshakes are valid and ready: a transfer happens in a cycle with both
high, and valid, once raised, stays high with stable data until the
transfer. The one exception is ``LKQ_ENDED``, which may rise while a
lookup request waits, so the lookup engine can serve a frame that has
ended ahead of the others. Event streams (``counter_event_*``, ``error_event_*``,
``*_pulse``) have no ready and are one cycle wide.

The table bus is not a valid and ready handshake. ``table_req_valid`` is a
one-cycle pulse, and the register block sends no new command until the
owner of the target has answered with its one-cycle ``table_done``. Owners
ignore commands for targets that are not theirs. Table data words hold
their fields as the owners' pages in ``doc/units/`` define them, and MAC
addresses hold the first byte on the wire in bits 47:40.

Top level
---------

``als_top`` has one clock and reset per domain. Port ``p`` of 0 to 7 uses
the names below with ``gmii<p>_``, and ports 8 and 9 with ``xgmii<p>_``.

.. code-block:: verilog

   input  clk, rst_n,                                   // core, 360 MHz
   input  gmii<p>_rx_clk, gmii<p>_rx_rst_n, [7:0] gmii<p>_rxd, gmii<p>_rx_dv, gmii<p>_rx_er,
   input  gmii<p>_tx_clk, gmii<p>_tx_rst_n,
   output [7:0] gmii<p>_txd, gmii<p>_tx_en, gmii<p>_tx_er,
   input  xgmii<p>_rx_clk, xgmii<p>_rx_rst_n, [63:0] xgmii<p>_rxd, [7:0] xgmii<p>_rxc,
   input  xgmii<p>_tx_clk, xgmii<p>_tx_rst_n,
   output [63:0] xgmii<p>_txd, [7:0] xgmii<p>_txc,
   input  [63:0] s_axis_tdata, [7:0] s_axis_tkeep, s_axis_tvalid, s_axis_tlast,
   input  [HOST_TUSER_IN_W-1:0] s_axis_tuser, output s_axis_tready,
   output [63:0] m_axis_tdata, [7:0] m_axis_tkeep, m_axis_tvalid, m_axis_tlast,
   output [HOST_TUSER_OUT_W-1:0] m_axis_tuser, input m_axis_tready,
   input  [15:0] s_axil_awaddr, [2:0] s_axil_awprot, s_axil_awvalid, output s_axil_awready,
   input  [31:0] s_axil_wdata, [3:0] s_axil_wstrb, s_axil_wvalid, output s_axil_wready,
   output [1:0] s_axil_bresp, s_axil_bvalid, input s_axil_bready,
   input  [15:0] s_axil_araddr, [2:0] s_axil_arprot, s_axil_arvalid, output s_axil_arready,
   output [31:0] s_axil_rdata, [1:0] s_axil_rresp, s_axil_rvalid, input s_axil_rready,
   output irq

Host input ``s_axis_tuser`` (sampled on the first beat of a frame) holds
the egress port mask in bits 10:0 and the directed flag in bit 11. A
directed frame skips the lookup and goes to that mask as best effort (or
as a PCF when its EtherType is the PCF EtherType). Host output
``m_axis_tuser`` (valid on every beat of a frame) holds the ingress port
in bits 3:0 and the delivery reason (``HOST_REASON_*``) in bits 5:4.

Port blocks
-----------

``als_port_1g #(.PORT(p))`` and ``als_port_10g #(.PORT(p))`` hold the
receive and transmit MACs, the two port time copies and the two
asynchronous FIFOs of one network port. The 10G block has the XGMII pins
in place of the GMII pins.

.. code-block:: verilog

   input  clk, rst_n,                         // core
   input  gmii_rx_clk, gmii_rx_rst_n,
   input  [7:0] gmii_rxd, input gmii_rx_dv, gmii_rx_er,
   input  gmii_tx_clk, gmii_tx_rst_n,
   output [7:0] gmii_txd, output gmii_tx_en, gmii_tx_er,
   // 10G instead: xgmii_rx_clk, xgmii_rx_rst_n, [63:0] xgmii_rxd, [7:0] xgmii_rxc,
   //              xgmii_tx_clk, xgmii_tx_rst_n, [63:0] xgmii_txd, [7:0] xgmii_txc
   output rx_queue_valid, input rx_queue_ready, output [RXB_W-1:0] rx_queue_data,
   output rx_queue_flush,                          // level: FIFO reset from either side
   input  tx_queue_valid, output tx_queue_ready, input [TXB_W-1:0] tx_queue_data,
   output tx_queue_flush,
   output tx_queue_lost_valid,                // end of a transmit flush
   output [TX_LOST_W-1:0] tx_queue_lost_count, // frames pushed and never started
   input  tb_sample_toggle,
   input  [TIME_W-1:0] tb_sample_local, tb_sample_offset, tb_sample_offset_next, tb_sample_offset_eff,
   input  [RATE_W-1:0] tb_sample_rate,
   output tx_late_pulse,                      // launch gate found its time passed
   output tx_abort_pulse,                     // frame cut by a FIFO reset
   output rx_drop_pulse                       // frame dropped whole by the receive MAC

``rx_queue_flush`` and ``tx_queue_flush`` are high in the core domain from the
moment either side's reset reaches the FIFO until both halves are empty
and running again. While ``rx_queue_flush`` is high the ingress drops the frame
in progress. While ``tx_queue_flush`` is high egress pushes nothing. In
the cycle after a flush of a transmit reset ends, ``tx_queue_lost_valid``
gives the number of frames whose header beat was pushed and whose start
never reached the pins, so egress can count them TX_ABORT. A flush of a
core reset reports nothing.

Buffer system
-------------

``als_bufsys`` holds the eleven ``als_ingress`` instances (port 10 is the
host) and ``als_bm``.

.. code-block:: verilog

   input  clk, rst_n, sys_ready,
   input  [10:0] rx_queue_valid, output [10:0] rx_queue_ready,
   input  [11*RXB_W-1:0] rx_queue_data, input [10:0] rx_queue_flush,
   input  [10:0] cfg_port_en,
   input  [15:0] cfg_rtag_etype, cfg_pcf_etype,
   input  [4*CELL_COUNT_W-1:0] cfg_quota,      // per class, index CLASS_*
   input  [CELL_COUNT_W-1:0] cfg_rsv_tt, cfg_rsv_pcf,
   input  [TIME_W-1:0] tb_local,
   output [10:0] lookup_request_valid, input [10:0] lookup_request_ready, output [11*LKQ_W-1:0] lookup_request_data,
   input  lookup_result_valid, input [LKR_W-1:0] lookup_result_data,
   output [10:0] commit_request_valid, input [10:0] commit_request_ready, output [11*CMQ_W-1:0] commit_request_data,
   input  reference_valid, output reference_ready, input [REF_W-1:0] reference_data,
   input  filter_release_valid, output filter_release_ready, input [REL_W-1:0] filter_release_data,
   input  [10:0] rd_req, input [11*CELL_W-1:0] rd_cell, input [10:0] rd_half,
   input  [10:0] rd_first, input [10:0] rd_race, output [10:0] rd_gnt,
   output rd_valid, output [PORT_W-1:0] rd_port, output rd_resp_half,
   output [BUF_WORD_W-1:0] rd_data, output [CELL_W-1:0] rd_next,
   input  egress_release_valid, output egress_release_ready, input [REL_W-1:0] egress_release_data,
   output [10:0] counter_event_valid, output [11*CEV_W-1:0] counter_event_data,
   output [CELL_COUNT_W-1:0] status_free_cells,
   output [4*CELL_COUNT_W-1:0] status_class_cells,
   output init_done

A read request names a cell and its half (word 0 or 1). The response
comes ``RD_LATENCY`` cycles after ``rd_gnt`` (a localparam of
``als_bm``, at most 4), carries the port and half, and on half 1 carries
the cell's link in ``rd_next``. ``reference_data`` writes the frame table entry
of a committed frame with its reference count, and a count of zero frees
the frame at once. A release returns ``REL_COUNT`` references.

Lookup engine
-------------

.. code-block:: verilog

   input  clk, rst_n,
   input  [10:0] lookup_request_valid, output [10:0] lookup_request_ready, input [11*LKQ_W-1:0] lookup_request_data,
   output lookup_result_valid, output [LKR_W-1:0] lookup_result_data,
   input  [10:0] cfg_port_en, cfg_port_es,
   input  [11*11-1:0] cfg_flood_mask,         // per ingress port
   input  [47:0] cfg_switch_mac,
   input  [15:0] cfg_pcf_etype,
   input  cfg_pcf_to_host,
   input  [31:0] tb_grid_length,              // ns, of the grid in force
   input  [TIME_W-1:0] tb_grid_offset, tb_cycle_start,
   input  [ICYCLE_W-1:0] tb_cycle_num,
   input  [TIME_W-1:0] tb_local,              // local time, for the policer
   input  schedule_bank_active, input [ICYCLE_W-1:0] schedule_bank_switch_cycle,
   input  table_req_valid, input [2:0] table_req_target, table_req_op,
   input  [15:0] table_req_addr, input [TBL_DATA_W-1:0] table_req_wdata,
   output table_done, output [1:0] table_status, output [TBL_DATA_W-1:0] table_rdata,
   output counter_event_valid, output [CEV_W-1:0] counter_event_data,
   output error_event_valid, output [EEV_W-1:0] error_event_data,
   output init_done

The lookup engine serves targets ``TBL_HASH`` and ``TBL_FLOW``; it
ignores requests for other targets. ``table_done`` is a one-cycle pulse.

Commit stage and queues
-----------------------

``als_fwd`` holds ``als_rfilt`` and ``als_qm``.

.. code-block:: verilog

   input  clk, rst_n,
   input  [10:0] commit_request_valid, output [10:0] commit_request_ready, input [11*CMQ_W-1:0] commit_request_data,
   output reference_valid, input reference_ready, output [REF_W-1:0] reference_data,
   output rel_valid, input rel_ready, output [REL_W-1:0] rel_data,
   input  schedule_event_valid, output schedule_event_ready, input [SEV_W-1:0] schedule_event_data,
   output event_done_valid, output [PORT_W-1:0] event_done_port,
   output launch_request_valid, input launch_request_ready, output [TTQ_W-1:0] launch_request_data,
   output [QUEUES-1:0] queue_nonempty, output [QUEUES*QE_W-1:0] queue_head,
   input  queue_pop_valid, input [QUEUE_W-1:0] queue_pop_index,
   input  [10:0] cfg_port_es, cfg_port_hold,
   input  [15:0] cfg_seq_window, input [7:0] cfg_seq_resync,
   input  [QPOOL_W-1:0] cfg_pool_rsv_pcf, cfg_pool_rsv_race,
   input  [QUEUES*CELL_COUNT_W-1:0] cfg_qlim_cells,
   input  [ICYCLE_W-1:0] tb_cycle_num, input tb_cycle_pulse,
   input  table_req_valid, input [2:0] table_req_target, table_req_op,
   input  [15:0] table_req_addr, input [TBL_DATA_W-1:0] table_req_wdata,
   output table_done, output [1:0] table_status, output [TBL_DATA_W-1:0] table_rdata,
   output [1:0] counter_event_valid, output [2*CEV_W-1:0] counter_event_data,
   output [CEV_LOST_W-1:0] counter_event_lost,        // refusals not counted, to CNT_LOST
   output error_event_valid, output [EEV_W-1:0] error_event_data,
   output [QPOOL_W:0] status_pool_free,
   output init_done,
   input  cfg_sync_en,
   output pcf_capture_valid, output [PCFC_W-1:0] pcf_capture_data,
   output host_pcf_push_valid, output [TIME_W-1:0] host_pcf_push_time,
   input  host_pcf_room

``pcf_capture_valid`` is a one-cycle pulse for each PCF from a network port
that a good commit takes while ``cfg_sync_en`` is high; such a PCF gets
no copy other than the host's. ``host_pcf_push_valid`` is a one-cycle pulse
for each admitted host copy with reason PCF and carries its receive time.
A host copy with reason PCF is admitted only while ``host_pcf_room`` is high,
and is otherwise refused and counted like a full queue.

``event_done_valid`` is raised in the cycle a schedule event is finished,
either because its launch request was taken by egress or because it
missed; the schedule engine clears that port's pending launch then.
A pop removes the head of one queue; that queue's ``queue_nonempty`` may drop
for up to two cycles while its head register is refilled.

Timing and egress
-----------------

``als_timing`` holds ``als_tbase``, ``als_sched`` and ``als_egress``.

.. code-block:: verilog

   input  clk, rst_n,
   input  [RATE_W-1:0] cfg_tb_rate,           // ns per core cycle, 32 fraction bits
   input  [31:0] cfg_icycle_len,              // ns
   input  [2:0] cfg_cluster_k,
   input  cfg_tb_corr_valid, input [TIME_W-1:0] cfg_tb_corr_offset,  // signed step
   output [TIME_W-1:0] tb_local, tb_cluster, tb_offset, tb_cycle_start,
   output [TIME_W-1:0] tb_grid_offset, output [31:0] tb_grid_length,  // go with tb_cycle_start
   output [FULL_NS_W-1:0] tb_cluster_ns,      // full width, for status
   output [ICYCLE_W-1:0] tb_cycle_num, output tb_cycle_pulse,
   output tb_sample_toggle,
   output [TIME_W-1:0] tb_sample_local, tb_sample_offset, tb_sample_offset_next, tb_sample_offset_eff,
   output [RATE_W-1:0] tb_sample_rate,
   input  cfg_sc_switch_req, cfg_sc_tt_en,
   output schedule_bank_active, schedule_switch_pending,
   output [ICYCLE_W-1:0] schedule_bank_switch_cycle,
   input  table_req_valid, input [2:0] table_req_target, table_req_op,
   input  [15:0] table_req_addr, input [TBL_DATA_W-1:0] table_req_wdata,
   output table_done, output [1:0] table_status, output [TBL_DATA_W-1:0] table_rdata,
   output schedule_event_valid, input schedule_event_ready, output [SEV_W-1:0] schedule_event_data,
   input  event_done_valid, input [PORT_W-1:0] event_done_port,
   input  launch_request_valid, output launch_request_ready, input [TTQ_W-1:0] launch_request_data,
   input  [QUEUES-1:0] queue_nonempty, input [QUEUES*QE_W-1:0] queue_head,
   output queue_pop_valid, output [QUEUE_W-1:0] queue_pop_index,
   output [10:0] rd_req, output [11*CELL_W-1:0] rd_cell, output [10:0] rd_half,
   output [10:0] rd_first, output [10:0] rd_race, input [10:0] rd_gnt,
   input  rd_valid, input [PORT_W-1:0] rd_port, input rd_resp_half,
   input  [BUF_WORD_W-1:0] rd_data, input [CELL_W-1:0] rd_next,
   output egress_release_valid, input egress_release_ready, output [REL_W-1:0] egress_release_data,
   output [10:0] tx_queue_valid, input [10:0] tx_queue_ready, output [11*TXB_W-1:0] tx_queue_data,
   input  [10:0] tx_queue_flush,
   input  [10:0] tx_queue_lost_valid, input [11*TX_LOST_W-1:0] tx_queue_lost_count,  // host bit tied off
   input  [10:0] cfg_port_shuffle,
   input  pcf_win_valid, input [TIME_W-1:0] pcf_win_start, pcf_win_end,
   input  [9:0] pcf_win_ports,
   input  sync_corr_valid, input [TIME_W-1:0] sync_corr_offset,  // signed step
   input  sync_load_valid, input [TIME_W-1:0] sync_load_offset,  // new offset
   input  [ICYCLE_W-1:0] sync_load_cycle, input [TIME_W-1:0] sync_load_start,
   input  [RATE_W-1:0] sync_rate_adj,         // signed, added to cfg_tb_rate
   output tb_corr_refused_valid, output tb_corr_refused_source,  // 0 register, 1 sync
   output [10:0] counter_event_valid, output [11*CEV_W-1:0] counter_event_data,
   output init_done

The time samples follow ``tb_sample_toggle``: every toggle announces a new
sample, which stays stable for at least ``SAMPLE_HOLD_CYCLES`` core
cycles. ``tb_sample_local`` is local time in the cycle of the toggle. The
offset in force is ``tb_sample_offset``, and ``tb_sample_offset_next`` takes its
place when local time reaches ``tb_sample_offset_eff`` (equal offsets when no
step is pending). Local time is never stepped; cluster time is local time
plus the offset. The PCF dispatch window (cluster time) comes from the
synchronization unit and applies to the ports in ``pcf_win_ports`` that
are in timely-block mode. A step on ``sync_corr_valid`` that comes in the
first quarter of an integration cycle is applied at that cycle's
correction point. A pulse on ``sync_load_valid`` replaces the offset, the
cycle number and the cycle start at once (within a few cycles), unless TT
is enabled, in which case it is refused with source 1. The spacing rule of
two core cycles holds per source.

Register block and host port
----------------------------

``als_regs`` holds every ``cfg_*`` register above and reads every
``status_*`` output, the time base and the schedule status. It masters the
table bus and collects the counter and error streams.

.. code-block:: verilog

   input  clk, rst_n,
   // AXI4-Lite slave s_axil_* as at the top level
   output irq, output sys_ready,
   output table_req_valid, output [2:0] table_req_target, table_req_op,
   output [15:0] table_req_addr, output [TBL_DATA_W-1:0] table_req_wdata,
   input  table_cls_done, input [1:0] table_cls_status, input [TBL_DATA_W-1:0] table_cls_rdata,
   input  table_fwd_done, input [1:0] table_fwd_status, input [TBL_DATA_W-1:0] table_fwd_rdata,
   input  table_timing_done, input [1:0] table_timing_status, input [TBL_DATA_W-1:0] table_timing_rdata,
   input  [CEV_STREAMS-1:0] counter_event_valid, input [CEV_STREAMS*CEV_W-1:0] counter_event_data,
   input  [CEV_LOST_W-1:0] fwd_counter_event_lost,    // from als_fwd, added to CNT_LOST
   input  [EEV_STREAMS-1:0] error_event_valid, input [EEV_STREAMS*EEV_W-1:0] error_event_data,
   input  [9:0] tx_late_pulse, tx_abort_pulse, rx_drop_pulse,
   input  table_sync_done, input [1:0] table_sync_status, input [TBL_DATA_W-1:0] table_sync_rdata,
   output sync_reg_wr_valid, output [7:0] sync_reg_wr_addr,
   output [31:0] sync_reg_wr_data, output [3:0] sync_reg_wr_strb,
   input  sync_reg_wr_error,
   output sync_reg_rd_valid, output [7:0] sync_reg_rd_addr,
   input  [31:0] sync_reg_rd_data, input sync_reg_rd_error,
   input  sync_state_pulse,
   input  tb_corr_refused_valid, tb_corr_refused_source,
   input  [2:0] init_done,                    // lookup, commit, timing
   // status: status_free_cells, status_class_cells, status_pool_free, tb_cluster_ns,
   //         tb_cycle_num, schedule_bank_active, schedule_switch_pending
   // configuration: every cfg_* output listed for the other blocks

The counter streams are, in order, the eleven ingress streams, the lookup
engine, the two commit-stage streams, the eleven egress streams and the
two streams of the synchronization unit (``CEV_STREAMS`` = 27). The error
streams are the lookup engine, the commit stage and the synchronization
unit (``EEV_STREAMS`` = 3). Addresses 0x800 to 0x8FF go to the
synchronization unit's registers: a write is a one-cycle
``sync_reg_wr_valid`` with ``sync_reg_wr_error`` answered in the same
cycle, and a read is a one-cycle ``sync_reg_rd_valid`` whose data and error
come in the next cycle. Events on ``tx_abort_pulse`` that come before the
counter clear has ended are held, one per port, and counted after it.
``sys_ready`` rises once every ``init_done`` is high and the counter RAM
is clear.

``als_host`` bridges the host AXI4-Stream to port 10.

.. code-block:: verilog

   input  clk, rst_n, sys_ready,
   // s_axis_* and m_axis_* as at the top level
   output rx_queue_valid, input rx_queue_ready, output [RXB_W-1:0] rx_queue_data,
   input  tx_queue_valid, output tx_queue_ready, input [TXB_W-1:0] tx_queue_data,
   input  cfg_pcf_to_host,
   input  pcf_frame_valid, output pcf_frame_ready, input [RXB_W-1:0] pcf_frame_data,
   input  host_pcf_push_valid, input [TIME_W-1:0] host_pcf_push_time,
   output host_pcf_room

The host ingress stream carries the host's frames and the PCFs that the
synchronization unit sends (``pcf_frame_*``, receive FIFO beats with a host
header beat), taken whole, the unit's first when both wait at a frame
boundary. ``s_axis_tready`` stays low while a frame of the unit is taken.
Each ``host_pcf_push_valid`` stores a receive time, and each frame of reason
PCF sent on ``m_axis`` takes the oldest one into ``m_axis_tuser[79:16]``.
``host_pcf_room`` is high while at least four entries are free.

Synchronization unit
--------------------

``als_sync`` holds the PCF filter, the permanence slots, the relay queue,
the frame builder, the compression and median, the state machine, the
correction and rate logic, and its own registers (0x800 to 0x8FF) so that
its flip-flop count includes them.

.. code-block:: verilog

   input  clk, rst_n, sys_ready,
   input  pcf_capture_valid, input [PCFC_W-1:0] pcf_capture_data,   // from als_fwd
   output sync_en,                                          // SYNC_CTRL.EN
   output pcf_frame_valid, input pcf_frame_ready, output [RXB_W-1:0] pcf_frame_data,  // to als_host
   input  [TIME_W-1:0] tb_local, tb_cluster, tb_offset, tb_cycle_start,
   input  [TIME_W-1:0] tb_grid_offset,          // goes with tb_cycle_start
   input  [ICYCLE_W-1:0] tb_cycle_num, input tb_cycle_pulse,
   input  [31:0] cfg_icycle_len, input [RATE_W-1:0] cfg_tb_rate,
   input  [47:0] cfg_switch_mac, input [15:0] cfg_pcf_etype,
   output sync_corr_valid, output [TIME_W-1:0] sync_corr_offset,
   output sync_load_valid, output [TIME_W-1:0] sync_load_offset,
   output [ICYCLE_W-1:0] sync_load_cycle, output [TIME_W-1:0] sync_load_start,
   input  tb_corr_refused_valid, tb_corr_refused_source,
   output [RATE_W-1:0] sync_rate_adj,
   output pcf_win_valid, output [TIME_W-1:0] pcf_win_start, pcf_win_end,
   output [9:0] pcf_win_ports,
   input  reg_wr_valid, input [7:0] reg_wr_addr, input [31:0] reg_wr_data,
   input  [3:0] reg_wr_strb, output reg_wr_error,
   input  reg_rd_valid, input [7:0] reg_rd_addr,
   output [31:0] reg_rd_data, output reg_rd_error,
   input  table_req_valid, input [2:0] table_req_target, table_req_op,
   input  [15:0] table_req_addr, input [TBL_DATA_W-1:0] table_req_wdata,
   output table_done, output [1:0] table_status, output [TBL_DATA_W-1:0] table_rdata,
   output [1:0] counter_event_valid, output [2*CEV_W-1:0] counter_event_data,
   output error_event_valid, output [EEV_W-1:0] error_event_data,
   output state_pulse                                       // IRQ_STATUS.SYNC_STATE

The PCFs of ``pcf_frame_*`` carry ``HRX_TC_READY`` in their header beat, and
their transparent clock field holds the received value minus the receive
time (relays) or minus the local time of the dispatch point (the unit's
own frames), so that the transmit MAC's add gives the residence time. The
ingress of port 10 leaves the field of such a frame unchanged. In
``als_top`` the net names are the port names with the prefix ``sync_``
where the other side's name differs (``sync_reg_*``, ``table_sync_*``,
``sync_state_pulse``).
