`verilator_config
// The clock gate is a latch on purpose; the physical build maps it to a library cell
lint_off -rule LATCH -file "*/als_clk_gate.v"
lint_off -rule COMBDLY -file "*/als_clk_gate.v"
// The shared include files define more constants than any one unit uses
lint_off -rule UNUSEDPARAM -file "*/include/*.vh"
