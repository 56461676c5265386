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
read_verilog -sv -formal -I . als_ram_1r1w.v als_fwd_fifo.v als_rfilt_arbiter.v als_rfilt_queue_full.v als_rfilt_event_queue.v als_rfilt_request.v als_rfilt_verdict.v als_rfilt_issue.v als_rfilt_judge.v als_rfilt_admit.v als_rfilt_out.v als_rfilt.v als_rfilt_formal.sv
chparam -set FLOW_W_P 1 als_rfilt_formal
prep -top als_rfilt_formal
opt_clean
check -assert
memory_map
async2sync
flatten
techmap
opt -fast
setundef -anyseq

[files]
../../rtl/include/als_params.vh
../../rtl/include/als_frame.vh
../../rtl/include/als_if.vh
../../rtl/include/als_events.vh
../../rtl/include/als_regmap.vh
../../rtl/include/als_fwd_tables.vh
../../rtl/include/als_popcount.vh
../../rtl/include/als_ram_tiling.vh
../../rtl/common/als_ram_1r1w.v
../../rtl/fwd/als_fwd_fifo.v
../../rtl/fwd/als_rfilt_arbiter.v
../../rtl/fwd/als_rfilt_queue_full.v
../../rtl/fwd/als_rfilt_event_queue.v
../../rtl/fwd/als_rfilt_request.v
../../rtl/fwd/als_rfilt_verdict.v
../../rtl/fwd/als_rfilt_issue.v
../../rtl/fwd/als_rfilt_judge.v
../../rtl/fwd/als_rfilt_admit.v
../../rtl/fwd/als_rfilt_out.v
../../rtl/fwd/als_rfilt.v
als_rfilt_formal_unit.svh
als_rfilt_formal.sv
