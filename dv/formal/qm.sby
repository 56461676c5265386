[tasks]
bmc
low
low_settle
high
high_settle
low_mixed
low_mixed_settle
high_mixed
high_mixed_settle
cover
queue_cover

[options]
bmc: mode bmc
bmc: depth 11
low: mode prove
low: depth 1
low_settle: mode prove
low_settle: depth 8
high: mode prove
high: depth 1
high_settle: mode prove
high_settle: depth 8
low_mixed: mode prove
low_mixed: depth 1
low_mixed_settle: mode prove
low_mixed_settle: depth 8
high_mixed: mode prove
high_mixed: depth 1
high_mixed_settle: mode prove
high_mixed_settle: depth 8
cover: mode cover
cover: depth 10
queue_cover: mode cover
queue_cover: depth 26

[engines]
bmc: abc bmc3
low: smtbmc yices
low_settle: smtbmc yices
high: smtbmc yices
high_settle: smtbmc yices
low_mixed: smtbmc yices
low_mixed_settle: smtbmc yices
high_mixed: smtbmc yices
high_mixed_settle: smtbmc yices
cover: smtbmc yices
queue_cover: smtbmc yices

[script]
bmc: read_slang --std 1800-2017 -I . -D ALS_QM_BOUNDED als_ram_1r1w.v als_fwd_fifo.v als_qm_free.v als_qm_command_fifo.v als_qm.v als_qm_formal.sv --top als_qm_formal
low: read_slang --std 1800-2017 -I . -D ALS_QM_TWO_TYPES -D ALS_QM_QTYPE=3 -D ALS_QM_SECOND_QTYPE=1 -D ALS_QM_TRACKED_PORT=10 -D ALS_QM_OTHER_PORT=0 -D ALS_QM_NO_SETTLE als_ram_1r1w.v als_fwd_fifo.v als_qm_free.v als_qm_command_fifo.v als_qm.v als_qm_formal.sv --top als_qm_formal
low_settle: read_slang --std 1800-2017 -I . -D ALS_QM_TWO_TYPES -D ALS_QM_QTYPE=3 -D ALS_QM_SECOND_QTYPE=1 -D ALS_QM_TRACKED_PORT=10 -D ALS_QM_OTHER_PORT=0 -D ALS_QM_INVARIANTS_PROVED als_ram_1r1w.v als_fwd_fifo.v als_qm_free.v als_qm_command_fifo.v als_qm.v als_qm_formal.sv --top als_qm_formal
high: read_slang --std 1800-2017 -I . -D ALS_QM_TWO_TYPES -D ALS_QM_QTYPE=0 -D ALS_QM_SECOND_QTYPE=2 -D ALS_QM_TRACKED_PORT=0 -D ALS_QM_OTHER_PORT=10 -D ALS_QM_NO_SETTLE als_ram_1r1w.v als_fwd_fifo.v als_qm_free.v als_qm_command_fifo.v als_qm.v als_qm_formal.sv --top als_qm_formal
high_settle: read_slang --std 1800-2017 -I . -D ALS_QM_TWO_TYPES -D ALS_QM_QTYPE=0 -D ALS_QM_SECOND_QTYPE=2 -D ALS_QM_TRACKED_PORT=0 -D ALS_QM_OTHER_PORT=10 -D ALS_QM_INVARIANTS_PROVED als_ram_1r1w.v als_fwd_fifo.v als_qm_free.v als_qm_command_fifo.v als_qm.v als_qm_formal.sv --top als_qm_formal
low_mixed: read_slang --std 1800-2017 -I . -D ALS_QM_TWO_TYPES -D ALS_QM_QTYPE=3 -D ALS_QM_SECOND_QTYPE=2 -D ALS_QM_TRACKED_PORT=10 -D ALS_QM_OTHER_PORT=0 -D ALS_QM_NO_SETTLE als_ram_1r1w.v als_fwd_fifo.v als_qm_free.v als_qm_command_fifo.v als_qm.v als_qm_formal.sv --top als_qm_formal
low_mixed_settle: read_slang --std 1800-2017 -I . -D ALS_QM_TWO_TYPES -D ALS_QM_QTYPE=3 -D ALS_QM_SECOND_QTYPE=2 -D ALS_QM_TRACKED_PORT=10 -D ALS_QM_OTHER_PORT=0 -D ALS_QM_INVARIANTS_PROVED als_ram_1r1w.v als_fwd_fifo.v als_qm_free.v als_qm_command_fifo.v als_qm.v als_qm_formal.sv --top als_qm_formal
high_mixed: read_slang --std 1800-2017 -I . -D ALS_QM_TWO_TYPES -D ALS_QM_QTYPE=0 -D ALS_QM_SECOND_QTYPE=1 -D ALS_QM_TRACKED_PORT=0 -D ALS_QM_OTHER_PORT=10 -D ALS_QM_NO_SETTLE als_ram_1r1w.v als_fwd_fifo.v als_qm_free.v als_qm_command_fifo.v als_qm.v als_qm_formal.sv --top als_qm_formal
high_mixed_settle: read_slang --std 1800-2017 -I . -D ALS_QM_TWO_TYPES -D ALS_QM_QTYPE=0 -D ALS_QM_SECOND_QTYPE=1 -D ALS_QM_TRACKED_PORT=0 -D ALS_QM_OTHER_PORT=10 -D ALS_QM_INVARIANTS_PROVED als_ram_1r1w.v als_fwd_fifo.v als_qm_free.v als_qm_command_fifo.v als_qm.v als_qm_formal.sv --top als_qm_formal
cover: read_slang --std 1800-2017 -I . -D ALS_QM_BOUNDED als_ram_1r1w.v als_fwd_fifo.v als_qm_free.v als_qm_command_fifo.v als_qm.v als_qm_formal.sv --top als_qm_formal
queue_cover: read_slang --std 1800-2017 -I . -D ALS_QM_ONE_QUEUE -D ALS_QM_BOUNDED als_ram_1r1w.v als_fwd_fifo.v als_qm_free.v als_qm_command_fifo.v als_qm.v als_qm_formal.sv --top als_qm_formal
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
