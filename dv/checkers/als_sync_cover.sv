// Cover points of the synchronization unit's counter events: every reject
// reason, both clique kinds and the integration frames out of schedule
`include "als_checker_arm.svh"

module als_sync_cover (
    clk,
    rst_n,
    counter_event_valid,
    counter_event_data
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_events.vh"
  `include "als_sync.vh"

  input logic clk;
  input logic rst_n;
  input logic [1:0] counter_event_valid;
  input logic [2*CEV_W-1:0] counter_event_data;

  `ALS_ARM(clk, rst_n)

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !armed_rst_n);

  // Index of each kind of event in this cycle, on either stream
  logic [SYNC_REASONS-1:0] reject_seen;
  logic [1:0] clique_seen;
  logic master_window_seen;
  logic cm_window_seen;

  always_comb begin
    reject_seen = '0;
    clique_seen = '0;
    master_window_seen = 1'b0;
    cm_window_seen = 1'b0;
    for (int i = 0; i < 2; i++) begin
      if (counter_event_valid[i]) begin
        case (counter_event_data[i*CEV_W+CEV_CODE_LSB+:CEV_CODE_W])
          CEV_SYNC_REJECT:
          if (counter_event_data[i*CEV_W+CEV_INDEX_LSB+:CEV_INDEX_W] < SYNC_REASONS)
            reject_seen[counter_event_data[i*CEV_W+CEV_INDEX_LSB+:SYNC_REASON_W]] = 1'b1;
          CEV_SYNC_CLIQUE:
          if (counter_event_data[i*CEV_W+CEV_INDEX_LSB+:CEV_INDEX_W] < 2)
            clique_seen[counter_event_data[i*CEV_W+CEV_INDEX_LSB]] = 1'b1;
          CEV_SYNC_WINDOW:
          if (counter_event_data[i*CEV_W+CEV_INDEX_LSB+:CEV_INDEX_W] < SYNC_MASTERS)
            master_window_seen = 1'b1;
          else if (counter_event_data[i*CEV_W+CEV_INDEX_LSB+:CEV_INDEX_W] == SYNC_SLOT_CM)
            cm_window_seen = 1'b1;
          default: ;
        endcase
      end
    end
  end

  cover_sync_reject_length : cover property (reject_seen[SYNC_REJ_LENGTH]);
  cover_sync_reject_type : cover property (reject_seen[SYNC_REJ_TYPE]);
  cover_sync_reject_domain : cover property (reject_seen[SYNC_REJ_DOMAIN]);
  cover_sync_reject_priority : cover property (reject_seen[SYNC_REJ_PRIORITY]);
  cover_sync_reject_sender : cover property (reject_seen[SYNC_REJ_SENDER]);
  cover_sync_reject_port : cover property (reject_seen[SYNC_REJ_PORT]);
  cover_sync_reject_membership : cover property (reject_seen[SYNC_REJ_MEMBERSHIP]);
  cover_sync_reject_age : cover property (reject_seen[SYNC_REJ_AGE]);
  cover_sync_reject_cycle : cover property (reject_seen[SYNC_REJ_CYCLE]);
  cover_sync_reject_duplicate : cover property (reject_seen[SYNC_REJ_DUPLICATE]);
  cover_sync_reject_relay_late : cover property (reject_seen[SYNC_REJ_RELAY_LATE]);
  cover_sync_reject_relay_full : cover property (reject_seen[SYNC_REJ_RELAY_FULL]);
  cover_sync_reject_log_lost : cover property (reject_seen[SYNC_REJ_LOG_LOST]);
  cover_sync_clique_synchronous : cover property (clique_seen[SYNC_CLIQUE_SYNCHRONOUS]);
  cover_sync_clique_asynchronous : cover property (clique_seen[SYNC_CLIQUE_ASYNCHRONOUS]);
  cover_corner_master_outside_window : cover property (master_window_seen);
  cover_sync_window_compression_master : cover property (cm_window_seen);

endmodule

bind als_sync als_sync_cover u_als_sync_cover (.*);
