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
read_verilog -sv -formal -I . als_ram_sp.v als_cls_arbiter.v als_cls_time.v als_cls_hash.v als_cls_police_entry.v als_cls_police.v als_cls_flow.v als_cls_response.v als_cls.v als_cls_formal.sv
hierarchy -check -top als_cls_formal
proc
cutpoint t:als_cls_hash t:als_cls_flow t:als_cls_time
flatten
hierarchy -top als_cls_formal
splitcells
splitnets
opt_clean
prep -top als_cls_formal
check -assert
memory_map
async2sync
cover: cutpoint w:*init_done
techmap
opt -fast
setundef -anyseq

[files]
../../rtl/include/als_params.vh
../../rtl/include/als_frame.vh
../../rtl/include/als_if.vh
../../rtl/include/als_events.vh
../../rtl/include/als_cls_tables.vh
../../rtl/include/als_ram_tiling.vh
../../rtl/common/als_ram_sp.v
../../rtl/cls/als_cls_arbiter.v
../../rtl/cls/als_cls_time.v
../../rtl/cls/als_cls_hash.v
../../rtl/cls/als_cls_police_entry.v
../../rtl/cls/als_cls_police.v
../../rtl/cls/als_cls_flow.v
../../rtl/cls/als_cls_response.v
../../rtl/cls/als_cls.v
als_cls_formal.sv
