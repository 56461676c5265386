+incdir+../include
../common/als_ram_1r1w.v
als_fwd_fifo.v
als_rfilt_arb.v
als_rfilt_qfull.v
als_rfilt_evq.v
als_rfilt_prep.v
als_rfilt_judge.v
als_rfilt.v
als_qm_free.v
als_qm.v
als_fwd.v
