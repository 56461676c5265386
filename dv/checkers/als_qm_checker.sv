// Assertions on the queue manager: queue order against the admissions,
// pops of non-empty queues only, room in the command FIFOs, the pool
// count and the invariants of the lists and the free pool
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
    input logic enqueue_go_high,
    // pool lists and free places
    input logic append_en,
    input logic [10:0] work_append,
    input logic [1:0] work_qtype,
    input logic [11:0] alloc_index,
    input logic refill_valid,
    input logic [5:0] refill_queue,
    input logic [11:0] refill_addr,
    input logic [43:0] list_listed,
    input logic [12:0] unused_next,
    input logic [12:0] freed_count,
    input logic read_pending,
    input logic [2:0] ready_count,
    input logic [11:0] freed_read,
    input logic [11:0] freed_write,
    input logic [1:0] ready_read,
    input logic [1:0] ready_write,
    input logic [4:0] room_pcf,
    input logic [4:0] room_race,
    input logic [4:0] room_other,
    // pool counts and command FIFO words
    input logic [12:0] used_pcf,
    input logic [12:0] used_race,
    input logic [12:0] used_other,
    input logic [12:0] used_total,
    input logic [12:0] admission_add,
    input logic [1:0] admission_qtype_last,
    input logic [8*45-1:0] high_words,
    input logic [8*45-1:0] low_words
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
  // release and nothing has been admitted, released or popped for a while,
  // every queue that holds an entry shows a head. The proof's six quiet
  // cycles hold at its size only; at full size the two command FIFOs of
  // eight commands to up to eleven ports take 176 cycles of appends at one
  // a cycle, and a stalled append takes longer.
  localparam int QUIET_CYCLES = 256;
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
  assert property (still >= QUIET_CYCLES && waiting_high == 0 && waiting_low == 0 |->
                   (queue_has_entry & ~queue_nonempty) == 44'd0);

  // The invariants that make the formal proof inductive. Pool entries held
  // by each list are followed from the appends and refills.
  logic [11:0] list_entries[44][$];
  logic [4095:0] entry_listed;
  int listed_total;
  int append_queue;
  logic [43:0] list_kept;
  logic refill_front;

  always_comb begin
    append_queue = 0;
    for (int p = 0; p < 11; p++) if (work_append[p]) append_queue = p * 4 + int'(work_qtype);
    foreach (list_entries[q]) list_kept[q] = list_entries[q].size() != 0;
    refill_front = list_entries[refill_queue].size() != 0 &&
        list_entries[refill_queue][0] == refill_addr;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (list_entries[q]) list_entries[q].delete();
      entry_listed <= '0;
      listed_total <= 0;
    end else begin
      if (refill_valid && list_entries[refill_queue].size() != 0) begin
        entry_listed[list_entries[refill_queue][0]] <= 1'b0;
        void'(list_entries[refill_queue].pop_front());
      end
      if (append_en) begin
        entry_listed[alloc_index] <= 1'b1;
        list_entries[append_queue].push_back(alloc_index);
      end
      listed_total <= listed_total + int'(append_en) - int'(refill_valid);
    end
  end

  a_append_free :
  assert property (append_en |-> !entry_listed[alloc_index]);
  a_refill_front :
  assert property (refill_valid |-> refill_front);
  a_list_listed :
  assert property (list_listed == list_kept);
  a_free_places :
  assert property (4096 - int'(unused_next) + int'(freed_count) + int'(read_pending) + int'(ready_count) ==
                   4096 - listed_total);
  a_free_pointers :
  assert property (freed_write == freed_read + freed_count[11:0] && ready_write == ready_read + ready_count[1:0] &&
                   int'(ready_count) + int'(read_pending) <= 3 && (!read_pending || unused_next == 13'd4096));
  a_room_free :
  assert property (int'(room_pcf) + int'(used_total) <= 4096 && int'(room_race) + int'(used_total) <= 4096 &&
                   int'(room_other) + int'(used_total) <= 4096);

  // Copies still in the command FIFOs; every queued entry is in its FIFO,
  // its list or its head register
  logic [43:0] occupancy_kept;
  logic command_words_good;
  int pending;
  int queued_pcf;
  int queued_race;
  int queued_other;
  logic [44:0] word;

  always_comb begin
    command_words_good = 1'b1;
    for (int i = 0; i < 8; i++) begin
      word = high_words[i*45+:45];
      if (i < high_fill) command_words_good &= !word[33] && word[44:34] != 11'd0;
      word = low_words[i*45+:45];
      if (i < low_fill) command_words_good &= word[33] && word[44:34] != 11'd0;
    end
    queued_pcf = 0;
    queued_race = 0;
    queued_other = 0;
    foreach (expected[q]) begin
      pending = 0;
      for (int i = 0; i < 8; i++) begin
        word = (q % 4 < 2) ? high_words[i*45+:45] : low_words[i*45+:45];
        if (i < ((q % 4 < 2) ? high_fill : low_fill) && word[33:32] == 2'(q % 4) && word[34+q/4]) pending++;
      end
      occupancy_kept[q] = expected[q].size() == int'(queue_nonempty[q]) + list_entries[q].size() + pending;
      case (q % 4)
        0: queued_pcf += expected[q].size();
        1: queued_race += expected[q].size();
        default: queued_other += expected[q].size();
      endcase
    end
  end

  a_command_words :
  assert property (command_words_good);
  a_occupancy :
  assert property (occupancy_kept == '1);
  a_class_counts :
  assert property (int'(used_pcf) + (admission_qtype_last == 2'd0 ? int'(admission_add) : 0) == queued_pcf &&
                   int'(used_race) + (admission_qtype_last == 2'd1 ? int'(admission_add) : 0) == queued_race &&
                   int'(used_total) == int'(used_pcf) + int'(used_race) + int'(used_other) &&
                   int'(used_total) + int'(admission_add) == queued_pcf + queued_race + queued_other);
  a_release_count :
  assert property (int'(high_fill) == int'(high_go_count) + waiting_high &&
                   int'(low_fill) == int'(low_go_count) + waiting_low);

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
    .enqueue_go_high(enqueue_go_high),
    .append_en(append_en),
    .work_append(work_append),
    .work_qtype(work_qtype),
    .alloc_index(alloc_index),
    .refill_valid(refill_valid),
    .refill_queue(refill_queue),
    .refill_addr(refill_addr),
    .list_listed(list_listed),
    .unused_next(u_free.unused_next),
    .freed_count(u_free.freed_count),
    .read_pending(u_free.read_pending),
    .ready_count(u_free.ready_count),
    .freed_read(u_free.read_pointer),
    .freed_write(u_free.write_pointer),
    .ready_read(u_free.u_ready.read_pointer),
    .ready_write(u_free.u_ready.write_pointer),
    .room_pcf(room_pcf),
    .room_race(room_race),
    .room_other(room_other),
    .used_pcf(used_pcf),
    .used_race(used_race),
    .used_other(used_other),
    .used_total(used_total),
    .admission_add(admission_add),
    .admission_qtype_last(admission_qtype_last),
    .high_words({
      u_command_high.storage[7], u_command_high.storage[6], u_command_high.storage[5], u_command_high.storage[4],
      u_command_high.storage[3], u_command_high.storage[2], u_command_high.storage[1], u_command_high.storage[0]
    }),
    .low_words({
      u_command_low.storage[7], u_command_low.storage[6], u_command_low.storage[5], u_command_low.storage[4],
      u_command_low.storage[3], u_command_low.storage[2], u_command_low.storage[1], u_command_low.storage[0]
    })
);
