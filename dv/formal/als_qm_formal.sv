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

  // The deeper proof keeps to the tracked queue's own type, so only its
  // command FIFO works
`ifdef ALS_QM_ONE_TYPE
  always @(*) assume (admission_qtype == tracked_qtype);
`endif

  // The third run keeps to one queue, the last in refill priority, with
  // one port and type, to reach two cycles deeper. Its bound of 14 cycles
  // does not reach the unit's longest sequence at this size: the queue
  // filling with the whole pool and draining twice, which spends the
  // never-used entries and wraps the free list, takes 24 cycles (its
  // cover). Induction (abc pdr) did not close on this harness in 16 min.
`ifdef ALS_QM_ONE_QUEUE
  always @(*) begin
    assume (tracked == QUEUES - 1);
    assume (admission_qtype == tracked_qtype);
    assume ((admission_mask & ~({{(PORT_MASK_W - 1) {1'b0}}, 1'b1} << tracked_port)) == {PORT_MASK_W{1'b0}});
  end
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
      assert (tracked_count <= (1 << POOL_W));
      if (tracked_nonempty) begin
        assert (tracked_count != 4'd0);
        assert (tracked_head[QE_W-1:2] == {(QE_W - 2) {1'b0}});
        assert (!tracked_head[0] || first_in);
        assert (!tracked_head[1] || (second_in && !first_in));
      end
    end
  end

  // No entry is lost: once every command is released and nothing has
  // been admitted, released or popped for six cycles, a queue that holds
  // an entry shows a head
  reg [2:0] still;
  wire busy = admission_valid || enqueue_go_valid || queue_pop_valid;
  always @(posedge clk) begin
    if (!rst_n) begin
      still <= 3'd0;
    end else begin
      still <= busy ? 3'd0 : (still == 3'd7 ? still : still + 3'd1);
    end
  end
  always @(posedge clk) begin
    if (rst_n && still >= 3'd6 && waiting_high == 5'd0 && waiting_low == 5'd0) begin
      assert (tracked_count == 4'd0 || tracked_nonempty);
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
