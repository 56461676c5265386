// Cover points of a 10G port: each reset falling inside a frame
`include "als_checker_arm.svh"

module als_port_10g_cover (
    clk,
    rst_n,
    xgmii_rx_clk,
    xgmii_rx_rst_n,
    xgmii_rxd,
    xgmii_rxc,
    xgmii_tx_clk,
    xgmii_tx_rst_n,
    xgmii_txd,
    xgmii_txc
);

  localparam logic [7:0] XGMII_START = 8'hFB;
  localparam logic [7:0] XGMII_TERMINATE = 8'hFD;

  input logic clk;
  input logic rst_n;
  input logic xgmii_rx_clk;
  input logic xgmii_rx_rst_n;
  input logic [63:0] xgmii_rxd;
  input logic [7:0] xgmii_rxc;
  input logic xgmii_tx_clk;
  input logic xgmii_tx_rst_n;
  input logic [63:0] xgmii_txd;
  input logic [7:0] xgmii_txc;

  `ALS_ARM(clk, rst_n)

  function automatic logic has_control(input logic [63:0] data, input logic [7:0] control,
                                       input logic [7:0] code);
    for (int lane = 0; lane < 8; lane++) begin
      if (control[lane] && data[lane*8+:8] == code) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A frame runs from its start character to its terminate character or
  // to a word of control characters only
  logic rx_in_frame = 1'b0;
  logic rx_core_before, rx_reset_before;
  always @(posedge xgmii_rx_clk) begin
    if (has_control(xgmii_rxd, xgmii_rxc, XGMII_START)) begin
      rx_in_frame <= 1'b1;
    end else if (has_control(xgmii_rxd, xgmii_rxc, XGMII_TERMINATE) || xgmii_rxc == 8'hFF) begin
      rx_in_frame <= 1'b0;
    end
    rx_core_before  <= rst_n;
    rx_reset_before <= xgmii_rx_rst_n;
  end

  logic tx_in_frame = 1'b0;
  logic tx_core_before, tx_reset_before;
  always @(posedge xgmii_tx_clk) begin
    if (has_control(xgmii_txd, xgmii_txc, XGMII_START)) begin
      tx_in_frame <= 1'b1;
    end else if (has_control(xgmii_txd, xgmii_txc, XGMII_TERMINATE) || xgmii_txc == 8'hFF) begin
      tx_in_frame <= 1'b0;
    end
    tx_core_before  <= rst_n;
    tx_reset_before <= xgmii_tx_rst_n;
  end

  cover_reset_core_in_receive_frame_10g :
  cover property (@(posedge xgmii_rx_clk) disable iff (!armed_rst_n)
      rx_in_frame && xgmii_rxc != 8'hFF && rx_core_before && !rst_n);
  cover_reset_receive_in_frame_10g :
  cover property (@(posedge xgmii_rx_clk) disable iff (!armed_rst_n)
      rx_in_frame && xgmii_rxc != 8'hFF && rx_reset_before && !xgmii_rx_rst_n);
  cover_reset_core_in_transmit_frame_10g :
  cover property (@(posedge xgmii_tx_clk) disable iff (!armed_rst_n)
      tx_in_frame && tx_core_before && !rst_n);
  cover_reset_transmit_in_frame_10g :
  cover property (@(posedge xgmii_tx_clk) disable iff (!armed_rst_n)
      tx_in_frame && tx_reset_before && !xgmii_tx_rst_n);

endmodule

bind als_port_10g als_port_10g_cover u_als_port_10g_cover (.*);
