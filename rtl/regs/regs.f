+incdir+../include
../common/als_ram_1r1w.v
als_regs_event_fifo.v
als_regs_counter_update.v
als_regs_counter_bank.v
als_regs_counter_lanes.v
als_regs_counter_access.v
als_regs_counters.v
als_regs_error_log.v
als_regs_config.v
als_regs_table.v
als_regs.v
als_host.v
