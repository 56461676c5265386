// Stage 2 of the commit stage: asks the queue manager to admit the copies
// of a commit, settles the pending ports of the hold slots, decides the
// launch of a schedule event and writes the flow state word back. Its
// results are registered into stage 3.
module als_rfilt_admit (
    clk,
    rst_n,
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
    entry_s2,
    ref_fields_s2,
    verdict_valid_s2,
    verdict_code_s2,
    late_s2,
    match_enable_s2,
    match_slot_s2,
    release_s2,
    event_port_s2,
    launch_time_s2,
    table_error_done,
    admission_valid,
    admission_data,
    admission_grant,
    race_empty,
    host_pcf_room,
    commit_s2,
    event_s2,
    write_enable_s2,
    write_data_s2,
    valid_s3,
    commit_s3,
    event_s3,
    word_s3,
    ref_push_s3,
    ref_fields_s3,
    grant_s3,
    alloc_pending_s3,
    high_s3,
    rel_push_s3,
    rel_head_s3,
    rel_pending_s3,
    event_queue_push_s3,
    launch_s3,
    launch_request_s3,
    refused_s3,
    queue_type_s3,
    verdict_valid_s3,
    verdict_s3,
    overdue_valid_s3,
    overdue_s3,
    error_event_valid,
    error_event_data,
    host_pcf_push_valid,
    host_pcf_push_time,
    table_done,
    table_status,
    table_rdata
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_events.vh"
  `include "als_fwd_tables.vh"

  parameter FLOW_W_P = FLOW_W;

  input wire clk;
  input wire rst_n;
  input wire valid_s2;
  input wire [RF_OP_W-1:0] op_s2;
  input wire flow_state_s2;
  input wire [FLOW_W_P-1:0] flow_s2;
  input wire [PORT_W-1:0] port_s2;
  input wire [FS_W-1:0] word_s2;
  input wire [PORT_MASK_W-1:0] pending0_s2;
  input wire [PORT_MASK_W-1:0] pending1_s2;
  input wire hit_s3_s2;
  input wire table_write_s2;
  input wire no_copies_s2;
  input wire accept_s2;
  input wire alloc_enable_s2;
  input wire alloc_slot_s2;
  input wire evict_enable_s2;
  input wire evict_slot_s2;
  input wire [CELL_W-1:0] evict_head_s2;
  input wire [PORT_MASK_W-1:0] hold_s2;
  input wire [PORT_MASK_W-1:0] end_system_race_s2;
  input wire [PORT_MASK_W-1:0] want_s2;
  input wire [TIME_W-1:0] rx_time_s2;
  input wire [QTYPE_W-1:0] queue_type_s2;
  input wire [QE_W-1:0] entry_s2;
  input wire [REF_COUNT_LSB-1:0] ref_fields_s2;
  input wire verdict_valid_s2;
  input wire [CEV_CODE_W-1:0] verdict_code_s2;
  input wire late_s2;
  input wire match_enable_s2;
  input wire match_slot_s2;
  input wire release_s2;
  input wire [PORT_W-1:0] event_port_s2;
  input wire [LAUNCH_W-1:0] launch_time_s2;
  input wire table_error_done;
  output wire admission_valid;
  output wire [ADMISSION_W-1:0] admission_data;
  input wire [PORT_MASK_W-1:0] admission_grant;
  input wire [PORT_MASK_W-1:0] race_empty;
  input wire host_pcf_room;
  output wire commit_s2;
  output wire event_s2;
  output wire write_enable_s2;
  output reg [FS_W-1:0] write_data_s2;
  output reg valid_s3;
  output reg commit_s3;
  output reg event_s3;
  output reg [FS_W-1:0] word_s3;
  output reg ref_push_s3;
  output reg [REF_COUNT_LSB-1:0] ref_fields_s3;
  output reg [PORT_MASK_W-1:0] grant_s3;
  output reg [PORT_MASK_W-1:0] alloc_pending_s3;
  output reg high_s3;
  output reg rel_push_s3;
  output reg [CELL_W-1:0] rel_head_s3;
  output reg [PORT_MASK_W-1:0] rel_pending_s3;
  output reg event_queue_push_s3;
  output reg launch_s3;
  output reg [TTQ_W-1:0] launch_request_s3;
  output reg [PORT_MASK_W-1:0] refused_s3;
  output reg [QTYPE_W-1:0] queue_type_s3;
  output reg verdict_valid_s3;
  output reg [CEV_W-1:0] verdict_s3;
  output reg overdue_valid_s3;
  output reg [CEV_W-1:0] overdue_s3;
  output reg error_event_valid;
  output reg [EEV_W-1:0] error_event_data;
  output reg host_pcf_push_valid;
  output reg [TIME_W-1:0] host_pcf_push_time;
  output reg table_done;
  output reg [TBL_STATUS_W-1:0] table_status;
  output reg [TBL_DATA_W-1:0] table_rdata;

  localparam HOST_BIT = {1'b1, {(PORT_MASK_W - 1) {1'b0}}};
  localparam PENDING0_LSB = FS_SLOT0_LSB + HS_PEND_LSB;
  localparam PENDING1_LSB = FS_SLOT1_LSB + HS_PEND_LSB;

  assign commit_s2 = valid_s2 & (op_s2 == RF_OP_COMMIT);
  assign event_s2  = valid_s2 & (op_s2 == RF_OP_EVENT);

  // Flow index of the counter and error events
  wire [CEV_INDEX_W-1:0] flow_index_s2 = flow_s2;

  // Pending ports and queued end-system ports as the operation in stage 3
  // left them
  wire [PORT_MASK_W-1:0] pending0_now = hit_s3_s2 ? word_s3[PENDING0_LSB+:PORT_MASK_W] : pending0_s2;
  wire [PORT_MASK_W-1:0] pending1_now = hit_s3_s2 ? word_s3[PENDING1_LSB+:PORT_MASK_W] : pending1_s2;
  wire [PORT_MASK_W-1:0] queued_now = hit_s3_s2 ? word_s3[FS_ES_QUEUED_LSB+:PORT_MASK_W] :
      word_s2[FS_ES_QUEUED_LSB+:PORT_MASK_W];

  wire [1:0] slot_valid = {word_s2[FS_SLOT1_LSB+HS_VALID_BIT], word_s2[FS_SLOT0_LSB+HS_VALID_BIT]};

  // Launch requests decided lately, per port. A race copy to an end-system
  // port waits while an older frame is pending there or may still be
  // launched there, so it can never overtake the older frame on the wire.
  reg [RF_LAUNCH_GUARD_W-1:0] launch_guard[0:ALL_PORTS-1];
  reg [PORT_MASK_W-1:0] launch_recent;
  integer g;

  always @(*) begin
    for (g = 0; g < ALL_PORTS; g = g + 1) begin
      launch_recent[g] = launch_guard[g] != {RF_LAUNCH_GUARD_W{1'b0}};
    end
  end

  // copies of the commit
  wire [PORT_MASK_W-1:0] other_pending = alloc_slot_s2 ?
      (slot_valid[0] ? pending0_now : {PORT_MASK_W{1'b0}}) :
      (slot_valid[1] ? pending1_now : {PORT_MASK_W{1'b0}});
  wire [PORT_MASK_W-1:0] end_system_want = accept_s2 ? (end_system_race_s2 & ~other_pending & ~launch_recent) :
      {PORT_MASK_W{1'b0}};

  // A host copy of reason PCF needs room for its receive time in the host
  // port; without it the copy is refused like one to a full queue
  wire host_pcf = entry_s2[QE_REASON_LSB+:2] == HOST_REASON_PCF;
  wire [PORT_MASK_W-1:0] room_keep = (host_pcf && !host_pcf_room) ? ~HOST_BIT : {PORT_MASK_W{1'b1}};
  wire [PORT_MASK_W-1:0] want = (want_s2 | end_system_want) & room_keep;

  assign admission_valid = commit_s2 & !no_copies_s2;
  assign admission_data[ADMISSION_ENTRY_LSB+:QE_W] = entry_s2;
  assign admission_data[ADMISSION_QTYPE_LSB+:QTYPE_W] = queue_type_s2;
  assign admission_data[ADMISSION_MASK_LSB+:PORT_MASK_W] = want;

  wire [PORT_MASK_W-1:0] grant_s2 = admission_valid ? (admission_grant & want) : {PORT_MASK_W{1'b0}};
  wire [PORT_MASK_W-1:0] end_system_raced = end_system_want & grant_s2;
  wire [PORT_MASK_W-1:0] alloc_pending = hold_s2 & ~end_system_raced;

  // End-system ports whose race queue may still hold a frame of the flow:
  // set by a race copy, cleared once the queue is seen empty
  wire [PORT_MASK_W-1:0] queued_left = queued_now & ~race_empty;

  // events against the matched slot
  wire [PORT_MASK_W-1:0] event_bit = {{(PORT_MASK_W - 1) {1'b0}}, 1'b1} << event_port_s2;
  wire [PORT_MASK_W-1:0] match_pending = match_slot_s2 ? pending1_now : pending0_now;
  wire serve_s2 = event_s2 & match_enable_s2 & ((match_pending & event_bit) != {PORT_MASK_W{1'b0}});

  // A dispatch is not launched while an older frame of the flow may still
  // wait in the port's race queue, because the launch would overtake it.
  // The port is served without a launch, its reference returned and the
  // copy counted as refused by that race queue.
  wire blocked_s2 = serve_s2 & ((queued_left & event_bit) != {PORT_MASK_W{1'b0}});
  wire launch_s2 = serve_s2 & !blocked_s2;
  wire miss_s2 = event_s2 & !match_enable_s2 & !release_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (g = 0; g < ALL_PORTS; g = g + 1) begin
        launch_guard[g] <= {RF_LAUNCH_GUARD_W{1'b0}};
      end
    end else begin
      for (g = 0; g < ALL_PORTS; g = g + 1) begin
        if (launch_s2 && event_port_s2 == g[PORT_W-1:0]) begin
          launch_guard[g] <= RF_LAUNCH_GUARD;
        end else if (launch_recent[g]) begin
          launch_guard[g] <= launch_guard[g] - 1'b1;
        end
      end
    end
  end

  // slot given up with ports pending
  wire [PORT_MASK_W-1:0] evict_pending = evict_slot_s2 ? pending1_now : pending0_now;
  wire overdue_s2 = valid_s2 & evict_enable_s2 & (evict_pending != {PORT_MASK_W{1'b0}});

  // new pending ports
  reg [PORT_MASK_W-1:0] pending0_next;
  reg [PORT_MASK_W-1:0] pending1_next;
  always @(*) begin
    pending0_next = pending0_now;
    pending1_next = pending1_now;
    if (evict_enable_s2) begin
      if (evict_slot_s2) begin
        pending1_next = {PORT_MASK_W{1'b0}};
      end else begin
        pending0_next = {PORT_MASK_W{1'b0}};
      end
    end
    if (commit_s2 & alloc_enable_s2) begin
      if (alloc_slot_s2) begin
        pending1_next = alloc_pending;
      end else begin
        pending0_next = alloc_pending;
      end
    end
    if (serve_s2) begin
      if (match_slot_s2) begin
        pending1_next = pending1_now & ~event_bit;
      end else begin
        pending0_next = pending0_now & ~event_bit;
      end
    end
  end

  wire [PORT_MASK_W-1:0] queued_next = (commit_s2 & alloc_enable_s2) ? (end_system_raced | queued_left) :
      event_s2 ? queued_left : queued_now;

  // write back
  reg [FS_W-1:0] word_final;
  always @(*) begin
    word_final = word_s2;
    word_final[PENDING0_LSB+:PORT_MASK_W] = pending0_next;
    word_final[PENDING1_LSB+:PORT_MASK_W] = pending1_next;
    word_final[FS_ES_QUEUED_LSB+:PORT_MASK_W] = queued_next;
    write_data_s2 = word_final;
  end

  assign write_enable_s2 = valid_s2 & flow_state_s2 & ((op_s2 != RF_OP_TABLE) | table_write_s2);

  // held slot as a launch request
  wire [HS_W-1:0] match_hold_slot =
      match_slot_s2 ? word_s2[FS_SLOT1_LSB+:HS_W] : word_s2[FS_SLOT0_LSB+:HS_W];
  wire [QE_W-1:0] launch_entry;
  assign launch_entry[QE_HEAD_LSB+:CELL_W] = match_hold_slot[HS_HEAD_LSB+:CELL_W];
  assign launch_entry[QE_LEN_LSB+:LEN_W] = match_hold_slot[HS_LEN_LSB+:LEN_W];
  assign launch_entry[QE_TAG_SET_BIT] = match_hold_slot[HS_TAG_BIT];
  assign launch_entry[QE_TAG_KIND_BIT] = KIND_ORIGINAL;
  assign launch_entry[QE_TC_ADD_BIT] = 1'b0;
  assign launch_entry[QE_VLAN_BIT] = match_hold_slot[HS_VLAN_BIT];
  assign launch_entry[QE_SRC_PORT_LSB+:PORT_W] =
      match_slot_s2 ? word_s2[FS_SRC1_LSB+:PORT_W] : word_s2[FS_SRC0_LSB+:PORT_W];
  assign launch_entry[QE_REASON_LSB+:2] = HOST_REASON_TABLE;

  wire [TTQ_W-1:0] launch_request;
  assign launch_request[TTQ_PORT_LSB+:PORT_W] = event_port_s2;
  assign launch_request[TTQ_ENTRY_LSB+:QE_W] = launch_entry;
  assign launch_request[TTQ_LAUNCH_LSB+:LAUNCH_W] = launch_time_s2;
  assign launch_request[TTQ_RELEASE_BIT] = release_s2;

  wire [PORT_MASK_W-1:0] refused = admission_valid ? ((want_s2 | end_system_want) & ~grant_s2) :
      blocked_s2 ? event_bit : {PORT_MASK_W{1'b0}};

  // stage 3 registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3            <= 1'b0;
      commit_s3           <= 1'b0;
      event_s3            <= 1'b0;
      ref_push_s3         <= 1'b0;
      rel_push_s3         <= 1'b0;
      event_queue_push_s3 <= 1'b0;
      verdict_valid_s3    <= 1'b0;
      overdue_valid_s3    <= 1'b0;
      refused_s3          <= {PORT_MASK_W{1'b0}};
      error_event_valid   <= 1'b0;
      host_pcf_push_valid <= 1'b0;
      table_done          <= 1'b0;
    end else begin
      valid_s3            <= valid_s2;
      commit_s3           <= commit_s2;
      event_s3            <= event_s2;
      ref_push_s3         <= commit_s2;
      rel_push_s3         <= overdue_s2 | blocked_s2;
      event_queue_push_s3 <= event_s2;
      verdict_valid_s3    <= (commit_s2 & verdict_valid_s2) | miss_s2;
      overdue_valid_s3    <= overdue_s2;
      refused_s3          <= refused;
      error_event_valid   <= (commit_s2 & late_s2) | miss_s2 | overdue_s2;
      host_pcf_push_valid <= grant_s2[HOST_PORT] & host_pcf;
      table_done          <= (valid_s2 & (op_s2 == RF_OP_TABLE)) | table_error_done;
    end
  end

  always @(posedge clk) begin
    word_s3 <= word_final;
    host_pcf_push_time <= rx_time_s2;
    ref_fields_s3 <= ref_fields_s2;
    grant_s3 <= grant_s2;
    alloc_pending_s3 <= alloc_enable_s2 ? alloc_pending : {PORT_MASK_W{1'b0}};
    high_s3 <= (queue_type_s2 == QTYPE_PCF) | (queue_type_s2 == QTYPE_RACE);
    rel_head_s3 <= blocked_s2 ? match_hold_slot[HS_HEAD_LSB+:CELL_W] : evict_head_s2;
    rel_pending_s3 <= blocked_s2 ? event_bit : evict_pending;
    launch_s3 <= launch_s2;
    launch_request_s3 <= launch_request;
    queue_type_s3 <= event_s2 ? QTYPE_RACE : queue_type_s2;
    verdict_s3[CEV_CODE_LSB+:CEV_CODE_W] <= miss_s2 ? CEV_TT_MISS : verdict_code_s2;
    verdict_s3[CEV_INDEX_LSB+:CEV_INDEX_W] <= miss_s2 ?
        {{(CEV_INDEX_W - PORT_W) {1'b0}}, event_port_s2} : flow_index_s2;
    verdict_s3[CEV_VALUE_LSB+:CEV_VALUE_W] <= {{(CEV_VALUE_W - 1) {1'b0}}, 1'b1};
    overdue_s3[CEV_CODE_LSB+:CEV_CODE_W] <= CEV_FLOW_OVERDUE;
    overdue_s3[CEV_INDEX_LSB+:CEV_INDEX_W] <= flow_index_s2;
    overdue_s3[CEV_VALUE_LSB+:CEV_VALUE_W] <= {{(CEV_VALUE_W - 1) {1'b0}}, 1'b1};
    error_event_data[EEV_CODE_LSB+:EEV_CODE_W] <=
        miss_s2 ? EEV_TT_MISS : overdue_s2 ? EEV_OVERDUE : EEV_FLOW_LATE;
    error_event_data[EEV_PORT_LSB+:PORT_W] <= event_s2 ? event_port_s2 :
        overdue_s2 ? {PORT_W{1'b0}} : port_s2;
    error_event_data[EEV_FLOW_LSB+:FLOW_W] <= flow_index_s2[FLOW_W-1:0];
    table_status <= table_error_done ? TBL_ERROR : TBL_OK;
    table_rdata <= table_error_done ? {TBL_DATA_W{1'b0}} : word_final[TBL_DATA_W-1:0];
  end

endmodule
