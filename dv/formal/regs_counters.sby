[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 14

[engines]
# sby adds -l (per-output time slices by the wall clock, so the steps
# vary with the machine's load); the second -l turns it off, so the proof
# takes the same steps on every run
prove: abc pdr -l
cover: smtbmc yices

[script]
read_verilog -sv -formal -I . als_ram_1r1w.v als_regs_event_fifo.v als_regs_counter_update.v als_regs_counter_bank.v als_regs_counter_lanes.v als_regs_counter_access.v als_regs_counters.v als_regs_counters_formal.sv
hierarchy -check -top als_regs_counters_formal
proc
cutpoint t:$paramod$*als_ram_1r1w* t:$paramod$*als_regs_counter_update*
flatten
hierarchy -top als_regs_counters_formal
splitcells
splitnets
opt_clean
prep -top als_regs_counters_formal
check -assert
memory_map
async2sync
cover: cutpoint w:*clear_busy
techmap
opt -fast
setundef -anyseq

[files]
../../rtl/include/als_params.vh
../../rtl/include/als_frame.vh
../../rtl/include/als_if.vh
../../rtl/include/als_events.vh
../../rtl/include/als_regmap.vh
../../rtl/include/als_ram_tiling.vh
../../rtl/common/als_ram_1r1w.v
../../rtl/regs/als_regs_event_fifo.v
../../rtl/regs/als_regs_counter_update.v
../../rtl/regs/als_regs_counter_bank.v
../../rtl/regs/als_regs_counter_lanes.v
../../rtl/regs/als_regs_counter_access.v
../../rtl/regs/als_regs_counters.v
als_regs_counters_formal.sv
