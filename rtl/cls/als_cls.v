// Shared lookup engine. Lookups, table commands and policer scrub steps
// take issue slots at least four cycles apart and run through one fixed
// pipeline, so a lookup answers exactly CLS_LATENCY cycles after its
// handshake and never needs a bypass. The hash table gives class, masks
// and flow; the flow table and policer give the TT window and RC verdicts.
module als_cls (
    clk,
    rst_n,
    lookup_request_valid,
    lookup_request_ready,
    lookup_request_data,
    lookup_result_valid,
    lookup_result_data,
    cfg_port_en,
    cfg_port_es,
    cfg_flood_mask,
    cfg_switch_mac,
    cfg_pcf_etype,
    cfg_pcf_to_host,
    tb_grid_length,
    tb_grid_offset,
    tb_cycle_start,
    tb_cycle_num,
    tb_local,
    schedule_bank_active,
    schedule_bank_switch_cycle,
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
    error_event_valid,
    error_event_data,
    init_done
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_events.vh"
  `include "als_cls_tables.vh"

  input wire clk;
  input wire rst_n;
  input wire [10:0] lookup_request_valid;
  output wire [10:0] lookup_request_ready;
  input wire [11*LKQ_W-1:0] lookup_request_data;
  output wire lookup_result_valid;
  output wire [LKR_W-1:0] lookup_result_data;
  input wire [10:0] cfg_port_en;
  input wire [10:0] cfg_port_es;
  input wire [11*11-1:0] cfg_flood_mask;
  input wire [47:0] cfg_switch_mac;
  input wire [15:0] cfg_pcf_etype;
  input wire cfg_pcf_to_host;
  input wire [31:0] tb_grid_length;
  input wire [TIME_W-1:0] tb_grid_offset;
  input wire [TIME_W-1:0] tb_cycle_start;
  input wire [ICYCLE_W-1:0] tb_cycle_num;
  input wire [TIME_W-1:0] tb_local;
  input wire schedule_bank_active;
  input wire [ICYCLE_W-1:0] schedule_bank_switch_cycle;
  input wire table_req_valid;
  input wire [2:0] table_req_target;
  input wire [2:0] table_req_op;
  input wire [15:0] table_req_addr;
  input wire [TBL_DATA_W-1:0] table_req_wdata;
  output wire table_done;
  output wire [1:0] table_status;
  output wire [TBL_DATA_W-1:0] table_rdata;
  output wire counter_event_valid;
  output wire [CEV_W-1:0] counter_event_data;
  output wire error_event_valid;
  output wire [EEV_W-1:0] error_event_data;
  output reg init_done;

  localparam RESULT_CLASS_LSB = HE_CLASS_LSB - HE_RESULT_LSB;
  localparam RESULT_MASK_LSB = HE_MASK_LSB - HE_RESULT_LSB;
  localparam RESULT_FLOW_VALID_BIT = HE_FLOW_VALID_BIT - HE_RESULT_LSB;
  localparam RESULT_FLOW_LSB = HE_FLOW_LSB - HE_RESULT_LSB;
  localparam RESULT_REASON_LSB = HE_REASON_LSB - HE_RESULT_LSB;
  localparam integer SLOT_GAP = CLS_SLOT_CYCLES - 1;
  localparam COMMAND_DATA_W = (FE_W > HE_W) ? FE_W : HE_W;
  localparam integer SCRUB_DUE = CLS_SCRUB_SHARE - 1;
  localparam PORT_SLOTS = 1 << PORT_W;
  localparam PAD = PORT_SLOTS - PORT_MASK_W;
  localparam [PORT_MASK_W-1:0] HOST_BIT = {1'b1, {(PORT_MASK_W - 1) {1'b0}}};

  // Reset sweep
  reg [CLS_SWEEP_W-1:0] sweep_address;
  wire sweep_en;

  // Table command
  reg command_busy;
  reg command_pending;
  reg [TBL_TARGET_W-1:0] command_target;
  reg [TBL_OP_W-1:0] command_operation;
  reg [TBL_ADDR_W-1:0] command_address;
  reg [COMMAND_DATA_W-1:0] command_write_data;
  wire command_hash;

  // Slots
  reg [1:0] slot_gap;
  reg [FLOW_W-1:0] scrub_index;
  reg [CLS_SCRUB_WAIT_W-1:0] scrub_wait;
  wire scrub_due;
  wire slot_open;
  wire [PORT_MASK_W-1:0] arbiter_ended;
  wire [PORT_MASK_W-1:0] arbiter_grant;
  wire [PORT_W-1:0] arbiter_port;
  wire take_command;
  wire take_scrub;
  wire take_lookup;
  wire [LKQ_W-1:0] lookup_request_pick;

  // Stage valids by kind
  reg [7:1] stage_lookup;
  reg [7:1] stage_table;
  reg [3:1] stage_scrub;

  // Request fields
  reg [PORT_W-1:0] request_port_s1;
  reg [MAC_W-1:0] request_destination_s1;
  reg [VID_W-1:0] request_vlan_id_s1;
  reg [ETYPE_W-1:0] request_ethertype_s1;
  reg request_clone_s1;
  reg [TIME_W-1:0] request_stamp_s1;
  reg [FLOW_W-1:0] scrub_index_s1;

  reg [PORT_W-1:0] request_port_s2;
  reg request_clone_s2;
  reg request_pcf_s2;
  reg request_local_s2;
  reg request_enabled_s2;
  reg [FLOW_W-1:0] scrub_index_s2;

  reg [PORT_W-1:0] request_port_s3;
  reg request_clone_s3;
  reg request_pcf_s3;
  reg request_local_s3;
  reg request_enabled_s3;
  reg [FLOW_W-1:0] scrub_index_s3;

  reg [PORT_W-1:0] request_port_s4;
  reg request_clone_s4;
  reg request_pcf_s4;
  reg request_local_s4;
  reg request_enabled_s4;
  reg request_hit_s4;
  reg [HE_RESULT_W-1:0] request_result_s4;
  reg request_tt_flow_s4;
  reg request_rc_flow_s4;
  reg request_bank_s4;
  reg request_old_s4;
  reg [NS_W-1:0] request_stamp_ns_s4;

  reg [PORT_W-1:0] request_port_s5;
  reg request_clone_s5;
  reg request_pcf_s5;
  reg request_local_s5;
  reg request_enabled_s5;
  reg request_hit_s5;
  reg [HE_RESULT_W-1:0] request_result_s5;
  reg request_tt_flow_s5;
  reg request_rc_flow_s5;
  reg request_bank_s5;
  reg request_old_s5;
  reg request_full_s5;

  reg [PORT_W-1:0] request_port_s6;
  reg request_clone_s6;
  reg request_pcf_s6;
  reg request_local_s6;
  reg request_enabled_s6;
  reg request_hit_s6;
  reg [HE_RESULT_W-1:0] request_result_s6;
  reg request_tt_flow_s6;
  reg request_rc_flow_s6;
  reg request_bank_s6;
  reg request_old_s6;
  reg request_full_s6;

  reg [PORT_W-1:0] request_port_s7;
  reg request_clone_s7;
  reg request_pcf_s7;
  reg request_local_s7;
  reg request_enabled_s7;
  reg request_hit_s7;
  reg [HE_RESULT_W-1:0] request_result_s7;
  reg request_tt_flow_s7;
  reg request_rc_flow_s7;
  reg request_bank_s7;
  reg request_old_s7;
  reg request_full_s7;

  // Local time for the policer's age checks
  reg [NS_W-1:0] local_now_ns;

  // Unit outputs
  wire time_bank_s3;
  wire time_old_s3;
  wire [CYCLE_TAG_W-1:0] time_cycle_s4;
  wire [31:0] time_delta_s4;
  wire time_far_s4;
  wire [31:0] time_cycle_length;
  wire hash_go_s1;
  wire hash_command_s1;
  wire [HE_KEY_W-1:0] hash_key_s1;
  wire hash_hit_s3;
  wire [HE_RESULT_W-1:0] hash_result_s3;
  wire [TBL_STATUS_W-1:0] hash_status;
  wire [TBL_DATA_W-1:0] hash_read_data;
  wire [TBL_STATUS_W-1:0] flow_status;
  wire [TBL_DATA_W-1:0] flow_read_data;
  wire flow_read_s3;
  wire flow_police_s3;
  wire [FLOW_W-1:0] flow_index_s3;
  wire [FE_W-1:0] flow_entry_s7;
  wire flow_inside_s7;
  wire flow_conform_s7;

  // Flow decision in the fourth cycle
  wire [CLASS_W-1:0] result_class_s3;
  wire result_flow_s3;
  wire flow_ok_s3;


  // Reset sweep of every table RAM
  assign sweep_en = !init_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_address <= {CLS_SWEEP_W{1'b0}};
      init_done <= 1'b0;
    end else if (!init_done) begin
      sweep_address <= sweep_address + 1'b1;
      if (sweep_address == CLS_SWEEP_ENTRIES - 1) begin
        init_done <= 1'b1;
      end
    end
  end

  // Table command latch
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_busy <= 1'b0;
      command_pending <= 1'b0;
      command_target <= {TBL_TARGET_W{1'b0}};
      command_operation <= {TBL_OP_W{1'b0}};
      command_address <= {TBL_ADDR_W{1'b0}};
      command_write_data <= {COMMAND_DATA_W{1'b0}};
    end else begin
      if (table_req_valid && !command_busy && (table_req_target == TBL_HASH ||
                                         table_req_target == TBL_FLOW)) begin
        command_busy <= 1'b1;
        command_pending <= 1'b1;
        command_target <= table_req_target;
        command_operation <= table_req_op;
        command_address <= table_req_addr;
        command_write_data <= table_req_wdata[COMMAND_DATA_W-1:0];
      end else begin
        if (take_command) begin
          command_pending <= 1'b0;
        end
        if (stage_table[4]) begin
          command_busy <= 1'b0;
        end
      end
    end
  end

  assign command_hash = command_target == TBL_HASH;

  // The table bus is as wide as the widest table in the switch, and the
  // lookup engine's tables use only its low bits. The policer takes whole
  // ns of the local time.
  wire unused_ok = &{1'b0, table_req_wdata[TBL_DATA_W-1:COMMAND_DATA_W], tb_local[FRAC_W-1:0]};

  // Slot arbiter
  assign slot_open = init_done && slot_gap == 2'd0;

  genvar g;
  generate
    for (g = 0; g < ALL_PORTS; g = g + 1) begin : g_ended
      assign arbiter_ended[g] = lookup_request_data[g*LKQ_W+LKQ_ENDED_BIT];
    end
  endgenerate

  als_cls_arbiter u_arbiter (
      .clk                 (clk),
      .rst_n               (rst_n),
      .arbiter_open        (slot_open),
      .arbiter_valid       (lookup_request_valid),
      .arbiter_ended       (arbiter_ended),
      .arbiter_command     (command_pending),
      .arbiter_scrub       (1'b1),
      .arbiter_scrub_due   (scrub_due),
      .arbiter_grant       (arbiter_grant),
      .arbiter_port        (arbiter_port),
      .arbiter_take_command(take_command),
      .arbiter_take_scrub  (take_scrub)
  );

  // Scrub share: at least one slot in CLS_SCRUB_SHARE
  assign scrub_due = scrub_wait == SCRUB_DUE[CLS_SCRUB_WAIT_W-1:0];

  assign lookup_request_ready = arbiter_grant;
  assign take_lookup = |arbiter_grant;
  // Requests and port enables padded to every value of a port number, so
  // no index can pass their end
  wire [PORT_SLOTS*LKQ_W-1:0] lookup_request_data_slots = {
    {(PAD * LKQ_W) {1'b0}}, lookup_request_data
  };
  wire [PORT_SLOTS-1:0] port_en_slots = {{PAD{1'b0}}, cfg_port_en};
  assign lookup_request_pick = lookup_request_data_slots[arbiter_port*LKQ_W+:LKQ_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_gap <= 2'd0;
      scrub_index <= {FLOW_W{1'b0}};
      scrub_wait <= {CLS_SCRUB_WAIT_W{1'b0}};
      stage_lookup <= 7'd0;
      stage_table <= 7'd0;
      stage_scrub <= 3'd0;
    end else begin
      if (take_lookup || take_command || take_scrub) begin
        slot_gap <= SLOT_GAP[1:0];
      end else if (slot_gap != 2'd0) begin
        slot_gap <= slot_gap - 1'b1;
      end
      if (take_scrub) begin
        scrub_index <= scrub_index + 1'b1;
        scrub_wait  <= {CLS_SCRUB_WAIT_W{1'b0}};
      end else if ((take_lookup || take_command) && !scrub_due) begin
        scrub_wait <= scrub_wait + 1'b1;
      end
      stage_lookup <= {stage_lookup[6:1], take_lookup};
      stage_table  <= {stage_table[6:1], take_command};
      stage_scrub  <= {stage_scrub[2:1], take_scrub};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_now_ns <= {NS_W{1'b0}};
    end else begin
      local_now_ns <= tb_local[TIME_W-1:FRAC_W];
    end
  end

  // Request capture
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_port_s1 <= {PORT_W{1'b0}};
      request_destination_s1 <= {MAC_W{1'b0}};
      request_vlan_id_s1 <= {VID_W{1'b0}};
      request_ethertype_s1 <= {ETYPE_W{1'b0}};
      request_clone_s1 <= 1'b0;
      request_stamp_s1 <= {TIME_W{1'b0}};
      scrub_index_s1 <= {FLOW_W{1'b0}};
    end else begin
      if (take_lookup) begin
        request_port_s1 <= arbiter_port;
        request_destination_s1 <= lookup_request_pick[LKQ_DMAC_LSB+:MAC_W];
        request_vlan_id_s1 <= lookup_request_pick[LKQ_VLAN_BIT] ? lookup_request_pick[LKQ_VID_LSB+:VID_W] : {VID_W{1'b0}};
        request_ethertype_s1 <= lookup_request_pick[LKQ_ETYPE_LSB+:ETYPE_W];
        request_clone_s1 <= lookup_request_pick[LKQ_KIND_BIT] == KIND_CLONE;
        request_stamp_s1 <= lookup_request_pick[LKQ_TS_LSB+:TIME_W];
      end
      if (take_scrub) begin
        scrub_index_s1 <= scrub_index;
      end
    end
  end

  // Second cycle: hash read, EtherType and local address
  assign hash_go_s1 = stage_lookup[1] || (stage_table[1] && command_hash);
  assign hash_command_s1 = stage_table[1] && command_hash;
  assign hash_key_s1 = stage_lookup[1] ? {request_vlan_id_s1, request_destination_s1} : command_write_data[HE_KEY_W-1:0];

  als_cls_time u_time (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .tb_grid_offset            (tb_grid_offset),
      .tb_cycle_start            (tb_cycle_start),
      .tb_cycle_num              (tb_cycle_num),
      .tb_grid_length            (tb_grid_length),
      .schedule_bank_active      (schedule_bank_active),
      .schedule_bank_switch_cycle(schedule_bank_switch_cycle),
      .time_take                 (take_lookup),
      .time_stamp_s1             (request_stamp_s1),
      .time_bank_s3              (time_bank_s3),
      .time_old_s3               (time_old_s3),
      .time_cycle_s4             (time_cycle_s4),
      .time_delta_s4             (time_delta_s4),
      .time_far_s4               (time_far_s4),
      .time_cycle_length         (time_cycle_length)
  );

  als_cls_hash u_hash (
      .clk               (clk),
      .rst_n             (rst_n),
      .sweep_en          (sweep_en),
      .sweep_address     (sweep_address[HASH_BUCKET_W-1:0]),
      .hash_go_s1        (hash_go_s1),
      .hash_command_s1   (hash_command_s1),
      .hash_key_s1       (hash_key_s1),
      .command_operation (command_operation),
      .command_address   (command_address),
      .command_write_data(command_write_data[HE_W-1:0]),
      .hash_hit_s3       (hash_hit_s3),
      .hash_result_s3    (hash_result_s3),
      .hash_status       (hash_status),
      .hash_read_data    (hash_read_data)
  );

  // Fourth cycle: flow read and policing decision
  assign result_class_s3 = hash_result_s3[RESULT_CLASS_LSB+:CLASS_W];
  assign result_flow_s3 = hash_result_s3[RESULT_FLOW_VALID_BIT];
  assign flow_ok_s3 = hash_hit_s3 && result_flow_s3 && !request_pcf_s3 && !request_local_s3 &&
      (result_class_s3 == CLASS_TT || result_class_s3 == CLASS_RC);
  assign flow_read_s3 = stage_lookup[3] && flow_ok_s3;
  assign flow_police_s3 = flow_read_s3 && result_class_s3 == CLASS_RC && request_enabled_s3 && !time_old_s3;
  assign flow_index_s3 = stage_scrub[3] ? scrub_index_s3 : hash_result_s3[RESULT_FLOW_LSB+:FLOW_W];

  als_cls_flow u_flow (
      .clk               (clk),
      .rst_n             (rst_n),
      .sweep_en          (sweep_en),
      .sweep_address     (sweep_address),
      .flow_command_s2   (stage_table[2] && !command_hash),
      .flow_command_s3   (stage_table[3] && !command_hash),
      .command_operation (command_operation),
      .command_address   (command_address),
      .command_write_data(command_write_data[FE_W-1:0]),
      .flow_status       (flow_status),
      .flow_read_data    (flow_read_data),
      .flow_read_s3      (flow_read_s3),
      .flow_police_s3    (flow_police_s3),
      .flow_scrub_s3     (stage_scrub[3]),
      .flow_slot_s3      (stage_lookup[3] || stage_table[3] || stage_scrub[3]),
      .flow_index_s3     (flow_index_s3),
      .flow_bank_s3      (time_bank_s3),
      // the request fields are held until the next grant, four cycles on
      .flow_stamp_ns_s3  (request_stamp_s1[TIME_W-1:FRAC_W]),
      .flow_stamp_ns_s4  (request_stamp_ns_s4),
      .flow_cycle_s4     (time_cycle_s4[6:0]),
      .flow_delta_s4     (time_delta_s4),
      .flow_far_s4       (time_far_s4),
      .flow_cycle_length (time_cycle_length),
      .flow_now_ns       (local_now_ns),
      .flow_entry_s7     (flow_entry_s7),
      .flow_inside_s7    (flow_inside_s7),
      .flow_conform_s7   (flow_conform_s7)
  );

  // Command response, four cycles into the slot
  assign table_done   = stage_table[4];
  assign table_status = command_hash ? hash_status : flow_status;
  assign table_rdata  = command_hash ? hash_read_data : flow_read_data;

  // Request pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_port_s2 <= {PORT_W{1'b0}};
      request_clone_s2 <= 1'b0;
      request_pcf_s2 <= 1'b0;
      request_local_s2 <= 1'b0;
      request_enabled_s2 <= 1'b0;
      scrub_index_s2 <= {FLOW_W{1'b0}};
      request_port_s3 <= {PORT_W{1'b0}};
      request_clone_s3 <= 1'b0;
      request_pcf_s3 <= 1'b0;
      request_local_s3 <= 1'b0;
      request_enabled_s3 <= 1'b0;
      scrub_index_s3 <= {FLOW_W{1'b0}};
      request_port_s4 <= {PORT_W{1'b0}};
      request_clone_s4 <= 1'b0;
      request_pcf_s4 <= 1'b0;
      request_local_s4 <= 1'b0;
      request_enabled_s4 <= 1'b0;
      request_hit_s4 <= 1'b0;
      request_result_s4 <= {HE_RESULT_W{1'b0}};
      request_tt_flow_s4 <= 1'b0;
      request_rc_flow_s4 <= 1'b0;
      request_bank_s4 <= 1'b0;
      request_old_s4 <= 1'b0;
      request_stamp_ns_s4 <= {NS_W{1'b0}};
      request_port_s5 <= {PORT_W{1'b0}};
      request_clone_s5 <= 1'b0;
      request_pcf_s5 <= 1'b0;
      request_local_s5 <= 1'b0;
      request_enabled_s5 <= 1'b0;
      request_hit_s5 <= 1'b0;
      request_result_s5 <= {HE_RESULT_W{1'b0}};
      request_tt_flow_s5 <= 1'b0;
      request_rc_flow_s5 <= 1'b0;
      request_bank_s5 <= 1'b0;
      request_old_s5 <= 1'b0;
      request_full_s5 <= 1'b0;
      request_port_s6 <= {PORT_W{1'b0}};
      request_clone_s6 <= 1'b0;
      request_pcf_s6 <= 1'b0;
      request_local_s6 <= 1'b0;
      request_enabled_s6 <= 1'b0;
      request_hit_s6 <= 1'b0;
      request_result_s6 <= {HE_RESULT_W{1'b0}};
      request_tt_flow_s6 <= 1'b0;
      request_rc_flow_s6 <= 1'b0;
      request_bank_s6 <= 1'b0;
      request_old_s6 <= 1'b0;
      request_full_s6 <= 1'b0;
      request_port_s7 <= {PORT_W{1'b0}};
      request_clone_s7 <= 1'b0;
      request_pcf_s7 <= 1'b0;
      request_local_s7 <= 1'b0;
      request_enabled_s7 <= 1'b0;
      request_hit_s7 <= 1'b0;
      request_result_s7 <= {HE_RESULT_W{1'b0}};
      request_tt_flow_s7 <= 1'b0;
      request_rc_flow_s7 <= 1'b0;
      request_bank_s7 <= 1'b0;
      request_old_s7 <= 1'b0;
      request_full_s7 <= 1'b0;
    end else begin
      request_port_s2 <= request_port_s1;
      request_clone_s2 <= request_clone_s1;
      request_pcf_s2 <= request_ethertype_s1 == cfg_pcf_etype;
      request_local_s2 <= request_destination_s1 == cfg_switch_mac;
      request_enabled_s2 <= port_en_slots[request_port_s1];
      scrub_index_s2 <= scrub_index_s1;

      request_port_s3 <= request_port_s2;
      request_clone_s3 <= request_clone_s2;
      request_pcf_s3 <= request_pcf_s2;
      request_local_s3 <= request_local_s2;
      request_enabled_s3 <= request_enabled_s2;
      scrub_index_s3 <= scrub_index_s2;

      request_port_s4 <= request_port_s3;
      request_clone_s4 <= request_clone_s3;
      request_pcf_s4 <= request_pcf_s3;
      request_local_s4 <= request_local_s3;
      request_enabled_s4 <= request_enabled_s3;
      request_hit_s4 <= hash_hit_s3;
      request_result_s4 <= hash_result_s3;
      request_tt_flow_s4 <= flow_ok_s3 && result_class_s3 == CLASS_TT;
      request_rc_flow_s4 <= flow_ok_s3 && result_class_s3 == CLASS_RC;
      request_bank_s4 <= time_bank_s3;
      request_old_s4 <= time_old_s3;
      request_stamp_ns_s4 <= request_stamp_s1[TIME_W-1:FRAC_W];

      request_port_s5 <= request_port_s4;
      request_clone_s5 <= request_clone_s4;
      request_pcf_s5 <= request_pcf_s4;
      request_local_s5 <= request_local_s4;
      request_enabled_s5 <= request_enabled_s4;
      request_hit_s5 <= request_hit_s4;
      request_result_s5 <= request_result_s4;
      request_tt_flow_s5 <= request_tt_flow_s4;
      request_rc_flow_s5 <= request_rc_flow_s4;
      request_bank_s5 <= request_bank_s4;
      request_old_s5 <= request_old_s4;
      request_full_s5 <= stage_table[4] && command_hash && hash_status == TBL_FULL;

      request_port_s6 <= request_port_s5;
      request_clone_s6 <= request_clone_s5;
      request_pcf_s6 <= request_pcf_s5;
      request_local_s6 <= request_local_s5;
      request_enabled_s6 <= request_enabled_s5;
      request_hit_s6 <= request_hit_s5;
      request_result_s6 <= request_result_s5;
      request_tt_flow_s6 <= request_tt_flow_s5;
      request_rc_flow_s6 <= request_rc_flow_s5;
      request_bank_s6 <= request_bank_s5;
      request_old_s6 <= request_old_s5;
      request_full_s6 <= request_full_s5;

      request_port_s7 <= request_port_s6;
      request_clone_s7 <= request_clone_s6;
      request_pcf_s7 <= request_pcf_s6;
      request_local_s7 <= request_local_s6;
      request_enabled_s7 <= request_enabled_s6;
      request_hit_s7 <= request_hit_s6;
      request_result_s7 <= request_result_s6;
      request_tt_flow_s7 <= request_tt_flow_s6;
      request_rc_flow_s7 <= request_rc_flow_s6;
      request_bank_s7 <= request_bank_s6;
      request_old_s7 <= request_old_s6;
      request_full_s7 <= request_full_s6;
    end
  end

  // Eighth cycle: class, masks, verdict and events
  als_cls_response u_response (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_port_en        (cfg_port_en),
      .cfg_port_es        (cfg_port_es),
      .cfg_flood_mask     (cfg_flood_mask),
      .cfg_pcf_to_host    (cfg_pcf_to_host),
      .response_lookup_s7 (stage_lookup[7]),
      .response_table_s7  (stage_table[7]),
      .request_port_s7    (request_port_s7),
      .request_clone_s7   (request_clone_s7),
      .request_pcf_s7     (request_pcf_s7),
      .request_local_s7   (request_local_s7),
      .request_enabled_s7 (request_enabled_s7),
      .request_hit_s7     (request_hit_s7),
      .request_result_s7  (request_result_s7),
      .request_tt_flow_s7 (request_tt_flow_s7),
      .request_rc_flow_s7 (request_rc_flow_s7),
      .request_bank_s7    (request_bank_s7),
      .request_old_s7     (request_old_s7),
      .request_full_s7    (request_full_s7),
      .request_cycle_s7   (time_cycle_s4),
      .flow_entry_s7      (flow_entry_s7),
      .flow_inside_s7     (flow_inside_s7),
      .flow_conform_s7    (flow_conform_s7),
      .lookup_result_valid(lookup_result_valid),
      .lookup_result_data (lookup_result_data),
      .counter_event_valid(counter_event_valid),
      .counter_event_data (counter_event_data),
      .error_event_valid  (error_event_valid),
      .error_event_data   (error_event_data)
  );

endmodule
