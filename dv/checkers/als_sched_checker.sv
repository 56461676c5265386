// Schedule engine assertions
`include "als_checker_arm.svh"

module als_sched_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        sev_valid,
    input logic        sev_ready,
    input logic [70:0] sev_data,
    input logic        table_done,
    input logic        sc_bank_active,
    input logic        sc_switch_pending,
    input logic        init_done,
    input logic        cfg_sc_tt_en,
    input logic        visit_issue_s4,
    input logic [ 3:0] visit_port_s4
);

  `ALS_ARM(clk, rst_n)

  a_sev_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      sev_valid && !sev_ready |=> sev_valid && $stable(
      sev_data
  ));

  a_sev_port :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) sev_valid |-> sev_data[3:0] < 4'd11);

  a_issue_free :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) visit_issue_s4 |-> !sev_valid || sev_ready);

  // TT dispatch disabled: due heads pass without events
  a_tt_off_silent :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) !cfg_sc_tt_en |-> !visit_issue_s4);

  a_tbl_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) table_done |=> !table_done);

  a_bank_flip :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) $changed(
      sc_bank_active
  ) |-> $fell(
      sc_switch_pending
  ));

  a_init_stays :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) init_done |=> init_done);

  c_switch :
  cover property (@(posedge clk) $fell(sc_switch_pending));

endmodule

bind als_sched als_sched_checker u_als_sched_checker (.*);
