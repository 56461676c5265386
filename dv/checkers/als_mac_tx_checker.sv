// Transmit MAC wire rules: error only inside a frame, bounded frame
// length and the minimum gap
module als_mac_tx_checker #(
    parameter int LANES = 1
) (
    input logic clk,
    input logic rst_n,
    input logic active,
    input logic error
);

  // Properties hold once a reset has been seen, because some simulators
  // start registers at random values before the first reset
  logic armed_rst_n = 1'b0;
  always @(posedge clk) if (!rst_n) armed_rst_n <= 1'b1;

  int gap;
  int length;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap    <= 100;
      length <= 0;
    end else if (active) begin
      gap    <= 0;
      length <= length + LANES;
    end else begin
      gap    <= gap + LANES;
      length <= 0;
    end
  end

  error_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) error |-> active);
  frame_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) length <= 1536 + 8 + 16);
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
    .clk   (clk),
    .rst_n (rst_n),
    .active(xgmii_txc != 8'hFF || xgmii_txd != {8{8'h07}}),
    .error (1'b0)
);
