// Lost-frame accounting of a port block's transmit side: the frames pushed
// and not started never exceed what the FIFO and the MAC can hold, and the
// synchronized start count has settled when a flush ends
`include "als_checker_arm.svh"

module als_port_core_checker #(
    parameter TX_FIFO_ADDR_W = 5
) (
    clk,
    core_tx_event_rst_n,
    core_start_gray,
    core_lost_count,
    core_flush_end,
    tx_queue_lost_valid,
    tx_queue_lost_count
);

  `include "als_params.vh"
  `include "als_port.vh"

  // two beats a frame at least, the read register, and the frame the MAC holds
  localparam int FRAMES_HELD = (1 << TX_FIFO_ADDR_W) / 2 + 2;
  localparam int START_SETTLE = 4;

  input logic clk;
  input logic core_tx_event_rst_n;
  input logic [TX_LOST_W-1:0] core_start_gray;
  input logic [TX_LOST_W-1:0] core_lost_count;
  input logic core_flush_end;
  input logic tx_queue_lost_valid;
  input logic [TX_LOST_W-1:0] tx_queue_lost_count;

  `ALS_ARM(clk, core_tx_event_rst_n)

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!core_tx_event_rst_n || !armed_core_tx_event_rst_n);

  int start_steady;
  logic [TX_LOST_W-1:0] start_gray_before;
  always_ff @(posedge clk) begin
    start_gray_before <= core_start_gray;
    if (!core_tx_event_rst_n || core_start_gray != start_gray_before) begin
      start_steady <= 0;
    end else if (start_steady < START_SETTLE) begin
      start_steady <= start_steady + 1;
    end
  end

  a_lost_bound : assert property (core_lost_count <= FRAMES_HELD);
  a_start_settled : assert property (core_flush_end |-> start_steady >= START_SETTLE);
  a_lost_report : assert property (tx_queue_lost_valid |-> tx_queue_lost_count != 0 && tx_queue_lost_count <= FRAMES_HELD);

endmodule

bind als_port_core als_port_core_checker #(.TX_FIFO_ADDR_W(TX_FIFO_ADDR_W)) u_als_port_core_checker (.*);
