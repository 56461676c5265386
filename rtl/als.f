+incdir+include
common/als_ram_sp.v
common/als_ram_1r1w.v
common/als_sync_bit.v
common/als_sync_pulse.v
common/als_rst_sync.v
common/als_clk_gate.v
port/als_afifo_control.v
port/als_afifo.v
port/als_mac_crc.v
port/als_mac_rx_pack.v
port/als_mac_rx_1g.v
port/als_mac_rx_10g.v
port/als_mac_tx_edit.v
port/als_mac_tx_1g.v
port/als_mac_tx_10g.v
port/als_port_time.v
port/als_port_core.v
port/als_port_1g.v
port/als_port_10g.v
bufsys/als_bm_arbiter.v
bufsys/als_bm_alloc.v
bufsys/als_bm_ftab.v
bufsys/als_bm.v
bufsys/als_ingress_header.v
bufsys/als_ingress_receive.v
bufsys/als_ingress_commit.v
bufsys/als_ingress.v
bufsys/als_bufsys.v
cls/als_cls_arbiter.v
cls/als_cls_time.v
cls/als_cls_hash.v
cls/als_cls_police_entry.v
cls/als_cls_police.v
cls/als_cls_flow.v
cls/als_cls_response.v
cls/als_cls.v
fwd/als_fwd_fifo.v
fwd/als_rfilt_arbiter.v
fwd/als_rfilt_queue_full.v
fwd/als_rfilt_event_queue.v
fwd/als_rfilt_request.v
fwd/als_rfilt_verdict.v
fwd/als_rfilt_issue.v
fwd/als_rfilt_judge.v
fwd/als_rfilt_admit.v
fwd/als_rfilt_out.v
fwd/als_rfilt.v
fwd/als_qm_free.v
fwd/als_qm_command_fifo.v
fwd/als_qm.v
fwd/als_fwd.v
timing/als_tbase.v
timing/als_sched_table.v
timing/als_sched_visit.v
timing/als_sched.v
timing/als_egress_port.v
timing/als_egress.v
timing/als_timing.v
sync/als_sync_median.v
sync/als_sync_fsm.v
sync/als_sync_corr.v
sync/als_sync_point.v
sync/als_sync_deviation.v
sync/als_sync_events.v
sync/als_sync_judge.v
sync/als_sync_sequencer.v
sync/als_sync_ctrl.v
sync/als_sync_regs.v
sync/als_sync_filter.v
sync/als_sync_perm.v
sync/als_sync_relay.v
sync/als_sync_build.v
sync/als_sync.v
regs/als_regs_event_fifo.v
regs/als_regs_counter_update.v
regs/als_regs_counter_bank.v
regs/als_regs_counter_lanes.v
regs/als_regs_counter_access.v
regs/als_regs_counters.v
regs/als_regs_error_log.v
regs/als_regs_config.v
regs/als_regs_table.v
regs/als_regs.v
regs/als_host.v
als_top.v
