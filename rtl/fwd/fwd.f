+incdir+../include
../common/als_ram_1r1w.v
als_fwd_fifo.v
als_rfilt_arbiter.v
als_rfilt_queue_full.v
als_rfilt_event_queue.v
als_rfilt_request.v
als_rfilt_verdict.v
als_rfilt_issue.v
als_rfilt_judge.v
als_rfilt_admit.v
als_rfilt_out.v
als_rfilt.v
als_qm_free.v
als_qm_command_fifo.v
als_qm.v
als_fwd.v
