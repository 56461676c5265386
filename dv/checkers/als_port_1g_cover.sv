// Cover points of a 1G port: each reset falling inside a frame
`include "als_checker_arm.svh"

module als_port_1g_cover (
    clk,
    rst_n,
    gmii_rx_clk,
    gmii_rx_rst_n,
    gmii_rx_dv,
    gmii_tx_clk,
    gmii_tx_rst_n,
    gmii_tx_en
);

  input logic clk;
  input logic rst_n;
  input logic gmii_rx_clk;
  input logic gmii_rx_rst_n;
  input logic gmii_rx_dv;
  input logic gmii_tx_clk;
  input logic gmii_tx_rst_n;
  input logic gmii_tx_en;

  `ALS_ARM(clk, rst_n)

  // Pins and resets one port clock earlier. The resets are sampled in the
  // port's domains only to find the edge at which they fell.
  logic rx_dv_before, rx_core_before, rx_reset_before;
  always @(posedge gmii_rx_clk) begin
    rx_dv_before    <= gmii_rx_dv;
    rx_core_before  <= rst_n;
    rx_reset_before <= gmii_rx_rst_n;
  end

  logic tx_en_before, tx_core_before, tx_reset_before;
  always @(posedge gmii_tx_clk) begin
    tx_en_before    <= gmii_tx_en;
    tx_core_before  <= rst_n;
    tx_reset_before <= gmii_tx_rst_n;
  end

  cover_reset_core_in_receive_frame_1g :
  cover property (@(posedge gmii_rx_clk) disable iff (!armed_rst_n)
      rx_dv_before && gmii_rx_dv && rx_core_before && !rst_n);
  cover_reset_receive_in_frame_1g :
  cover property (@(posedge gmii_rx_clk) disable iff (!armed_rst_n)
      rx_dv_before && gmii_rx_dv && rx_reset_before && !gmii_rx_rst_n);
  cover_reset_core_in_transmit_frame_1g :
  cover property (@(posedge gmii_tx_clk) disable iff (!armed_rst_n)
      tx_en_before && tx_core_before && !rst_n);
  cover_reset_transmit_in_frame_1g :
  cover property (@(posedge gmii_tx_clk) disable iff (!armed_rst_n)
      tx_en_before && tx_reset_before && !gmii_tx_rst_n);

endmodule

bind als_port_1g als_port_1g_cover u_als_port_1g_cover (.*);
