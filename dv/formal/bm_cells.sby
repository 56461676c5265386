[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 22

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --std 1800-2017 -I . als_ram_1r1w.v als_ram_sp.v als_bm_arbiter.v als_bm_alloc.v als_bm_ftab.v als_bm.v als_bm_cells_formal.sv --top als_bm_cells_formal
prep -flatten -top als_bm_cells_formal
cutpoint w:u_bm.u_alloc.step_pre_ok w:u_bm.u_alloc.step_class_ok w:u_bm.u_alloc.charge_ok
cutpoint w:u_bm.u_arbiter.grant_valid w:u_bm.u_arbiter.grant_index
opt_clean
check -assert
memory_map
opt_clean
async2sync
techmap t:$shiftx t:$shift t:$bmux
setundef -anyseq

[files]
../../rtl/include/als_params.vh
../../rtl/include/als_frame.vh
../../rtl/include/als_if.vh
../../rtl/include/als_bufsys.vh
../../rtl/include/als_ram_tiling.vh
../../rtl/common/als_ram_1r1w.v
../../rtl/common/als_ram_sp.v
../../rtl/bufsys/als_bm_arbiter.v
../../rtl/bufsys/als_bm_alloc.v
../../rtl/bufsys/als_bm_ftab.v
../../rtl/bufsys/als_bm.v
als_bm_cells_formal.sv
als_bm_free_places.svh
