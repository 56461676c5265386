// Assertions on the queue manager: queue order against the admissions,
// pops of non-empty queues only, room in the command FIFOs and the pool
// count
`include "als_checker_arm.svh"

module als_qm_checker (
    input logic clk,
    input logic rst_n,
    input logic admission_valid,
    input logic [44:0] admission_data,
    input logic [10:0] admission_grant,
    input logic [43:0] queue_nonempty,
    input logic [44*32-1:0] queue_head,
    input logic queue_pop_valid,
    input logic [5:0] queue_pop_index,
    input logic [12:0] status_pool_free,
    input logic admission_high,
    input logic [3:0] high_fill,
    input logic [3:0] low_fill,
    // command being enqueued
    input logic work_high,
    input logic work_low,
    input logic [3:0] high_go_count,
    input logic [3:0] low_go_count,
    input logic [1:0] high_head_qtype,
    input logic [1:0] low_head_qtype,
    input logic enqueue_go_valid,
    input logic enqueue_go_high
);

  `ALS_ARM(clk, rst_n)

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !armed_rst_n); a_pop_nonempty :
  assert property (queue_pop_valid |-> queue_nonempty[queue_pop_index]);
  a_pool_bound :
  assert property (status_pool_free <= 13'd4096);
  a_grant_wanted :
  assert property ((admission_grant & ~admission_data[44:34]) == 11'd0);

  // Every admission of a taken commit finds a free place in its command
  // FIFO, which a full FIFO would silently drop
  a_cmd_room :
  assert property (admission_valid |-> (admission_high ? high_fill : low_fill) < 4'd8);

  // The registered FIFO choice follows the go counts, PCF and race before
  // RC and BE, and each FIFO's head holds only its own queue types
  a_work_choice :
  assert property (work_high == (high_go_count != 4'd0) &&
                   work_low == (high_go_count == 4'd0 && low_go_count != 4'd0));
  a_work_high_type :
  assert property (work_high |-> !high_head_qtype[1]);
  a_work_low_type :
  assert property (work_low |-> low_head_qtype[1]);

  logic [31:0] expected[44][$];
  int queued;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (expected[q]) expected[q].delete();
      queued = 0;
    end else begin
      if (queue_pop_valid) begin
        a_queue_order :
        assert (expected[queue_pop_index].size() != 0 &&
                expected[queue_pop_index][0] == queue_head[queue_pop_index*32+:32])
        else $error("queue %0d: popped %h out of order", queue_pop_index, queue_head[queue_pop_index*32+:32]);
        if (expected[queue_pop_index].size() != 0) void'(expected[queue_pop_index].pop_front());
        queued--;
      end
      if (admission_valid) begin
        for (int p = 0; p < 11; p++) begin
          if (admission_grant[p]) begin
            expected[p*4+admission_data[33:32]].push_back(admission_data[31:0]);
            queued++;
          end
        end
      end
    end
  end

  a_pool_count :
  assert property (status_pool_free == 13'(4096 - queued));

  // Queue order as in the formal proof: a head shows only while an entry is
  // queued, and a pop takes the oldest one
  logic [43:0] queue_has_entry;
  logic pop_oldest;
  always_comb begin
    foreach (expected[q]) queue_has_entry[q] = expected[q].size() != 0;
    pop_oldest = !queue_pop_valid || (expected[queue_pop_index].size() != 0 &&
        expected[queue_pop_index][0] == queue_head[queue_pop_index*32+:32]);
  end

  a_head_queued :
  assert property ((queue_nonempty & ~queue_has_entry) == 44'd0);
  a_pop_oldest :
  assert property (pop_oldest);

  // No entry is lost, as in the formal proof: once every command has its
  // release and nothing has been admitted, released or popped for six
  // cycles, every queue that holds an entry shows a head
  int waiting_high;
  int waiting_low;
  int still;
  wire command_pushed = admission_valid && admission_grant != 11'd0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_high <= 0;
      waiting_low <= 0;
      still <= 0;
    end else begin
      waiting_high <= waiting_high + int'(command_pushed && admission_high) -
          int'(enqueue_go_valid && enqueue_go_high);
      waiting_low <= waiting_low + int'(command_pushed && !admission_high) -
          int'(enqueue_go_valid && !enqueue_go_high);
      still <= (admission_valid || enqueue_go_valid || queue_pop_valid) ? 0 : still + 1;
    end
  end

  a_no_lost_entry :
  assert property (still >= 6 && waiting_high == 0 && waiting_low == 0 |->
                   (queue_has_entry & ~queue_nonempty) == 44'd0);

endmodule

bind als_qm als_qm_checker u_qm_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .admission_valid     (admission_valid),
    .admission_data      (admission_data),
    .admission_grant     (admission_grant),
    .queue_nonempty(queue_nonempty),
    .queue_head        (queue_head),
    .queue_pop_valid   (queue_pop_valid),
    .queue_pop_index   (queue_pop_index),
    .status_pool_free (status_pool_free),
    .admission_high(admission_high),
    .high_fill     (high_fill),
    .low_fill      (low_fill),
    .work_high     (work_high),
    .work_low      (work_low),
    .high_go_count (high_go_count),
    .low_go_count  (low_go_count),
    .high_head_qtype(high_head[QE_W+:QTYPE_W]),
    .low_head_qtype(low_head[QE_W+:QTYPE_W]),
    .enqueue_go_valid(enqueue_go_valid),
    .enqueue_go_high(enqueue_go_high)
);
