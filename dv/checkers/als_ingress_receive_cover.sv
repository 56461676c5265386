// Cover points of an ingress receive stage: a frame that starts before
// the switch is ready
`include "als_checker_arm.svh"

module als_ingress_receive_cover (
    clk,
    rst_n,
    sys_ready,
    take_start
);

  input logic clk;
  input logic rst_n;
  input logic sys_ready;
  input logic take_start;

  `ALS_ARM(clk, rst_n)

  cover_drop_frame_before_ready :
  cover property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) take_start && !sys_ready);

endmodule

bind als_ingress_receive als_ingress_receive_cover u_als_ingress_receive_cover (.*);
