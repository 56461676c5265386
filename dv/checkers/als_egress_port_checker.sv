// Egress port abort reporting: lost counts are never zero, the owed count
// never wraps, and an abort leaves only after a quiet counter stream
`include "als_checker_arm.svh"

module als_egress_port_checker (
    clk,
    rst_n,
    tx_queue_lost_valid,
    tx_queue_lost_count,
    abort_owed,
    abort_added,
    counter_event_valid,
    counter_event_data
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_events.vh"
  `include "als_port.vh"

  input logic clk;
  input logic rst_n;
  input logic tx_queue_lost_valid;
  input logic [TX_LOST_W-1:0] tx_queue_lost_count;
  input logic [TX_ABORT_OWED_W-1:0] abort_owed;
  input logic [TX_ABORT_OWED_W-1:0] abort_added;
  input logic counter_event_valid;
  input logic [CEV_W-1:0] counter_event_data;

  `ALS_ARM(clk, rst_n)

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !armed_rst_n);

  // Cycles since the last event on the stream
  int since_event;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_event <= TX_ABORT_QUIET;
    end else if (counter_event_valid) begin
      since_event <= 1;
    end else if (since_event < TX_ABORT_QUIET) begin
      since_event <= since_event + 1;
    end
  end

  wire abort_event = counter_event_valid && counter_event_data[CEV_CODE_LSB+:CEV_CODE_W] == CEV_TX_ABORT;

  a_lost_nonzero : assert property (tx_queue_lost_valid |-> tx_queue_lost_count != 0);
  a_abort_owed_room :
  assert property ({1'b0, abort_owed} + {1'b0, abort_added} < (1 << TX_ABORT_OWED_W));
  a_abort_quiet : assert property (abort_event |-> since_event >= TX_ABORT_QUIET);

endmodule

bind als_egress_port als_egress_port_checker u_als_egress_port_checker (.*);
