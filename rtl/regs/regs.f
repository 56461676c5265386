+incdir+../include
../common/als_ram_1r1w.v
als_regs_evfifo.v
als_regs_cbank.v
als_regs_cnt.v
als_regs_elog.v
als_regs.v
als_host.v
