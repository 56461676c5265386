// Cover points of the lookup engine's counter and error log events
`include "als_checker_arm.svh"

module als_cls_cover (
    clk,
    rst_n,
    counter_event_valid,
    counter_event_data,
    error_event_valid,
    error_event_data
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_events.vh"

  input logic clk;
  input logic rst_n;
  input logic counter_event_valid;
  input logic [CEV_W-1:0] counter_event_data;
  input logic error_event_valid;
  input logic [EEV_W-1:0] error_event_data;

  `ALS_ARM(clk, rst_n)

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !armed_rst_n);

  wire [CEV_CODE_W-1:0] code = counter_event_data[CEV_CODE_LSB+:CEV_CODE_W];
  wire [EEV_CODE_W-1:0] log_code = error_event_data[EEV_CODE_LSB+:EEV_CODE_W];

  cover_error_lookup_miss : cover property (counter_event_valid && code == CEV_LOOKUP_MISS);
  cover_error_flow_window : cover property (counter_event_valid && code == CEV_FLOW_WINDOW);
  cover_error_flow_policed : cover property (counter_event_valid && code == CEV_FLOW_POLICED);
  cover_error_hash_full : cover property (error_event_valid && log_code == EEV_HASH_FULL);

endmodule

bind als_cls als_cls_cover u_als_cls_cover (.*);

// Cover points of the policer: each reason for a release, a release held
// back, each stale case, a lookup with neighbours on both sides and a
// window that fills
module als_cls_police_cover (
    clk,
    rst_n,
    police_release_s6,
    police_release_commit_s6,
    police_clear_s6,
    police_query_s6,
    police_stale_s6,
    police_full_s6,
    police_has_previous_s6,
    police_has_next_s6,
    police_pass_s6,
    police_query_s4,
    police_late_s4,
    police_before_summary_s5,
    police_head_old_s4,
    police_release_want_s4,
    window_count
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_cls_tables.vh"

  input logic clk;
  input logic rst_n;
  input logic police_release_s6;
  input logic police_release_commit_s6;
  input logic police_clear_s6;
  input logic police_query_s6;
  input logic police_stale_s6;
  input logic police_full_s6;
  input logic police_has_previous_s6;
  input logic police_has_next_s6;
  input logic police_pass_s6;
  input logic police_query_s4;
  input logic police_late_s4;
  input logic police_before_summary_s5;
  input logic police_head_old_s4;
  input logic police_release_want_s4;
  input logic [CLS_WINDOW_COUNT_W-1:0] window_count;

  `ALS_ARM(clk, rst_n)

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !armed_rst_n);

  cover_police_release_old : cover property (police_release_want_s4 && police_head_old_s4);
  cover_police_release_count :
  cover property (police_release_want_s4 && !police_head_old_s4);
  cover_police_release_held :
  cover property (police_release_s6 && !police_release_commit_s6 && !police_clear_s6);
  cover_police_release_after_clear : cover property (police_release_s6 && police_clear_s6);
  cover_police_late : cover property (police_query_s4 && police_late_s4);
  cover_police_before_summary : cover property (police_before_summary_s5);
  cover_police_full : cover property (police_query_s6 && police_full_s6);
  cover_police_between : cover property (police_query_s6 && !police_stale_s6 &&
      police_has_previous_s6 && police_has_next_s6 && police_pass_s6);
  cover_police_window_full : cover property (window_count == CLS_WINDOW);

endmodule

bind als_cls_police als_cls_police_cover u_als_cls_police_cover (.*);
