// Cover points of the counter events that reach als_regs from the units.
// The register block's own bench drives these events itself, so only the
// top-level suites take this checker.
`include "als_checker_arm.svh"

module als_regs_event_cover (
    clk,
    rst_n,
    counter_event_valid,
    counter_event_data,
    rx_drop_pulse,
    tb_corr_refused_valid
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_events.vh"
  `include "als_regmap.vh"

  input logic clk;
  input logic rst_n;
  input logic [CEV_STREAMS-1:0] counter_event_valid;
  input logic [CEV_STREAMS*CEV_W-1:0] counter_event_data;
  input logic [NET_PORTS-1:0] rx_drop_pulse;
  input logic tb_corr_refused_valid;

  `ALS_ARM(clk, rst_n)

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !armed_rst_n);

  // Events of this cycle by code
  logic [CEV_CODES-1:0] code_seen;

  logic [CEV_CODE_W-1:0] stream_code[CEV_STREAMS];

  genvar s;
  generate
    for (s = 0; s < CEV_STREAMS; s++) begin : g_stream
      assign stream_code[s] = counter_event_data[s*CEV_W+CEV_CODE_LSB+:CEV_CODE_W];
    end
  endgenerate

  always_comb begin
    code_seen = '0;
    for (int i = 0; i < CEV_STREAMS; i++) begin
      if (counter_event_valid[i] && stream_code[i] < CEV_CODES) code_seen[stream_code[i]] = 1'b1;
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

  // Dispatch, and the time base's refused step
  cover_error_tt_miss : cover property (code_seen[CEV_TT_MISS]);
  cover_error_corr_refused : cover property (tb_corr_refused_valid);

endmodule

bind als_regs als_regs_event_cover u_als_regs_event_cover (.*);
