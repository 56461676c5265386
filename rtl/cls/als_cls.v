// Shared lookup engine. Lookups, table commands and policer scrub steps
// take issue slots at least four cycles apart and run through one fixed
// pipeline, so a lookup answers exactly CLS_LATENCY cycles after its
// handshake and never needs a bypass. The hash table gives class, masks
// and flow; the flow table and policer give the TT window and RC verdicts.
module als_cls (
    clk,
    rst_n,
    lkq_valid,
    lkq_ready,
    lkq_data,
    lkr_valid,
    lkr_data,
    cfg_port_en,
    cfg_port_es,
    cfg_flood_mask,
    cfg_switch_mac,
    cfg_pcf_etype,
    cfg_pcf_to_host,
    cfg_icycle_len,
    tb_offset,
    tb_cycle_start,
    tb_cycle_num,
    sc_bank_active,
    sc_bank_switch_cycle,
    tbl_req_valid,
    tbl_req_target,
    tbl_req_op,
    tbl_req_addr,
    tbl_req_wdata,
    tbl_done,
    tbl_status,
    tbl_rdata,
    cev_valid,
    cev_data,
    eev_valid,
    eev_data,
    init_done
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_events.vh"
  `include "als_cls_tables.vh"

  input wire clk;
  input wire rst_n;
  input wire [10:0] lkq_valid;
  output wire [10:0] lkq_ready;
  input wire [11*LKQ_W-1:0] lkq_data;
  output reg lkr_valid;
  output reg [LKR_W-1:0] lkr_data;
  input wire [10:0] cfg_port_en;
  input wire [10:0] cfg_port_es;
  input wire [11*11-1:0] cfg_flood_mask;
  input wire [47:0] cfg_switch_mac;
  input wire [15:0] cfg_pcf_etype;
  input wire cfg_pcf_to_host;
  input wire [31:0] cfg_icycle_len;
  input wire [TIME_W-1:0] tb_offset;
  input wire [TIME_W-1:0] tb_cycle_start;
  input wire [ICYCLE_W-1:0] tb_cycle_num;
  input wire sc_bank_active;
  input wire [ICYCLE_W-1:0] sc_bank_switch_cycle;
  input wire tbl_req_valid;
  input wire [2:0] tbl_req_target;
  input wire [2:0] tbl_req_op;
  input wire [15:0] tbl_req_addr;
  input wire [TBL_DATA_W-1:0] tbl_req_wdata;
  output wire tbl_done;
  output wire [1:0] tbl_status;
  output wire [TBL_DATA_W-1:0] tbl_rdata;
  output reg cev_valid;
  output reg [CEV_W-1:0] cev_data;
  output reg eev_valid;
  output reg [EEV_W-1:0] eev_data;
  output reg init_done;

  localparam RES_CLASS_LSB = HE_CLASS_LSB - HE_RESULT_LSB;
  localparam RES_MASK_LSB = HE_MASK_LSB - HE_RESULT_LSB;
  localparam RES_FLOW_VALID_BIT = HE_FLOW_VALID_BIT - HE_RESULT_LSB;
  localparam RES_FLOW_LSB = HE_FLOW_LSB - HE_RESULT_LSB;
  localparam RES_REASON_LSB = HE_REASON_LSB - HE_RESULT_LSB;
  localparam integer SLOT_GAP = CLS_SLOT_CYCLES - 1;
  localparam CMD_DATA_W = (FE_W > HE_W) ? FE_W : HE_W;
  localparam [PORT_MASK_W-1:0] HOST_BIT = {1'b1, {(PORT_MASK_W - 1) {1'b0}}};

  // Reset sweep
  reg [CLS_SWEEP_W-1:0] sweep_addr;
  wire sweep_en;

  // Table command
  reg cmd_busy;
  reg cmd_pending;
  reg [TBL_TARGET_W-1:0] cmd_target;
  reg [TBL_OP_W-1:0] cmd_op;
  reg [TBL_ADDR_W-1:0] cmd_addr;
  reg [CMD_DATA_W-1:0] cmd_wdata;
  wire cmd_hash;

  // Slots
  reg [1:0] slot_gap;
  reg [FLOW_W-1:0] scrub_index;
  wire slot_open;
  wire [PORT_MASK_W-1:0] arb_ended;
  wire [PORT_MASK_W-1:0] arb_grant;
  wire [PORT_W-1:0] arb_port;
  wire take_cmd;
  wire take_scrub;
  wire take_lookup;
  wire [LKQ_W-1:0] lkq_pick;

  // Stage valids by kind
  reg [7:1] stage_lookup;
  reg [7:1] stage_table;
  reg [3:1] stage_scrub;

  // Request fields
  reg [PORT_W-1:0] req_port_s1;
  reg [MAC_W-1:0] req_dmac_s1;
  reg [VID_W-1:0] req_vid_s1;
  reg [ETYPE_W-1:0] req_etype_s1;
  reg req_clone_s1;
  reg [TIME_W-1:0] req_ts_s1;
  reg [FLOW_W-1:0] scrub_index_s1;

  reg [PORT_W-1:0] req_port_s2;
  reg req_clone_s2;
  reg req_pcf_s2;
  reg req_local_s2;
  reg req_enabled_s2;
  reg [FLOW_W-1:0] scrub_index_s2;

  reg [PORT_W-1:0] req_port_s3;
  reg req_clone_s3;
  reg req_pcf_s3;
  reg req_local_s3;
  reg req_enabled_s3;
  reg [FLOW_W-1:0] scrub_index_s3;

  reg [PORT_W-1:0] req_port_s4;
  reg req_clone_s4;
  reg req_pcf_s4;
  reg req_local_s4;
  reg req_enabled_s4;
  reg req_hit_s4;
  reg [HE_RESULT_W-1:0] req_result_s4;
  reg req_tt_flow_s4;
  reg req_rc_flow_s4;
  reg req_bank_s4;
  reg [NS_W-1:0] req_ts_ns_s4;

  reg [PORT_W-1:0] req_port_s5;
  reg req_clone_s5;
  reg req_pcf_s5;
  reg req_local_s5;
  reg req_enabled_s5;
  reg req_hit_s5;
  reg [HE_RESULT_W-1:0] req_result_s5;
  reg req_tt_flow_s5;
  reg req_rc_flow_s5;
  reg req_bank_s5;
  reg req_full_s5;

  reg [PORT_W-1:0] req_port_s6;
  reg req_clone_s6;
  reg req_pcf_s6;
  reg req_local_s6;
  reg req_enabled_s6;
  reg req_hit_s6;
  reg [HE_RESULT_W-1:0] req_result_s6;
  reg req_tt_flow_s6;
  reg req_rc_flow_s6;
  reg req_bank_s6;
  reg req_full_s6;

  reg [PORT_W-1:0] req_port_s7;
  reg req_clone_s7;
  reg req_pcf_s7;
  reg req_local_s7;
  reg req_enabled_s7;
  reg req_hit_s7;
  reg [HE_RESULT_W-1:0] req_result_s7;
  reg req_tt_flow_s7;
  reg req_rc_flow_s7;
  reg req_bank_s7;
  reg req_full_s7;

  // Unit outputs
  wire [NS_W-1:0] time_now_ns;
  wire time_bank_s3;
  wire [CYCLE_TAG_W-1:0] time_cycle_s4;
  wire [31:0] time_dns_s4;
  wire time_far_s4;
  wire [31:0] time_len_s4;
  wire hash_go_s1;
  wire hash_cmd_s1;
  wire [HE_KEY_W-1:0] hash_key_s1;
  wire hash_hit_s3;
  wire [HE_RESULT_W-1:0] hash_result_s3;
  wire [TBL_STATUS_W-1:0] hash_status;
  wire [TBL_DATA_W-1:0] hash_rdata;
  wire [TBL_STATUS_W-1:0] flow_status;
  wire [TBL_DATA_W-1:0] flow_rdata;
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

  // Response
  reg [CLASS_W-1:0] out_class;
  reg [PORT_MASK_W-1:0] out_mask;
  reg [PORT_MASK_W-1:0] out_race;
  reg [PORT_MASK_W-1:0] out_hold;
  reg [1:0] out_reason;
  reg out_flow_valid;
  reg [LEN_W-1:0] out_max_len;
  reg out_lag;
  reg [LKR_PERIOD_LOG2_W-1:0] out_log2;
  reg out_miss;
  reg out_drop;
  reg [LKR_DROP_WHY_W-1:0] out_why;
  wire [HE_RESULT_W-1:0] entry_s7;
  wire [PORT_MASK_W-1:0] ingress_bit_s7;
  wire [PORT_MASK_W-1:0] flood_s7;

  // Reset sweep of every table RAM
  assign sweep_en = !init_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_addr <= {CLS_SWEEP_W{1'b0}};
      init_done  <= 1'b0;
    end else if (!init_done) begin
      sweep_addr <= sweep_addr + 1'b1;
      if (sweep_addr == CLS_SWEEP_ENTRIES - 1) begin
        init_done <= 1'b1;
      end
    end
  end

  // Table command latch
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_busy <= 1'b0;
      cmd_pending <= 1'b0;
      cmd_target <= {TBL_TARGET_W{1'b0}};
      cmd_op <= {TBL_OP_W{1'b0}};
      cmd_addr <= {TBL_ADDR_W{1'b0}};
      cmd_wdata <= {CMD_DATA_W{1'b0}};
    end else begin
      if (tbl_req_valid && !cmd_busy && (tbl_req_target == TBL_HASH ||
                                         tbl_req_target == TBL_FLOW)) begin
        cmd_busy <= 1'b1;
        cmd_pending <= 1'b1;
        cmd_target <= tbl_req_target;
        cmd_op <= tbl_req_op;
        cmd_addr <= tbl_req_addr;
        cmd_wdata <= tbl_req_wdata[CMD_DATA_W-1:0];
      end else begin
        if (take_cmd) begin
          cmd_pending <= 1'b0;
        end
        if (stage_table[4]) begin
          cmd_busy <= 1'b0;
        end
      end
    end
  end

  assign cmd_hash = cmd_target == TBL_HASH;

  // The table bus is as wide as the widest table in the switch, and the
  // lookup engine's tables use only its low bits.
  wire unused_ok = &{1'b0, tbl_req_wdata[TBL_DATA_W-1:CMD_DATA_W]};

  // Slot arbiter
  assign slot_open = init_done && slot_gap == 2'd0;

  genvar g;
  generate
    for (g = 0; g < ALL_PORTS; g = g + 1) begin : g_ended
      assign arb_ended[g] = lkq_data[g*LKQ_W+LKQ_ENDED_BIT];
    end
  endgenerate

  als_cls_arb u_arb (
      .clk           (clk),
      .rst_n         (rst_n),
      .arb_open      (slot_open),
      .arb_valid     (lkq_valid),
      .arb_ended     (arb_ended),
      .arb_cmd       (cmd_pending),
      .arb_scrub     (1'b1),
      .arb_grant     (arb_grant),
      .arb_port      (arb_port),
      .arb_take_cmd  (take_cmd),
      .arb_take_scrub(take_scrub)
  );

  assign lkq_ready = arb_grant;
  assign take_lookup = |arb_grant;
  assign lkq_pick = lkq_data[arb_port*LKQ_W+:LKQ_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_gap <= 2'd0;
      scrub_index <= {FLOW_W{1'b0}};
      stage_lookup <= 7'd0;
      stage_table <= 7'd0;
      stage_scrub <= 3'd0;
    end else begin
      if (take_lookup || take_cmd || take_scrub) begin
        slot_gap <= SLOT_GAP[1:0];
      end else if (slot_gap != 2'd0) begin
        slot_gap <= slot_gap - 1'b1;
      end
      if (take_scrub) begin
        scrub_index <= scrub_index + 1'b1;
      end
      stage_lookup <= {stage_lookup[6:1], take_lookup};
      stage_table  <= {stage_table[6:1], take_cmd};
      stage_scrub  <= {stage_scrub[2:1], take_scrub};
    end
  end

  // Request capture
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_port_s1 <= {PORT_W{1'b0}};
      req_dmac_s1 <= {MAC_W{1'b0}};
      req_vid_s1 <= {VID_W{1'b0}};
      req_etype_s1 <= {ETYPE_W{1'b0}};
      req_clone_s1 <= 1'b0;
      req_ts_s1 <= {TIME_W{1'b0}};
      scrub_index_s1 <= {FLOW_W{1'b0}};
    end else begin
      if (take_lookup) begin
        req_port_s1 <= arb_port;
        req_dmac_s1 <= lkq_pick[LKQ_DMAC_LSB+:MAC_W];
        req_vid_s1 <= lkq_pick[LKQ_VLAN_BIT] ? lkq_pick[LKQ_VID_LSB+:VID_W] : {VID_W{1'b0}};
        req_etype_s1 <= lkq_pick[LKQ_ETYPE_LSB+:ETYPE_W];
        req_clone_s1 <= lkq_pick[LKQ_KIND_BIT] == KIND_CLONE;
        req_ts_s1 <= lkq_pick[LKQ_TS_LSB+:TIME_W];
      end
      if (take_scrub) begin
        scrub_index_s1 <= scrub_index;
      end
    end
  end

  // Second cycle: hash read, EtherType and local address
  assign hash_go_s1  = stage_lookup[1] || (stage_table[1] && cmd_hash);
  assign hash_cmd_s1 = stage_table[1] && cmd_hash;
  assign hash_key_s1 = stage_lookup[1] ? {req_vid_s1, req_dmac_s1} : cmd_wdata[HE_KEY_W-1:0];

  als_cls_time u_time (
      .clk                 (clk),
      .rst_n               (rst_n),
      .tb_offset           (tb_offset),
      .tb_cycle_start      (tb_cycle_start),
      .tb_cycle_num        (tb_cycle_num),
      .cfg_icycle_len      (cfg_icycle_len),
      .sc_bank_active      (sc_bank_active),
      .sc_bank_switch_cycle(sc_bank_switch_cycle),
      .time_take           (take_lookup),
      .time_ts_s1          (req_ts_s1),
      .time_now_ns         (time_now_ns),
      .time_bank_s3        (time_bank_s3),
      .time_cycle_s4       (time_cycle_s4),
      .time_dns_s4         (time_dns_s4),
      .time_far_s4         (time_far_s4),
      .time_len_s4         (time_len_s4)
  );

  als_cls_hash u_hash (
      .clk           (clk),
      .rst_n         (rst_n),
      .sweep_en      (sweep_en),
      .sweep_addr    (sweep_addr[HASH_BUCKET_W-1:0]),
      .hash_go_s1    (hash_go_s1),
      .hash_cmd_s1   (hash_cmd_s1),
      .hash_key_s1   (hash_key_s1),
      .cmd_op        (cmd_op),
      .cmd_addr      (cmd_addr),
      .cmd_wdata     (cmd_wdata[HE_W-1:0]),
      .hash_hit_s3   (hash_hit_s3),
      .hash_result_s3(hash_result_s3),
      .hash_status   (hash_status),
      .hash_rdata    (hash_rdata)
  );

  // Fourth cycle: flow read and policing decision
  assign result_class_s3 = hash_result_s3[RES_CLASS_LSB+:CLASS_W];
  assign result_flow_s3 = hash_result_s3[RES_FLOW_VALID_BIT];
  assign flow_ok_s3 = hash_hit_s3 && result_flow_s3 && !req_pcf_s3 && !req_local_s3 &&
      (result_class_s3 == CLASS_TT || result_class_s3 == CLASS_RC);
  assign flow_read_s3 = stage_lookup[3] && flow_ok_s3;
  assign flow_police_s3 = flow_read_s3 && result_class_s3 == CLASS_RC && req_enabled_s3;
  assign flow_index_s3 = stage_scrub[3] ? scrub_index_s3 : hash_result_s3[RES_FLOW_LSB+:FLOW_W];

  als_cls_flow u_flow (
      .clk            (clk),
      .rst_n          (rst_n),
      .sweep_en       (sweep_en),
      .sweep_addr     (sweep_addr),
      .flow_cmd_s2    (stage_table[2] && !cmd_hash),
      .flow_cmd_s3    (stage_table[3] && !cmd_hash),
      .cmd_op         (cmd_op),
      .cmd_addr       (cmd_addr),
      .cmd_wdata      (cmd_wdata[FE_W-1:0]),
      .flow_status    (flow_status),
      .flow_rdata     (flow_rdata),
      .flow_read_s3   (flow_read_s3),
      .flow_police_s3 (flow_police_s3),
      .flow_scrub_s3  (stage_scrub[3]),
      .flow_index_s3  (flow_index_s3),
      .flow_bank_s3   (time_bank_s3),
      .flow_ts_ns_s4  (req_ts_ns_s4),
      .flow_cycle_s4  (time_cycle_s4[6:0]),
      .flow_dns_s4    (time_dns_s4),
      .flow_far_s4    (time_far_s4),
      .flow_len_s4    (time_len_s4),
      .flow_now_ns    (time_now_ns),
      .flow_entry_s7  (flow_entry_s7),
      .flow_inside_s7 (flow_inside_s7),
      .flow_conform_s7(flow_conform_s7)
  );

  // Command response, four cycles into the slot
  assign tbl_done   = stage_table[4];
  assign tbl_status = cmd_hash ? hash_status : flow_status;
  assign tbl_rdata  = cmd_hash ? hash_rdata : flow_rdata;

  // Request pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_port_s2 <= {PORT_W{1'b0}};
      req_clone_s2 <= 1'b0;
      req_pcf_s2 <= 1'b0;
      req_local_s2 <= 1'b0;
      req_enabled_s2 <= 1'b0;
      scrub_index_s2 <= {FLOW_W{1'b0}};
      req_port_s3 <= {PORT_W{1'b0}};
      req_clone_s3 <= 1'b0;
      req_pcf_s3 <= 1'b0;
      req_local_s3 <= 1'b0;
      req_enabled_s3 <= 1'b0;
      scrub_index_s3 <= {FLOW_W{1'b0}};
      req_port_s4 <= {PORT_W{1'b0}};
      req_clone_s4 <= 1'b0;
      req_pcf_s4 <= 1'b0;
      req_local_s4 <= 1'b0;
      req_enabled_s4 <= 1'b0;
      req_hit_s4 <= 1'b0;
      req_result_s4 <= {HE_RESULT_W{1'b0}};
      req_tt_flow_s4 <= 1'b0;
      req_rc_flow_s4 <= 1'b0;
      req_bank_s4 <= 1'b0;
      req_ts_ns_s4 <= {NS_W{1'b0}};
      req_port_s5 <= {PORT_W{1'b0}};
      req_clone_s5 <= 1'b0;
      req_pcf_s5 <= 1'b0;
      req_local_s5 <= 1'b0;
      req_enabled_s5 <= 1'b0;
      req_hit_s5 <= 1'b0;
      req_result_s5 <= {HE_RESULT_W{1'b0}};
      req_tt_flow_s5 <= 1'b0;
      req_rc_flow_s5 <= 1'b0;
      req_bank_s5 <= 1'b0;
      req_full_s5 <= 1'b0;
      req_port_s6 <= {PORT_W{1'b0}};
      req_clone_s6 <= 1'b0;
      req_pcf_s6 <= 1'b0;
      req_local_s6 <= 1'b0;
      req_enabled_s6 <= 1'b0;
      req_hit_s6 <= 1'b0;
      req_result_s6 <= {HE_RESULT_W{1'b0}};
      req_tt_flow_s6 <= 1'b0;
      req_rc_flow_s6 <= 1'b0;
      req_bank_s6 <= 1'b0;
      req_full_s6 <= 1'b0;
      req_port_s7 <= {PORT_W{1'b0}};
      req_clone_s7 <= 1'b0;
      req_pcf_s7 <= 1'b0;
      req_local_s7 <= 1'b0;
      req_enabled_s7 <= 1'b0;
      req_hit_s7 <= 1'b0;
      req_result_s7 <= {HE_RESULT_W{1'b0}};
      req_tt_flow_s7 <= 1'b0;
      req_rc_flow_s7 <= 1'b0;
      req_bank_s7 <= 1'b0;
      req_full_s7 <= 1'b0;
    end else begin
      req_port_s2 <= req_port_s1;
      req_clone_s2 <= req_clone_s1;
      req_pcf_s2 <= req_etype_s1 == cfg_pcf_etype;
      req_local_s2 <= req_dmac_s1 == cfg_switch_mac;
      req_enabled_s2 <= cfg_port_en[req_port_s1];
      scrub_index_s2 <= scrub_index_s1;

      req_port_s3 <= req_port_s2;
      req_clone_s3 <= req_clone_s2;
      req_pcf_s3 <= req_pcf_s2;
      req_local_s3 <= req_local_s2;
      req_enabled_s3 <= req_enabled_s2;
      scrub_index_s3 <= scrub_index_s2;

      req_port_s4 <= req_port_s3;
      req_clone_s4 <= req_clone_s3;
      req_pcf_s4 <= req_pcf_s3;
      req_local_s4 <= req_local_s3;
      req_enabled_s4 <= req_enabled_s3;
      req_hit_s4 <= hash_hit_s3;
      req_result_s4 <= hash_result_s3;
      req_tt_flow_s4 <= flow_ok_s3 && result_class_s3 == CLASS_TT;
      req_rc_flow_s4 <= flow_ok_s3 && result_class_s3 == CLASS_RC;
      req_bank_s4 <= time_bank_s3;
      req_ts_ns_s4 <= req_ts_s1[TIME_W-1:FRAC_W];

      req_port_s5 <= req_port_s4;
      req_clone_s5 <= req_clone_s4;
      req_pcf_s5 <= req_pcf_s4;
      req_local_s5 <= req_local_s4;
      req_enabled_s5 <= req_enabled_s4;
      req_hit_s5 <= req_hit_s4;
      req_result_s5 <= req_result_s4;
      req_tt_flow_s5 <= req_tt_flow_s4;
      req_rc_flow_s5 <= req_rc_flow_s4;
      req_bank_s5 <= req_bank_s4;
      req_full_s5 <= stage_table[4] && cmd_hash && hash_status == TBL_FULL;

      req_port_s6 <= req_port_s5;
      req_clone_s6 <= req_clone_s5;
      req_pcf_s6 <= req_pcf_s5;
      req_local_s6 <= req_local_s5;
      req_enabled_s6 <= req_enabled_s5;
      req_hit_s6 <= req_hit_s5;
      req_result_s6 <= req_result_s5;
      req_tt_flow_s6 <= req_tt_flow_s5;
      req_rc_flow_s6 <= req_rc_flow_s5;
      req_bank_s6 <= req_bank_s5;
      req_full_s6 <= req_full_s5;

      req_port_s7 <= req_port_s6;
      req_clone_s7 <= req_clone_s6;
      req_pcf_s7 <= req_pcf_s6;
      req_local_s7 <= req_local_s6;
      req_enabled_s7 <= req_enabled_s6;
      req_hit_s7 <= req_hit_s6;
      req_result_s7 <= req_result_s6;
      req_tt_flow_s7 <= req_tt_flow_s6;
      req_rc_flow_s7 <= req_rc_flow_s6;
      req_bank_s7 <= req_bank_s6;
      req_full_s7 <= req_full_s6;
    end
  end

  // Eighth cycle: class, masks and verdict
  assign entry_s7 = req_result_s7;
  assign ingress_bit_s7 = {{(PORT_MASK_W - 1) {1'b0}}, 1'b1} << req_port_s7;
  assign flood_s7 = cfg_flood_mask[req_port_s7*PORT_MASK_W+:PORT_MASK_W] & ~ingress_bit_s7;

  always @(*) begin
    out_class = CLASS_BE;
    out_mask = {PORT_MASK_W{1'b0}};
    out_race = {PORT_MASK_W{1'b0}};
    out_hold = {PORT_MASK_W{1'b0}};
    out_reason = HOST_REASON_TABLE;
    out_flow_valid = 1'b0;
    out_max_len = MAX_FRAME_STORED;
    out_lag = 1'b0;
    out_log2 = {LKR_PERIOD_LOG2_W{1'b0}};
    out_miss = 1'b0;
    if (req_pcf_s7) begin
      out_class = CLASS_PCF;
      if (req_hit_s7) begin
        out_mask   = entry_s7[RES_MASK_LSB+:PORT_MASK_W];
        out_reason = entry_s7[RES_REASON_LSB+:HE_REASON_W];
      end
      if (cfg_pcf_to_host) begin
        out_mask   = out_mask | HOST_BIT;
        out_reason = HOST_REASON_PCF;
      end
    end else if (req_local_s7) begin
      out_mask   = HOST_BIT;
      out_reason = HOST_REASON_LOCAL;
    end else if (req_hit_s7) begin
      out_mask   = entry_s7[RES_MASK_LSB+:PORT_MASK_W];
      out_reason = entry_s7[RES_REASON_LSB+:HE_REASON_W];
      if (entry_s7[RES_CLASS_LSB+:CLASS_W] == CLASS_RC ||
          (entry_s7[RES_CLASS_LSB+:CLASS_W] == CLASS_TT && entry_s7[RES_FLOW_VALID_BIT])) begin
        out_class = entry_s7[RES_CLASS_LSB+:CLASS_W];
      end
      if (req_tt_flow_s7) begin
        out_mask = flow_entry_s7[FE_TT_MASK_LSB+:PORT_MASK_W];
        out_race = flow_entry_s7[FE_RACE_MASK_LSB+:PORT_MASK_W] & ~cfg_port_es;
        out_hold = flow_entry_s7[FE_HOLD_MASK_LSB+:PORT_MASK_W];
        out_lag  = flow_entry_s7[FE_LAG_BIT];
        out_log2 = flow_entry_s7[FE_PERIOD_LOG2_LSB+:FE_PERIOD_LOG2_W];
      end
      if (req_tt_flow_s7 || req_rc_flow_s7) begin
        out_flow_valid = 1'b1;
        out_max_len = flow_entry_s7[FE_MAX_LEN_LSB+:LEN_W];
      end
    end else begin
      out_mask = flood_s7;
      out_miss = req_enabled_s7;
    end
    out_mask = out_mask & cfg_port_en;
    out_race = out_race & cfg_port_en;
    out_hold = out_hold & cfg_port_en;

    out_drop = 1'b1;
    out_why  = LKR_DROP_NONE;
    if (!req_enabled_s7) begin
      out_why = LKR_DROP_DISABLED;
    end else if (req_tt_flow_s7 && !req_clone_s7 && !flow_inside_s7) begin
      out_why = LKR_DROP_WINDOW;
    end else if (req_rc_flow_s7 && !flow_conform_s7) begin
      out_why = LKR_DROP_POLICED;
    end else begin
      out_drop = 1'b0;
    end
  end

  // Response and events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lkr_valid <= 1'b0;
      lkr_data  <= {LKR_W{1'b0}};
      cev_valid <= 1'b0;
      cev_data  <= {CEV_W{1'b0}};
      eev_valid <= 1'b0;
      eev_data  <= {EEV_W{1'b0}};
    end else begin
      lkr_valid <= stage_lookup[7];
      cev_valid <= 1'b0;
      eev_valid <= 1'b0;
      cev_data  <= {CEV_W{1'b0}};
      eev_data  <= {EEV_W{1'b0}};
      if (stage_lookup[7]) begin
        lkr_data <= {LKR_W{1'b0}};
        lkr_data[LKR_PORT_LSB+:PORT_W] <= req_port_s7;
        lkr_data[LKR_CLASS_LSB+:CLASS_W] <= out_class;
        lkr_data[LKR_HIT_BIT] <= req_hit_s7;
        lkr_data[LKR_DROP_BIT] <= out_drop;
        lkr_data[LKR_DROP_WHY_LSB+:LKR_DROP_WHY_W] <= out_why;
        lkr_data[LKR_MASK_LSB+:PORT_MASK_W] <= out_mask;
        lkr_data[LKR_RACE_MASK_LSB+:PORT_MASK_W] <= out_race;
        lkr_data[LKR_HOLD_MASK_LSB+:PORT_MASK_W] <= out_hold;
        lkr_data[LKR_FLOW_VALID_BIT] <= out_flow_valid;
        lkr_data[LKR_FLOW_LSB+:FLOW_W] <= out_flow_valid ? entry_s7[RES_FLOW_LSB+:FLOW_W] :
            {FLOW_W{1'b0}};
        lkr_data[LKR_MAX_LEN_LSB+:LEN_W] <= out_max_len;
        lkr_data[LKR_BANK_BIT] <= req_bank_s7;
        lkr_data[LKR_LAG_BIT] <= out_lag;
        lkr_data[LKR_PERIOD_LOG2_LSB+:LKR_PERIOD_LOG2_W] <= out_log2;
        lkr_data[LKR_CYCLE_LSB+:CYCLE_TAG_W] <= time_cycle_s4;
        lkr_data[LKR_HOST_REASON_LSB+:2] <= out_reason;

        // Counters
        if (out_miss) begin
          cev_valid <= 1'b1;
          cev_data[CEV_CODE_LSB+:CEV_CODE_W] <= CEV_LOOKUP_MISS;
          cev_data[CEV_INDEX_LSB+:CEV_INDEX_W] <= {{(CEV_INDEX_W - PORT_W) {1'b0}}, req_port_s7};
        end else if (out_drop && out_why != LKR_DROP_DISABLED) begin
          cev_valid <= 1'b1;
          cev_data[CEV_CODE_LSB+:CEV_CODE_W] <= out_why == LKR_DROP_WINDOW ? CEV_FLOW_WINDOW :
              CEV_FLOW_POLICED;
          cev_data[CEV_INDEX_LSB+:CEV_INDEX_W] <= entry_s7[RES_FLOW_LSB+:FLOW_W];
        end

        // Error log
        if (out_drop && out_why != LKR_DROP_DISABLED) begin
          eev_valid <= 1'b1;
          eev_data[EEV_CODE_LSB+:EEV_CODE_W] <= out_why == LKR_DROP_WINDOW ? EEV_WINDOW :
              EEV_POLICED;
          eev_data[EEV_PORT_LSB+:PORT_W] <= req_port_s7;
          eev_data[EEV_FLOW_LSB+:FLOW_W] <= entry_s7[RES_FLOW_LSB+:FLOW_W];
        end
      end else if (stage_table[7] && req_full_s7) begin
        eev_valid <= 1'b1;
        eev_data[EEV_CODE_LSB+:EEV_CODE_W] <= EEV_HASH_FULL;
      end
    end
  end

endmodule
