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
read_slang --std 1800-2017 -I . -G CELL_ADDR_W=3 als_ram_sp.v als_bm_ftab.v als_bm_ftab_formal.sv --top als_bm_ftab_formal
prep -top als_bm_ftab_formal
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
../../rtl/common/als_ram_sp.v
../../rtl/bufsys/als_bm_ftab.v
als_bm_ftab_formal.sv
