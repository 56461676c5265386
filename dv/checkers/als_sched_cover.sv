// Cover points of the schedule engine's bank switch
`include "als_checker_arm.svh"

module als_sched_cover (
    clk,
    rst_n,
    schedule_bank_active,
    schedule_event_valid,
    schedule_event_ready,
    event_done_valid
);

  input logic clk;
  input logic rst_n;
  input logic schedule_bank_active;
  input logic schedule_event_valid;
  input logic schedule_event_ready;
  input logic event_done_valid;

  `ALS_ARM(clk, rst_n)

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !armed_rst_n);

  // Events handed on and not yet done, over all ports. Every issued event
  // ends with one event_done_valid for its port.
  logic [15:0] outstanding;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= 16'd0;
    end else if ((schedule_event_valid && schedule_event_ready) && !event_done_valid) begin
      outstanding <= outstanding + 16'd1;
    end else if (!(schedule_event_valid && schedule_event_ready) && event_done_valid && outstanding != 16'd0) begin
      outstanding <= outstanding - 16'd1;
    end
  end

  logic bank_before;
  always @(posedge clk) bank_before <= schedule_bank_active;
  wire bank_switched = schedule_bank_active != bank_before;

  cover_corner_bank_switch_with_pending_dispatch : cover property (bank_switched && outstanding != 16'd0);

endmodule

bind als_sched als_sched_cover u_als_sched_cover (.*);
