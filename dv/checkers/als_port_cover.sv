// Cover points shared by the 1G and 10G ports: a late launch and a frame
// cut on the wire
`include "als_checker_arm.svh"

module als_port_cover (
    clk,
    rst_n,
    tx_late_pulse,
    tx_abort_pulse
);

  input logic clk;
  input logic rst_n;
  input logic tx_late_pulse;
  input logic tx_abort_pulse;

  `ALS_ARM(clk, rst_n)

  // Counted at the ports, so the port benches reach them too. Egress also
  // counts TX_ABORT for the launch requests that it drops.
  cover_error_tx_late : cover property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) tx_late_pulse);
  cover_error_tx_abort :
  cover property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) tx_abort_pulse);

endmodule

bind als_port_1g als_port_cover u_als_port_cover (.*);
bind als_port_10g als_port_cover u_als_port_cover (.*);
