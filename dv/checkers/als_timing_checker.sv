// Timing and egress interface assertions
module als_timing_checker (
    input logic clk,
    input logic rst_n,
    input logic tbl_done,
    input logic ev_done_valid,
    input logic sev_valid,
    input logic init_done
);

  // Properties hold once a reset has been seen, because some simulators
  // start registers at random values before the first reset
  logic armed_rst_n = 1'b0;
  always @(posedge clk) if (!rst_n) armed_rst_n <= 1'b1;

  a_tbl_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) tbl_done |=> !tbl_done);

  a_no_event_before_init :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) !init_done |-> !sev_valid);

  c_event :
  cover property (@(posedge clk) sev_valid);

endmodule

bind als_timing als_timing_checker u_als_timing_checker (.*);
