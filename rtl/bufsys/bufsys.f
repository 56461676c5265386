+incdir+../include
../common/als_ram_sp.v
../common/als_ram_1r1w.v
als_bm_arbiter.v
als_bm_alloc.v
als_bm_ftab.v
als_bm.v
als_ingress_header.v
als_ingress_receive.v
als_ingress_commit.v
als_ingress.v
als_bufsys.v
