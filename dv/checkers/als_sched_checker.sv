// Schedule engine assertions
`include "als_checker_arm.svh"

module als_sched_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        schedule_event_valid,
    input logic        schedule_event_ready,
    input logic [70:0] schedule_event_data,
    input logic        table_done,
    input logic        schedule_bank_active,
    input logic        schedule_switch_pending,
    input logic        init_done,
    input logic        cfg_sc_tt_en,
    input logic        visit_issue_s4,
    input logic [ 3:0] visit_port_s4,
    input logic [ 2:0] cfg_cluster_k,
    input logic        jump_busy,
    input logic        jump_place,
    input logic        switch_decide,
    input logic        switch_request_wait,
    input logic [31:0] switch_cycle_pending,
    input logic [31:0] jump_switch_cluster_cycle
);

  `ALS_ARM(clk, rst_n)

  a_sev_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      schedule_event_valid && !schedule_event_ready |=> schedule_event_valid && $stable(
      schedule_event_data
  ));

  a_sev_port :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) schedule_event_valid |-> schedule_event_data[3:0] < 4'd11);

  a_issue_free :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) visit_issue_s4 |-> !schedule_event_valid || schedule_event_ready);

  // TT dispatch disabled: due heads pass without events
  a_tt_off_silent :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) !cfg_sc_tt_en |-> !visit_issue_s4);

  a_tbl_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) table_done |=> !table_done);

  a_bank_flip :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) $changed(
      schedule_bank_active
  ) |-> $fell(
      schedule_switch_pending
  ));

  // While a jump reaches the lookahead no switch is decided or taken, and
  // a pending one moves to the first boundary after the jump
  a_jump_no_decide :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) jump_busy || jump_place |-> !switch_decide);
  a_jump_request_decided :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      switch_request_wait && !jump_busy && !jump_place && !schedule_switch_pending |-> switch_decide);
  a_jump_no_flip :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) jump_busy |=> $stable(
      schedule_bank_active
  ));
  a_jump_retarget :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      schedule_switch_pending && jump_place |=> schedule_switch_pending &&
      switch_cycle_pending == $past(
      jump_switch_cluster_cycle << cfg_cluster_k
  ));

  a_init_stays :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) init_done |=> init_done);

  c_switch :
  cover property (@(posedge clk) $fell(schedule_switch_pending));

endmodule

bind als_sched als_sched_checker u_als_sched_checker (.*);
