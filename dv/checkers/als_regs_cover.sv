// Cover points of the register block's own events: a counter event lost
// and an error log entry dropped
`include "als_checker_arm.svh"

module als_regs_cover (
    clk,
    rst_n,
    lost_events,
    elog_overflow_pulse
);

  input logic clk;
  input logic rst_n;
  input logic [6:0] lost_events;
  input logic elog_overflow_pulse;

  `ALS_ARM(clk, rst_n)

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !armed_rst_n);

  cover_error_counter_lost : cover property (lost_events != 7'd0);
  cover_error_log_overflow : cover property (elog_overflow_pulse);

endmodule

bind als_regs als_regs_cover u_als_regs_cover (.*);
