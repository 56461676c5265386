// Queue manager: 44 FIFO queues (PCF, race, RC and BE per port) as a head
// register per queue in flops and linked lists in a 4,096-entry pool. The
// commit stage asks for admission and gets the admitted ports in the same
// cycle; the entries wait in a command FIFO until the frame's reference
// count has been written, then go into empty queues' head registers at
// once and onto the other lists one per cycle.
module als_qm (
    clk,
    rst_n,
    admission_valid,
    admission_data,
    admission_qtype_onehot,
    admission_cells,
    admission_cells_pair,
    admission_grant,
    admission_room,
    enqueue_go_valid,
    enqueue_go_high,
    queue_nonempty,
    queue_head,
    queue_pop_valid,
    queue_pop_index,
    cfg_pool_rsv_pcf,
    cfg_pool_rsv_race,
    cfg_qlim_cells,
    status_pool_free,
    race_empty,
    init_done
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_fwd_tables.vh"

  // Pool of 2^POOL_W entries; smaller pools are for the formal proofs
  parameter POOL_W = QPOOL_W;
  localparam POOL_ENTRIES = 1 << POOL_W;

  input wire clk;
  input wire rst_n;
  input wire admission_valid;
  input wire [ADMISSION_W-1:0] admission_data;
  input wire [QTYPES-1:0] admission_qtype_onehot;
  input wire [FRAME_CELLS_W-1:0] admission_cells;
  input wire [FRAME_CELLS_W:0] admission_cells_pair;
  output reg [PORT_MASK_W-1:0] admission_grant;
  output wire [QM_COMMAND_COUNT_W-1:0] admission_room;
  input wire enqueue_go_valid;
  input wire enqueue_go_high;
  output wire [QUEUES-1:0] queue_nonempty;
  output wire [QUEUES*QE_W-1:0] queue_head;
  input wire queue_pop_valid;
  input wire [QUEUE_W-1:0] queue_pop_index;
  input wire [POOL_W-1:0] cfg_pool_rsv_pcf;
  input wire [POOL_W-1:0] cfg_pool_rsv_race;
  input wire [QUEUES*CELL_COUNT_W-1:0] cfg_qlim_cells;
  output wire [POOL_W:0] status_pool_free;
  output reg [PORT_MASK_W-1:0] race_empty;
  output reg init_done;

  localparam COMMAND_W = QE_W + QTYPE_W + PORT_MASK_W;
  localparam ROOM_W = 5;
  localparam ROOM_MAX = (1 << ROOM_W) - 1;
  localparam COUNT_W = POOL_W + 1;

  function [FRAME_CELLS_W-1:0] cells_of;
    input [LEN_W-1:0] length;
    begin
      cells_of = length[6+:FRAME_CELLS_W] + {{(FRAME_CELLS_W - 1) {1'b0}}, |length[5:0]};
    end
  endfunction

  `include "als_popcount.vh"

  // Room of one class, clamped to 0..31
  function [ROOM_W-1:0] clamp_room;
    input [COUNT_W+1:0] room;
    begin
      if (room[COUNT_W+1]) begin
        clamp_room = {ROOM_W{1'b0}};
      end else if (room > ROOM_MAX) begin
        clamp_room = ROOM_MAX[ROOM_W-1:0];
      end else begin
        clamp_room = room[ROOM_W-1:0];
      end
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done <= 1'b0;
    end else begin
      init_done <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------
  // Queue state
  // ---------------------------------------------------------------------
  reg [QUEUES-1:0] head_valid;
  reg [QE_W-1:0] head_entry[0:QUEUES-1];
  reg [QUEUES-1:0] list_listed;
  reg [POOL_W-1:0] list_head[0:QUEUES-1];
  reg [POOL_W-1:0] list_tail[0:QUEUES-1];
  reg [CELL_COUNT_W-1:0] held_cells[0:QUEUES-1];

  reg [COUNT_W-1:0] used_pcf;
  reg [COUNT_W-1:0] used_race;
  reg [COUNT_W-1:0] used_other;
  reg [COUNT_W-1:0] used_total;

  genvar gq;
  generate
    for (gq = 0; gq < QUEUES; gq = gq + 1) begin : g_head
      assign queue_head[gq*QE_W+:QE_W] = head_entry[gq];
    end
  endgenerate

  assign queue_nonempty = head_valid;

  // ---------------------------------------------------------------------
  // Admission
  // ---------------------------------------------------------------------
  wire [QE_W-1:0] admission_entry = admission_data[ADMISSION_ENTRY_LSB+:QE_W];
  wire [QTYPE_W-1:0] admission_qtype = admission_data[ADMISSION_QTYPE_LSB+:QTYPE_W];
  wire [PORT_MASK_W-1:0] admission_mask = admission_data[ADMISSION_MASK_LSB+:PORT_MASK_W];

  // The reserves are registered on entry, because they meet the pool counts
  // in the room arithmetic
  reg [POOL_W-1:0] reserve_pcf;
  reg [POOL_W-1:0] reserve_race;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserve_pcf  <= {POOL_W{1'b0}};
      reserve_race <= {POOL_W{1'b0}};
    end else begin
      reserve_pcf  <= cfg_pool_rsv_pcf;
      reserve_race <= cfg_pool_rsv_race;
    end
  end

  wire [COUNT_W-1:0] shortfall_pcf = ({1'b0, reserve_pcf} > used_pcf) ? {1'b0, reserve_pcf} - used_pcf :
      {COUNT_W{1'b0}};
  wire [COUNT_W-1:0] shortfall_race = ({1'b0, reserve_race} > used_race) ? {1'b0, reserve_race} - used_race :
      {COUNT_W{1'b0}};
  wire [COUNT_W+1:0] pool_free = {2'b00, status_pool_free};
  // The pool room is registered from the counts at the start of a cycle
  // and used in the next, less the copies admitted in between; pops of
  // that cycle count one cycle late. The counts take in the copies of an
  // admission one cycle after it, and the free count takes them off until
  // then. This keeps the reserve arithmetic out of the admission cycle and
  // never admits more than the exact room.
  reg [ROOM_W-1:0] room_pcf;
  reg [ROOM_W-1:0] room_race;
  reg [ROOM_W-1:0] room_other;
  reg [PORT_MASK_W-1:0] admission_grant_last;
  wire [3:0] admission_count_last = popcount11(admission_grant_last);
  reg [QTYPE_W-1:0] admission_qtype_last;

  // At most 11 copies a cycle, and never more than the pool holds
  wire [COUNT_W+3:0] admission_count_wide = {{COUNT_W{1'b0}}, admission_count_last};
  wire [COUNT_W-1:0] admission_add = admission_count_wide[COUNT_W-1:0];
  wire unused_count_high = &{1'b0, admission_count_wide[COUNT_W+3:COUNT_W]};

  assign status_pool_free = POOL_ENTRIES[COUNT_W-1:0] - used_total - admission_add;

  // Each class's room is found before the class is picked, so the queue
  // type of the request only selects at the end
  function [ROOM_W-1:0] room_left;
    input [ROOM_W-1:0] room;
    input [3:0] taken;
    begin
      room_left = (room > {1'b0, taken}) ? room - {1'b0, taken} : {ROOM_W{1'b0}};
    end
  endfunction

  wire [ROOM_W-1:0] room_pcf_left = room_left(room_pcf, admission_count_last);
  wire [ROOM_W-1:0] room_race_left = room_left(room_race, admission_count_last);
  wire [ROOM_W-1:0] room_other_left = room_left(room_other, admission_count_last);
  wire [ROOM_W-1:0] admission_pool_room = (room_pcf_left & {ROOM_W{admission_qtype_onehot[QTYPE_PCF]}}) |
      (room_race_left & {ROOM_W{admission_qtype_onehot[QTYPE_RACE]}}) |
      (room_other_left & {ROOM_W{admission_qtype_onehot[QTYPE_RC] | admission_qtype_onehot[QTYPE_BE]}});

  // The cells admitted in one cycle are added to their queues in the next,
  // so no add follows the grant. Each queue keeps its room (limit less
  // cells) in registers as well, and the check adds the cells still being
  // added to the frame's, so it stays exact. Two frames need at most 62
  // cells, so the room is kept as its low six bits and two flags, negative
  // (after a limit was lowered) and 64 or more.
  reg [QUEUES-1:0] held_added;
  reg [FRAME_CELLS_W-1:0] held_added_cells;
  reg [QUEUES-1:0] room_negative;
  reg [QUEUES-1:0] room_large;
  reg [FRAME_CELLS_W:0] room_low[0:QUEUES-1];

  reg [PORT_MASK_W-1:0] admission_fits;
  reg [PORT_MASK_W-1:0] admission_candidates;
  reg [QUEUE_W-1:0] admission_queue;
  reg admission_queue_fits;
  integer p;
  integer q;
  integer t;

  // The frame's cells, alone and with those of the last cycle's frame, come
  // registered from the commit stage
  wire [FRAME_CELLS_W:0] admission_need_alone = {1'b0, admission_cells};
  wire [FRAME_CELLS_W:0] admission_need_with = admission_cells_pair;

  // Copies that fit their queue take the pool room in port order: each
  // counts the candidates below it in a tree of its own rather than a
  // chain through all ports. Each of the port's four queues is checked,
  // and the one-hot queue type, which the commit stage registers for this,
  // picks the result.
  always @(*) begin
    for (p = 0; p < PORT_MASK_W; p = p + 1) begin
      admission_fits[p] = 1'b0;
      for (t = 0; t < QTYPES; t = t + 1) begin
        admission_queue = {p[PORT_W-1:0], t[QTYPE_W-1:0]};
        admission_queue_fits = !room_negative[admission_queue] & (room_large[admission_queue] |
            (held_added[admission_queue] ? (admission_need_with <= room_low[admission_queue]) :
            (admission_need_alone <= room_low[admission_queue])));
        admission_fits[p] = admission_fits[p] | (admission_queue_fits & admission_qtype_onehot[t]);
      end
    end
    admission_candidates = admission_mask & admission_fits & {PORT_MASK_W{admission_valid}};
    for (p = 0; p < PORT_MASK_W; p = p + 1) begin
      admission_grant[p] = admission_candidates[p] &
          ({1'b0, popcount11(admission_candidates & ~({PORT_MASK_W{1'b1}} << p))} <
           admission_pool_room);
    end
  end

  // Some copy is granted exactly when some copy fits and the pool has room
  // for one, because the lowest candidate counts none below it. This keeps
  // the command pointers off the grant tree.
  wire admission_push = admission_valid & (admission_candidates != {PORT_MASK_W{1'b0}}) & (admission_pool_room != {ROOM_W{1'b0}});
  wire admission_high = admission_qtype_onehot[QTYPE_PCF] | admission_qtype_onehot[QTYPE_RACE];

  // pop
  wire [QTYPE_W-1:0] pop_queue_type = queue_pop_index[QTYPE_W-1:0];

  // ---------------------------------------------------------------------
  // Pool accounting
  // ---------------------------------------------------------------------
  wire admission_high_last = (admission_qtype_last == QTYPE_PCF) | (admission_qtype_last == QTYPE_RACE);

  // The pop is late in the cycle, so it only picks between the count with
  // the admitted copies and that count less one
  wire [COUNT_W-1:0] count_one = {{(COUNT_W - 1) {1'b0}}, 1'b1};
  wire [COUNT_W-1:0] used_total_kept = used_total + admission_add;
  wire [COUNT_W-1:0] used_pcf_kept = used_pcf + ((admission_qtype_last == QTYPE_PCF) ? admission_add : {COUNT_W{1'b0}});
  wire [COUNT_W-1:0] used_race_kept = used_race + ((admission_qtype_last == QTYPE_RACE) ? admission_add : {COUNT_W{1'b0}});
  wire [COUNT_W-1:0] used_other_kept = used_other + (admission_high_last ? {COUNT_W{1'b0}} : admission_add);
  wire pop_pcf = queue_pop_valid & (pop_queue_type == QTYPE_PCF);
  wire pop_race = queue_pop_valid & (pop_queue_type == QTYPE_RACE);
  wire pop_other = queue_pop_valid & ((pop_queue_type == QTYPE_RC) | (pop_queue_type == QTYPE_BE));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_pcf             <= {COUNT_W{1'b0}};
      used_race            <= {COUNT_W{1'b0}};
      used_other           <= {COUNT_W{1'b0}};
      used_total           <= {COUNT_W{1'b0}};
      room_pcf             <= {ROOM_W{1'b0}};
      room_race            <= {ROOM_W{1'b0}};
      room_other           <= {ROOM_W{1'b0}};
      admission_grant_last <= {PORT_MASK_W{1'b0}};
      admission_qtype_last <= QTYPE_PCF;
    end else begin
      room_pcf <= clamp_room(pool_free - {2'b00, shortfall_race});
      room_race <= clamp_room(pool_free - {2'b00, shortfall_pcf});
      room_other <= clamp_room(pool_free - {2'b00, shortfall_pcf} - {2'b00, shortfall_race});
      admission_grant_last <= admission_grant;
      admission_qtype_last <= admission_qtype;
      used_total <= queue_pop_valid ? used_total_kept - count_one : used_total_kept;
      used_pcf <= pop_pcf ? used_pcf_kept - count_one : used_pcf_kept;
      used_race <= pop_race ? used_race_kept - count_one : used_race_kept;
      used_other <= pop_other ? used_other_kept - count_one : used_other_kept;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_added_cells <= {FRAME_CELLS_W{1'b0}};
    end else begin
      held_added_cells <= admission_cells;
    end
  end

  wire [CELL_COUNT_W-1:0] added_cells_wide = {
    {(CELL_COUNT_W - FRAME_CELLS_W) {1'b0}}, held_added_cells
  };
  genvar gh;
  generate
    for (gh = 0; gh < QUEUES; gh = gh + 1) begin : g_held
      localparam [QUEUE_W-1:0] QUEUE_INDEX = gh;
      wire held_add_now = admission_grant[QUEUE_INDEX[QUEUE_W-1:QTYPE_W]] & admission_qtype_onehot[QUEUE_INDEX[QTYPE_W-1:0]];
      wire held_pop = queue_pop_valid & (queue_pop_index == QUEUE_INDEX);

      // Cells of the head entry, found per queue so that a pop needs no
      // select of the popped queue's length
      wire [FRAME_CELLS_W-1:0] head_cells = cells_of(head_entry[gh][QE_LEN_LSB+:LEN_W]);
      wire [CELL_COUNT_W-1:0] pop_cells_wide = {
        {(CELL_COUNT_W - FRAME_CELLS_W) {1'b0}}, head_cells
      };
      // The pop comes late from the egress arbiter, which reads
      // queue_nonempty in the same cycle. The count and room are worked out
      // both with and without this queue's pop, and the pop only selects.
      wire [CELL_COUNT_W-1:0] limit_cells = cfg_qlim_cells[gh*CELL_COUNT_W+:CELL_COUNT_W];
      wire [CELL_COUNT_W-1:0] held_kept = held_cells[gh] +
          (held_added[gh] ? added_cells_wide : {CELL_COUNT_W{1'b0}});
      wire [CELL_COUNT_W-1:0] held_popped = held_kept - pop_cells_wide;
      wire [CELL_COUNT_W+1:0] room_kept = {2'b00, limit_cells} - {2'b00, held_kept};
      wire [CELL_COUNT_W+1:0] room_popped = {2'b00, limit_cells} - {2'b00, held_popped};
      wire [CELL_COUNT_W-1:0] held_next = held_pop ? held_popped : held_kept;
      wire [CELL_COUNT_W+1:0] room_next = held_pop ? room_popped : room_kept;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          held_added[gh] <= 1'b0;
          held_cells[gh] <= {CELL_COUNT_W{1'b0}};
          room_negative[gh] <= 1'b0;
          room_large[gh] <= 1'b0;
          room_low[gh] <= {(FRAME_CELLS_W + 1) {1'b0}};
        end else begin
          held_added[gh] <= held_add_now;
          held_cells[gh] <= held_next;
          room_negative[gh] <= room_next[CELL_COUNT_W+1];
          room_large[gh] <= |room_next[CELL_COUNT_W:FRAME_CELLS_W+1];
          room_low[gh] <= room_next[FRAME_CELLS_W:0];
        end
      end
    end
  endgenerate

  // Race queues that hold no admitted entry, counting the admissions of the
  // last cycle, which are not in the cell counts yet
  reg [QUEUE_W-1:0] race_queue;

  always @(*) begin
    for (p = 0; p < PORT_MASK_W; p = p + 1) begin
      race_queue = {p[PORT_W-1:0], QTYPE_RACE};
      race_empty[p] = (held_cells[race_queue] == {CELL_COUNT_W{1'b0}}) & !held_added[race_queue];
    end
  end

  // ---------------------------------------------------------------------
  // Command FIFOs: PCF and race ahead of RC and BE
  // ---------------------------------------------------------------------
  wire [COMMAND_W-1:0] high_head;
  wire [COMMAND_W-1:0] low_head;
  wire [QM_COMMAND_COUNT_W-1:0] high_fill;
  wire [QM_COMMAND_COUNT_W-1:0] low_fill;
  reg [QM_COMMAND_COUNT_W-1:0] high_go_count;
  reg [QM_COMMAND_COUNT_W-1:0] low_go_count;
  reg work_high;
  reg work_low;

  wire [QM_COMMAND_COUNT_W-1:0] high_free = QM_COMMAND_DEPTH[QM_COMMAND_COUNT_W-1:0] - high_fill;
  wire [QM_COMMAND_COUNT_W-1:0] low_free = QM_COMMAND_DEPTH[QM_COMMAND_COUNT_W-1:0] - low_fill;
  assign admission_room = (high_free < low_free) ? high_free : low_free;

  wire work_any = work_high | work_low;
  wire [COMMAND_W-1:0] work_command = work_high ? high_head : low_head;
  wire [QE_W-1:0] work_entry = work_command[QE_W-1:0];

  // PCF and race are queue types 0 and 1, RC and BE 2 and 3, so the FIFO
  // being served gives the high bit of the queue type without a select
  wire [QTYPE_W-1:0] work_qtype = {work_low, work_command[QE_W]};
  wire [PORT_MASK_W-1:0] work_mask = work_any ? work_command[QE_W+QTYPE_W+:PORT_MASK_W] :
      {PORT_MASK_W{1'b0}};

  // ---------------------------------------------------------------------
  // Enqueue: empty queues through their head register, others appended
  // ---------------------------------------------------------------------
  reg refill_valid;
  reg [QUEUE_W-1:0] refill_queue;
  reg [POOL_W-1:0] refill_addr;
  reg refill_use_fixed;
  reg [POOL_W-1:0] refill_fixed_link;
  wire alloc_valid;
  wire [POOL_W-1:0] alloc_index;

  reg [PORT_MASK_W-1:0] work_empty;
  reg [PORT_MASK_W-1:0] work_busy;
  reg [PORT_MASK_W-1:0] work_direct;
  reg [PORT_MASK_W-1:0] work_append_candidate;
  reg [PORT_MASK_W-1:0] work_append;
  reg [PORT_MASK_W-1:0] work_listed;
  reg [PORT_MASK_W-1:0] work_lower;
  reg [POOL_W-1:0] work_tail[0:PORT_MASK_W-1];
  reg [POOL_W-1:0] append_tail;
  reg [QUEUE_W-1:0] work_queue;

  // The queue state is looked up per port and the appended port is kept
  // one-hot, so the pick does not go through a 44-way select on its way to
  // the link RAM.
  always @(*) begin
    for (p = 0; p < PORT_MASK_W; p = p + 1) begin
      work_queue = {p[PORT_W-1:0], work_qtype};
      work_busy[p] = refill_valid & (refill_queue == work_queue);
      work_listed[p] = list_listed[work_queue];
      work_empty[p] = !head_valid[work_queue] & !work_listed[p] & !work_busy[p];
      work_tail[p] = list_tail[work_queue];
    end
    work_direct = work_mask & work_empty;
    work_append_candidate = work_mask & ~work_empty & ~work_busy & {PORT_MASK_W{alloc_valid}};
    work_lower[0] = 1'b0;
    for (p = 1; p < PORT_MASK_W; p = p + 1) begin
      work_lower[p] = work_lower[p-1] | work_append_candidate[p-1];
    end
    work_append = work_append_candidate & ~work_lower;
    append_tail = {POOL_W{1'b0}};
    for (p = 0; p < PORT_MASK_W; p = p + 1) begin
      append_tail = append_tail | (work_tail[p] & {POOL_W{work_append[p]}});
    end
  end

  wire append_en = work_append != {PORT_MASK_W{1'b0}};
  wire [PORT_MASK_W-1:0] work_left = work_mask & ~work_direct & ~work_append;

  // A command is done when at most one of its queues is not written
  // directly and that one is appended now. This is found without the
  // append pick, which keeps the pick's chain off the FIFO counts.
  wire [PORT_MASK_W-1:0] work_indirect = work_mask & ~work_empty;
  wire work_one_indirect = (work_indirect & (work_indirect - 1'b1)) == {PORT_MASK_W{1'b0}};
  wire work_done = work_any & ((work_indirect == {PORT_MASK_W{1'b0}}) |
      (work_one_indirect & ((work_indirect & work_append_candidate) != {PORT_MASK_W{1'b0}})));
  wire append_link = (work_append & work_listed) != {PORT_MASK_W{1'b0}};

  // ---------------------------------------------------------------------
  // Refill of an empty head register from its list
  // ---------------------------------------------------------------------
  reg [QUEUES-1:0] refill_need;
  reg refill_start;
  reg [QUEUE_W-1:0] refill_start_queue;
  reg [POOL_W-1:0] refill_start_head;
  reg [POOL_W-1:0] refill_start_tail;
  reg [PORT_MASK_W-1:0] refill_start_port;

  always @(*) begin
    refill_start = 1'b0;
    refill_start_queue = {QUEUE_W{1'b0}};
    refill_start_head = {POOL_W{1'b0}};
    refill_start_tail = {POOL_W{1'b0}};
    for (q = QUEUES - 1; q >= 0; q = q - 1) begin
      refill_need[q] = !head_valid[q] && list_listed[q] &&
          !(refill_valid && refill_queue == q[QUEUE_W-1:0]);
      if (refill_need[q]) begin
        refill_start = 1'b1;
        refill_start_queue = q[QUEUE_W-1:0];
        refill_start_head = list_head[q];
        refill_start_tail = list_tail[q];
      end
    end
    refill_start_port = {{(PORT_MASK_W - 1) {1'b0}}, 1'b1} << refill_start_queue[QUEUE_W-1:QTYPE_W];
  end

  // An append to the list being refilled, which holds one entry; the link
  // read for the refill is then stale. The list's entry count is checked
  // ahead of the append pick, which only has to hit the refilled queue.
  wire refill_one_entry = refill_start_head == refill_start_tail;
  wire append_to_refill = ((work_append & refill_start_port) != {PORT_MASK_W{1'b0}}) &
      (work_qtype == refill_start_queue[QTYPE_W-1:0]);

  wire [QE_W-1:0] pool_entry_rd;
  wire [POOL_W-1:0] pool_link_rd;

  als_ram_1r1w #(
      .DEPTH (POOL_ENTRIES),
      .WIDTH (QE_W),
      .ADDR_W(POOL_W)
  ) u_entry_ram (
      .clk    (clk),
      .rd_en  (refill_start),
      .rd_addr(refill_start_head),
      .rd_data(pool_entry_rd),
      .wr_en  (append_en),
      .wr_addr(alloc_index),
      .wr_data(work_entry)
  );

  als_ram_1r1w #(
      .DEPTH (POOL_ENTRIES),
      .WIDTH (POOL_W),
      .ADDR_W(POOL_W)
  ) u_link_ram (
      .clk    (clk),
      .rd_en  (refill_start),
      .rd_addr(refill_start_head),
      .rd_data(pool_link_rd),
      .wr_en  (append_link),
      .wr_addr(append_tail),
      .wr_data(alloc_index)
  );

  als_qm_free #(
      .POOL_W(POOL_W)
  ) u_free (
      .clk        (clk),
      .rst_n      (rst_n),
      .free_valid (refill_valid),
      .free_index (refill_addr),
      .alloc_take (append_en),
      .alloc_valid(alloc_valid),
      .alloc_index(alloc_index)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refill_valid <= 1'b0;
      refill_queue <= {QUEUE_W{1'b0}};
      refill_addr <= {POOL_W{1'b0}};
      refill_use_fixed <= 1'b0;
      refill_fixed_link <= {POOL_W{1'b0}};
    end else begin
      refill_valid <= refill_start;
      refill_queue <= refill_start_queue;
      refill_addr <= refill_start_head;
      refill_use_fixed <= refill_start & append_to_refill & refill_one_entry;
      refill_fixed_link <= alloc_index;
    end
  end

  // A one-entry list can be appended to in the cycle its entry is read for
  // the head register; the RAM then returns the old link, so take the new one.
  wire [POOL_W-1:0] refill_link = refill_use_fixed ? refill_fixed_link : pool_link_rd;

  // ---------------------------------------------------------------------
  // Queue registers
  // ---------------------------------------------------------------------
  genvar gr;
  generate
    for (gr = 0; gr < QUEUES; gr = gr + 1) begin : g_queue
      localparam [QUEUE_W-1:0] QUEUE_INDEX = gr;
      wire queue_pop = queue_pop_valid & (queue_pop_index == QUEUE_INDEX);
      wire queue_direct = work_direct[QUEUE_INDEX[QUEUE_W-1:QTYPE_W]] & (work_qtype == QUEUE_INDEX[QTYPE_W-1:0]);
      wire queue_refill = refill_valid & (refill_queue == QUEUE_INDEX);
      wire queue_append = work_append[QUEUE_INDEX[QUEUE_W-1:QTYPE_W]] & (work_qtype == QUEUE_INDEX[QTYPE_W-1:0]);

      // The list keeps entries after a refill unless the refill took its
      // tail. An append in the refill's first cycle has moved the tail
      // already, and none comes in its second.
      wire refill_took_tail = refill_addr == list_tail[gr];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          head_valid[gr]  <= 1'b0;
          list_listed[gr] <= 1'b0;
          list_head[gr]   <= {POOL_W{1'b0}};
          list_tail[gr]   <= {POOL_W{1'b0}};
        end else begin
          if (queue_pop) begin
            head_valid[gr] <= 1'b0;
          end
          if (queue_direct | queue_refill) begin
            head_valid[gr] <= 1'b1;
          end
          if (queue_refill) begin
            list_head[gr]   <= refill_link;
            list_listed[gr] <= !refill_took_tail;
          end
          if (queue_append) begin
            if (!list_listed[gr]) begin
              list_head[gr] <= alloc_index;
            end
            list_tail[gr]   <= alloc_index;
            list_listed[gr] <= 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (queue_direct) begin
          head_entry[gr] <= work_entry;
        end
        if (queue_refill) begin
          head_entry[gr] <= pool_entry_rd;
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------
  // Command FIFOs
  // ---------------------------------------------------------------------
  // A request is written whether or not a copy is admitted, so the write
  // enable waits for no grant; only a push keeps it. A full FIFO is never
  // written.
  wire high_write = admission_valid & admission_high & (high_fill != QM_COMMAND_DEPTH[QM_COMMAND_COUNT_W-1:0]);
  wire low_write = admission_valid & !admission_high & (low_fill != QM_COMMAND_DEPTH[QM_COMMAND_COUNT_W-1:0]);
  wire high_pop = work_high & work_done;
  wire low_pop = work_low & work_done;
  wire go_high = enqueue_go_valid & enqueue_go_high;
  wire go_low = enqueue_go_valid & !enqueue_go_high;

  als_qm_command_fifo #(
      .WIDTH   (COMMAND_W),
      .DEPTH   (QM_COMMAND_DEPTH),
      .COUNT_W (QM_COMMAND_COUNT_W),
      .MASK_LSB(QE_W + QTYPE_W),
      .MASK_W  (PORT_MASK_W)
  ) u_command_high (
      .clk        (clk),
      .rst_n      (rst_n),
      .write      (high_write),
      .write_data ({admission_grant, admission_qtype, admission_entry}),
      .push       (admission_push & admission_high),
      .pop        (high_pop),
      .head_update(work_high & !work_done),
      .head_mask  (work_left),
      .head       (high_head),
      .fill       (high_fill)
  );

  als_qm_command_fifo #(
      .WIDTH   (COMMAND_W),
      .DEPTH   (QM_COMMAND_DEPTH),
      .COUNT_W (QM_COMMAND_COUNT_W),
      .MASK_LSB(QE_W + QTYPE_W),
      .MASK_W  (PORT_MASK_W)
  ) u_command_low (
      .clk        (clk),
      .rst_n      (rst_n),
      .write      (low_write),
      .write_data ({admission_grant, admission_qtype, admission_entry}),
      .push       (admission_push & !admission_high),
      .pop        (low_pop),
      .head_update(work_low & !work_done),
      .head_mask  (work_left),
      .head       (low_head),
      .fill       (low_fill)
  );

  // Commands whose reference count has been taken. The FIFO to serve next
  // is kept in flops as well, with the pop applied last, because the pop
  // comes at the end of the enqueue path that starts from that choice.
  wire [QM_COMMAND_COUNT_W-1:0] high_go_kept = high_go_count + {{(QM_COMMAND_COUNT_W - 1) {1'b0}}, go_high};
  wire [QM_COMMAND_COUNT_W-1:0] low_go_kept = low_go_count + {{(QM_COMMAND_COUNT_W - 1) {1'b0}}, go_low};
  wire [QM_COMMAND_COUNT_W-1:0] go_one = {{(QM_COMMAND_COUNT_W - 1) {1'b0}}, 1'b1};
  wire high_go_left = high_pop ? (high_go_kept > go_one) : (high_go_kept != {QM_COMMAND_COUNT_W{1'b0}});
  wire low_go_left = low_pop ? (low_go_kept > go_one) : (low_go_kept != {QM_COMMAND_COUNT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_go_count <= {QM_COMMAND_COUNT_W{1'b0}};
      low_go_count  <= {QM_COMMAND_COUNT_W{1'b0}};
      work_high     <= 1'b0;
      work_low      <= 1'b0;
    end else begin
      high_go_count <= high_go_kept - {{(QM_COMMAND_COUNT_W - 1) {1'b0}}, high_pop};
      low_go_count  <= low_go_kept - {{(QM_COMMAND_COUNT_W - 1) {1'b0}}, low_pop};
      work_high     <= high_go_left;
      work_low      <= !high_go_left & low_go_left;
    end
  end

endmodule
