// Transmit MAC wire rules: error only inside a frame, bounded and padded
// frame length and the minimum gap
`include "als_checker_arm.svh"

module als_mac_tx_checker #(
    parameter int LANES = 1
) (
    input logic clk,
    input logic rst_n,
    input logic active,
    input logic error
);

  `ALS_ARM(clk, rst_n)

  // A frame of 64 bytes with its preamble takes 72 byte times on GMII,
  // and ten words with the start and terminate words on XGMII
  localparam int MIN_ACTIVE = (LANES > 1) ? 80 : 72;

  int   gap;
  int   length;
  logic cut;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap    <= 100;
      length <= 0;
      cut    <= 1'b0;
    end else if (active) begin
      gap    <= 0;
      length <= length + LANES;
      cut    <= cut | error;
    end else begin
      gap    <= gap + LANES;
      length <= 0;
      cut    <= 1'b0;
    end
  end

  error_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) error |-> active);
  frame_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) length <= 1536 + 8 + 16);
  frame_padded :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) !active && $past(
      active
  ) |-> cut || length >= MIN_ACTIVE);
  gap_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) active && !$past(
      active
  ) |-> gap >= (LANES > 1 ? 4 : 12));

endmodule

bind als_mac_tx_1g als_mac_tx_checker #(
    .LANES(1)
) u_mac_tx_checker (
    .clk   (clk),
    .rst_n (rst_n),
    .active(gmii_tx_en),
    .error (gmii_tx_er)
);

bind als_mac_tx_10g als_mac_tx_checker #(
    .LANES(8)
) u_mac_tx_checker (
    .clk(clk),
    .rst_n(rst_n),
    .active(xgmii_txc != 8'hFF || xgmii_txd != {8{8'h07}}),
    .error (|(xgmii_txc & {
      xgmii_txd[63:56] == 8'hFE,
      xgmii_txd[55:48] == 8'hFE,
      xgmii_txd[47:40] == 8'hFE,
      xgmii_txd[39:32] == 8'hFE,
      xgmii_txd[31:24] == 8'hFE,
      xgmii_txd[23:16] == 8'hFE,
      xgmii_txd[15:8] == 8'hFE,
      xgmii_txd[7:0] == 8'hFE
    }))
);
