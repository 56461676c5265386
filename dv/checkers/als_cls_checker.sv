// Assertions of the lookup engine: slot spacing, fixed latencies, the
// request handshake and spacing, the table command pulse, and the
// policer state writes.
`include "als_checker_arm.svh"

module als_cls_checker (
    clk,
    rst_n,
    lookup_request_valid,
    lookup_request_ready,
    lookup_request_data,
    lookup_result_valid,
    lookup_result_data,
    table_done,
    counter_event_valid,
    error_event_valid,
    init_done,
    take_lookup,
    take_command,
    take_scrub,
    command_busy,
    arbiter_port
);

  `ALS_ARM(clk, rst_n)

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_cls_tables.vh"

  input logic clk;
  input logic rst_n;
  input logic [10:0] lookup_request_valid;
  input logic [10:0] lookup_request_ready;
  input logic [11*LKQ_W-1:0] lookup_request_data;
  input logic lookup_result_valid;
  input logic [LKR_W-1:0] lookup_result_data;
  input logic table_done;
  input logic counter_event_valid;
  input logic error_event_valid;
  input logic init_done;
  input logic take_lookup;
  input logic take_command;
  input logic take_scrub;
  input logic command_busy;
  input logic [PORT_W-1:0] arbiter_port;

  logic take_any;
  assign take_any = take_lookup || take_command || take_scrub;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !armed_rst_n);

  // Request handshake
  a_ready_onehot :
  assert property ($onehot0(lookup_request_ready));
  a_ready_with_valid :
  assert property ((lookup_request_ready & ~lookup_request_valid) == 11'd0);
  a_no_ready_in_sweep :
  assert property (!init_done |-> lookup_request_ready == 11'd0);
  a_valid_held :
  assert property ((lookup_request_valid & ~lookup_request_ready) != 11'd0 |=> ((($past(
      lookup_request_valid & ~lookup_request_ready
  )) & ~lookup_request_valid) == 11'd0));

  // One slot source at a time, four cycles apart
  a_one_source :
  assert property ($onehot0({take_lookup, take_command, take_scrub}));
  a_slot_spacing :
  assert property (take_any |=> !take_any [* (CLS_SLOT_CYCLES - 1)]);

  // Fixed latencies
  a_lookup_latency :
  assert property (take_lookup |-> ##CLS_LATENCY lookup_result_valid);
  a_response_has_request :
  assert property (lookup_result_valid |-> $past(take_lookup, CLS_LATENCY));
  a_response_port :
  assert property (take_lookup |-> ##CLS_LATENCY lookup_result_data[LKR_PORT_LSB+:PORT_W] == $past(
      arbiter_port, CLS_LATENCY
  ));
  a_table_latency :
  assert property (take_command |-> ##CLS_TBL_LATENCY table_done);
  a_done_has_command :
  assert property (table_done |-> $past(take_command, CLS_TBL_LATENCY) && command_busy);
  a_counter_with_slot :
  assert property (counter_event_valid |-> lookup_result_valid);
  a_error_with_slot :
  assert property (error_event_valid |-> $past(take_lookup || take_command, CLS_LATENCY));

  // 10G requests wait at most two slots
  a_fast_wait_8 :
  assert property (init_done && $rose(lookup_request_valid[8]) |-> ##[0:8] lookup_request_ready[8]);
  a_fast_wait_9 :
  assert property (init_done && $rose(lookup_request_valid[9]) |-> ##[0:8] lookup_request_ready[9]);

  // One lookup outstanding a port, and the next request no sooner than
  // CLS_REQUEST_GAP cycles after the grant. The 10G wait and the scrub
  // bound rest on it, and the engine does not enforce it.
  genvar p;
  generate
    for (p = 0; p < 11; p++) begin : g_port
      a_request_gap :
      assert property (lookup_request_valid[p] && lookup_request_ready[p] |=> !lookup_request_valid[p] [* (CLS_REQUEST_GAP - 1)]);
    end
  endgenerate

  a_init_stays :
  assert property (init_done |=> init_done);

endmodule

bind als_cls als_cls_checker u_als_cls_checker (.*);

// Policer state writes of the flow stage. Both words are written in the
// seventh cycle of a policed lookup, the latest word alone by a scrub
// clear, and S0 is never after S1 in a new state.
module als_cls_police_checker (
    clk,
    rst_n,
    sweep_en,
    latest_en,
    latest_we,
    previous_en,
    previous_we,
    latest_write_data,
    previous_write_data,
    flow_police_s6,
    flow_scrub_s6,
    police_valid_s6,
    police_update_s6
);

  `ALS_ARM(clk, rst_n)

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_cls_tables.vh"

  input logic clk;
  input logic rst_n;
  input logic sweep_en;
  input logic latest_en;
  input logic latest_we;
  input logic previous_en;
  input logic previous_we;
  input logic [PS_W-1:0] latest_write_data;
  input logic [PS_W-1:0] previous_write_data;
  input logic flow_police_s6;
  input logic flow_scrub_s6;
  input logic police_valid_s6;
  input logic police_update_s6;

  logic update;
  logic [NS_W-1:0] start_distance;
  assign update = flow_police_s6 && police_update_s6 && !sweep_en;
  assign start_distance = latest_write_data[PS_START_LSB+:NS_W] -
      previous_write_data[PS_START_LSB+:NS_W];

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !armed_rst_n);

  // Write cycles
  a_police_write_cycle :
  assert property (latest_en && latest_we |-> sweep_en || flow_police_s6 || flow_scrub_s6);
  a_police_words_together :
  assert property (previous_en && previous_we && !sweep_en |->
      latest_en && latest_we && flow_police_s6);
  a_police_lookup_writes :
  assert property (flow_police_s6 && !sweep_en |-> latest_en && latest_we && previous_en && previous_we);

  // New state
  a_police_latest_valid :
  assert property (update |-> latest_write_data[PS_VALID_BIT]);
  a_police_first_alone :
  assert property (update && !police_valid_s6 |-> !previous_write_data[PS_VALID_BIT]);
  a_police_previous_not_after :
  assert property (update && previous_write_data[PS_VALID_BIT] |-> !start_distance[NS_W-1]);

endmodule

bind als_cls_flow als_cls_police_checker u_als_cls_police_checker (.*);
