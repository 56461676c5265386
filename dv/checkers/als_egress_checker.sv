// Egress assertions
`include "als_checker_arm.svh"

module als_egress_checker (
    clk,
    rst_n,
    launch_request_valid,
    launch_request_ready,
    launch_request_data,
    queue_nonempty,
    queue_pop_valid,
    queue_pop_index,
    egress_release_valid,
    egress_release_ready,
    egress_release_data,
    tx_queue_valid,
    tx_queue_ready,
    tx_queue_data,
    tx_queue_flush,
    rd_req,
    rd_gnt
);

  `ALS_ARM(clk, rst_n)

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"

  input logic clk;
  input logic rst_n;
  input logic launch_request_valid;
  input logic launch_request_ready;
  input logic [TTQ_W-1:0] launch_request_data;
  input logic [QUEUES-1:0] queue_nonempty;
  input logic queue_pop_valid;
  input logic [QUEUE_W-1:0] queue_pop_index;
  input logic egress_release_valid;
  input logic egress_release_ready;
  input logic [REL_W-1:0] egress_release_data;
  input logic [ALL_PORTS-1:0] tx_queue_valid;
  input logic [ALL_PORTS-1:0] tx_queue_ready;
  input logic [ALL_PORTS*TXB_W-1:0] tx_queue_data;
  input logic [ALL_PORTS-1:0] tx_queue_flush;
  input logic [ALL_PORTS-1:0] rd_req;
  input logic [ALL_PORTS-1:0] rd_gnt;

  a_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) queue_pop_valid |-> queue_nonempty[queue_pop_index]);

  // a port whose transmit side is in reset keeps its queued frames
  a_flush_no_pop :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      queue_pop_valid |-> !tx_queue_flush[queue_pop_index[QUEUE_W-1:QTYPE_W]]);

  a_ttq_port :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      launch_request_valid |-> launch_request_data[TTQ_PORT_LSB+:PORT_W] < ALL_PORTS);

  a_rel_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      egress_release_valid && !egress_release_ready |=> egress_release_valid && $stable(
      egress_release_data
  ));

  // egress hands back one reference per frame
  a_rel_count :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      egress_release_valid |-> egress_release_data[REL_COUNT_LSB+:REF_COUNT_W] == 1);

  genvar p;
  generate
    for (p = 0; p < ALL_PORTS; p++) begin : g_port
      a_txq_hold :
      assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
          tx_queue_valid[p] && !tx_queue_ready[p] && !tx_queue_flush[p] ##1 !tx_queue_flush[p]
          |-> tx_queue_valid[p] && $stable(
          tx_queue_data[p*TXB_W+:TXB_W]
      ));
      a_txq_flush :
      assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) tx_queue_flush[p] |-> !tx_queue_valid[p]);
      a_rd_hold :
      assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) rd_req[p] && !rd_gnt[p] |=> rd_req[p]);
    end
  endgenerate

endmodule

bind als_egress als_egress_checker u_als_egress_checker (.*);
