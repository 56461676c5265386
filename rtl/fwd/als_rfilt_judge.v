// Stage 1 of the commit stage: takes the flow state word from the RAM or
// from an operation ahead of it on the same flow, judges the operation and
// registers the verdict into stage 2. It also sends PCFs to the
// synchronization unit while that unit is enabled.
module als_rfilt_judge (
    clk,
    rst_n,
    valid_s1,
    op_s1,
    commit_s1,
    flow_state_s1,
    flow_s1,
    port_s1,
    request_s1,
    event_word_s1,
    table_write_s1,
    table_data_s1,
    cycle_s1,
    hit_s2_s1,
    hit_s3_s1,
    due_passed_s1,
    due_s1,
    hold_s1,
    end_system_race_s1,
    race_s1,
    too_long_s1,
    window_low_s1,
    read_data_s1,
    word_s3,
    cfg_seq_resync,
    cfg_sync_en,
    pcf_capture_valid,
    pcf_capture_data,
    valid_s2,
    op_s2,
    flow_state_s2,
    flow_s2,
    port_s2,
    word_s2,
    pending0_s2,
    pending1_s2,
    hit_s3_s2,
    table_write_s2,
    no_copies_s2,
    accept_s2,
    alloc_enable_s2,
    alloc_slot_s2,
    evict_enable_s2,
    evict_slot_s2,
    evict_head_s2,
    hold_s2,
    end_system_race_s2,
    want_s2,
    rx_time_s2,
    queue_type_s2,
    admission_qtype_onehot,
    admission_cells,
    admission_cells_pair,
    entry_s2,
    ref_fields_s2,
    verdict_valid_s2,
    verdict_code_s2,
    late_s2,
    match_enable_s2,
    match_slot_s2,
    release_s2,
    event_port_s2,
    launch_time_s2
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_events.vh"
  `include "als_fwd_tables.vh"

  parameter FLOW_W_P = FLOW_W;

  input wire clk;
  input wire rst_n;
  input wire valid_s1;
  input wire [RF_OP_W-1:0] op_s1;
  input wire commit_s1;
  input wire flow_state_s1;
  input wire [FLOW_W_P-1:0] flow_s1;
  input wire [PORT_W-1:0] port_s1;
  input wire [CMQ_W-1:0] request_s1;
  input wire [SEV_W-1:0] event_word_s1;
  input wire table_write_s1;
  input wire [FS_SEQ_PART_W-1:0] table_data_s1;
  input wire [PERIOD_W-1:0] cycle_s1;
  input wire hit_s2_s1;
  input wire hit_s3_s1;
  input wire due_passed_s1;
  input wire [PERIOD_W-1:0] due_s1;
  input wire [PORT_MASK_W-1:0] hold_s1;
  input wire [PORT_MASK_W-1:0] end_system_race_s1;
  input wire [PORT_MASK_W-1:0] race_s1;
  input wire too_long_s1;
  input wire [SEQ_W:0] window_low_s1;
  input wire [FS_W-1:0] read_data_s1;
  input wire [FS_W-1:0] word_s3;
  input wire [7:0] cfg_seq_resync;
  input wire cfg_sync_en;
  output reg pcf_capture_valid;
  output reg [PCFC_W-1:0] pcf_capture_data;
  output reg valid_s2;
  output reg [RF_OP_W-1:0] op_s2;
  output reg flow_state_s2;
  output reg [FLOW_W_P-1:0] flow_s2;
  output reg [PORT_W-1:0] port_s2;
  output reg [FS_W-1:0] word_s2;
  output reg [PORT_MASK_W-1:0] pending0_s2;
  output reg [PORT_MASK_W-1:0] pending1_s2;
  output reg hit_s3_s2;
  output reg table_write_s2;
  output reg no_copies_s2;
  output reg accept_s2;
  output reg alloc_enable_s2;
  output reg alloc_slot_s2;
  output reg evict_enable_s2;
  output reg evict_slot_s2;
  output reg [CELL_W-1:0] evict_head_s2;
  output reg [PORT_MASK_W-1:0] hold_s2;
  output reg [PORT_MASK_W-1:0] end_system_race_s2;
  output reg [PORT_MASK_W-1:0] want_s2;
  output reg [TIME_W-1:0] rx_time_s2;
  output reg [QTYPE_W-1:0] queue_type_s2;
  output reg [QTYPES-1:0] admission_qtype_onehot;
  output reg [FRAME_CELLS_W-1:0] admission_cells;
  output reg [FRAME_CELLS_W:0] admission_cells_pair;
  output reg [QE_W-1:0] entry_s2;
  output reg [REF_COUNT_LSB-1:0] ref_fields_s2;
  output reg verdict_valid_s2;
  output reg [CEV_CODE_W-1:0] verdict_code_s2;
  output reg late_s2;
  output reg match_enable_s2;
  output reg match_slot_s2;
  output reg release_s2;
  output reg [PORT_W-1:0] event_port_s2;
  output reg [LAUNCH_W-1:0] launch_time_s2;

  localparam HOST_BIT = {1'b1, {(PORT_MASK_W - 1) {1'b0}}};
  localparam PENDING0_LSB = FS_SLOT0_LSB + HS_PEND_LSB;
  localparam PENDING1_LSB = FS_SLOT1_LSB + HS_PEND_LSB;

  // Forward the word of an operation ahead on the same flow. The pending
  // ports of the operation in stage 2 are taken again in stage 2.
  wire [FS_W-1:0] word_s1 = hit_s2_s1 ? word_s2 : hit_s3_s1 ? word_s3 : read_data_s1;
  wire [PORT_MASK_W-1:0] pending0_s1 = hit_s3_s1 ? word_s3[PENDING0_LSB+:PORT_MASK_W] :
      read_data_s1[PENDING0_LSB+:PORT_MASK_W];
  wire [PORT_MASK_W-1:0] pending1_s1 = hit_s3_s1 ? word_s3[PENDING1_LSB+:PORT_MASK_W] :
      read_data_s1[PENDING1_LSB+:PORT_MASK_W];

  // verdict
  wire [FS_W-1:0] word_next_s1;
  wire no_copies_s1;
  wire accept_s1;
  wire alloc_enable_s1;
  wire alloc_slot_s1;
  wire evict_enable_s1;
  wire evict_slot_s1;
  wire [CELL_W-1:0] evict_head_s1;
  wire [PORT_MASK_W-1:0] want_s1;
  wire [QTYPE_W-1:0] queue_type_s1;
  wire [QE_W-1:0] entry_s1;
  wire verdict_valid_s1;
  wire [CEV_CODE_W-1:0] verdict_code_s1;
  wire late_s1;
  wire [REF_COUNT_LSB-1:0] ref_fields_s1;
  wire match_enable_s1;
  wire match_slot_s1;

  als_rfilt_verdict u_verdict (
      .op            (op_s1),
      .word          (word_s1),
      .request       (request_s1),
      .event_word    (event_word_s1),
      .port          (port_s1),
      .table_write   (table_write_s1),
      .table_data    (table_data_s1),
      .cycle         (cycle_s1),
      .due_passed    (due_passed_s1),
      .due           (due_s1),
      .hold          (hold_s1),
      .race          (race_s1),
      .too_long      (too_long_s1),
      .window_low    (window_low_s1),
      .cfg_seq_resync(cfg_seq_resync),
      .word_next     (word_next_s1),
      .no_copies     (no_copies_s1),
      .accept        (accept_s1),
      .alloc_enable  (alloc_enable_s1),
      .alloc_slot    (alloc_slot_s1),
      .evict_enable  (evict_enable_s1),
      .evict_slot    (evict_slot_s1),
      .evict_head    (evict_head_s1),
      .want          (want_s1),
      .queue_type    (queue_type_s1),
      .entry         (entry_s1),
      .verdict_valid (verdict_valid_s1),
      .verdict_code  (verdict_code_s1),
      .late          (late_s1),
      .ref_fields    (ref_fields_s1),
      .match_enable  (match_enable_s1),
      .match_slot    (match_slot_s1)
  );

  // A PCF from a network port goes to the synchronization unit while it is
  // enabled, and keeps only its host copy
  wire pcf_network_s1 = commit_s1 && port_s1 < NET_PORTS &&
      request_s1[CMQ_LKR_LSB+LKR_CLASS_LSB+:CLASS_W] == CLASS_PCF &&
      !request_s1[CMQ_LKR_LSB+LKR_DROP_BIT];
  wire capture_s1 = pcf_network_s1 && cfg_sync_en;
  wire [PORT_MASK_W-1:0] keep_s1 = capture_s1 ? HOST_BIT : {PORT_MASK_W{1'b1}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pcf_capture_valid <= 1'b0;
    end else begin
      pcf_capture_valid <= capture_s1;
    end
  end

  always @(posedge clk) begin
    if (capture_s1) begin
      pcf_capture_data[PCFC_PORT_LSB+:PORT_W] <= port_s1;
      pcf_capture_data[PCFC_TS_LSB+:TIME_W] <= request_s1[CMQ_TS_LSB+:TIME_W];
      pcf_capture_data[PCFC_TYPE_LSB+:PCF_TYPE_W] <= request_s1[CMQ_PCF_TYPE_LSB+:PCF_TYPE_W];
      pcf_capture_data[PCFC_SENDER_LSB+:PCF_SENDER_W] <= request_s1[CMQ_PCF_SENDER_LSB+:PCF_SENDER_W];
      pcf_capture_data[PCFC_ICYCLE_LSB+:ICYCLE_W] <= request_s1[CMQ_PCF_ICYCLE_LSB+:ICYCLE_W];
      pcf_capture_data[PCFC_MEMBERSHIP_LSB+:PCF_MEMBERSHIP_W] <=
          request_s1[CMQ_PCF_MEMBERSHIP_LSB+:PCF_MEMBERSHIP_W];
      pcf_capture_data[PCFC_PRIORITY_LSB+:PCF_PRIORITY_W] <=
          request_s1[CMQ_PCF_PRIORITY_LSB+:PCF_PRIORITY_W];
      pcf_capture_data[PCFC_DOMAIN_LSB+:PCF_DOMAIN_W] <= request_s1[CMQ_PCF_DOMAIN_LSB+:PCF_DOMAIN_W];
      pcf_capture_data[PCFC_TC_LSB+:TIME_W] <= request_s1[CMQ_PCF_TC_LSB+:TIME_W];
      pcf_capture_data[PCFC_LEN_LSB+:LEN_W] <= request_s1[CMQ_LEN_LSB+:LEN_W];
      pcf_capture_data[PCFC_VLAN_BIT] <= request_s1[CMQ_VLAN_BIT];
    end
  end

  // Cells of the frame entering stage 2, and with those of the frame now
  // there, which the queue manager adds in the admission cycle
  wire [LEN_W-1:0] length_s1 = request_s1[CMQ_LEN_LSB+:LEN_W];
  wire [FRAME_CELLS_W-1:0] cells_s1 = length_s1[6+:FRAME_CELLS_W] +
      {{(FRAME_CELLS_W - 1) {1'b0}}, |length_s1[5:0]};
  wire [FRAME_CELLS_W-1:0] cells_next = valid_s1 ? cells_s1 : admission_cells;

  always @(posedge clk) begin
    admission_cells <= cells_next;
    admission_cells_pair <= {1'b0, cells_next} + {1'b0, admission_cells};
  end

  // stage 2 registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_s3_s2     <= 1'b0;
      valid_s2      <= 1'b0;
      op_s2         <= RF_OP_COMMIT;
      flow_state_s2 <= 1'b0;
    end else begin
      hit_s3_s2     <= valid_s1 & valid_s2 & flow_state_s2 & flow_state_s1 & (flow_s2 == flow_s1);
      valid_s2      <= valid_s1;
      op_s2         <= op_s1;
      flow_state_s2 <= flow_state_s1;
    end
  end

  always @(posedge clk) begin
    if (valid_s1) begin
      flow_s2                <= flow_s1;
      port_s2                <= port_s1;
      word_s2                <= word_next_s1;
      pending0_s2            <= pending0_s1;
      pending1_s2            <= pending1_s1;
      table_write_s2         <= table_write_s1;
      no_copies_s2           <= no_copies_s1;
      accept_s2              <= accept_s1;
      alloc_enable_s2        <= alloc_enable_s1;
      alloc_slot_s2          <= alloc_slot_s1;
      evict_enable_s2        <= evict_enable_s1;
      evict_slot_s2          <= evict_slot_s1;
      evict_head_s2          <= evict_head_s1;
      hold_s2                <= hold_s1;
      end_system_race_s2     <= end_system_race_s1;
      want_s2                <= want_s1 & keep_s1;
      rx_time_s2             <= request_s1[CMQ_TS_LSB+:TIME_W];
      queue_type_s2          <= queue_type_s1;
      admission_qtype_onehot <= {{(QTYPES - 1) {1'b0}}, 1'b1} << queue_type_s1;
      entry_s2               <= entry_s1;
      ref_fields_s2          <= ref_fields_s1;
      verdict_valid_s2       <= verdict_valid_s1;
      verdict_code_s2        <= verdict_code_s1;
      late_s2                <= late_s1;
      match_enable_s2        <= match_enable_s1;
      match_slot_s2          <= match_slot_s1;
      release_s2             <= event_word_s1[SEV_KIND_BIT];
      event_port_s2          <= event_word_s1[SEV_PORT_LSB+:PORT_W];
      launch_time_s2         <= event_word_s1[SEV_LAUNCH_LSB+:LAUNCH_W];
    end
  end

endmodule
