// Cover points shared by the 1G and 10G ports: a late launch
`include "als_checker_arm.svh"

module als_port_cover (
    clk,
    rst_n,
    tx_late_pulse
);

  input logic clk;
  input logic rst_n;
  input logic tx_late_pulse;

  `ALS_ARM(clk, rst_n)

  // TX_LATE comes only from the ports, so the port benches count it too
  cover_error_tx_late : cover property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) tx_late_pulse);

endmodule

bind als_port_1g als_port_cover u_als_port_cover (.*);
bind als_port_10g als_port_cover u_als_port_cover (.*);
