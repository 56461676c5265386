+incdir+../include
../common/als_ram_sp.v
../common/als_ram_1r1w.v
als_bm_arb.v
als_bm_alloc.v
als_bm_ftab.v
als_bm.v
als_ingress.v
als_bufsys.v
