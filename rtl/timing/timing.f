+incdir+../include
../common/als_ram_sp.v
als_tbase.v
als_sched_table.v
als_sched_visit.v
als_sched.v
als_egress_port.v
als_egress.v
als_timing.v
