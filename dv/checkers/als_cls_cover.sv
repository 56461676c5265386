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
