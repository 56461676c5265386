// Commit stage under test, shared by the commit stage harnesses

  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  wire rst_n = started;

  // The flow numbers of commits and events keep their unused bits zero
  wire [CMQ_W-1:0] flow_bits_unused =
      {{(CMQ_W - FLOW_W + FLOW_W_P) {1'b0}}, {(FLOW_W - FLOW_W_P) {1'b1}}, {FLOW_W_P{1'b0}}} <<
      (CMQ_LKR_LSB + LKR_FLOW_LSB);
  wire [CMQ_W-1:0] commit_data = commit_fields[CMQ_W-1:0] & ~flow_bits_unused;
  wire [SEV_W-1:0] event_flow_unused =
      {{(SEV_W - FLOW_W + FLOW_W_P) {1'b0}}, {(FLOW_W - FLOW_W_P) {1'b1}}, {FLOW_W_P{1'b0}}} <<
      SEV_FLOW_LSB;
  wire [SEV_W-1:0] schedule_event_data = event_fields[SEV_W-1:0] & ~event_flow_unused;
  wire [ALL_PORTS*CMQ_W-1:0] commit_request_data = {ALL_PORTS{commit_data}};
  wire [ALL_PORTS-1:0] commit_request_ready;

  wire reference_valid;
  wire [REF_W-1:0] reference_data;
  wire rel_valid;
  wire [REL_W-1:0] rel_data;
  wire schedule_event_ready;
  wire event_done_valid;
  wire [PORT_W-1:0] event_done_port;
  wire launch_request_valid;
  wire [TTQ_W-1:0] launch_request_data;
  wire admission_valid;
  wire [ADMISSION_W-1:0] admission_data;
  wire [QTYPES-1:0] admission_qtype_onehot;
  wire [FRAME_CELLS_W-1:0] admission_cells;
  wire [FRAME_CELLS_W:0] admission_cells_pair;
  wire enqueue_go_valid;
  wire enqueue_go_high;
  wire table_done;
  wire [TBL_STATUS_W-1:0] table_status;
  wire [TBL_DATA_W-1:0] table_rdata;
  wire [1:0] counter_event_valid;
  wire [2*CEV_W-1:0] counter_event_data;
  wire [CEV_LOST_W-1:0] counter_event_lost;
  wire error_event_valid;
  wire [EEV_W-1:0] error_event_data;
  wire init_done;
  wire pcf_capture_valid;
  wire [PCFC_W-1:0] pcf_capture_data;
  wire host_pcf_push_valid;
  wire [TIME_W-1:0] host_pcf_push_time;

  // The queue manager grants only wanted ports
  wire [PORT_MASK_W-1:0] admission_grant = admission_grant_free &
      admission_data[ADMISSION_MASK_LSB+:PORT_MASK_W] & {PORT_MASK_W{admission_valid}};

  als_rfilt #(
      .FLOW_W_P(FLOW_W_P)
  ) u_rfilt (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .commit_request_valid             (commit_request_valid),
      .commit_request_ready             (commit_request_ready),
      .commit_request_data              (commit_request_data),
      .reference_valid             (reference_valid),
      .reference_ready             (1'b1),
      .reference_data              (reference_data),
      .rel_valid             (rel_valid),
      .rel_ready             (1'b1),
      .rel_data              (rel_data),
      .schedule_event_valid             (schedule_event_valid),
      .schedule_event_ready             (schedule_event_ready),
      .schedule_event_data              (schedule_event_data),
      .event_done_valid      (event_done_valid),
      .event_done_port       (event_done_port),
      .launch_request_valid             (launch_request_valid),
      .launch_request_ready             (launch_request_ready),
      .launch_request_data              (launch_request_data),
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
      .error_event_valid             (error_event_valid),
      .error_event_data              (error_event_data),
      .init_done             (init_done),
      .cfg_sync_en           (cfg_sync_en),
      .pcf_capture_valid     (pcf_capture_valid),
      .pcf_capture_data      (pcf_capture_data),
      .host_pcf_push_valid   (host_pcf_push_valid),
      .host_pcf_push_time    (host_pcf_push_time),
      .host_pcf_room         (host_pcf_room)
  );

  // Schedule engine: an event holds with its fields until taken
  reg event_waiting;
  reg [SEV_W-1:0] event_before;
  always @(posedge clk) begin
    event_waiting <= rst_n && schedule_event_valid && !schedule_event_ready;
    event_before  <= schedule_event_data;
  end

  // Register block and every unit: commits and events come after init_done,
  // the queue manager's command FIFOs have room for four commits, and the
  // configuration holds still, as its registers do while frames flow
  reg [15:0] window_before;
  reg [7:0] resync_before;
  reg [10:0] es_before;
  reg [10:0] hold_before;
  reg sync_en_before;
  always @(posedge clk) begin
    window_before  <= cfg_seq_window;
    resync_before  <= cfg_seq_resync;
    es_before      <= cfg_port_es;
    hold_before    <= cfg_port_hold;
    sync_en_before <= cfg_sync_en;
  end

  always @(*) begin
    if (rst_n) begin
      assume (init_done || (commit_request_valid == {ALL_PORTS{1'b0}} && !schedule_event_valid));
      assume (!event_waiting || (schedule_event_valid && schedule_event_data == event_before));
      assume (admission_room >= 4'd4);
      assume (cfg_seq_window < 16'h8000);
      assume (cfg_seq_window == window_before && cfg_seq_resync == resync_before &&
              cfg_port_es == es_before && cfg_port_hold == hold_before &&
              cfg_sync_en == sync_en_before);
    end
  end
