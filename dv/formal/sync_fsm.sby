[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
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
