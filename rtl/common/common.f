als_ram_sp.v
als_ram_1r1w.v
als_sync_bit.v
als_sync_pulse.v
als_rst_sync.v
als_clk_gate.v
