// Receive packer beat order, and no frame inside the start delay
`include "als_checker_arm.svh"

module als_mac_rx_checker #(
    parameter int START_DELAY = 21
) (
    input logic        clk,
    input logic        rst_n,
    input logic        sof,
    input logic        wr_valid,
    input logic        wr_ready,
    input logic [71:0] wr_data,
    input logic        wr_flush
);

  `ALS_ARM(clk, rst_n)

  logic in_frame;
  logic end_written;
  int   cycles_out_of_reset;
  wire  is_header = wr_data[67];
  wire  is_eof = wr_data[68];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame <= 1'b0;
    end else if (wr_flush) begin
      in_frame <= 1'b0;
    end else if (wr_valid && is_header) begin
      in_frame <= 1'b1;
    end else if (wr_valid && is_eof) begin
      in_frame <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_written <= 1'b0;
    end else begin
      end_written <= wr_valid && is_eof;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles_out_of_reset <= 0;
    end else if (cycles_out_of_reset < START_DELAY) begin
      cycles_out_of_reset <= cycles_out_of_reset + 1;
    end
  end

  header_after_start_delay :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
    wr_valid && is_header |-> cycles_out_of_reset >= START_DELAY);
  write_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) wr_valid |-> wr_ready);
  header_outside_frame :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) wr_valid && is_header |-> !in_frame);
  data_inside_frame :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) wr_valid && !is_header |-> in_frame);
  // a header a cycle late only behind the end beat of the frame before
  header_at_start_or_after_end :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
    wr_valid && is_header && !sof |-> end_written);

endmodule

bind als_mac_rx_pack als_mac_rx_checker #(
    .START_DELAY(RX_START_DELAY)
) u_mac_rx_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .sof     (sof),
    .wr_valid(wr_valid),
    .wr_ready(wr_ready),
    .wr_data (wr_data),
    .wr_flush(wr_flush)
);
