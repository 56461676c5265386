// Ingress handshakes and lookup bookkeeping, bound into every als_ingress.
`include "als_checker_arm.svh"

module als_ingress_checker #(
    parameter int PORT = 0
) (
    clk,
    rst_n,
    lookup_request_valid,
    lookup_request_ready,
    lookup_request_data,
    lookup_result_valid,
    lookup_result_data,
    commit_request_valid,
    commit_request_ready,
    commit_request_data,
    wr_req,
    wr_gnt,
    wr_addr,
    wr_data,
    acc_req,
    acc_done,
    acc_op,
    acc_class,
    acc_cells,
    counter_event_valid,
    counter_event_data
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"

  input logic clk;
  input logic rst_n;
  input logic lookup_request_valid;
  input logic lookup_request_ready;
  input logic [LKQ_W-1:0] lookup_request_data;
  input logic lookup_result_valid;
  input logic [LKR_W-1:0] lookup_result_data;
  input logic commit_request_valid;
  input logic commit_request_ready;
  input logic [CMQ_W-1:0] commit_request_data;
  input logic wr_req;
  input logic wr_gnt;
  input logic [11:0] wr_addr;
  input logic [255:0] wr_data;
  input logic acc_req;
  input logic acc_done;
  input logic [1:0] acc_op;
  input logic [2:0] acc_class;
  input logic [4:0] acc_cells;
  input logic counter_event_valid;
  input logic [30:0] counter_event_data;

  `ALS_ARM(clk, rst_n)

  localparam int CEV_CODES = 23;  // up to RX_DROP

  // Lookups outstanding for this port
  int  outstanding;
  wire lookup_result_mine = lookup_result_valid && lookup_result_data[3:0] == PORT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) outstanding <= 0;
    else outstanding <= outstanding + (lookup_request_valid && lookup_request_ready) - lookup_result_mine;
  end

  a_one_lookup :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) lookup_request_valid |-> outstanding == 0);
  a_no_stray_result :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) lookup_result_mine |-> outstanding == 1);
  a_lkq_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      lookup_request_valid && !lookup_request_ready |=> lookup_request_valid && $stable(
      lookup_request_data
  ));
  a_cmq_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      commit_request_valid && !commit_request_ready |=> commit_request_valid && $stable(
      commit_request_data
  ));
  a_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) wr_req && !wr_gnt |=> wr_req && $stable(
      wr_addr
  ) && $stable(
      wr_data
  ));
  a_acc_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) acc_req && !acc_done |=> acc_req && $stable(
      acc_op
  ) && $stable(
      acc_class
  ) && $stable(
      acc_cells
  ));
  a_cev_code :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) counter_event_valid |-> counter_event_data[4:0] < CEV_CODES);
  a_commit_cells :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      commit_request_valid |-> commit_request_data[CMQ_NCELLS_LSB+:FRAME_CELLS_W] != 0 &&
      commit_request_data[CMQ_NCELLS_LSB+:FRAME_CELLS_W] <= 24);

endmodule

bind als_ingress als_ingress_checker #(
    .PORT(PORT)
) u_ingress_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .lookup_request_valid(lookup_request_valid),
    .lookup_request_ready(lookup_request_ready),
    .lookup_request_data (lookup_request_data),
    .lookup_result_valid(lookup_result_valid),
    .lookup_result_data (lookup_result_data),
    .commit_request_valid(commit_request_valid),
    .commit_request_ready(commit_request_ready),
    .commit_request_data (commit_request_data),
    .wr_req   (wr_req),
    .wr_gnt   (wr_gnt),
    .wr_addr  (wr_addr),
    .wr_data  (wr_data),
    .acc_req  (acc_req),
    .acc_done (acc_done),
    .acc_op   (acc_op),
    .acc_class(acc_class),
    .acc_cells(acc_cells),
    .counter_event_valid(counter_event_valid),
    .counter_event_data (counter_event_data)
);
