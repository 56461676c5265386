// Commit stage and queues: the redundancy filter and commit pipeline
// (als_rfilt) in front of the queue manager (als_qm).
module als_fwd (
    clk,
    rst_n,
    commit_request_valid,
    commit_request_ready,
    commit_request_data,
    reference_valid,
    reference_ready,
    reference_data,
    rel_valid,
    rel_ready,
    rel_data,
    schedule_event_valid,
    schedule_event_ready,
    schedule_event_data,
    event_done_valid,
    event_done_port,
    launch_request_valid,
    launch_request_ready,
    launch_request_data,
    queue_nonempty,
    queue_head,
    queue_pop_valid,
    queue_pop_index,
    cfg_port_es,
    cfg_port_hold,
    cfg_seq_window,
    cfg_seq_resync,
    cfg_pool_rsv_pcf,
    cfg_pool_rsv_race,
    cfg_qlim_cells,
    tb_cycle_num,
    tb_cycle_pulse,
    table_req_valid,
    table_req_target,
    table_req_op,
    table_req_addr,
    table_req_wdata,
    table_done,
    table_status,
    table_rdata,
    counter_event_valid,
    counter_event_data,
    counter_event_lost,
    error_event_valid,
    error_event_data,
    status_pool_free,
    init_done,
    cfg_sync_en,
    pcf_capture_valid,
    pcf_capture_data,
    host_pcf_push_valid,
    host_pcf_push_time,
    host_pcf_room
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_fwd_tables.vh"

  input wire clk;
  input wire rst_n;
  input wire [ALL_PORTS-1:0] commit_request_valid;
  output wire [ALL_PORTS-1:0] commit_request_ready;
  input wire [ALL_PORTS*CMQ_W-1:0] commit_request_data;
  output wire reference_valid;
  input wire reference_ready;
  output wire [REF_W-1:0] reference_data;
  output wire rel_valid;
  input wire rel_ready;
  output wire [REL_W-1:0] rel_data;
  input wire schedule_event_valid;
  output wire schedule_event_ready;
  input wire [SEV_W-1:0] schedule_event_data;
  output wire event_done_valid;
  output wire [PORT_W-1:0] event_done_port;
  output wire launch_request_valid;
  input wire launch_request_ready;
  output wire [TTQ_W-1:0] launch_request_data;
  output wire [QUEUES-1:0] queue_nonempty;
  output wire [QUEUES*QE_W-1:0] queue_head;
  input wire queue_pop_valid;
  input wire [QUEUE_W-1:0] queue_pop_index;
  input wire [PORT_MASK_W-1:0] cfg_port_es;
  input wire [PORT_MASK_W-1:0] cfg_port_hold;
  input wire [15:0] cfg_seq_window;
  input wire [7:0] cfg_seq_resync;
  input wire [QPOOL_W-1:0] cfg_pool_rsv_pcf;
  input wire [QPOOL_W-1:0] cfg_pool_rsv_race;
  input wire [QUEUES*CELL_COUNT_W-1:0] cfg_qlim_cells;
  input wire [ICYCLE_W-1:0] tb_cycle_num;
  input wire tb_cycle_pulse;
  input wire table_req_valid;
  input wire [TBL_TARGET_W-1:0] table_req_target;
  input wire [TBL_OP_W-1:0] table_req_op;
  input wire [TBL_ADDR_W-1:0] table_req_addr;
  input wire [TBL_DATA_W-1:0] table_req_wdata;
  output wire table_done;
  output wire [TBL_STATUS_W-1:0] table_status;
  output wire [TBL_DATA_W-1:0] table_rdata;
  output wire [1:0] counter_event_valid;
  output wire [2*CEV_W-1:0] counter_event_data;
  output wire [CEV_LOST_W-1:0] counter_event_lost;
  output wire error_event_valid;
  output wire [EEV_W-1:0] error_event_data;
  output wire [QPOOL_W:0] status_pool_free;
  output wire init_done;
  input wire cfg_sync_en;
  output wire pcf_capture_valid;
  output wire [PCFC_W-1:0] pcf_capture_data;
  output wire host_pcf_push_valid;
  output wire [TIME_W-1:0] host_pcf_push_time;
  input wire host_pcf_room;

  wire admission_valid;
  wire [ADMISSION_W-1:0] admission_data;
  wire [QTYPES-1:0] admission_qtype_onehot;
  wire [FRAME_CELLS_W-1:0] admission_cells;
  wire [FRAME_CELLS_W:0] admission_cells_pair;
  wire [PORT_MASK_W-1:0] admission_grant;
  wire [QM_COMMAND_COUNT_W-1:0] admission_room;
  wire enqueue_go_valid;
  wire enqueue_go_high;
  wire [PORT_MASK_W-1:0] race_empty;
  wire rfilt_init_done;
  wire qm_init_done;

  als_rfilt u_rfilt (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .commit_request_valid  (commit_request_valid),
      .commit_request_ready  (commit_request_ready),
      .commit_request_data   (commit_request_data),
      .reference_valid       (reference_valid),
      .reference_ready       (reference_ready),
      .reference_data        (reference_data),
      .rel_valid             (rel_valid),
      .rel_ready             (rel_ready),
      .rel_data              (rel_data),
      .schedule_event_valid  (schedule_event_valid),
      .schedule_event_ready  (schedule_event_ready),
      .schedule_event_data   (schedule_event_data),
      .event_done_valid      (event_done_valid),
      .event_done_port       (event_done_port),
      .launch_request_valid  (launch_request_valid),
      .launch_request_ready  (launch_request_ready),
      .launch_request_data   (launch_request_data),
      .admission_valid       (admission_valid),
      .admission_data        (admission_data),
      .admission_qtype_onehot(admission_qtype_onehot),
      .admission_cells       (admission_cells),
      .admission_cells_pair  (admission_cells_pair),
      .admission_grant       (admission_grant),
      .admission_room        (admission_room),
      .enqueue_go_valid      (enqueue_go_valid),
      .enqueue_go_high       (enqueue_go_high),
      .race_empty            (race_empty),
      .cfg_port_es           (cfg_port_es),
      .cfg_port_hold         (cfg_port_hold),
      .cfg_seq_window        (cfg_seq_window),
      .cfg_seq_resync        (cfg_seq_resync),
      .tb_cycle_num          (tb_cycle_num),
      .tb_cycle_pulse        (tb_cycle_pulse),
      .table_req_valid       (table_req_valid),
      .table_req_target      (table_req_target),
      .table_req_op          (table_req_op),
      .table_req_addr        (table_req_addr),
      .table_req_wdata       (table_req_wdata),
      .table_done            (table_done),
      .table_status          (table_status),
      .table_rdata           (table_rdata),
      .counter_event_valid   (counter_event_valid),
      .counter_event_data    (counter_event_data),
      .counter_event_lost    (counter_event_lost),
      .error_event_valid     (error_event_valid),
      .error_event_data      (error_event_data),
      .init_done             (rfilt_init_done),
      .cfg_sync_en           (cfg_sync_en),
      .pcf_capture_valid     (pcf_capture_valid),
      .pcf_capture_data      (pcf_capture_data),
      .host_pcf_push_valid   (host_pcf_push_valid),
      .host_pcf_push_time    (host_pcf_push_time),
      .host_pcf_room         (host_pcf_room)
  );

  als_qm u_qm (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .admission_valid       (admission_valid),
      .admission_data        (admission_data),
      .admission_qtype_onehot(admission_qtype_onehot),
      .admission_cells       (admission_cells),
      .admission_cells_pair  (admission_cells_pair),
      .admission_grant       (admission_grant),
      .admission_room        (admission_room),
      .enqueue_go_valid      (enqueue_go_valid),
      .enqueue_go_high       (enqueue_go_high),
      .queue_nonempty        (queue_nonempty),
      .queue_head            (queue_head),
      .queue_pop_valid       (queue_pop_valid),
      .queue_pop_index       (queue_pop_index),
      .cfg_pool_rsv_pcf      (cfg_pool_rsv_pcf),
      .cfg_pool_rsv_race     (cfg_pool_rsv_race),
      .cfg_qlim_cells        (cfg_qlim_cells),
      .status_pool_free      (status_pool_free),
      .race_empty            (race_empty),
      .init_done             (qm_init_done)
  );

  assign init_done = rfilt_init_done & qm_init_done;

endmodule
