[tasks]
fast
slow
cover

[options]
fast: mode prove
fast: depth 3
slow: mode prove
slow: depth 3
cover: mode cover
cover: depth 24

[engines]
fast: smtbmc yices
slow: smtbmc bitwuzla
cover: smtbmc yices

[script]
fast: read_slang --std 1800-2017 -I . -D ALS_ARBITER_FAST als_bm_arbiter.v als_bm_arbiter_formal.sv --top als_bm_arbiter_formal
cover: read_slang --std 1800-2017 -I . -D ALS_ARBITER_FAST als_bm_arbiter.v als_bm_arbiter_formal.sv --top als_bm_arbiter_formal
slow: read_slang --std 1800-2017 -I . als_bm_arbiter.v als_bm_arbiter_formal.sv --top als_bm_arbiter_formal
prep -top als_bm_arbiter_formal
check -assert
memory_map
opt_clean
async2sync
flatten
techmap t:$shiftx t:$shift
setundef -anyseq

[files]
../../rtl/include/als_params.vh
../../rtl/include/als_frame.vh
../../rtl/include/als_if.vh
../../rtl/include/als_bufsys.vh
../../rtl/bufsys/als_bm_arbiter.v
als_bm_arbiter_formal.sv
