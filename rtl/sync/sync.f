+incdir+../include
../common/als_ram_1r1w.v
als_sync_median.v
als_sync_fsm.v
als_sync_corr.v
als_sync_point.v
als_sync_deviation.v
als_sync_events.v
als_sync_judge.v
als_sync_sequencer.v
als_sync_ctrl.v
als_sync_regs.v
als_sync_filter.v
als_sync_perm.v
als_sync_relay.v
als_sync_build.v
als_sync.v
