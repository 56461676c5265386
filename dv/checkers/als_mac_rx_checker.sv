// Receive packer beat order: header, data beats, end beat
`include "als_checker_arm.svh"

module als_mac_rx_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        wr_valid,
    input logic        wr_ready,
    input logic [71:0] wr_data,
    input logic        wr_flush
);

  `ALS_ARM(clk, rst_n)

  logic in_frame;
  wire  is_hdr = wr_data[67];
  wire  is_eof = wr_data[68];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame <= 1'b0;
    end else if (wr_flush) begin
      in_frame <= 1'b0;
    end else if (wr_valid && is_hdr) begin
      in_frame <= 1'b1;
    end else if (wr_valid && is_eof) begin
      in_frame <= 1'b0;
    end
  end

  write_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) wr_valid |-> wr_ready);
  header_outside_frame :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) wr_valid && is_hdr |-> !in_frame);
  data_inside_frame :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) wr_valid && !is_hdr |-> in_frame);

endmodule

bind als_mac_rx_pack als_mac_rx_checker u_mac_rx_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .wr_valid(wr_valid),
    .wr_ready(wr_ready),
    .wr_data (wr_data),
    .wr_flush(wr_flush)
);
