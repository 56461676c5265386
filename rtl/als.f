+incdir+include
common/als_ram_sp.v
common/als_ram_1r1w.v
common/als_sync_bit.v
common/als_sync_pulse.v
common/als_rst_sync.v
common/als_clk_gate.v
als_top.v
