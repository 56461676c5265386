[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
# sby adds -l (per-output time slices by the wall clock, so the steps
# vary with the machine's load); the second -l turns it off, so the proof
# takes the same steps on every run
prove: abc pdr -l
cover: smtbmc yices

[script]
read_slang --std 1800-2017 als_sync_fsm.v als_sync_fsm_formal.sv --top als_sync_fsm_formal
prep -top als_sync_fsm_formal
check -assert

[files]
../../rtl/include/als_params.vh
../../rtl/include/als_sync.vh
../../rtl/sync/als_sync_fsm.v
als_sync_fsm_formal.sv
