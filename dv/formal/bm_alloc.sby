[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --std 1800-2017 -I . -G CELL_ADDR_W=2 als_ram_1r1w.v als_bm_alloc.v als_bm_alloc_formal.sv --top als_bm_alloc_formal
prep -flatten -top als_bm_alloc_formal
cutpoint w:u_alloc.step_pre_ok w:u_alloc.step_class_ok w:u_alloc.charge_ok
opt_clean
check -assert
memory_map
async2sync
setundef -anyseq

[files]
../../rtl/include/als_params.vh
../../rtl/include/als_frame.vh
../../rtl/include/als_if.vh
../../rtl/include/als_bufsys.vh
../../rtl/include/als_ram_tiling.vh
../../rtl/common/als_ram_1r1w.v
../../rtl/bufsys/als_bm_alloc.v
als_bm_alloc_formal.sv
als_bm_free_places.svh
