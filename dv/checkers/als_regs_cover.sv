// Cover points of the counter events that reach als_regs
`include "als_checker_arm.svh"

module als_regs_cover (
    clk,
    rst_n,
    cev_valid,
    cev_data,
    rx_drop_pulse,
    tb_corr_refused_valid,
    lost_events,
    elog_overflow_pulse
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_events.vh"
  `include "als_regmap.vh"
  `include "als_sync.vh"

  input logic clk;
  input logic rst_n;
  input logic [CEV_STREAMS-1:0] cev_valid;
  input logic [CEV_STREAMS*CEV_W-1:0] cev_data;
  input logic [NET_PORTS-1:0] rx_drop_pulse;
  input logic tb_corr_refused_valid;
  input logic [6:0] lost_events;
  input logic elog_overflow_pulse;

  `ALS_ARM(clk, rst_n)

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !armed_rst_n);

  // Events of this cycle by code, and the index of the synchronization ones
  logic [CEV_CODES-1:0] code_seen;
  logic [SYNC_REASONS-1:0] reject_seen;
  logic [1:0] clique_seen;
  logic master_window_seen;
  logic cm_window_seen;

  logic [CEV_CODE_W-1:0] stream_code[CEV_STREAMS];
  logic [CEV_INDEX_W-1:0] stream_index[CEV_STREAMS];

  genvar s;
  generate
    for (s = 0; s < CEV_STREAMS; s++) begin : g_stream
      assign stream_code[s] = cev_data[s*CEV_W+CEV_CODE_LSB+:CEV_CODE_W];
      assign stream_index[s] = cev_data[s*CEV_W+CEV_INDEX_LSB+:CEV_INDEX_W];
    end
  endgenerate

  always_comb begin
    code_seen = '0;
    reject_seen = '0;
    clique_seen = '0;
    master_window_seen = 1'b0;
    cm_window_seen = 1'b0;
    for (int i = 0; i < CEV_STREAMS; i++) begin
      if (cev_valid[i]) begin
        if (stream_code[i] < CEV_CODES) code_seen[stream_code[i]] = 1'b1;
        if (stream_code[i] == CEV_SYNC_REJECT && stream_index[i] < SYNC_REASONS)
          reject_seen[stream_index[i]] = 1'b1;
        if (stream_code[i] == CEV_SYNC_CLIQUE && stream_index[i] < 2)
          clique_seen[stream_index[i]] = 1'b1;
        if (stream_code[i] == CEV_SYNC_WINDOW && stream_index[i] < SYNC_MASTERS)
          master_window_seen = 1'b1;
        if (stream_code[i] == CEV_SYNC_WINDOW && stream_index[i] == SYNC_SLOT_CM)
          cm_window_seen = 1'b1;
      end
    end
  end

  // Receive errors and drops
  cover_error_rx_fcs : cover property (code_seen[CEV_RX_FCS]);
  cover_error_rx_symbol : cover property (code_seen[CEV_RX_SYMBOL]);
  cover_error_rx_runt : cover property (code_seen[CEV_RX_RUNT]);
  cover_error_rx_giant : cover property (code_seen[CEV_RX_GIANT]);
  cover_error_rx_abort : cover property (code_seen[CEV_RX_ABORT]);
  cover_error_rx_drop : cover property (code_seen[CEV_RX_DROP] || |rx_drop_pulse);
  cover_error_rx_disabled : cover property (code_seen[CEV_RX_DISABLED]);
  cover_error_rx_nocell : cover property (code_seen[CEV_RX_NOCELL]);

  // Filter and admission
  cover_error_flow_maxlen : cover property (code_seen[CEV_FLOW_MAXLEN]);
  cover_error_flow_dup : cover property (code_seen[CEV_FLOW_DUP]);
  cover_error_flow_stale : cover property (code_seen[CEV_FLOW_STALE]);
  cover_error_flow_late : cover property (code_seen[CEV_FLOW_LATE]);
  cover_error_flow_overdue : cover property (code_seen[CEV_FLOW_OVERDUE]);
  cover_error_queue_full : cover property (code_seen[CEV_QUEUE_FULL]);

  // Dispatch and transmit
  cover_error_tt_miss : cover property (code_seen[CEV_TT_MISS]);

  // Register block's own
  cover_error_counter_lost : cover property (lost_events != 7'd0);
  cover_error_log_overflow : cover property (elog_overflow_pulse);
  cover_error_corr_refused : cover property (tb_corr_refused_valid);

  // Synchronization unit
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

bind als_regs als_regs_cover u_als_regs_cover (.*);
