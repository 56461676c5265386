// Formal harness of the queue manager: order of one tracked queue
module als_qm_formal #(
    parameter POOL_W = 2
) (
    input wire clk,
    input wire admission_valid,
    input wire [10:0] admission_mask,
    input wire [1:0] admission_qtype,
    input wire [4:0] admission_cells,
    input wire enqueue_go_valid,
    input wire enqueue_go_high,
    input wire queue_pop_valid,
    input wire [5:0] queue_pop_index
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_fwd_tables.vh"

  // The settle runs assume the order and the invariants, which the order
  // runs of the same configuration prove, and prove only that no entry is
  // left without a head
`ifdef ALS_QM_INVARIANTS_PROVED
`define ALS_QM_ORDER(expr) assume (expr)
`define ALS_QM_INVARIANT(expr) assume (expr)
`else
`define ALS_QM_ORDER(expr) assert (expr)
`define ALS_QM_INVARIANT(expr) assert (expr)
`endif

  // The bounded run, whose ports are chosen freely, and the covers leave
  // the invariants out. With them the bounded run did not pass depth 5 in
  // three minutes, where it reaches 11 in about two without them.
`ifdef ALS_QM_BOUNDED
`undef ALS_QM_INVARIANT
`define ALS_QM_INVARIANT(expr)
`endif

  localparam ID_W = 5;
  localparam SHADOW = 8;

  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  wire rst_n = started;

  // Configuration and frame sizes do not take part in the order of a
  // queue: no reserves, open cell limits and one-cell frames, so the
  // four-entry pool is what fills a queue
  wire [POOL_W-1:0] cfg_pool_rsv_pcf = {POOL_W{1'b0}};
  wire [POOL_W-1:0] cfg_pool_rsv_race = {POOL_W{1'b0}};
  wire [QUEUES*CELL_COUNT_W-1:0] cfg_qlim_cells = {QUEUES * CELL_COUNT_W{1'b1}};
  always @(*) assume (admission_cells == {{(FRAME_CELLS_W - 1) {1'b0}}, 1'b1});

  // Two admissions, chosen freely once, are marked in their entries; the
  // rest carry zero
  reg [ID_W-1:0] admission_number;
  reg [ID_W-1:0] first_number;
  reg [ID_W-1:0] second_number;
  always @(posedge clk) begin
    first_number <= first_number;
    second_number <= second_number;
  end
  always @(*) assume (first_number < second_number && second_number != {ID_W{1'b1}});
  wire [1:0] admission_mark = {admission_number == second_number, admission_number == first_number};
  wire [QE_W-1:0] admission_entry = {{(QE_W - 2) {1'b0}}, admission_mark};
  wire [ADMISSION_W-1:0] admission_data = {admission_mask, admission_qtype, admission_entry};
  wire [QTYPES-1:0] admission_qtype_onehot = {{(QTYPES - 1) {1'b0}}, 1'b1} << admission_qtype;
  reg [FRAME_CELLS_W-1:0] admission_cells_last;
  wire [FRAME_CELLS_W:0] admission_cells_pair = {1'b0, admission_cells} + {1'b0, admission_cells_last};

  wire [PORT_MASK_W-1:0] admission_grant;
  wire [QM_COMMAND_COUNT_W-1:0] admission_room;
  wire [QUEUES-1:0] queue_nonempty;
  wire [QUEUES*QE_W-1:0] queue_head;
  wire [POOL_W:0] status_pool_free;
  wire [PORT_MASK_W-1:0] race_empty;
  wire init_done;

  als_qm #(
      .POOL_W(POOL_W)
  ) u_qm (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .admission_valid       (admission_valid),
      .admission_data        (admission_data),
      .admission_qtype_onehot(admission_qtype_onehot),
      .admission_cells       (admission_cells),
      .admission_cells_pair  (admission_cells_pair),
      .admission_grant       (admission_grant),
      .admission_room        (admission_room),
      .enqueue_go_valid      (enqueue_go_valid),
      .enqueue_go_high       (enqueue_go_high),
      .queue_nonempty        (queue_nonempty),
      .queue_head                (queue_head),
      .queue_pop_valid           (queue_pop_valid),
      .queue_pop_index           (queue_pop_index),
      .cfg_pool_rsv_pcf      (cfg_pool_rsv_pcf),
      .cfg_pool_rsv_race     (cfg_pool_rsv_race),
      .cfg_qlim_cells        (cfg_qlim_cells),
      .status_pool_free         (status_pool_free),
      .race_empty            (race_empty),
      .init_done             (init_done)
  );

  // Commands written and not yet released, per command FIFO
  wire admission_high = admission_qtype == QTYPE_PCF || admission_qtype == QTYPE_RACE;
  wire command_pushed = admission_valid && admission_grant != {PORT_MASK_W{1'b0}};
  reg [4:0] waiting_high;
  reg [4:0] waiting_low;

  always @(posedge clk) begin
    if (!rst_n) begin
      admission_number <= {ID_W{1'b0}};
      admission_cells_last <= {FRAME_CELLS_W{1'b0}};
      waiting_high <= 5'd0;
      waiting_low <= 5'd0;
    end else begin
      if (admission_number != {ID_W{1'b1}}) begin
        admission_number <= admission_number + {{(ID_W - 1) {1'b0}}, admission_valid};
      end
      admission_cells_last <= admission_cells;
      waiting_high <= waiting_high + (command_pushed && admission_high) -
          (enqueue_go_valid && enqueue_go_high);
      waiting_low <= waiting_low + (command_pushed && !admission_high) -
          (enqueue_go_valid && !enqueue_go_high);
    end
  end

  // Shifts instead of indexed selects keep undefined bits out of the model
  wire pop_nonempty = |(queue_nonempty & ({{(QUEUES - 1) {1'b0}}, 1'b1} << queue_pop_index));

  // Commit stage side: admissions with command room after init, a release
  // only for a written command, pops of non-empty queues
  always @(*) begin
    if (rst_n) begin
      assume (!admission_valid || (init_done && admission_room != {QM_COMMAND_COUNT_W{1'b0}}));
      assume (!enqueue_go_valid || (enqueue_go_high ? waiting_high != 5'd0 : waiting_low != 5'd0));
      assume (!queue_pop_valid || (queue_pop_index < QUEUES && pop_nonempty));
    end
  end

  // Tracked queue, chosen freely once
  reg [QUEUE_W-1:0] tracked;
  always @(posedge clk) tracked <= tracked;
  always @(*) assume (tracked < QUEUES);
  wire [PORT_W-1:0] tracked_port = tracked[QUEUE_W-1:QTYPE_W];
  wire [QTYPE_W-1:0] tracked_qtype = tracked[QTYPE_W-1:0];

  // Admissions go to the tracked port and one other, chosen freely once
  reg [PORT_W-1:0] other_port;
  always @(posedge clk) other_port <= other_port;
  wire [PORT_MASK_W-1:0] ports_used = ({{(PORT_MASK_W - 1) {1'b0}}, 1'b1} << tracked_port) |
      ({{(PORT_MASK_W - 1) {1'b0}}, 1'b1} << other_port);
  always @(*) begin
    assume (other_port < ALL_PORTS && other_port != tracked_port);
    assume ((admission_mask & ~ports_used) == {PORT_MASK_W{1'b0}});
  end

  // A two-type run admits one more queue type
`ifdef ALS_QM_TWO_TYPES
  wire [QTYPE_W-1:0] second_qtype = `ALS_QM_SECOND_QTYPE;
  always @(*) assume (admission_qtype == tracked_qtype || admission_qtype == second_qtype);
`else
  wire [QTYPE_W-1:0] second_qtype = tracked_qtype;
`endif

  // The one-queue cover keeps to one queue, the last in refill priority,
  // with one port and type
`ifdef ALS_QM_ONE_QUEUE
  always @(*) begin
    assume (tracked == QUEUES - 1);
    assume (admission_qtype == tracked_qtype);
    assume ((admission_mask & ~({{(PORT_MASK_W - 1) {1'b0}}, 1'b1} << tracked_port)) == {PORT_MASK_W{1'b0}});
  end
`endif

  // The induction runs name the tracked queue, the other port and the
  // second type. With the ports free the solver had not finished after 8
  // minutes, nor with every type on the named ports after 9. The low runs
  // put the tracked port last in every priority (refill, append pick and
  // pool room go by the lowest port), and the high runs put it first.
`ifdef ALS_QM_QTYPE
  always @(*) assume (tracked_qtype == `ALS_QM_QTYPE);
`endif
`ifdef ALS_QM_TRACKED_PORT
  always @(*) assume (tracked_port == `ALS_QM_TRACKED_PORT && other_port == `ALS_QM_OTHER_PORT);
`endif

  // Ports and queue types that admissions reach in this run
  wire [PORT_MASK_W-1:0] tracked_port_bit = {{(PORT_MASK_W - 1) {1'b0}}, 1'b1} << tracked_port;
  wire [QTYPES-1:0] tracked_type_bit = {{(QTYPES - 1) {1'b0}}, 1'b1} << tracked_qtype;
`ifdef ALS_QM_ONE_QUEUE
  wire [PORT_MASK_W-1:0] ports_reached = tracked_port_bit;
  wire [QTYPES-1:0] types_reached = tracked_type_bit;
`elsif ALS_QM_TWO_TYPES
  wire [PORT_MASK_W-1:0] ports_reached = ports_used;
  wire [QTYPES-1:0] types_reached = tracked_type_bit | ({{(QTYPES - 1) {1'b0}}, 1'b1} << second_qtype);
`else
  wire [PORT_MASK_W-1:0] ports_reached = ports_used;
  wire [QTYPES-1:0] types_reached = {QTYPES{1'b1}};
`endif

  // Entries of the tracked queue and where the two marked ones are
  reg [3:0] tracked_count;
  reg first_in;
  reg second_in;
  reg first_out;
  wire tracked_granted = |(admission_grant & ({{(PORT_MASK_W - 1) {1'b0}}, 1'b1} << tracked_port));
  wire tracked_push = admission_valid && tracked_granted && admission_qtype == tracked_qtype;
  wire tracked_pop = queue_pop_valid && queue_pop_index == tracked;
  wire [QUEUES*QE_W-1:0] tracked_shifted = queue_head >> (tracked * QE_W);
  wire [QE_W-1:0] tracked_head = tracked_shifted[QE_W-1:0];
  wire tracked_nonempty = |(queue_nonempty & ({{(QUEUES - 1) {1'b0}}, 1'b1} << tracked));

  always @(posedge clk) begin
    if (!rst_n) begin
      tracked_count <= 4'd0;
      first_in <= 1'b0;
      second_in <= 1'b0;
      first_out <= 1'b0;
    end else begin
      tracked_count <= tracked_count + tracked_push - tracked_pop;
      if (tracked_push && admission_mark[0]) begin
        first_in <= 1'b1;
      end else if (tracked_pop && tracked_head[0]) begin
        first_in <= 1'b0;
        first_out <= 1'b1;
      end
      if (tracked_push && admission_mark[1]) begin
        second_in <= 1'b1;
      end else if (tracked_pop && tracked_head[1]) begin
        second_in <= 1'b0;
      end
    end
  end

  // Entries granted since reset, to see a pool entry handed out again
  reg [3:0] entries_granted;
  wire [1:0] grants_now = {1'b0, tracked_granted} +
      {1'b0, |(admission_grant & ({{(PORT_MASK_W - 1) {1'b0}}, 1'b1} << other_port))};
  always @(posedge clk) begin
    if (!rst_n) begin
      entries_granted <= 4'd0;
    end else if (entries_granted < 4'd14) begin
      entries_granted <= entries_granted + {2'b00, grants_now};
    end
  end

  // A marked entry is at the head only while it is queued, and the second
  // only once the first has left; the pool bounds the queue
  always @(posedge clk) begin
    if (rst_n) begin
      `ALS_QM_ORDER(tracked_count <= (1 << POOL_W));
      if (tracked_nonempty) begin
        `ALS_QM_ORDER(tracked_count != 4'd0);
        `ALS_QM_ORDER(tracked_head[QE_W-1:2] == {(QE_W - 2) {1'b0}});
        `ALS_QM_ORDER(!tracked_head[0] || first_in);
        `ALS_QM_ORDER(!tracked_head[1] || (second_in && !first_in));
      end
    end
  end

  // No entry is lost: once every command is released and nothing has
  // been admitted, released or popped for six cycles, a queue that holds
  // an entry shows a head. The order runs leave this to the settle runs,
  // because its induction needs the six quiet cycles inside its window.
  reg [2:0] still;
  wire busy = admission_valid || enqueue_go_valid || queue_pop_valid;
  always @(posedge clk) begin
    if (!rst_n) begin
      still <= 3'd0;
    end else begin
      still <= busy ? 3'd0 : (still == 3'd7 ? still : still + 3'd1);
    end
  end
`ifndef ALS_QM_NO_SETTLE
  always @(posedge clk) begin
    if (rst_n && still >= 3'd6 && waiting_high == 5'd0 && waiting_low == 5'd0) begin
      assert (tracked_count == 4'd0 || tracked_nonempty);
    end
  end
`endif

  // ---------------------------------------------------------------------
  // Invariants of the queue state, which make the order proof inductive
  // ---------------------------------------------------------------------
  localparam POOL_ENTRIES = 1 << POOL_W;
  localparam SEQUENCE_W = 5;
  localparam COMMAND_LSB = QE_W + QTYPE_W;

  // Pool words, free list and command FIFOs of the real module
  wire [QE_W-1:0] pool_entry[0:POOL_ENTRIES-1];
  wire [POOL_W-1:0] pool_link[0:POOL_ENTRIES-1];
  wire [POOL_W-1:0] freed_word[0:POOL_ENTRIES-1];
  wire [POOL_W-1:0] ready_word[0:3];
  wire [COMMAND_LSB+PORT_MASK_W-1:0] high_word[0:QM_COMMAND_DEPTH-1];
  wire [COMMAND_LSB+PORT_MASK_W-1:0] low_word[0:QM_COMMAND_DEPTH-1];

  genvar ge;
  generate
    for (ge = 0; ge < POOL_ENTRIES; ge = ge + 1) begin : g_pool
      assign pool_entry[ge] = u_qm.u_entry_ram.g_flops.mem[ge];
      assign pool_link[ge]  = u_qm.u_link_ram.g_flops.mem[ge];
      assign freed_word[ge] = u_qm.u_free.u_free_ram.g_flops.mem[ge];
    end
    for (ge = 0; ge < 4; ge = ge + 1) begin : g_ready
      assign ready_word[ge] = u_qm.u_free.u_ready.storage[ge];
    end
    for (ge = 0; ge < QM_COMMAND_DEPTH; ge = ge + 1) begin : g_command
      assign high_word[ge] = u_qm.u_command_high.storage[ge];
      assign low_word[ge]  = u_qm.u_command_low.storage[ge];
    end
  endgenerate

  wire [QM_COMMAND_COUNT_W-1:0] high_fill = u_qm.high_fill;
  wire [QM_COMMAND_COUNT_W-1:0] low_fill = u_qm.low_fill;
  wire [POOL_W:0] unused_next = u_qm.u_free.unused_next;
  wire [POOL_W:0] freed_count = u_qm.u_free.freed_count;
  wire [POOL_W-1:0] freed_read = u_qm.u_free.read_pointer;
  wire [POOL_W-1:0] freed_write = u_qm.u_free.write_pointer;
  wire read_pending = u_qm.u_free.read_pending;
  wire [POOL_W-1:0] pending_word = u_qm.u_free.read_data;
  wire [2:0] ready_count = u_qm.u_free.u_ready.count;
  wire [1:0] ready_read = u_qm.u_free.u_ready.read_pointer;
  wire [1:0] ready_write = u_qm.u_free.u_ready.write_pointer;
  wire refill_valid = u_qm.refill_valid;
  wire [QUEUE_W-1:0] refill_queue = u_qm.refill_queue;
  wire [POOL_W-1:0] refill_addr = u_qm.refill_addr;

  // Queues that admissions reach, one slot each, the tracked queue first.
  // Every other queue must stay empty.
`ifdef ALS_QM_ONE_QUEUE
  localparam SLOTS = 1;
`elsif ALS_QM_TWO_TYPES
  localparam SLOTS = 4;
`else
  localparam SLOTS = 2 * QTYPES;
`endif
  reg [QUEUE_W-1:0] slot_queue[0:SLOTS-1];
  reg [QUEUES-1:0] queue_outside;
  integer si;
  integer qi;

  always @(*) begin
    for (si = 0; si < SLOTS; si = si + 1) begin
      if (SLOTS == 4 && si == 1) begin
        slot_queue[si] = {other_port, tracked_qtype};
      end else if (SLOTS == 4 && si >= 2) begin
        slot_queue[si] = {si == 2 ? tracked_port : other_port, second_qtype};
      end else if (si < QTYPES) begin
        slot_queue[si] = {tracked_port, tracked_qtype + si[QTYPE_W-1:0]};
      end else begin
        slot_queue[si] = {other_port, si[QTYPE_W-1:0]};
      end
    end
    for (qi = 0; qi < QUEUES; qi = qi + 1) begin
      queue_outside[qi] = 1'b1;
      for (si = 0; si < SLOTS; si = si + 1) begin
        if (slot_queue[si] == qi) queue_outside[qi] = 1'b0;
      end
    end
  end

  // Walk of each slot's list from its head, its length and its entries. A
  // list that does not reach its tail within the pool is malformed.
  reg [POOL_W-1:0] walk[0:SLOTS-1][0:POOL_ENTRIES-1];
  reg [POOL_W:0] list_length[0:SLOTS-1];
  reg [SLOTS-1:0] list_formed;
  reg [SEQUENCE_W-1:0] pending[0:SLOTS-1];
  reg [SEQUENCE_W-1:0] occupancy[0:SLOTS-1];
  reg [7:0] occupancy_pcf;
  reg [7:0] occupancy_race;
  reg [7:0] occupancy_other;
  reg [7:0] places;
  reg [POOL_ENTRIES-1:0] places_taken;
  reg entries_clean;
  reg [QUEUE_W-1:0] slot;
  reg slot_listed;
  reg slot_head_valid;
  reg [POOL_W-1:0] slot_tail;
  reg [QE_W-1:0] slot_head_entry;
  integer ki;
  integer ei;
  integer ci;

  always @(*) begin
    entries_clean = 1'b1;
    places = 8'd0;
    places_taken = {POOL_ENTRIES{1'b0}};
    occupancy_pcf = 8'd0;
    occupancy_race = 8'd0;
    occupancy_other = 8'd0;

    for (si = 0; si < SLOTS; si = si + 1) begin
      slot = slot_queue[si];
      slot_listed = u_qm.list_listed[slot];
      slot_head_valid = u_qm.head_valid[slot];
      slot_tail = u_qm.list_tail[slot];
      slot_head_entry = u_qm.head_entry[slot];
      walk[si][0] = u_qm.list_head[slot];
      for (ki = 1; ki < POOL_ENTRIES; ki = ki + 1) begin
        walk[si][ki] = pool_link[walk[si][ki-1]];
      end
      list_length[si] = {(POOL_W + 1) {1'b0}};
      list_formed[si] = !slot_listed;
      if (slot_listed) begin
        for (ki = POOL_ENTRIES - 1; ki >= 0; ki = ki - 1) begin
          if (walk[si][ki] == slot_tail) begin
            list_length[si] = ki + 1;
            list_formed[si] = 1'b1;
          end
        end
      end
      for (ki = 0; ki < POOL_ENTRIES; ki = ki + 1) begin
        if (ki < list_length[si]) begin
          places_taken = places_taken | ({{(POOL_ENTRIES - 1) {1'b0}}, 1'b1} << walk[si][ki]);
          entries_clean = entries_clean && pool_entry[walk[si][ki]][QE_W-1:2] == {(QE_W - 2) {1'b0}};
        end
      end
      if (slot_head_valid) begin
        entries_clean = entries_clean && slot_head_entry[QE_W-1:2] == {(QE_W - 2) {1'b0}};
      end

      // Copies still in a command FIFO
      pending[si] = {SEQUENCE_W{1'b0}};
      for (ci = 0; ci < QM_COMMAND_DEPTH; ci = ci + 1) begin
        if (slot[1]) begin
          if (ci < low_fill && low_word[ci][QE_W+:QTYPE_W] == slot[QTYPE_W-1:0] &&
              low_word[ci][COMMAND_LSB+slot[QUEUE_W-1:QTYPE_W]]) begin
            pending[si] = pending[si] + 1'b1;
          end
        end else begin
          if (ci < high_fill && high_word[ci][QE_W+:QTYPE_W] == slot[QTYPE_W-1:0] &&
              high_word[ci][COMMAND_LSB+slot[QUEUE_W-1:QTYPE_W]]) begin
            pending[si] = pending[si] + 1'b1;
          end
        end
      end

      places = places + list_length[si];
      occupancy[si] = pending[si] + list_length[si] + slot_head_valid;
      case (slot[QTYPE_W-1:0])
        QTYPE_PCF: occupancy_pcf = occupancy_pcf + occupancy[si];
        QTYPE_RACE: occupancy_race = occupancy_race + occupancy[si];
        default: occupancy_other = occupancy_other + occupancy[si];
      endcase
    end

    // Free places: never used, freed and waiting in the RAM, read from it,
    // and ready
    places = places + (POOL_ENTRIES - unused_next) + freed_count + read_pending + ready_count;
    for (ei = 0; ei < POOL_ENTRIES; ei = ei + 1) begin
      if (ei >= unused_next) begin
        places_taken[ei] = 1'b1;
      end
    end
    for (ki = 0; ki < POOL_ENTRIES; ki = ki + 1) begin
      if (ki < freed_count) begin
        places_taken = places_taken | ({{(POOL_ENTRIES - 1) {1'b0}}, 1'b1} << freed_word[freed_read+ki[POOL_W-1:0]]);
      end
    end
    if (read_pending) begin
      places_taken = places_taken | ({{(POOL_ENTRIES - 1) {1'b0}}, 1'b1} << pending_word);
    end
    for (ki = 0; ki < 4; ki = ki + 1) begin
      if (ki < ready_count) begin
        places_taken = places_taken | ({{(POOL_ENTRIES - 1) {1'b0}}, 1'b1} << ready_word[ready_read+ki[1:0]]);
      end
    end

    // Entries of the command FIFOs
    for (ci = 0; ci < QM_COMMAND_DEPTH; ci = ci + 1) begin
      if (ci < high_fill) begin
        entries_clean = entries_clean && high_word[ci][QE_W-1:2] == {(QE_W - 2) {1'b0}} &&
            !high_word[ci][QE_W+1] && types_reached[high_word[ci][QE_W+:QTYPE_W]] &&
            high_word[ci][COMMAND_LSB+:PORT_MASK_W] != {PORT_MASK_W{1'b0}} &&
            (high_word[ci][COMMAND_LSB+:PORT_MASK_W] & ~ports_reached) == {PORT_MASK_W{1'b0}};
      end
      if (ci < low_fill) begin
        entries_clean = entries_clean && low_word[ci][QE_W-1:2] == {(QE_W - 2) {1'b0}} &&
            low_word[ci][QE_W+1] && types_reached[low_word[ci][QE_W+:QTYPE_W]] &&
            low_word[ci][COMMAND_LSB+:PORT_MASK_W] != {PORT_MASK_W{1'b0}} &&
            (low_word[ci][COMMAND_LSB+:PORT_MASK_W] & ~ports_reached) == {PORT_MASK_W{1'b0}};
      end
    end
  end

  // Marked entries of the tracked queue in their order: the head, the list
  // from its head, then the FIFO of the tracked type from its head
  reg [3:0] first_places;
  reg [3:0] second_places;
  reg [SEQUENCE_W-1:0] first_place;
  reg [SEQUENCE_W-1:0] second_place;
  reg [1:0] tracked_mark;
  reg [SEQUENCE_W-1:0] place;
  integer mark_index;
  integer mark_command;

  always @(*) begin
    first_places = 4'd0;
    second_places = 4'd0;
    first_place = {SEQUENCE_W{1'b0}};
    second_place = {SEQUENCE_W{1'b0}};
    for (mark_index = 0; mark_index < 1 + POOL_ENTRIES + QM_COMMAND_DEPTH; mark_index = mark_index + 1) begin
      place = mark_index;
      tracked_mark = 2'b00;
      if (mark_index == 0) begin
        if (tracked_nonempty) tracked_mark = tracked_head[1:0];
      end else if (mark_index <= POOL_ENTRIES) begin
        if (mark_index <= list_length[0]) tracked_mark = pool_entry[walk[0][mark_index-1]][1:0];
      end else begin
        mark_command = mark_index - 1 - POOL_ENTRIES;
        if (tracked_qtype[1]) begin
          if (mark_command < low_fill && low_word[mark_command][QE_W+:QTYPE_W] == tracked_qtype &&
              low_word[mark_command][COMMAND_LSB+tracked_port]) begin
            tracked_mark = low_word[mark_command][1:0];
          end
        end else begin
          if (mark_command < high_fill && high_word[mark_command][QE_W+:QTYPE_W] == tracked_qtype &&
              high_word[mark_command][COMMAND_LSB+tracked_port]) begin
            tracked_mark = high_word[mark_command][1:0];
          end
        end
      end
      if (tracked_mark[0]) begin
        first_places = first_places + 4'd1;
        first_place = place;
      end
      if (tracked_mark[1]) begin
        second_places = second_places + 4'd1;
        second_place = place;
      end
    end
  end

  // The invariants hold in every cycle out of reset, so they are
  // combinational and constrain the state of the same cycle
  always @(*) begin
    if (rst_n) begin
      // Every pool entry is in exactly one list or free place: as many
      // places as entries, and every entry in one of them
      `ALS_QM_INVARIANT(places == POOL_ENTRIES);
      `ALS_QM_INVARIANT(&places_taken);
      `ALS_QM_INVARIANT(&list_formed);
      `ALS_QM_INVARIANT(entries_clean);
      `ALS_QM_INVARIANT((u_qm.head_valid & queue_outside) == {QUEUES{1'b0}});
      `ALS_QM_INVARIANT((u_qm.list_listed & queue_outside) == {QUEUES{1'b0}});

      // Free list pointers and counts
      `ALS_QM_INVARIANT(unused_next <= POOL_ENTRIES);
      `ALS_QM_INVARIANT(freed_count <= POOL_ENTRIES);
      `ALS_QM_INVARIANT(freed_write == freed_read + freed_count[POOL_W-1:0]);
      `ALS_QM_INVARIANT(!read_pending || unused_next[POOL_W]);
      `ALS_QM_INVARIANT({1'b0, ready_count} + read_pending <= 4'd3);
      `ALS_QM_INVARIANT(ready_write == ready_read + ready_count[1:0]);

      // A refill reads the head of its list
      if (refill_valid) begin
        `ALS_QM_INVARIANT(refill_queue < QUEUES);
        `ALS_QM_INVARIANT(u_qm.list_listed[refill_queue] && !u_qm.head_valid[refill_queue]);
        `ALS_QM_INVARIANT(u_qm.list_head[refill_queue] == refill_addr);
        `ALS_QM_INVARIANT(u_qm.pool_entry_rd == pool_entry[refill_addr]);
        if (refill_addr != u_qm.list_tail[refill_queue]) begin
          `ALS_QM_INVARIANT(u_qm.refill_link == pool_link[refill_addr]);
        end else begin
          `ALS_QM_INVARIANT(!u_qm.refill_use_fixed);
        end
      end

      // Pool counts against the queued copies, the last cycle's grants
      // counted in by the unit one cycle late. The added ten-bit zero
      // widens a sum so that it cannot wrap.
      `ALS_QM_INVARIANT(u_qm.used_total + u_qm.admission_add <= POOL_ENTRIES);
      `ALS_QM_INVARIANT(u_qm.used_total + u_qm.admission_add == occupancy_pcf + occupancy_race + occupancy_other);
      `ALS_QM_INVARIANT(u_qm.used_pcf + (u_qm.admission_qtype_last == QTYPE_PCF ? u_qm.admission_add : 1'b0) == occupancy_pcf);
      `ALS_QM_INVARIANT(u_qm.used_race + (u_qm.admission_qtype_last == QTYPE_RACE ? u_qm.admission_add : 1'b0) == occupancy_race);
      `ALS_QM_INVARIANT(u_qm.used_total == u_qm.used_pcf + u_qm.used_race + u_qm.used_other + 10'd0);
      `ALS_QM_INVARIANT(u_qm.reserve_pcf == {POOL_W{1'b0}} && u_qm.reserve_race == {POOL_W{1'b0}});
      `ALS_QM_INVARIANT(u_qm.room_pcf == u_qm.room_other && u_qm.room_race == u_qm.room_other);
      `ALS_QM_INVARIANT(u_qm.room_other + u_qm.used_total <= POOL_ENTRIES);

      // Command FIFOs against the releases, and the FIFO served
      `ALS_QM_INVARIANT(u_qm.u_command_high.count <= QM_COMMAND_DEPTH && high_fill <= QM_COMMAND_DEPTH);
      `ALS_QM_INVARIANT(u_qm.u_command_low.count <= QM_COMMAND_DEPTH && low_fill <= QM_COMMAND_DEPTH);
      `ALS_QM_INVARIANT(high_fill == u_qm.high_go_count + waiting_high + 10'd0);
      `ALS_QM_INVARIANT(low_fill == u_qm.low_go_count + waiting_low + 10'd0);
      `ALS_QM_INVARIANT(u_qm.work_high == (u_qm.high_go_count != 0));
      `ALS_QM_INVARIANT(u_qm.work_low == (u_qm.high_go_count == 0 && u_qm.low_go_count != 0));

      // The tracked queue holds what was pushed and not popped, the marked
      // entries in admission order
      `ALS_QM_INVARIANT(occupancy[0] == tracked_count);
      `ALS_QM_INVARIANT(first_places == first_in && second_places == second_in);
      `ALS_QM_INVARIANT(!(first_in && second_in) || first_place < second_place);
      `ALS_QM_INVARIANT(admission_number > first_number || (!first_in && !first_out));
      `ALS_QM_INVARIANT(admission_number > second_number || !second_in);
    end
  end

  // Rounds in which the tracked queue held the whole pool and drained
  // again. Two rounds spend the never-used entries and wrap the free list.
  reg [1:0] rounds;
  reg was_full;
  always @(posedge clk) begin
    if (!rst_n) begin
      rounds <= 2'd0;
      was_full <= 1'b0;
    end else if (tracked_count == (1 << POOL_W)) begin
      was_full <= 1'b1;
    end else if (was_full && tracked_count == 4'd1 && tracked_pop && !tracked_push) begin
      was_full <= 1'b0;
      if (rounds != 2'd3) begin
        rounds <= rounds + 2'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
`ifdef ALS_QM_ONE_QUEUE
      cover (rounds == 2'd1 && was_full && tracked_count == 4'd1 && tracked_pop && !tracked_push);
`endif
      cover (tracked_pop && tracked_push);
      cover (tracked_count == (1 << POOL_W));
      cover (tracked_pop && tracked_head[1] && first_out);
      cover (tracked_push && entries_granted > (1 << POOL_W));
    end
  end

endmodule
