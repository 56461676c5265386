// Commit stage and redundancy filter. One operation starts per cycle (a
// commit, a schedule event, a table access or a sweep step) and reads its
// flow state word in stage 0 (als_rfilt_issue). Stage 1 (als_rfilt_judge)
// judges the sequence window and the slots, stage 2 (als_rfilt_admit)
// admits the copies against the queue manager and writes the word back,
// and stage 3 (als_rfilt_out) hands out references, releases and launch
// requests. Every word written is forwarded to the operations behind it,
// so operations on one flow act in the order they started.
module als_rfilt (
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
    admission_valid,
    admission_data,
    admission_qtype_onehot,
    admission_cells,
    admission_cells_pair,
    admission_grant,
    admission_room,
    enqueue_go_valid,
    enqueue_go_high,
    race_empty,
    cfg_port_es,
    cfg_port_hold,
    cfg_seq_window,
    cfg_seq_resync,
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
  `include "als_events.vh"
  `include "als_fwd_tables.vh"

  // Flow state of 2^FLOW_W_P flows; fewer flows are for the formal proofs
  parameter FLOW_W_P = FLOW_W;
  localparam FLOWS_P = 1 << FLOW_W_P;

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
  output wire admission_valid;
  output wire [ADMISSION_W-1:0] admission_data;
  output wire [QTYPES-1:0] admission_qtype_onehot;
  output wire [FRAME_CELLS_W-1:0] admission_cells;
  output wire [FRAME_CELLS_W:0] admission_cells_pair;
  input wire [PORT_MASK_W-1:0] admission_grant;
  input wire [QM_COMMAND_COUNT_W-1:0] admission_room;
  output wire enqueue_go_valid;
  output wire enqueue_go_high;
  input wire [PORT_MASK_W-1:0] race_empty;
  input wire [PORT_MASK_W-1:0] cfg_port_es;
  input wire [PORT_MASK_W-1:0] cfg_port_hold;
  input wire [15:0] cfg_seq_window;
  input wire [7:0] cfg_seq_resync;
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
  output wire init_done;
  input wire cfg_sync_en;
  output wire pcf_capture_valid;
  output wire [PCFC_W-1:0] pcf_capture_data;
  output wire host_pcf_push_valid;
  output wire [TIME_W-1:0] host_pcf_push_time;
  input wire host_pcf_room;

  // stage 0
  wire table_error_done;
  wire init_busy;
  wire [FLOW_W_P-1:0] init_pointer;
  wire read_enable_s0;
  wire [FLOW_W_P-1:0] read_flow_s0;
  wire valid_s1;
  wire [RF_OP_W-1:0] op_s1;
  wire commit_s1;
  wire flow_state_s1;
  wire [FLOW_W_P-1:0] flow_s1;
  wire [PORT_W-1:0] port_s1;
  wire [CMQ_W-1:0] request_s1;
  wire [SEV_W-1:0] event_word_s1;
  wire table_write_s1;
  wire [FS_SEQ_PART_W-1:0] table_data_s1;
  wire [PERIOD_W-1:0] cycle_s1;
  wire hit_s2_s1;
  wire hit_s3_s1;
  wire due_passed_s1;
  wire [PERIOD_W-1:0] due_s1;
  wire [PORT_MASK_W-1:0] hold_s1;
  wire [PORT_MASK_W-1:0] end_system_race_s1;
  wire [PORT_MASK_W-1:0] race_s1;
  wire too_long_s1;
  wire [SEQ_W:0] window_low_s1;

  // stage 1
  wire [FS_W-1:0] read_data_s1;
  wire valid_s2;
  wire [RF_OP_W-1:0] op_s2;
  wire flow_state_s2;
  wire [FLOW_W_P-1:0] flow_s2;
  wire [PORT_W-1:0] port_s2;
  wire [FS_W-1:0] word_s2;
  wire [PORT_MASK_W-1:0] pending0_s2;
  wire [PORT_MASK_W-1:0] pending1_s2;
  wire hit_s3_s2;
  wire table_write_s2;
  wire no_copies_s2;
  wire accept_s2;
  wire alloc_enable_s2;
  wire alloc_slot_s2;
  wire evict_enable_s2;
  wire evict_slot_s2;
  wire [CELL_W-1:0] evict_head_s2;
  wire [PORT_MASK_W-1:0] hold_s2;
  wire [PORT_MASK_W-1:0] end_system_race_s2;
  wire [PORT_MASK_W-1:0] want_s2;
  wire [TIME_W-1:0] rx_time_s2;
  wire [QTYPE_W-1:0] queue_type_s2;
  wire [QE_W-1:0] entry_s2;
  wire [REF_COUNT_LSB-1:0] ref_fields_s2;
  wire verdict_valid_s2;
  wire [CEV_CODE_W-1:0] verdict_code_s2;
  wire late_s2;
  wire match_enable_s2;
  wire match_slot_s2;
  wire release_s2;
  wire [PORT_W-1:0] event_port_s2;
  wire [LAUNCH_W-1:0] launch_time_s2;

  // stage 2
  wire commit_s2;
  wire event_s2;
  wire write_enable_s2;
  wire [FS_W-1:0] write_data_s2;
  wire valid_s3;
  wire commit_s3;
  wire event_s3;
  wire [FS_W-1:0] word_s3;
  wire ref_push_s3;
  wire [REF_COUNT_LSB-1:0] ref_fields_s3;
  wire [PORT_MASK_W-1:0] grant_s3;
  wire [PORT_MASK_W-1:0] alloc_pending_s3;
  wire high_s3;
  wire rel_push_s3;
  wire [CELL_W-1:0] rel_head_s3;
  wire [PORT_MASK_W-1:0] rel_pending_s3;
  wire event_queue_push_s3;
  wire launch_s3;
  wire [TTQ_W-1:0] launch_request_s3;
  wire [PORT_MASK_W-1:0] refused_s3;
  wire [QTYPE_W-1:0] queue_type_s3;
  wire verdict_valid_s3;
  wire [CEV_W-1:0] verdict_s3;
  wire overdue_valid_s3;
  wire [CEV_W-1:0] overdue_s3;

  // stage 3
  wire [RF_FIFO_COUNT_W-1:0] ref_count;
  wire ref_taken;
  wire [RF_FIFO_COUNT_W-1:0] rel_count;
  wire rel_taken;
  wire [RF_FIFO_COUNT_W-1:0] event_queue_count;

  assign init_done = !init_busy;

  als_rfilt_issue #(
      .FLOW_W_P(FLOW_W_P)
  ) u_issue (
      .clk                 (clk),
      .rst_n               (rst_n),
      .commit_request_valid(commit_request_valid),
      .commit_request_ready(commit_request_ready),
      .commit_request_data (commit_request_data),
      .schedule_event_valid(schedule_event_valid),
      .schedule_event_ready(schedule_event_ready),
      .schedule_event_data (schedule_event_data),
      .table_req_valid     (table_req_valid),
      .table_req_target    (table_req_target),
      .table_req_op        (table_req_op),
      .table_req_addr      (table_req_addr),
      .table_req_wdata     (table_req_wdata),
      .table_done          (table_done),
      .table_error_done    (table_error_done),
      .cfg_port_es         (cfg_port_es),
      .cfg_port_hold       (cfg_port_hold),
      .tb_cycle_num        (tb_cycle_num),
      .tb_cycle_pulse      (tb_cycle_pulse),
      .init_busy           (init_busy),
      .init_pointer        (init_pointer),
      .read_enable_s0      (read_enable_s0),
      .read_flow_s0        (read_flow_s0),
      .valid_s2            (valid_s2),
      .valid_s3            (valid_s3),
      .commit_s2           (commit_s2),
      .commit_s3           (commit_s3),
      .event_s2            (event_s2),
      .event_s3            (event_s3),
      .flow_state_s2       (flow_state_s2),
      .flow_s2             (flow_s2),
      .ref_count           (ref_count),
      .ref_taken           (ref_taken),
      .rel_count           (rel_count),
      .rel_push_s3         (rel_push_s3),
      .rel_taken           (rel_taken),
      .event_queue_count   (event_queue_count),
      .event_queue_push_s3 (event_queue_push_s3),
      .event_done_valid    (event_done_valid),
      .admission_room      (admission_room),
      .valid_s1            (valid_s1),
      .op_s1               (op_s1),
      .commit_s1           (commit_s1),
      .flow_state_s1       (flow_state_s1),
      .flow_s1             (flow_s1),
      .port_s1             (port_s1),
      .request_s1          (request_s1),
      .event_word_s1       (event_word_s1),
      .table_write_s1      (table_write_s1),
      .table_data_s1       (table_data_s1),
      .cycle_s1            (cycle_s1),
      .hit_s2_s1           (hit_s2_s1),
      .hit_s3_s1           (hit_s3_s1),
      .due_passed_s1       (due_passed_s1),
      .due_s1              (due_s1),
      .hold_s1             (hold_s1),
      .end_system_race_s1  (end_system_race_s1),
      .race_s1             (race_s1),
      .too_long_s1         (too_long_s1),
      .cfg_seq_window      (cfg_seq_window),
      .window_low_s1       (window_low_s1)
  );

  // Flow state RAM, cleared after reset
  wire ram_write_enable = init_busy | write_enable_s2;
  wire [FLOW_W_P-1:0] ram_write_flow = init_busy ? init_pointer : flow_s2;
  wire [FS_W-1:0] ram_write_data = init_busy ? {FS_W{1'b0}} : write_data_s2;

  als_ram_1r1w #(
      .DEPTH (FLOWS_P),
      .WIDTH (FS_W),
      .ADDR_W(FLOW_W_P)
  ) u_fs_ram (
      .clk    (clk),
      .rd_en  (read_enable_s0),
      .rd_addr(read_flow_s0),
      .rd_data(read_data_s1),
      .wr_en  (ram_write_enable),
      .wr_addr(ram_write_flow),
      .wr_data(ram_write_data)
  );

  als_rfilt_judge #(
      .FLOW_W_P(FLOW_W_P)
  ) u_judge (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .valid_s1              (valid_s1),
      .op_s1                 (op_s1),
      .commit_s1             (commit_s1),
      .flow_state_s1         (flow_state_s1),
      .flow_s1               (flow_s1),
      .port_s1               (port_s1),
      .request_s1            (request_s1),
      .event_word_s1         (event_word_s1),
      .table_write_s1        (table_write_s1),
      .table_data_s1         (table_data_s1),
      .cycle_s1              (cycle_s1),
      .hit_s2_s1             (hit_s2_s1),
      .hit_s3_s1             (hit_s3_s1),
      .due_passed_s1         (due_passed_s1),
      .due_s1                (due_s1),
      .hold_s1               (hold_s1),
      .end_system_race_s1    (end_system_race_s1),
      .race_s1               (race_s1),
      .too_long_s1           (too_long_s1),
      .window_low_s1         (window_low_s1),
      .read_data_s1          (read_data_s1),
      .word_s3               (word_s3),
      .cfg_seq_resync        (cfg_seq_resync),
      .cfg_sync_en           (cfg_sync_en),
      .pcf_capture_valid     (pcf_capture_valid),
      .pcf_capture_data      (pcf_capture_data),
      .valid_s2              (valid_s2),
      .op_s2                 (op_s2),
      .flow_state_s2         (flow_state_s2),
      .flow_s2               (flow_s2),
      .port_s2               (port_s2),
      .word_s2               (word_s2),
      .pending0_s2           (pending0_s2),
      .pending1_s2           (pending1_s2),
      .hit_s3_s2             (hit_s3_s2),
      .table_write_s2        (table_write_s2),
      .no_copies_s2          (no_copies_s2),
      .accept_s2             (accept_s2),
      .alloc_enable_s2       (alloc_enable_s2),
      .alloc_slot_s2         (alloc_slot_s2),
      .evict_enable_s2       (evict_enable_s2),
      .evict_slot_s2         (evict_slot_s2),
      .evict_head_s2         (evict_head_s2),
      .hold_s2               (hold_s2),
      .end_system_race_s2    (end_system_race_s2),
      .want_s2               (want_s2),
      .rx_time_s2            (rx_time_s2),
      .queue_type_s2         (queue_type_s2),
      .admission_qtype_onehot(admission_qtype_onehot),
      .admission_cells       (admission_cells),
      .admission_cells_pair  (admission_cells_pair),
      .entry_s2              (entry_s2),
      .ref_fields_s2         (ref_fields_s2),
      .verdict_valid_s2      (verdict_valid_s2),
      .verdict_code_s2       (verdict_code_s2),
      .late_s2               (late_s2),
      .match_enable_s2       (match_enable_s2),
      .match_slot_s2         (match_slot_s2),
      .release_s2            (release_s2),
      .event_port_s2         (event_port_s2),
      .launch_time_s2        (launch_time_s2)
  );

  als_rfilt_admit #(
      .FLOW_W_P(FLOW_W_P)
  ) u_admit (
      .clk                (clk),
      .rst_n              (rst_n),
      .valid_s2           (valid_s2),
      .op_s2              (op_s2),
      .flow_state_s2      (flow_state_s2),
      .flow_s2            (flow_s2),
      .port_s2            (port_s2),
      .word_s2            (word_s2),
      .pending0_s2        (pending0_s2),
      .pending1_s2        (pending1_s2),
      .hit_s3_s2          (hit_s3_s2),
      .table_write_s2     (table_write_s2),
      .no_copies_s2       (no_copies_s2),
      .accept_s2          (accept_s2),
      .alloc_enable_s2    (alloc_enable_s2),
      .alloc_slot_s2      (alloc_slot_s2),
      .evict_enable_s2    (evict_enable_s2),
      .evict_slot_s2      (evict_slot_s2),
      .evict_head_s2      (evict_head_s2),
      .hold_s2            (hold_s2),
      .end_system_race_s2 (end_system_race_s2),
      .want_s2            (want_s2),
      .rx_time_s2         (rx_time_s2),
      .queue_type_s2      (queue_type_s2),
      .entry_s2           (entry_s2),
      .ref_fields_s2      (ref_fields_s2),
      .verdict_valid_s2   (verdict_valid_s2),
      .verdict_code_s2    (verdict_code_s2),
      .late_s2            (late_s2),
      .match_enable_s2    (match_enable_s2),
      .match_slot_s2      (match_slot_s2),
      .release_s2         (release_s2),
      .event_port_s2      (event_port_s2),
      .launch_time_s2     (launch_time_s2),
      .table_error_done   (table_error_done),
      .admission_valid    (admission_valid),
      .admission_data     (admission_data),
      .admission_grant    (admission_grant),
      .race_empty         (race_empty),
      .host_pcf_room      (host_pcf_room),
      .commit_s2          (commit_s2),
      .event_s2           (event_s2),
      .write_enable_s2    (write_enable_s2),
      .write_data_s2      (write_data_s2),
      .valid_s3           (valid_s3),
      .commit_s3          (commit_s3),
      .event_s3           (event_s3),
      .word_s3            (word_s3),
      .ref_push_s3        (ref_push_s3),
      .ref_fields_s3      (ref_fields_s3),
      .grant_s3           (grant_s3),
      .alloc_pending_s3   (alloc_pending_s3),
      .high_s3            (high_s3),
      .rel_push_s3        (rel_push_s3),
      .rel_head_s3        (rel_head_s3),
      .rel_pending_s3     (rel_pending_s3),
      .event_queue_push_s3(event_queue_push_s3),
      .launch_s3          (launch_s3),
      .launch_request_s3  (launch_request_s3),
      .refused_s3         (refused_s3),
      .queue_type_s3      (queue_type_s3),
      .verdict_valid_s3   (verdict_valid_s3),
      .verdict_s3         (verdict_s3),
      .overdue_valid_s3   (overdue_valid_s3),
      .overdue_s3         (overdue_s3),
      .error_event_valid  (error_event_valid),
      .error_event_data   (error_event_data),
      .host_pcf_push_valid(host_pcf_push_valid),
      .host_pcf_push_time (host_pcf_push_time),
      .table_done         (table_done),
      .table_status       (table_status),
      .table_rdata        (table_rdata)
  );

  als_rfilt_out u_out (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ref_push_s3         (ref_push_s3),
      .ref_fields_s3       (ref_fields_s3),
      .grant_s3            (grant_s3),
      .alloc_pending_s3    (alloc_pending_s3),
      .high_s3             (high_s3),
      .rel_push_s3         (rel_push_s3),
      .rel_head_s3         (rel_head_s3),
      .rel_pending_s3      (rel_pending_s3),
      .event_queue_push_s3 (event_queue_push_s3),
      .launch_s3           (launch_s3),
      .launch_request_s3   (launch_request_s3),
      .refused_s3          (refused_s3),
      .queue_type_s3       (queue_type_s3),
      .verdict_valid_s3    (verdict_valid_s3),
      .verdict_s3          (verdict_s3),
      .overdue_valid_s3    (overdue_valid_s3),
      .overdue_s3          (overdue_s3),
      .reference_valid     (reference_valid),
      .reference_ready     (reference_ready),
      .reference_data      (reference_data),
      .rel_valid           (rel_valid),
      .rel_ready           (rel_ready),
      .rel_data            (rel_data),
      .launch_request_valid(launch_request_valid),
      .launch_request_ready(launch_request_ready),
      .launch_request_data (launch_request_data),
      .event_done_valid    (event_done_valid),
      .event_done_port     (event_done_port),
      .enqueue_go_valid    (enqueue_go_valid),
      .enqueue_go_high     (enqueue_go_high),
      .counter_event_valid (counter_event_valid),
      .counter_event_data  (counter_event_data),
      .counter_event_lost  (counter_event_lost),
      .ref_count           (ref_count),
      .ref_taken           (ref_taken),
      .rel_count           (rel_count),
      .rel_taken           (rel_taken),
      .event_queue_count   (event_queue_count)
  );

endmodule
