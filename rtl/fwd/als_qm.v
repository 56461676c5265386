// Queue manager: 44 FIFO queues (PCF, race, RC and BE per port) as a head
// register per queue in flops and linked lists in a 4,096-entry pool. The
// commit stage asks for admission and gets the admitted ports in the same
// cycle; the entries wait in a command FIFO until the frame's reference
// count has been written, then go into empty queues' head registers at
// once and onto the other lists one per cycle.
module als_qm (
    clk,
    rst_n,
    adm_valid,
    adm_data,
    adm_grant,
    adm_room,
    enq_go_valid,
    enq_go_hi,
    q_nonempty,
    q_head,
    q_pop_valid,
    q_pop_queue,
    cfg_pool_rsv_pcf,
    cfg_pool_rsv_race,
    cfg_qlim_cells,
    sts_pool_free,
    init_done
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_fwd_tables.vh"

  input wire clk;
  input wire rst_n;
  input wire adm_valid;
  input wire [ADM_W-1:0] adm_data;
  output reg [PORT_MASK_W-1:0] adm_grant;
  output wire [QM_CMD_CNT_W-1:0] adm_room;
  input wire enq_go_valid;
  input wire enq_go_hi;
  output wire [QUEUES-1:0] q_nonempty;
  output wire [QUEUES*QE_W-1:0] q_head;
  input wire q_pop_valid;
  input wire [QUEUE_W-1:0] q_pop_queue;
  input wire [QPOOL_W-1:0] cfg_pool_rsv_pcf;
  input wire [QPOOL_W-1:0] cfg_pool_rsv_race;
  input wire [QUEUES*CELL_COUNT_W-1:0] cfg_qlim_cells;
  output wire [QPOOL_W:0] sts_pool_free;
  output reg init_done;

  localparam CMD_W = QE_W + QTYPE_W + PORT_MASK_W;
  localparam CMD_PTR_W = QM_CMD_CNT_W - 1;
  localparam ROOM_W = 5;
  localparam ROOM_MAX = (1 << ROOM_W) - 1;
  localparam CNT_W = QPOOL_W + 1;

  function [FRAME_CELLS_W-1:0] cells_of;
    input [LEN_W-1:0] length;
    begin
      cells_of = length[6+:FRAME_CELLS_W] + {{(FRAME_CELLS_W - 1) {1'b0}}, |length[5:0]};
    end
  endfunction

  `include "als_popcount.vh"

  // Room of one class, clamped to 0..31
  function [ROOM_W-1:0] clamp_room;
    input [CNT_W+1:0] room;
    begin
      if (room[CNT_W+1]) begin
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
  reg [QPOOL_W:0] list_count[0:QUEUES-1];
  reg [QPOOL_W-1:0] list_head[0:QUEUES-1];
  reg [QPOOL_W-1:0] list_tail[0:QUEUES-1];
  reg [CELL_COUNT_W-1:0] held_cells[0:QUEUES-1];

  reg [CNT_W-1:0] used_pcf;
  reg [CNT_W-1:0] used_race;
  reg [CNT_W-1:0] used_other;
  reg [CNT_W-1:0] used_total;

  genvar gq;
  generate
    for (gq = 0; gq < QUEUES; gq = gq + 1) begin : g_head
      assign q_head[gq*QE_W+:QE_W] = head_entry[gq];
    end
  endgenerate

  assign q_nonempty = head_valid;

  // ---------------------------------------------------------------------
  // Admission
  // ---------------------------------------------------------------------
  wire [QE_W-1:0] adm_entry = adm_data[ADM_ENTRY_LSB+:QE_W];
  wire [QTYPE_W-1:0] adm_qtype = adm_data[ADM_QTYPE_LSB+:QTYPE_W];
  wire [PORT_MASK_W-1:0] adm_mask = adm_data[ADM_MASK_LSB+:PORT_MASK_W];
  wire [FRAME_CELLS_W-1:0] adm_cells = cells_of(adm_entry[QE_LEN_LSB+:LEN_W]);

  wire [CNT_W-1:0] short_pcf = ({1'b0, cfg_pool_rsv_pcf} > used_pcf) ?
      {1'b0, cfg_pool_rsv_pcf} - used_pcf : {CNT_W{1'b0}};
  wire [CNT_W-1:0] short_race = ({1'b0, cfg_pool_rsv_race} > used_race) ?
      {1'b0, cfg_pool_rsv_race} - used_race : {CNT_W{1'b0}};
  wire [CNT_W+1:0] pool_free = {2'b00, sts_pool_free};
  // The pool room is registered from the counts at the start of a cycle
  // and used in the next, less the copies admitted in between; pops of
  // that cycle count one cycle late. The counts take in the copies of an
  // admission one cycle after it, and the free count takes them off until
  // then. This keeps the reserve arithmetic out of the admission cycle and
  // never admits more than the exact room.
  reg [ROOM_W-1:0] room_pcf;
  reg [ROOM_W-1:0] room_race;
  reg [ROOM_W-1:0] room_other;
  reg [3:0] adm_count_last;
  reg [QTYPE_W-1:0] adm_qtype_last;

  assign sts_pool_free = QPOOL_ENTRIES[CNT_W-1:0] - used_total -
      {{(CNT_W - 4) {1'b0}}, adm_count_last};

  wire [ROOM_W-1:0] room_class = (adm_qtype == QTYPE_PCF) ? room_pcf :
      (adm_qtype == QTYPE_RACE) ? room_race : room_other;
  wire [ROOM_W-1:0] adm_pool_room = (room_class > {1'b0, adm_count_last}) ?
      room_class - {1'b0, adm_count_last} : {ROOM_W{1'b0}};

  // Queue limits are registered on entry, because they meet the queue
  // counts in the admission cycle.
  reg [QUEUES*CELL_COUNT_W-1:0] qlim;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qlim <= {(QUEUES * CELL_COUNT_W) {1'b0}};
    end else begin
      qlim <= cfg_qlim_cells;
    end
  end

  // The cells admitted in one cycle are added to their queues in the next,
  // so no add follows the grant. Each queue keeps its room (limit less
  // cells) in registers as well, and the check adds the cells still being
  // added to the frame's, so it stays exact. Two frames need at most 62
  // cells, so the room is kept as its low six bits and two flags, negative
  // (after a limit was lowered) and 64 or more.
  reg [QUEUES-1:0] held_add_q;
  reg [FRAME_CELLS_W-1:0] held_add_cells;
  reg [QUEUES-1:0] room_neg;
  reg [QUEUES-1:0] room_big;
  reg [FRAME_CELLS_W:0] room_low[0:QUEUES-1];

  reg [PORT_MASK_W-1:0] adm_fits;
  reg [PORT_MASK_W-1:0] adm_cand;
  reg [FRAME_CELLS_W:0] adm_need;
  reg [QUEUE_W-1:0] adm_queue;
  integer p;
  integer q;

  // Copies that fit their queue take the pool room in port order: each
  // counts the candidates below it in a tree of its own rather than a
  // chain through all ports.
  always @(*) begin
    for (p = 0; p < PORT_MASK_W; p = p + 1) begin
      adm_queue = {p[PORT_W-1:0], adm_qtype};
      adm_need = {1'b0, adm_cells} +
          (held_add_q[adm_queue] ? {1'b0, held_add_cells} : {(FRAME_CELLS_W + 1) {1'b0}});
      adm_fits[p] = !room_neg[adm_queue] &
          (room_big[adm_queue] | (adm_need <= room_low[adm_queue]));
    end
    adm_cand = adm_mask & adm_fits & {PORT_MASK_W{adm_valid}};
    for (p = 0; p < PORT_MASK_W; p = p + 1) begin
      adm_grant[p] = adm_cand[p] &
          ({1'b0, popcount11(adm_cand & ~({PORT_MASK_W{1'b1}} << p))} < adm_pool_room);
    end
  end

  wire [3:0] adm_count = popcount11(adm_grant);
  wire adm_push = adm_valid & (adm_grant != {PORT_MASK_W{1'b0}});
  wire adm_hi = (adm_qtype == QTYPE_PCF) | (adm_qtype == QTYPE_RACE);

  // ---------------------------------------------------------------------
  // Pop
  // ---------------------------------------------------------------------
  wire [LEN_W-1:0] pop_len = head_entry[q_pop_queue][QE_LEN_LSB+:LEN_W];
  wire [FRAME_CELLS_W-1:0] pop_cells = cells_of(pop_len);
  wire [QTYPE_W-1:0] pop_qtype = q_pop_queue[QTYPE_W-1:0];

  // ---------------------------------------------------------------------
  // Pool accounting
  // ---------------------------------------------------------------------
  wire [CNT_W-1:0] adm_add = {{(CNT_W - 4) {1'b0}}, adm_count_last};
  wire adm_hi_last = (adm_qtype_last == QTYPE_PCF) | (adm_qtype_last == QTYPE_RACE);
  wire [CNT_W-1:0] pop_sub = {{(CNT_W - 1) {1'b0}}, q_pop_valid};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_pcf       <= {CNT_W{1'b0}};
      used_race      <= {CNT_W{1'b0}};
      used_other     <= {CNT_W{1'b0}};
      used_total     <= {CNT_W{1'b0}};
      room_pcf       <= {ROOM_W{1'b0}};
      room_race      <= {ROOM_W{1'b0}};
      room_other     <= {ROOM_W{1'b0}};
      adm_count_last <= 4'd0;
      adm_qtype_last <= QTYPE_PCF;
    end else begin
      room_pcf <= clamp_room(pool_free - {2'b00, short_race});
      room_race <= clamp_room(pool_free - {2'b00, short_pcf});
      room_other <= clamp_room(pool_free - {2'b00, short_pcf} - {2'b00, short_race});
      adm_count_last <= adm_count;
      adm_qtype_last <= adm_qtype;
      used_total <= used_total + adm_add - pop_sub;
      used_pcf <= used_pcf + ((adm_qtype_last == QTYPE_PCF) ? adm_add : {CNT_W{1'b0}}) -
          ((pop_qtype == QTYPE_PCF) ? pop_sub : {CNT_W{1'b0}});
      used_race <= used_race + ((adm_qtype_last == QTYPE_RACE) ? adm_add : {CNT_W{1'b0}}) -
          ((pop_qtype == QTYPE_RACE) ? pop_sub : {CNT_W{1'b0}});
      used_other <= used_other + (adm_hi_last ? {CNT_W{1'b0}} : adm_add) -
          (((pop_qtype == QTYPE_RC) | (pop_qtype == QTYPE_BE)) ? pop_sub : {CNT_W{1'b0}});
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_add_cells <= {FRAME_CELLS_W{1'b0}};
    end else begin
      held_add_cells <= adm_cells;
    end
  end

  wire [CELL_COUNT_W-1:0] add_cells_wide = {
    {(CELL_COUNT_W - FRAME_CELLS_W) {1'b0}}, held_add_cells
  };
  wire [CELL_COUNT_W-1:0] pop_cells_wide = {{(CELL_COUNT_W - FRAME_CELLS_W) {1'b0}}, pop_cells};
  genvar gh;
  generate
    for (gh = 0; gh < QUEUES; gh = gh + 1) begin : g_held
      localparam [QUEUE_W-1:0] QI = gh;
      wire held_add = adm_grant[QI[QUEUE_W-1:QTYPE_W]] & (adm_qtype == QI[QTYPE_W-1:0]);
      wire held_sub = q_pop_valid & (q_pop_queue == QI);
      wire [CELL_COUNT_W-1:0] held_next = held_cells[gh] +
          (held_add_q[gh] ? add_cells_wide : {CELL_COUNT_W{1'b0}}) -
          (held_sub ? pop_cells_wide : {CELL_COUNT_W{1'b0}});
      wire [CELL_COUNT_W+1:0] room_next = {2'b00, qlim[gh*CELL_COUNT_W+:CELL_COUNT_W]} -
          {2'b00, held_next};
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          held_add_q[gh] <= 1'b0;
          held_cells[gh] <= {CELL_COUNT_W{1'b0}};
          room_neg[gh]   <= 1'b0;
          room_big[gh]   <= 1'b0;
          room_low[gh]   <= {(FRAME_CELLS_W + 1) {1'b0}};
        end else begin
          held_add_q[gh] <= held_add;
          held_cells[gh] <= held_next;
          room_neg[gh]   <= room_next[CELL_COUNT_W+1];
          room_big[gh]   <= |room_next[CELL_COUNT_W:FRAME_CELLS_W+1];
          room_low[gh]   <= room_next[FRAME_CELLS_W:0];
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------
  // Command FIFOs: PCF and race ahead of RC and BE
  // ---------------------------------------------------------------------
  reg [CMD_W-1:0] cmd_hi[0:QM_CMD_DEPTH-1];
  reg [CMD_W-1:0] cmd_lo[0:QM_CMD_DEPTH-1];
  reg [CMD_PTR_W-1:0] cmd_hi_rd;
  reg [CMD_PTR_W-1:0] cmd_hi_wr;
  reg [CMD_PTR_W-1:0] cmd_lo_rd;
  reg [CMD_PTR_W-1:0] cmd_lo_wr;
  reg [QM_CMD_CNT_W-1:0] cmd_hi_count;
  reg [QM_CMD_CNT_W-1:0] cmd_lo_count;
  reg [QM_CMD_CNT_W-1:0] cmd_hi_go;
  reg [QM_CMD_CNT_W-1:0] cmd_lo_go;

  wire [QM_CMD_CNT_W-1:0] cmd_hi_free = QM_CMD_DEPTH[QM_CMD_CNT_W-1:0] - cmd_hi_count;
  wire [QM_CMD_CNT_W-1:0] cmd_lo_free = QM_CMD_DEPTH[QM_CMD_CNT_W-1:0] - cmd_lo_count;
  assign adm_room = (cmd_hi_free < cmd_lo_free) ? cmd_hi_free : cmd_lo_free;

  wire work_hi = (cmd_hi_go != {QM_CMD_CNT_W{1'b0}});
  wire work_lo = !work_hi & (cmd_lo_go != {QM_CMD_CNT_W{1'b0}});
  wire work_any = work_hi | work_lo;
  wire [CMD_W-1:0] work_cmd = work_hi ? cmd_hi[cmd_hi_rd] : cmd_lo[cmd_lo_rd];
  wire [QE_W-1:0] work_entry = work_cmd[QE_W-1:0];
  wire [QTYPE_W-1:0] work_qtype = work_cmd[QE_W+:QTYPE_W];
  wire [PORT_MASK_W-1:0] work_mask = work_any ? work_cmd[QE_W+QTYPE_W+:PORT_MASK_W] :
      {PORT_MASK_W{1'b0}};

  // ---------------------------------------------------------------------
  // Enqueue: empty queues through their head register, others appended
  // ---------------------------------------------------------------------
  reg refill_valid;
  reg [QUEUE_W-1:0] refill_queue;
  reg [QPOOL_W-1:0] refill_addr;
  reg refill_fix;
  reg [QPOOL_W-1:0] refill_fix_link;
  wire alloc_valid;
  wire [QPOOL_W-1:0] alloc_index;

  reg [PORT_MASK_W-1:0] work_empty;
  reg [PORT_MASK_W-1:0] work_busy;
  reg [PORT_MASK_W-1:0] work_direct;
  reg [PORT_MASK_W-1:0] work_append_cand;
  reg [PORT_MASK_W-1:0] work_append;
  reg [PORT_MASK_W-1:0] work_listed;
  reg [PORT_MASK_W-1:0] work_lower;
  reg [QPOOL_W-1:0] work_tail[0:PORT_MASK_W-1];
  reg [QPOOL_W-1:0] append_tail;
  reg [QUEUE_W-1:0] wq;

  // The queue state is looked up per port and the appended port is kept
  // one-hot, so the pick does not go through a 44-way select on its way to
  // the link RAM.
  always @(*) begin
    for (p = 0; p < PORT_MASK_W; p = p + 1) begin
      wq = {p[PORT_W-1:0], work_qtype};
      work_busy[p] = refill_valid & (refill_queue == wq);
      work_listed[p] = list_count[wq] != {(QPOOL_W + 1) {1'b0}};
      work_empty[p] = !head_valid[wq] & !work_listed[p] & !work_busy[p];
      work_tail[p] = list_tail[wq];
    end
    work_direct = work_mask & work_empty;
    work_append_cand = work_mask & ~work_empty & ~work_busy & {PORT_MASK_W{alloc_valid}};
    work_lower[0] = 1'b0;
    for (p = 1; p < PORT_MASK_W; p = p + 1) begin
      work_lower[p] = work_lower[p-1] | work_append_cand[p-1];
    end
    work_append = work_append_cand & ~work_lower;
    append_tail = {QPOOL_W{1'b0}};
    for (p = 0; p < PORT_MASK_W; p = p + 1) begin
      append_tail = append_tail | (work_tail[p] & {QPOOL_W{work_append[p]}});
    end
  end

  wire append_en = work_append != {PORT_MASK_W{1'b0}};
  wire [PORT_MASK_W-1:0] work_left = work_mask & ~work_direct & ~work_append;
  wire work_done = work_any & (work_left == {PORT_MASK_W{1'b0}});
  wire append_link = (work_append & work_listed) != {PORT_MASK_W{1'b0}};

  // ---------------------------------------------------------------------
  // Refill of an empty head register from its list
  // ---------------------------------------------------------------------
  reg [QUEUES-1:0] refill_need;
  reg refill_start;
  reg [QUEUE_W-1:0] refill_start_queue;

  always @(*) begin
    refill_start = 1'b0;
    refill_start_queue = {QUEUE_W{1'b0}};
    for (q = QUEUES - 1; q >= 0; q = q - 1) begin
      refill_need[q] = !head_valid[q] && (list_count[q] != {(QPOOL_W + 1) {1'b0}}) &&
          !(refill_valid && refill_queue == q[QUEUE_W-1:0]);
      if (refill_need[q]) begin
        refill_start = 1'b1;
        refill_start_queue = q[QUEUE_W-1:0];
      end
    end
  end

  wire [QE_W-1:0] pool_entry_rd;
  wire [QPOOL_W-1:0] pool_link_rd;

  als_ram_1r1w #(
      .DEPTH (QPOOL_ENTRIES),
      .WIDTH (QE_W),
      .ADDR_W(QPOOL_W)
  ) u_entry_ram (
      .clk    (clk),
      .rd_en  (refill_start),
      .rd_addr(list_head[refill_start_queue]),
      .rd_data(pool_entry_rd),
      .wr_en  (append_en),
      .wr_addr(alloc_index),
      .wr_data(work_entry)
  );

  als_ram_1r1w #(
      .DEPTH (QPOOL_ENTRIES),
      .WIDTH (QPOOL_W),
      .ADDR_W(QPOOL_W)
  ) u_link_ram (
      .clk    (clk),
      .rd_en  (refill_start),
      .rd_addr(list_head[refill_start_queue]),
      .rd_data(pool_link_rd),
      .wr_en  (append_link),
      .wr_addr(append_tail),
      .wr_data(alloc_index)
  );

  als_qm_free u_free (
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
      refill_addr <= {QPOOL_W{1'b0}};
      refill_fix <= 1'b0;
      refill_fix_link <= {QPOOL_W{1'b0}};
    end else begin
      refill_valid <= refill_start;
      refill_queue <= refill_start_queue;
      refill_addr <= list_head[refill_start_queue];
      refill_fix <= refill_start & append_link & (append_tail == list_head[refill_start_queue]);
      refill_fix_link <= alloc_index;
    end
  end

  // A one-entry list can be appended to in the cycle its entry is read for
  // the head register; the RAM then returns the old link, so take the new one.
  wire [QPOOL_W-1:0] refill_link = refill_fix ? refill_fix_link : pool_link_rd;

  // ---------------------------------------------------------------------
  // Queue registers
  // ---------------------------------------------------------------------
  genvar gr;
  generate
    for (gr = 0; gr < QUEUES; gr = gr + 1) begin : g_queue
      localparam [QUEUE_W-1:0] QI = gr;
      wire queue_pop = q_pop_valid & (q_pop_queue == QI);
      wire queue_direct = work_direct[QI[QUEUE_W-1:QTYPE_W]] & (work_qtype == QI[QTYPE_W-1:0]);
      wire queue_refill = refill_valid & (refill_queue == QI);
      wire queue_append = work_append[QI[QUEUE_W-1:QTYPE_W]] & (work_qtype == QI[QTYPE_W-1:0]);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          head_valid[gr] <= 1'b0;
          list_count[gr] <= {(QPOOL_W + 1) {1'b0}};
          list_head[gr]  <= {QPOOL_W{1'b0}};
          list_tail[gr]  <= {QPOOL_W{1'b0}};
        end else begin
          if (queue_pop) begin
            head_valid[gr] <= 1'b0;
          end
          if (queue_direct | queue_refill) begin
            head_valid[gr] <= 1'b1;
          end
          if (queue_refill) begin
            list_head[gr]  <= refill_link;
            list_count[gr] <= list_count[gr] - 1'b1;
          end
          if (queue_append) begin
            if (list_count[gr] == {(QPOOL_W + 1) {1'b0}}) begin
              list_head[gr] <= alloc_index;
            end
            list_tail[gr]  <= alloc_index;
            list_count[gr] <= list_count[gr] + 1'b1;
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
  // Command FIFO pointers
  // ---------------------------------------------------------------------
  // A request is written at the write pointer whether or not a copy is
  // admitted, so the write enable waits for no grant; only the pointer
  // moves on a grant. A full FIFO is never written.
  wire cmd_hi_write = adm_valid & adm_hi & (cmd_hi_count != QM_CMD_DEPTH[QM_CMD_CNT_W-1:0]);
  wire cmd_lo_write = adm_valid & !adm_hi & (cmd_lo_count != QM_CMD_DEPTH[QM_CMD_CNT_W-1:0]);

  always @(posedge clk) begin
    if (cmd_hi_write) begin
      cmd_hi[cmd_hi_wr] <= {adm_grant, adm_qtype, adm_entry};
    end
    if (cmd_lo_write) begin
      cmd_lo[cmd_lo_wr] <= {adm_grant, adm_qtype, adm_entry};
    end
    if (work_hi & !work_done) begin
      cmd_hi[cmd_hi_rd][QE_W+QTYPE_W+:PORT_MASK_W] <= work_left;
    end
    if (work_lo & !work_done) begin
      cmd_lo[cmd_lo_rd][QE_W+QTYPE_W+:PORT_MASK_W] <= work_left;
    end
  end

  wire hi_pop = work_hi & work_done;
  wire lo_pop = work_lo & work_done;
  wire go_hi = enq_go_valid & enq_go_hi;
  wire go_lo = enq_go_valid & !enq_go_hi;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_hi_rd    <= {CMD_PTR_W{1'b0}};
      cmd_hi_wr    <= {CMD_PTR_W{1'b0}};
      cmd_lo_rd    <= {CMD_PTR_W{1'b0}};
      cmd_lo_wr    <= {CMD_PTR_W{1'b0}};
      cmd_hi_count <= {QM_CMD_CNT_W{1'b0}};
      cmd_lo_count <= {QM_CMD_CNT_W{1'b0}};
      cmd_hi_go    <= {QM_CMD_CNT_W{1'b0}};
      cmd_lo_go    <= {QM_CMD_CNT_W{1'b0}};
    end else begin
      if (adm_push & adm_hi) begin
        cmd_hi_wr <= cmd_hi_wr + 1'b1;
      end
      if (adm_push & !adm_hi) begin
        cmd_lo_wr <= cmd_lo_wr + 1'b1;
      end
      if (hi_pop) begin
        cmd_hi_rd <= cmd_hi_rd + 1'b1;
      end
      if (lo_pop) begin
        cmd_lo_rd <= cmd_lo_rd + 1'b1;
      end
      cmd_hi_count <= cmd_hi_count + {{(QM_CMD_CNT_W - 1) {1'b0}}, adm_push & adm_hi} -
          {{(QM_CMD_CNT_W - 1) {1'b0}}, hi_pop};
      cmd_lo_count <= cmd_lo_count + {{(QM_CMD_CNT_W - 1) {1'b0}}, adm_push & !adm_hi} -
          {{(QM_CMD_CNT_W - 1) {1'b0}}, lo_pop};
      cmd_hi_go <= cmd_hi_go + {{(QM_CMD_CNT_W - 1) {1'b0}}, go_hi} -
          {{(QM_CMD_CNT_W - 1) {1'b0}}, hi_pop};
      cmd_lo_go <= cmd_lo_go + {{(QM_CMD_CNT_W - 1) {1'b0}}, go_lo} -
          {{(QM_CMD_CNT_W - 1) {1'b0}}, lo_pop};
    end
  end

endmodule
