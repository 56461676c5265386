[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_verilog -sv -formal -I . als_bm_alloc.v als_bm_alloc_block_formal.sv
prep -top als_bm_alloc_block_formal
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
../../rtl/bufsys/als_bm_alloc.v
als_bm_alloc_block_formal.sv
