// Checker arming, shared by every bound checker
//
// A property holds only once its reset has been seen low at a clock edge,
// because Verilator starts registers at random values before the first
// reset. `ALS_ARM(clk, rst_n) declares armed_<rst_n> for the disable
// condition of the checker's properties.
`ifndef ALS_CHECKER_ARM_SVH
`define ALS_CHECKER_ARM_SVH

`define ALS_ARM(clk, rst_n) \
  logic armed_``rst_n = 1'b0; \
  always @(posedge clk) if (!rst_n) armed_``rst_n <= 1'b1;

`endif
