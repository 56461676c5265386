[tasks]
bmc
deep
queue
cover
queue_cover

[options]
bmc: mode bmc
bmc: depth 11
deep: mode bmc
deep: depth 12
queue: mode bmc
queue: depth 14
cover: mode cover
queue_cover: mode cover
queue_cover: depth 26
cover: depth 10

[engines]
bmc: abc bmc3
deep: abc bmc3
queue: abc bmc3
queue_cover: smtbmc yices
cover: smtbmc yices

[script]
bmc: read_slang --std 1800-2017 -I . als_ram_1r1w.v als_fwd_fifo.v als_qm_free.v als_qm_command_fifo.v als_qm.v als_qm_formal.sv --top als_qm_formal
cover: read_slang --std 1800-2017 -I . als_ram_1r1w.v als_fwd_fifo.v als_qm_free.v als_qm_command_fifo.v als_qm.v als_qm_formal.sv --top als_qm_formal
queue: read_slang --std 1800-2017 -I . -D ALS_QM_ONE_QUEUE als_ram_1r1w.v als_fwd_fifo.v als_qm_free.v als_qm_command_fifo.v als_qm.v als_qm_formal.sv --top als_qm_formal
queue_cover: read_slang --std 1800-2017 -I . -D ALS_QM_ONE_QUEUE als_ram_1r1w.v als_fwd_fifo.v als_qm_free.v als_qm_command_fifo.v als_qm.v als_qm_formal.sv --top als_qm_formal
deep: read_slang --std 1800-2017 -I . -D ALS_QM_ONE_TYPE als_ram_1r1w.v als_fwd_fifo.v als_qm_free.v als_qm_command_fifo.v als_qm.v als_qm_formal.sv --top als_qm_formal
prep -top als_qm_formal
check -assert
memory_map
async2sync
setundef -anyseq

[files]
../../rtl/include/als_params.vh
../../rtl/include/als_frame.vh
../../rtl/include/als_if.vh
../../rtl/include/als_fwd_tables.vh
../../rtl/include/als_popcount.vh
../../rtl/include/als_ram_tiling.vh
../../rtl/common/als_ram_1r1w.v
../../rtl/fwd/als_fwd_fifo.v
../../rtl/fwd/als_qm_free.v
../../rtl/fwd/als_qm_command_fifo.v
../../rtl/fwd/als_qm.v
als_qm_formal.sv
