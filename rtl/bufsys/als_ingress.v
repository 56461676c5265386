// Ingress, core side of one port: the receive stage stores the frame and
// asks for its lookup, and the commit stage sends the commit request or
// frees the frame.
module als_ingress (
    clk,
    rst_n,
    sys_ready,
    cfg_port_en,
    cfg_rtag_etype,
    cfg_pcf_etype,
    tb_local,
    rx_queue_valid,
    rx_queue_ready,
    rx_queue_data,
    rx_queue_flush,
    lookup_request_valid,
    lookup_request_ready,
    lookup_request_data,
    lookup_result_valid,
    lookup_result_data,
    commit_request_valid,
    commit_request_ready,
    commit_request_data,
    wr_req,
    wr_addr,
    wr_data,
    wr_tier,
    wr_link_en,
    wr_link_prev,
    wr_gnt,
    acc_req,
    acc_op,
    acc_class,
    acc_cells,
    acc_head,
    acc_tail,
    acc_done,
    acc_result,
    acc_cell,
    counter_event_valid,
    counter_event_data
);

  parameter PORT = 0;

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_events.vh"
  `include "als_bufsys.vh"

  input wire clk;
  input wire rst_n;
  input wire sys_ready;
  input wire [ALL_PORTS-1:0] cfg_port_en;
  input wire [ETYPE_W-1:0] cfg_rtag_etype;
  input wire [ETYPE_W-1:0] cfg_pcf_etype;
  input wire [TIME_W-1:0] tb_local;
  input wire rx_queue_valid;
  output wire rx_queue_ready;
  input wire [RXB_W-1:0] rx_queue_data;
  input wire rx_queue_flush;
  output wire lookup_request_valid;
  input wire lookup_request_ready;
  output wire [LKQ_W-1:0] lookup_request_data;
  input wire lookup_result_valid;
  input wire [LKR_W-1:0] lookup_result_data;
  output wire commit_request_valid;
  input wire commit_request_ready;
  output wire [CMQ_W-1:0] commit_request_data;
  output wire wr_req;
  output wire [BUF_ADDR_W-1:0] wr_addr;
  output wire [BUF_WORD_W-1:0] wr_data;
  output wire [WR_TIER_W-1:0] wr_tier;
  output wire wr_link_en;
  output wire [CELL_W-1:0] wr_link_prev;
  input wire wr_gnt;
  output wire acc_req;
  output wire [ACC_OP_W-1:0] acc_op;
  output wire [ACLASS_W-1:0] acc_class;
  output wire [FRAME_CELLS_W-1:0] acc_cells;
  output wire [CELL_W-1:0] acc_head;
  output wire [CELL_W-1:0] acc_tail;
  input wire acc_done;
  input wire [ACC_RESULT_W-1:0] acc_result;
  input wire [CELL_W-1:0] acc_cell;
  output wire counter_event_valid;
  output wire [CEV_W-1:0] counter_event_data;

  // Receive stage to commit stage
  wire take_frame;
  wire take_wait;
  wire [LKR_W-1:0] take_lookup;
  wire [CELL_W-1:0] take_head;
  wire [CELL_W-1:0] take_tail;
  wire [FRAME_CELLS_W-1:0] take_cells;
  wire [LEN_W-1:0] take_length;
  wire [ACLASS_W-1:0] take_account_class;
  wire take_bad;
  wire [CEV_CODE_W-1:0] take_code;
  wire take_truncated;
  wire [CLASS_W-1:0] take_truncated_class;
  wire [CMQ_W-1:CMQ_VLAN_BIT] take_header;
  wire receive_event;

  // Commit stage state and its accounting results
  wire commit_charge_ok;
  wire commit_charge_deny;
  wire commit_free_ok;
  wire [COMMIT_STATE_W-1:0] commit_state;
  wire [CLASS_W-1:0] commit_class;
  wire [FRAME_CELLS_W-1:0] commit_cells;
  wire [ACLASS_W-1:0] commit_account_class;
  wire [CELL_W-1:0] commit_head;
  wire [CELL_W-1:0] commit_tail;
  wire commit_event_taken;

  als_ingress_receive #(
      .PORT(PORT)
  ) u_receive (
      .clk                 (clk),
      .rst_n               (rst_n),
      .sys_ready           (sys_ready),
      .cfg_port_en         (cfg_port_en),
      .cfg_rtag_etype      (cfg_rtag_etype),
      .cfg_pcf_etype       (cfg_pcf_etype),
      .tb_local            (tb_local),
      .rx_queue_valid      (rx_queue_valid),
      .rx_queue_ready      (rx_queue_ready),
      .rx_queue_data       (rx_queue_data),
      .rx_queue_flush      (rx_queue_flush),
      .lookup_request_valid(lookup_request_valid),
      .lookup_request_ready(lookup_request_ready),
      .lookup_request_data (lookup_request_data),
      .lookup_result_valid (lookup_result_valid),
      .lookup_result_data  (lookup_result_data),
      .wr_req              (wr_req),
      .wr_addr             (wr_addr),
      .wr_data             (wr_data),
      .wr_tier             (wr_tier),
      .wr_link_en          (wr_link_en),
      .wr_link_prev        (wr_link_prev),
      .wr_gnt              (wr_gnt),
      .acc_req             (acc_req),
      .acc_op              (acc_op),
      .acc_class           (acc_class),
      .acc_cells           (acc_cells),
      .acc_head            (acc_head),
      .acc_tail            (acc_tail),
      .acc_done            (acc_done),
      .acc_result          (acc_result),
      .acc_cell            (acc_cell),
      .take_frame          (take_frame),
      .take_wait           (take_wait),
      .take_lookup         (take_lookup),
      .take_head           (take_head),
      .take_tail           (take_tail),
      .take_cells          (take_cells),
      .take_length         (take_length),
      .take_account_class  (take_account_class),
      .take_bad            (take_bad),
      .take_code           (take_code),
      .take_truncated      (take_truncated),
      .take_truncated_class(take_truncated_class),
      .take_header         (take_header),
      .receive_event       (receive_event),
      .commit_charge_ok    (commit_charge_ok),
      .commit_charge_deny  (commit_charge_deny),
      .commit_free_ok      (commit_free_ok),
      .commit_state        (commit_state),
      .commit_class        (commit_class),
      .commit_cells        (commit_cells),
      .commit_account_class(commit_account_class),
      .commit_head         (commit_head),
      .commit_tail         (commit_tail),
      .commit_event_taken  (commit_event_taken)
  );

  als_ingress_commit #(
      .PORT(PORT)
  ) u_commit (
      .clk                 (clk),
      .rst_n               (rst_n),
      .lookup_result_valid (lookup_result_valid),
      .lookup_result_data  (lookup_result_data),
      .commit_request_valid(commit_request_valid),
      .commit_request_ready(commit_request_ready),
      .commit_request_data (commit_request_data),
      .take_frame          (take_frame),
      .take_wait           (take_wait),
      .take_lookup         (take_lookup),
      .take_head           (take_head),
      .take_tail           (take_tail),
      .take_cells          (take_cells),
      .take_length         (take_length),
      .take_account_class  (take_account_class),
      .take_bad            (take_bad),
      .take_code           (take_code),
      .take_truncated      (take_truncated),
      .take_truncated_class(take_truncated_class),
      .take_header         (take_header),
      .receive_event       (receive_event),
      .commit_charge_ok    (commit_charge_ok),
      .commit_charge_deny  (commit_charge_deny),
      .commit_free_ok      (commit_free_ok),
      .commit_state        (commit_state),
      .commit_class        (commit_class),
      .commit_cells        (commit_cells),
      .commit_account_class(commit_account_class),
      .commit_head         (commit_head),
      .commit_tail         (commit_tail),
      .commit_event_taken  (commit_event_taken),
      .counter_event_valid (counter_event_valid),
      .counter_event_data  (counter_event_data)
  );

endmodule
