// Counter and log events of the synchronization control side. An
// out-of-schedule frame is counted and logged in its cycle; state and
// clique events wait behind it, the states in a queue of two.
module als_sync_events (
    clk,
    rst_n,
    window_event,
    window_slot,
    state_changed,
    state,
    clique_valid,
    clique_kind,
    counter_event_valid,
    counter_event_data,
    error_event_valid,
    error_event_data
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_events.vh"
  `include "als_sync.vh"

  input wire clk;
  input wire rst_n;
  input wire window_event;
  input wire [SYNC_SLOT_W-1:0] window_slot;
  input wire state_changed;
  input wire [SYNC_STATE_W-1:0] state;
  input wire clique_valid;
  input wire clique_kind;
  output reg counter_event_valid;
  output reg [CEV_W-1:0] counter_event_data;
  output reg error_event_valid;
  output reg [EEV_W-1:0] error_event_data;

  reg [SYNC_STATE_W-1:0] state_queue[0:1];
  reg [1:0] state_queue_count;
  reg clique_count_pending;
  reg clique_log_pending;
  reg clique_pending_kind;
  wire state_event = state_changed && state != SYNC_DISABLED;
  wire take_state = !window_event && state_queue_count != 2'd0;
  wire take_clique_count = !window_event && !take_state && clique_count_pending;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_queue[0]       <= {SYNC_STATE_W{1'b0}};
      state_queue[1]       <= {SYNC_STATE_W{1'b0}};
      state_queue_count    <= 2'd0;
      clique_count_pending <= 1'b0;
      clique_log_pending   <= 1'b0;
      clique_pending_kind  <= 1'b0;
      counter_event_valid  <= 1'b0;
      counter_event_data   <= {CEV_W{1'b0}};
      error_event_valid    <= 1'b0;
      error_event_data     <= {EEV_W{1'b0}};
    end else begin
      counter_event_valid <= 1'b0;
      error_event_valid <= 1'b0;
      counter_event_data <= {CEV_W{1'b0}};
      error_event_data <= {EEV_W{1'b0}};
      counter_event_data[CEV_VALUE_LSB+:CEV_VALUE_W] <= {{(CEV_VALUE_W - 1) {1'b0}}, 1'b1};

      // Counter stream
      if (window_event) begin
        counter_event_valid <= 1'b1;
        counter_event_data[CEV_CODE_LSB+:CEV_CODE_W] <= CEV_SYNC_WINDOW;
        counter_event_data[CEV_INDEX_LSB+:CEV_INDEX_W] <= {
          {(CEV_INDEX_W - SYNC_SLOT_W) {1'b0}}, window_slot
        };
      end else if (take_state) begin
        counter_event_valid <= 1'b1;
        counter_event_data[CEV_CODE_LSB+:CEV_CODE_W] <= CEV_SYNC_STATE;
        counter_event_data[CEV_INDEX_LSB+:CEV_INDEX_W] <= {
          {(CEV_INDEX_W - SYNC_STATE_W) {1'b0}}, state_queue[0]
        };
      end else if (take_clique_count) begin
        counter_event_valid <= 1'b1;
        counter_event_data[CEV_CODE_LSB+:CEV_CODE_W] <= CEV_SYNC_CLIQUE;
        counter_event_data[CEV_INDEX_LSB+:CEV_INDEX_W] <= {
          {(CEV_INDEX_W - 1) {1'b0}}, clique_pending_kind
        };
      end

      // State queue: the head leaves, a new state is added behind
      case ({
        state_event, take_state
      })
        2'b10: begin
          if (state_queue_count != 2'd2) begin
            state_queue[state_queue_count[0]] <= state;
            state_queue_count <= state_queue_count + 1'b1;
          end
        end
        2'b01: begin
          state_queue[0] <= state_queue[1];
          state_queue_count <= state_queue_count - 1'b1;
        end
        2'b11: begin
          if (state_queue_count == 2'd1) begin
            state_queue[0] <= state;
          end else begin
            state_queue[0] <= state_queue[1];
            state_queue[1] <= state;
          end
        end
        default: begin
        end
      endcase

      if (take_clique_count) begin
        clique_count_pending <= 1'b0;
      end
      if (clique_valid) begin
        clique_count_pending <= 1'b1;
        clique_log_pending   <= 1'b1;
        clique_pending_kind  <= clique_kind;
      end

      // Log stream
      if (window_event) begin
        error_event_valid <= 1'b1;
        error_event_data[EEV_CODE_LSB+:EEV_CODE_W] <= EEV_SYNC_WINDOW;
        error_event_data[EEV_FLOW_LSB+:FLOW_W] <= {{(FLOW_W - SYNC_SLOT_W) {1'b0}}, window_slot};
      end else if (clique_log_pending) begin
        error_event_valid <= 1'b1;
        error_event_data[EEV_CODE_LSB+:EEV_CODE_W] <= EEV_SYNC_CLIQUE;
        error_event_data[EEV_FLOW_LSB+:FLOW_W] <= {{(FLOW_W - 1) {1'b0}}, clique_pending_kind};
        if (!clique_valid) begin
          clique_log_pending <= 1'b0;
        end
      end
    end
  end

endmodule
