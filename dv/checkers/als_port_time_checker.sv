// Port time copy: once locked, local time only moves forward, by less
// than two nominal periods a cycle
`include "als_checker_arm.svh"

module als_port_time_checker #(
    parameter logic [63:0] PERIOD = 64'd524288
) (
    input logic        clk,
    input logic        rst_n,
    input logic        time_valid,
    input logic [63:0] time_local
);

  `ALS_ARM(clk, rst_n)

  local_forward :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) time_valid && $past(
      time_valid
  ) |-> time_local != $past(
      time_local
  ) && time_local - $past(
      time_local
  ) < 2 * PERIOD);

endmodule

bind als_port_time als_port_time_checker #(
    .PERIOD(PERIOD)
) u_port_time_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .time_valid(time_valid),
    .time_local(time_local)
);
