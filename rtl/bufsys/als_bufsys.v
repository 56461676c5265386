// Buffer system: the eleven ingress blocks (port 10 is the host) and the
// buffer manager they write into.
module als_bufsys (
    clk,
    rst_n,
    sys_ready,
    rx_queue_valid,
    rx_queue_ready,
    rx_queue_data,
    rx_queue_flush,
    cfg_port_en,
    cfg_rtag_etype,
    cfg_pcf_etype,
    cfg_quota,
    cfg_rsv_tt,
    cfg_rsv_pcf,
    tb_local,
    lookup_request_valid,
    lookup_request_ready,
    lookup_request_data,
    lookup_result_valid,
    lookup_result_data,
    commit_request_valid,
    commit_request_ready,
    commit_request_data,
    reference_valid,
    reference_ready,
    reference_data,
    filter_release_valid,
    filter_release_ready,
    filter_release_data,
    rd_req,
    rd_cell,
    rd_half,
    rd_first,
    rd_race,
    rd_gnt,
    rd_valid,
    rd_port,
    rd_resp_half,
    rd_data,
    rd_next,
    egress_release_valid,
    egress_release_ready,
    egress_release_data,
    counter_event_valid,
    counter_event_data,
    status_free_cells,
    status_class_cells,
    init_done
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_bufsys.vh"

  input wire clk;
  input wire rst_n;
  input wire sys_ready;
  input wire [10:0] rx_queue_valid;
  output wire [10:0] rx_queue_ready;
  input wire [11*RXB_W-1:0] rx_queue_data;
  input wire [10:0] rx_queue_flush;
  input wire [10:0] cfg_port_en;
  input wire [15:0] cfg_rtag_etype;
  input wire [15:0] cfg_pcf_etype;
  input wire [4*CELL_COUNT_W-1:0] cfg_quota;
  input wire [CELL_COUNT_W-1:0] cfg_rsv_tt;
  input wire [CELL_COUNT_W-1:0] cfg_rsv_pcf;
  input wire [TIME_W-1:0] tb_local;
  output wire [10:0] lookup_request_valid;
  input wire [10:0] lookup_request_ready;
  output wire [11*LKQ_W-1:0] lookup_request_data;
  input wire lookup_result_valid;
  input wire [LKR_W-1:0] lookup_result_data;
  output wire [10:0] commit_request_valid;
  input wire [10:0] commit_request_ready;
  output wire [11*CMQ_W-1:0] commit_request_data;
  input wire reference_valid;
  output wire reference_ready;
  input wire [REF_W-1:0] reference_data;
  input wire filter_release_valid;
  output wire filter_release_ready;
  input wire [REL_W-1:0] filter_release_data;
  input wire [10:0] rd_req;
  input wire [11*CELL_W-1:0] rd_cell;
  input wire [10:0] rd_half;
  input wire [10:0] rd_first;
  input wire [10:0] rd_race;
  output wire [10:0] rd_gnt;
  output wire rd_valid;
  output wire [PORT_W-1:0] rd_port;
  output wire rd_resp_half;
  output wire [BUF_WORD_W-1:0] rd_data;
  output wire [CELL_W-1:0] rd_next;
  input wire egress_release_valid;
  output wire egress_release_ready;
  input wire [REL_W-1:0] egress_release_data;
  output wire [10:0] counter_event_valid;
  output wire [11*CEV_W-1:0] counter_event_data;
  output wire [CELL_COUNT_W-1:0] status_free_cells;
  output wire [4*CELL_COUNT_W-1:0] status_class_cells;
  output wire init_done;

  // Ingress to buffer manager
  wire [ALL_PORTS-1:0] wr_req;
  wire [ALL_PORTS*BUF_ADDR_W-1:0] wr_addr;
  wire [ALL_PORTS*BUF_WORD_W-1:0] wr_data;
  wire [ALL_PORTS*WR_TIER_W-1:0] wr_tier;
  wire [ALL_PORTS-1:0] wr_link_en;
  wire [ALL_PORTS*CELL_W-1:0] wr_link_prev;
  wire [ALL_PORTS-1:0] wr_gnt;
  wire [ALL_PORTS-1:0] acc_req;
  wire [ALL_PORTS*ACC_OP_W-1:0] acc_op;
  wire [ALL_PORTS*ACLASS_W-1:0] acc_class;
  wire [ALL_PORTS*FRAME_CELLS_W-1:0] acc_cells;
  wire [ALL_PORTS*CELL_W-1:0] acc_head;
  wire [ALL_PORTS*CELL_W-1:0] acc_tail;
  wire [ALL_PORTS-1:0] acc_done;
  wire [ACC_RESULT_W-1:0] acc_result;
  wire [CELL_W-1:0] acc_cell;

  genvar port_index;
  generate
    for (port_index = 0; port_index < ALL_PORTS; port_index = port_index + 1) begin : g_ingress
      als_ingress #(
          .PORT(port_index)
      ) u_ingress (
          .clk                 (clk),
          .rst_n               (rst_n),
          .sys_ready           (sys_ready),
          .cfg_port_en         (cfg_port_en),
          .cfg_rtag_etype      (cfg_rtag_etype),
          .cfg_pcf_etype       (cfg_pcf_etype),
          .tb_local            (tb_local),
          .rx_queue_valid      (rx_queue_valid[port_index]),
          .rx_queue_ready      (rx_queue_ready[port_index]),
          .rx_queue_data       (rx_queue_data[port_index*RXB_W+:RXB_W]),
          .rx_queue_flush      (rx_queue_flush[port_index]),
          .lookup_request_valid(lookup_request_valid[port_index]),
          .lookup_request_ready(lookup_request_ready[port_index]),
          .lookup_request_data (lookup_request_data[port_index*LKQ_W+:LKQ_W]),
          .lookup_result_valid (lookup_result_valid),
          .lookup_result_data  (lookup_result_data),
          .commit_request_valid(commit_request_valid[port_index]),
          .commit_request_ready(commit_request_ready[port_index]),
          .commit_request_data (commit_request_data[port_index*CMQ_W+:CMQ_W]),
          .wr_req              (wr_req[port_index]),
          .wr_addr             (wr_addr[port_index*BUF_ADDR_W+:BUF_ADDR_W]),
          .wr_data             (wr_data[port_index*BUF_WORD_W+:BUF_WORD_W]),
          .wr_tier             (wr_tier[port_index*WR_TIER_W+:WR_TIER_W]),
          .wr_link_en          (wr_link_en[port_index]),
          .wr_link_prev        (wr_link_prev[port_index*CELL_W+:CELL_W]),
          .wr_gnt              (wr_gnt[port_index]),
          .acc_req             (acc_req[port_index]),
          .acc_op              (acc_op[port_index*ACC_OP_W+:ACC_OP_W]),
          .acc_class           (acc_class[port_index*ACLASS_W+:ACLASS_W]),
          .acc_cells           (acc_cells[port_index*FRAME_CELLS_W+:FRAME_CELLS_W]),
          .acc_head            (acc_head[port_index*CELL_W+:CELL_W]),
          .acc_tail            (acc_tail[port_index*CELL_W+:CELL_W]),
          .acc_done            (acc_done[port_index]),
          .acc_result          (acc_result),
          .acc_cell            (acc_cell),
          .counter_event_valid (counter_event_valid[port_index]),
          .counter_event_data  (counter_event_data[port_index*CEV_W+:CEV_W])
      );
    end
  endgenerate

  als_bm u_bm (
      .clk                 (clk),
      .rst_n               (rst_n),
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
      .cfg_quota           (cfg_quota),
      .cfg_rsv_tt          (cfg_rsv_tt),
      .cfg_rsv_pcf         (cfg_rsv_pcf),
      .reference_valid     (reference_valid),
      .reference_ready     (reference_ready),
      .reference_data      (reference_data),
      .filter_release_valid(filter_release_valid),
      .filter_release_ready(filter_release_ready),
      .filter_release_data (filter_release_data),
      .rd_req              (rd_req),
      .rd_cell             (rd_cell),
      .rd_half             (rd_half),
      .rd_first            (rd_first),
      .rd_race             (rd_race),
      .rd_gnt              (rd_gnt),
      .rd_valid            (rd_valid),
      .rd_port             (rd_port),
      .rd_resp_half        (rd_resp_half),
      .rd_data             (rd_data),
      .rd_next             (rd_next),
      .egress_release_valid(egress_release_valid),
      .egress_release_ready(egress_release_ready),
      .egress_release_data (egress_release_data),
      .status_free_cells   (status_free_cells),
      .status_class_cells  (status_class_cells),
      .init_done           (init_done)
  );

endmodule
