// Commit stage of an ingress. It takes a finished frame from the receive
// stage, waits for its lookup result when that is still out, charges the
// frame's pre-class cells to its class, and sends the commit request or
// frees the chain and counts the reason. Its counter stream also carries
// the receive stage's start-of-frame events.
module als_ingress_commit (
    clk,
    rst_n,
    lookup_result_valid,
    lookup_result_data,
    commit_request_valid,
    commit_request_ready,
    commit_request_data,
    take_frame,
    take_wait,
    take_lookup,
    take_head,
    take_tail,
    take_cells,
    take_length,
    take_account_class,
    take_bad,
    take_code,
    take_truncated,
    take_truncated_class,
    take_header,
    receive_event,
    commit_charge_ok,
    commit_charge_deny,
    commit_free_ok,
    commit_state,
    commit_class,
    commit_cells,
    commit_account_class,
    commit_head,
    commit_tail,
    commit_event_taken,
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
  input wire lookup_result_valid;
  input wire [LKR_W-1:0] lookup_result_data;
  output wire commit_request_valid;
  input wire commit_request_ready;
  output wire [CMQ_W-1:0] commit_request_data;
  input wire take_frame;
  input wire take_wait;
  input wire [LKR_W-1:0] take_lookup;
  input wire [CELL_W-1:0] take_head;
  input wire [CELL_W-1:0] take_tail;
  input wire [FRAME_CELLS_W-1:0] take_cells;
  input wire [LEN_W-1:0] take_length;
  input wire [ACLASS_W-1:0] take_account_class;
  input wire take_bad;
  input wire [CEV_CODE_W-1:0] take_code;
  input wire take_truncated;
  input wire [CLASS_W-1:0] take_truncated_class;
  input wire [CMQ_W-1:CMQ_VLAN_BIT] take_header;
  input wire receive_event;
  input wire commit_charge_ok;
  input wire commit_charge_deny;
  input wire commit_free_ok;
  output reg [COMMIT_STATE_W-1:0] commit_state;
  output wire [CLASS_W-1:0] commit_class;
  output reg [FRAME_CELLS_W-1:0] commit_cells;
  output reg [ACLASS_W-1:0] commit_account_class;
  output reg [CELL_W-1:0] commit_head;
  output reg [CELL_W-1:0] commit_tail;
  output wire commit_event_taken;
  output reg counter_event_valid;
  output reg [CEV_W-1:0] counter_event_data;

  reg [LKR_W-1:0] commit_lookup;
  reg [LEN_W-1:0] commit_length;
  reg commit_bad;
  reg commit_truncated;
  reg [CLASS_W-1:0] commit_truncated_class;
  reg commit_event_valid;
  reg [CEV_CODE_W-1:0] commit_event_code;
  reg [CEV_INDEX_W-1:0] commit_event_index;
  reg [CMQ_W-1:CMQ_VLAN_BIT] commit_header;

  wire lookup_to_commit = lookup_result_valid && (lookup_result_data[LKR_PORT_LSB+:PORT_W] == PORT) &&
      (commit_state == COMMIT_WAIT);

  assign commit_class = commit_lookup[LKR_CLASS_LSB+:CLASS_W];
  assign commit_event_taken = (commit_free_ok && commit_event_valid) || (commit_request_valid && commit_request_ready);

  // Lookup verdict on the commit side
  wire commit_drop = commit_lookup[LKR_DROP_BIT];
  wire [LKR_DROP_WHY_W-1:0] commit_drop_reason = commit_lookup[LKR_DROP_WHY_LSB+:LKR_DROP_WHY_W];
  wire [FLOW_W-1:0] commit_flow = commit_lookup[LKR_FLOW_LSB+:FLOW_W];
  wire commit_too_long = commit_lookup[LKR_FLOW_VALID_BIT] && (commit_length > commit_lookup[LKR_MAX_LEN_LSB+:LEN_W]);

  // Commit side
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_state <= COMMIT_IDLE;
      commit_lookup <= {LKR_W{1'b0}};
      commit_head <= {CELL_W{1'b0}};
      commit_tail <= {CELL_W{1'b0}};
      commit_cells <= {FRAME_CELLS_W{1'b0}};
      commit_length <= {LEN_W{1'b0}};
      commit_account_class <= ACLASS_PRE;
      commit_bad <= 1'b0;
      commit_truncated <= 1'b0;
      commit_truncated_class <= CLASS_BE;
      commit_event_valid <= 1'b0;
      commit_event_code <= CEV_RX_OK;
      commit_event_index <= {CEV_INDEX_W{1'b0}};
      commit_header <= {(CMQ_W - CMQ_VLAN_BIT) {1'b0}};
    end else begin
      case (commit_state)
        COMMIT_WAIT: begin
          if (lookup_to_commit) begin
            commit_lookup <= lookup_result_data;
            commit_state  <= COMMIT_EVALUATE;
          end
        end
        COMMIT_EVALUATE: begin
          commit_event_valid <= 1'b1;
          commit_event_index <= PORT;
          commit_state <= COMMIT_FREE;
          if (commit_bad) begin
            commit_event_valid <= 1'b1;
          end else if (commit_drop) begin
            // Window and policer drops are counted by the lookup engine
            case (commit_drop_reason)
              LKR_DROP_DISABLED: commit_event_code <= CEV_RX_DISABLED;
              LKR_DROP_NONE: commit_event_code <= CEV_RX_DROP;
              default: commit_event_valid <= 1'b0;
            endcase
          end else if (commit_too_long) begin
            commit_event_code  <= CEV_FLOW_MAXLEN;
            commit_event_index <= commit_flow;
          end else if (commit_truncated) begin
            commit_event_code  <= CEV_RX_NOCELL;
            commit_event_index <= {{(CEV_INDEX_W - CLASS_W) {1'b0}}, commit_truncated_class};
          end else if (commit_account_class == ACLASS_PRE) begin
            commit_state <= COMMIT_CHARGE;
          end else begin
            commit_state <= COMMIT_SEND;
          end
        end
        COMMIT_CHARGE: begin
          if (commit_charge_ok) begin
            commit_account_class <= {1'b0, commit_lookup[LKR_CLASS_LSB+:CLASS_W]};
            commit_state <= COMMIT_SEND;
          end
          if (commit_charge_deny) begin
            commit_event_valid <= 1'b1;
            commit_event_code <= CEV_RX_NOCELL;
            commit_event_index <= {
              {(CEV_INDEX_W - CLASS_W) {1'b0}}, commit_lookup[LKR_CLASS_LSB+:CLASS_W]
            };
            commit_state <= COMMIT_FREE;
          end
        end
        COMMIT_FREE: begin
          if (commit_free_ok) begin
            commit_state <= COMMIT_IDLE;
          end
        end
        COMMIT_SEND: begin
          if (commit_request_ready) begin
            commit_state <= COMMIT_IDLE;
          end
        end
        default: ;
      endcase

      if (take_frame) begin
        commit_state <= take_wait ? COMMIT_WAIT : COMMIT_EVALUATE;
        commit_lookup <= take_lookup;
        commit_head <= take_head;
        commit_tail <= take_tail;
        commit_cells <= take_cells;
        commit_length <= take_length;
        commit_account_class <= take_account_class;
        commit_bad <= take_bad;
        commit_event_code <= take_code;
        commit_truncated <= take_truncated;
        commit_truncated_class <= take_truncated_class;
        commit_header <= take_header;
      end
    end
  end

  assign commit_request_valid = commit_state == COMMIT_SEND;
  assign commit_request_data[CMQ_LKR_LSB+:LKR_W] = commit_lookup;
  assign commit_request_data[CMQ_HEAD_LSB+:CELL_W] = commit_head;
  assign commit_request_data[CMQ_TAIL_LSB+:CELL_W] = commit_tail;
  assign commit_request_data[CMQ_NCELLS_LSB+:FRAME_CELLS_W] = commit_cells;
  assign commit_request_data[CMQ_LEN_LSB+:LEN_W] = commit_length;
  assign commit_request_data[CMQ_W-1:CMQ_VLAN_BIT] = commit_header[CMQ_W-1:CMQ_VLAN_BIT];

  // Counter events: the commit side first, a start-of-frame event waits
  always @(*) begin
    counter_event_valid = 1'b0;
    counter_event_data  = {CEV_W{1'b0}};
    if (commit_request_valid && commit_request_ready) begin
      counter_event_valid = 1'b1;
      counter_event_data[CEV_CODE_LSB+:CEV_CODE_W] = CEV_RX_OK;
      counter_event_data[CEV_INDEX_LSB+:CEV_INDEX_W] = PORT;
      counter_event_data[CEV_VALUE_LSB+:CEV_VALUE_W] = {
        {(CEV_VALUE_W - LEN_W) {1'b0}}, commit_length
      };
    end else if (commit_free_ok && commit_event_valid) begin
      counter_event_valid = 1'b1;
      counter_event_data[CEV_CODE_LSB+:CEV_CODE_W] = commit_event_code;
      counter_event_data[CEV_INDEX_LSB+:CEV_INDEX_W] = commit_event_index;
      counter_event_data[CEV_VALUE_LSB+:CEV_VALUE_W] = 1;
    end else if (receive_event) begin
      counter_event_valid = 1'b1;
      counter_event_data[CEV_CODE_LSB+:CEV_CODE_W] = CEV_RX_DISABLED;
      counter_event_data[CEV_INDEX_LSB+:CEV_INDEX_W] = PORT;
      counter_event_data[CEV_VALUE_LSB+:CEV_VALUE_W] = 1;
    end
  end

endmodule
