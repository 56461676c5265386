// Last stage of the lookup engine: the class and masks of a lookup from
// its hash entry and flow entry, the window and policer verdict, and the
// response with its counter and error events.
module als_cls_response (
    clk,
    rst_n,
    cfg_port_en,
    cfg_port_es,
    cfg_flood_mask,
    cfg_pcf_to_host,
    response_lookup_s7,
    response_table_s7,
    request_port_s7,
    request_clone_s7,
    request_pcf_s7,
    request_local_s7,
    request_enabled_s7,
    request_hit_s7,
    request_result_s7,
    request_tt_flow_s7,
    request_rc_flow_s7,
    request_bank_s7,
    request_old_s7,
    request_full_s7,
    request_cycle_s7,
    flow_entry_s7,
    flow_inside_s7,
    flow_conform_s7,
    lookup_result_valid,
    lookup_result_data,
    counter_event_valid,
    counter_event_data,
    error_event_valid,
    error_event_data
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_events.vh"
  `include "als_cls_tables.vh"

  input wire clk;
  input wire rst_n;
  input wire [10:0] cfg_port_en;
  input wire [10:0] cfg_port_es;
  input wire [11*11-1:0] cfg_flood_mask;
  input wire cfg_pcf_to_host;
  input wire response_lookup_s7;
  input wire response_table_s7;
  input wire [PORT_W-1:0] request_port_s7;
  input wire request_clone_s7;
  input wire request_pcf_s7;
  input wire request_local_s7;
  input wire request_enabled_s7;
  input wire request_hit_s7;
  input wire [HE_RESULT_W-1:0] request_result_s7;
  input wire request_tt_flow_s7;
  input wire request_rc_flow_s7;
  input wire request_bank_s7;
  input wire request_old_s7;
  input wire request_full_s7;
  input wire [CYCLE_TAG_W-1:0] request_cycle_s7;
  input wire [FE_W-1:0] flow_entry_s7;
  input wire flow_inside_s7;
  input wire flow_conform_s7;
  output reg lookup_result_valid;
  output reg [LKR_W-1:0] lookup_result_data;
  output reg counter_event_valid;
  output reg [CEV_W-1:0] counter_event_data;
  output reg error_event_valid;
  output reg [EEV_W-1:0] error_event_data;

  localparam RESULT_CLASS_LSB = HE_CLASS_LSB - HE_RESULT_LSB;
  localparam RESULT_MASK_LSB = HE_MASK_LSB - HE_RESULT_LSB;
  localparam RESULT_FLOW_VALID_BIT = HE_FLOW_VALID_BIT - HE_RESULT_LSB;
  localparam RESULT_FLOW_LSB = HE_FLOW_LSB - HE_RESULT_LSB;
  localparam RESULT_REASON_LSB = HE_REASON_LSB - HE_RESULT_LSB;
  localparam [PORT_MASK_W-1:0] HOST_BIT = {1'b1, {(PORT_MASK_W - 1) {1'b0}}};

  reg [CLASS_W-1:0] response_class;
  reg [PORT_MASK_W-1:0] response_mask;
  reg [PORT_MASK_W-1:0] response_race;
  reg [1:0] response_reason;
  reg response_flow_valid;
  reg [LEN_W-1:0] response_max_length;
  reg response_lag;
  reg [LKR_PERIOD_LOG2_W-1:0] response_log2;
  reg response_miss;
  reg response_drop;
  reg [LKR_DROP_WHY_W-1:0] response_why;
  wire [HE_RESULT_W-1:0] entry_s7;
  wire [PORT_MASK_W-1:0] ingress_bit_s7;
  wire [PORT_MASK_W-1:0] flood_s7;

  assign entry_s7 = request_result_s7;
  assign ingress_bit_s7 = {{(PORT_MASK_W - 1) {1'b0}}, 1'b1} << request_port_s7;
  // Flood masks padded to every value of a port number
  wire [(1<<PORT_W)*PORT_MASK_W-1:0] flood_slots = {
    {(((1 << PORT_W) - PORT_MASK_W) * PORT_MASK_W) {1'b0}}, cfg_flood_mask
  };
  assign flood_s7 = flood_slots[request_port_s7*PORT_MASK_W+:PORT_MASK_W] & ~ingress_bit_s7;

  always @(*) begin
    response_class = CLASS_BE;
    response_mask = {PORT_MASK_W{1'b0}};
    response_race = {PORT_MASK_W{1'b0}};
    response_reason = HOST_REASON_TABLE;
    response_flow_valid = 1'b0;
    response_max_length = MAX_FRAME_STORED;
    response_lag = 1'b0;
    response_log2 = {LKR_PERIOD_LOG2_W{1'b0}};
    response_miss = 1'b0;
    if (request_pcf_s7) begin
      response_class = CLASS_PCF;
      if (request_hit_s7) begin
        response_mask   = entry_s7[RESULT_MASK_LSB+:PORT_MASK_W];
        response_reason = entry_s7[RESULT_REASON_LSB+:HE_REASON_W];
      end
      if (cfg_pcf_to_host) begin
        response_mask   = response_mask | HOST_BIT;
        response_reason = HOST_REASON_PCF;
      end
    end else if (request_local_s7) begin
      response_mask   = HOST_BIT;
      response_reason = HOST_REASON_LOCAL;
    end else if (request_hit_s7) begin
      response_mask   = entry_s7[RESULT_MASK_LSB+:PORT_MASK_W];
      response_reason = entry_s7[RESULT_REASON_LSB+:HE_REASON_W];
      if (entry_s7[RESULT_CLASS_LSB+:CLASS_W] == CLASS_RC ||
          (entry_s7[RESULT_CLASS_LSB+:CLASS_W] == CLASS_TT && entry_s7[RESULT_FLOW_VALID_BIT])) begin
        response_class = entry_s7[RESULT_CLASS_LSB+:CLASS_W];
      end
      if (request_tt_flow_s7) begin
        response_mask = flow_entry_s7[FE_TT_MASK_LSB+:PORT_MASK_W];
        response_race = flow_entry_s7[FE_RACE_MASK_LSB+:PORT_MASK_W] & ~cfg_port_es;
        response_lag  = flow_entry_s7[FE_LAG_BIT];
        response_log2 = flow_entry_s7[FE_PERIOD_LOG2_LSB+:FE_PERIOD_LOG2_W];
      end
      if (request_tt_flow_s7 || request_rc_flow_s7) begin
        response_flow_valid = 1'b1;
        response_max_length = flow_entry_s7[FE_MAX_LEN_LSB+:LEN_W];
      end
    end else begin
      response_mask = flood_s7;
      response_miss = request_enabled_s7 && !request_old_s7;
    end
    response_mask = response_mask & cfg_port_en;
    response_race = response_race & cfg_port_en;

    response_drop = 1'b1;
    response_why  = LKR_DROP_NONE;
    if (!request_enabled_s7) begin
      response_why = LKR_DROP_DISABLED;
    end else if (request_old_s7) begin
      response_why = LKR_DROP_NONE;
    end else if (request_tt_flow_s7 && !request_clone_s7 && !flow_inside_s7) begin
      response_why = LKR_DROP_WINDOW;
    end else if (request_rc_flow_s7 && !flow_conform_s7) begin
      response_why = LKR_DROP_POLICED;
    end else begin
      response_drop = 1'b0;
    end
  end

  // Response and events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_result_valid <= 1'b0;
      lookup_result_data <= {LKR_W{1'b0}};
      counter_event_valid <= 1'b0;
      counter_event_data <= {CEV_W{1'b0}};
      error_event_valid <= 1'b0;
      error_event_data <= {EEV_W{1'b0}};
    end else begin
      lookup_result_valid <= response_lookup_s7;
      counter_event_valid <= 1'b0;
      error_event_valid <= 1'b0;
      counter_event_data <= {CEV_W{1'b0}};
      error_event_data <= {EEV_W{1'b0}};
      if (response_lookup_s7) begin
        lookup_result_data <= {LKR_W{1'b0}};
        lookup_result_data[LKR_PORT_LSB+:PORT_W] <= request_port_s7;
        lookup_result_data[LKR_CLASS_LSB+:CLASS_W] <= response_class;
        lookup_result_data[LKR_HIT_BIT] <= request_hit_s7;
        lookup_result_data[LKR_DROP_BIT] <= response_drop;
        lookup_result_data[LKR_DROP_WHY_LSB+:LKR_DROP_WHY_W] <= response_why;
        lookup_result_data[LKR_MASK_LSB+:PORT_MASK_W] <= response_mask;
        lookup_result_data[LKR_RACE_MASK_LSB+:PORT_MASK_W] <= response_race;
        lookup_result_data[LKR_FLOW_VALID_BIT] <= response_flow_valid;
        lookup_result_data[LKR_FLOW_LSB+:FLOW_W] <= response_flow_valid ? entry_s7[RESULT_FLOW_LSB+:FLOW_W] :
            {FLOW_W{1'b0}};
        lookup_result_data[LKR_MAX_LEN_LSB+:LEN_W] <= response_max_length;
        lookup_result_data[LKR_BANK_BIT] <= request_bank_s7;
        lookup_result_data[LKR_LAG_BIT] <= response_lag;
        lookup_result_data[LKR_PERIOD_LOG2_LSB+:LKR_PERIOD_LOG2_W] <= response_log2;
        lookup_result_data[LKR_CYCLE_LSB+:CYCLE_TAG_W] <= request_cycle_s7;
        lookup_result_data[LKR_HOST_REASON_LSB+:2] <= response_reason;

        // Counters
        if (response_miss) begin
          counter_event_valid <= 1'b1;
          counter_event_data[CEV_CODE_LSB+:CEV_CODE_W] <= CEV_LOOKUP_MISS;
          counter_event_data[CEV_INDEX_LSB+:CEV_INDEX_W] <= {
            {(CEV_INDEX_W - PORT_W) {1'b0}}, request_port_s7
          };
        end else if (response_why == LKR_DROP_WINDOW || response_why == LKR_DROP_POLICED) begin
          counter_event_valid <= 1'b1;
          counter_event_data[CEV_CODE_LSB+:CEV_CODE_W] <= response_why == LKR_DROP_WINDOW ? CEV_FLOW_WINDOW :
              CEV_FLOW_POLICED;
          counter_event_data[CEV_INDEX_LSB+:CEV_INDEX_W] <= entry_s7[RESULT_FLOW_LSB+:FLOW_W];
        end

        // Error log
        if (response_why == LKR_DROP_WINDOW || response_why == LKR_DROP_POLICED) begin
          error_event_valid <= 1'b1;
          error_event_data[EEV_CODE_LSB+:EEV_CODE_W] <= response_why == LKR_DROP_WINDOW ? EEV_WINDOW :
              EEV_POLICED;
          error_event_data[EEV_PORT_LSB+:PORT_W] <= request_port_s7;
          error_event_data[EEV_FLOW_LSB+:FLOW_W] <= entry_s7[RESULT_FLOW_LSB+:FLOW_W];
        end
      end else if (response_table_s7 && request_full_s7) begin
        error_event_valid <= 1'b1;
        error_event_data[EEV_CODE_LSB+:EEV_CODE_W] <= EEV_HASH_FULL;
      end
    end
  end

endmodule
