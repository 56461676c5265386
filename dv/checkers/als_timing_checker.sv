// Timing and egress interface assertions
`include "als_checker_arm.svh"

module als_timing_checker (
    input logic clk,
    input logic rst_n,
    input logic table_done,
    input logic event_done_valid,
    input logic schedule_event_valid,
    input logic init_done
);

  `ALS_ARM(clk, rst_n)

  a_tbl_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) table_done |=> !table_done);

  a_no_event_before_init :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) !init_done |-> !schedule_event_valid);

  c_event :
  cover property (@(posedge clk) schedule_event_valid);

endmodule

bind als_timing als_timing_checker u_als_timing_checker (.*);
