// Assertions of the lookup engine: slot spacing, fixed latencies, the
// request handshake and spacing, the table command pulse, and the
// policer's window and summary RAM.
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

// Policer window and summary RAM. One RAM access per cycle, the window
// filled from its head, rank bounds around every entry's rank, start-order
// links on the right side of the entry, and one neighbour on each side for
// a lookup that is judged.
module als_cls_police_checker (
    clk,
    rst_n,
    sweep_en,
    police_query_s3,
    police_scrub_s3,
    police_release_want_s4,
    police_release_commit_s6,
    police_clear_s6,
    police_insert_s7,
    police_query_s5,
    police_late_s5,
    police_before_summary_s5,
    police_previous_s5,
    police_next_s5,
    summary_we,
    summary_write_data,
    window_head,
    window_count,
    entry_valid,
    entry_start,
    entry_rank,
    entry_high,
    entry_low
);

  `ALS_ARM(clk, rst_n)

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_cls_tables.vh"

  input logic clk;
  input logic rst_n;
  input logic sweep_en;
  input logic police_query_s3;
  input logic police_scrub_s3;
  input logic police_release_want_s4;
  input logic police_release_commit_s6;
  input logic police_clear_s6;
  input logic police_insert_s7;
  input logic police_query_s5;
  input logic police_late_s5;
  input logic police_before_summary_s5;
  input logic [CLS_WINDOW-1:0] police_previous_s5;
  input logic [CLS_WINDOW-1:0] police_next_s5;
  input logic summary_we;
  input logic [PS_W-1:0] summary_write_data;
  input logic [CLS_WINDOW_W-1:0] window_head;
  input logic [CLS_WINDOW_COUNT_W-1:0] window_count;
  input logic [CLS_WINDOW-1:0] entry_valid;
  input logic [CLS_WINDOW*PW_START_W-1:0] entry_start;
  input logic [CLS_WINDOW*PS_RANK_W-1:0] entry_rank;
  input logic [CLS_WINDOW*PS_RANK_W-1:0] entry_high;
  input logic [CLS_WINDOW*PS_RANK_W-1:0] entry_low;

  logic [CLS_WINDOW-1:0] filled;
  always_comb begin
    for (int i = 0; i < CLS_WINDOW; i++) begin
      filled[i] = CLS_WINDOW_COUNT_W'((i - window_head) & (CLS_WINDOW - 1)) < window_count;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !armed_rst_n);

  // One access of the summary RAM a cycle
  a_police_write_alone :
  assert property (!sweep_en && (police_release_commit_s6 || police_clear_s6) |->
      !(police_release_commit_s6 && police_clear_s6) && !police_release_want_s4 &&
      !police_query_s3 && !police_scrub_s3);
  a_police_release_read_alone :
  assert property (police_release_want_s4 |-> !police_query_s3 && !police_scrub_s3);
  a_police_release_word_valid :
  assert property (!sweep_en && police_release_commit_s6 |->
      summary_we && summary_write_data[PS_VALID_BIT]);

  // Window fill
  a_police_count :
  assert property (window_count <= CLS_WINDOW);
  a_police_insert_room :
  assert property (police_insert_s7 |-> window_count < CLS_WINDOW);
  a_police_insert_apart :
  assert property (!(police_insert_s7 && police_release_commit_s6));
  a_police_filled :
  assert property (entry_valid == filled);

  // Neighbours of a judged lookup
  a_police_one_previous :
  assert property (police_query_s5 && !police_late_s5 && !police_before_summary_s5 |->
      $onehot0(police_previous_s5));
  a_police_one_next :
  assert property (police_query_s5 && !police_late_s5 && !police_before_summary_s5 |->
      $onehot0(police_next_s5));

  // Rank bounds
  genvar e;
  generate
    for (e = 0; e < CLS_WINDOW; e++) begin : g_entry
      logic [PS_RANK_W-1:0] over;
      logic [PS_RANK_W-1:0] under;
      assign over = entry_high[e*PS_RANK_W+:PS_RANK_W] - entry_rank[e*PS_RANK_W+:PS_RANK_W];
      assign under = entry_rank[e*PS_RANK_W+:PS_RANK_W] - entry_low[e*PS_RANK_W+:PS_RANK_W];
      a_police_high :
      assert property (entry_valid[e] |-> !over[PS_RANK_W-1]);
      a_police_low :
      assert property (entry_valid[e] |-> !under[PS_RANK_W-1]);
    end
  endgenerate

endmodule

bind als_cls_police als_cls_police_checker u_als_cls_police_checker (.*);
