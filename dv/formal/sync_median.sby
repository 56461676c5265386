[tasks]
prove
wide
cover

[options]
prove: mode prove
prove: depth 4
wide: mode prove
wide: depth 4
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
prove: read_slang --std 1800-2017 -G VALUE_W=6 als_sync_median.v als_sync_median_formal.sv --top als_sync_median_formal
wide: read_slang --std 1800-2017 -G VALUE_W=32 als_sync_median.v als_sync_median_formal.sv --top als_sync_median_formal
cover: read_slang --std 1800-2017 -G VALUE_W=6 als_sync_median.v als_sync_median_formal.sv --top als_sync_median_formal
prep -top als_sync_median_formal
check -assert

[files]
../../rtl/include/als_params.vh
../../rtl/include/als_sync.vh
../../rtl/sync/als_sync_median.v
als_sync_median_formal.sv
