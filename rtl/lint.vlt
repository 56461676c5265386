`verilator_config
// The clock gate is a latch on purpose; the physical build maps it to a library cell
lint_off -rule LATCH -file "*als_clk_gate.v"
lint_off -rule COMBDLY -file "*als_clk_gate.v"
// Every module includes the shared localparam files and uses a few of their
// constants. Verilator keys file waivers to the first inclusion only, so the
// rule is off for the whole design rather than per file.
lint_off -rule UNUSEDPARAM
// The receive FIFO's fill level is not needed, so its output pin is left open
lint_off -rule PINCONNECTEMPTY -file "*rtl/port/als_port_*.v" -match "*'rd_level'*"
// TBL_SYNC answers reads only, so the synchronization unit takes no table write data
lint_off -rule UNUSEDSIGNAL -file "*rtl/sync/als_sync.v" -match "*'table_req_wdata'*"
