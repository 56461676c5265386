[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 26
cover: mode cover
cover: depth 20

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_verilog -sv -formal -I . als_ram_1r1w.v als_bm_alloc.v als_bm_alloc_formal.sv
chparam -set CELL_ADDR_W 2 als_bm_alloc_formal
prep -top als_bm_alloc_formal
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
