// Cell allocator and accounting. Ingress ports ask for cells and class
// charges one operation per cycle, decided here against the class quotas,
// the TT and PCF reserves and each port's pre-class reserve. Free cells
// come from a counter until every cell has been used once, then from a
// free list linked through the cell link table; a freed frame is spliced
// onto its tail whole.
module als_bm_alloc (
    clk,
    rst_n,
    acc_req,
    acc_op,
    acc_aclass,
    acc_n,
    acc_head,
    acc_tail,
    acc_done,
    acc_result,
    acc_cell,
    cfg_quota,
    cfg_rsv_tt,
    cfg_rsv_pcf,
    rel_free_valid,
    rel_free_head,
    rel_free_tail,
    rel_free_n,
    rel_free_class,
    splice_count,
    link_rd_busy,
    link_wr_busy,
    pop_rd_en,
    pop_rd_addr,
    link_rd_data,
    splice_wr_en,
    splice_wr_addr,
    splice_wr_data,
    link_block,
    sts_free_cells,
    sts_class_cells
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_bufsys.vh"

  input wire clk;
  input wire rst_n;
  input wire [ALL_PORTS-1:0] acc_req;
  input wire [ALL_PORTS*ACC_OP_W-1:0] acc_op;
  input wire [ALL_PORTS*ACLASS_W-1:0] acc_aclass;
  input wire [ALL_PORTS*FRAME_CELLS_W-1:0] acc_n;
  input wire [ALL_PORTS*CELL_W-1:0] acc_head;
  input wire [ALL_PORTS*CELL_W-1:0] acc_tail;
  output reg [ALL_PORTS-1:0] acc_done;
  output reg [ACC_RES_W-1:0] acc_result;
  output wire [CELL_W-1:0] acc_cell;
  input wire [4*CELL_COUNT_W-1:0] cfg_quota;
  input wire [CELL_COUNT_W-1:0] cfg_rsv_tt;
  input wire [CELL_COUNT_W-1:0] cfg_rsv_pcf;
  input wire rel_free_valid;
  input wire [CELL_W-1:0] rel_free_head;
  input wire [CELL_W-1:0] rel_free_tail;
  input wire [FRAME_CELLS_W-1:0] rel_free_n;
  input wire [CLASS_W-1:0] rel_free_class;
  output reg [SPLICE_W:0] splice_count;
  input wire link_rd_busy;
  input wire link_wr_busy;
  output wire pop_rd_en;
  output wire [CELL_W-1:0] pop_rd_addr;
  input wire [CELL_W-1:0] link_rd_data;
  output wire splice_wr_en;
  output wire [CELL_W-1:0] splice_wr_addr;
  output wire [CELL_W-1:0] splice_wr_data;
  output wire link_block;
  output wire [CELL_COUNT_W-1:0] sts_free_cells;
  output wire [4*CELL_COUNT_W-1:0] sts_class_cells;

  localparam CNT_W = CELL_COUNT_W;
  localparam SHARED_W = CELL_COUNT_W + 2;
  genvar gi;
  integer i;

  // Accounting state
  reg [CNT_W-1:0] free_cells;
  reg [CNT_W-1:0] class_cells[0:3];
  reg [PRE_W-1:0] pre_cells[0:ALL_PORTS-1];
  reg [PRE_RSV_SUM_W-1:0] pre_unused;

  // Reserves and quotas are registered on entry, because they feed the
  // reserve sums of the decided operation in the cycle they are used.
  reg [CELL_COUNT_W-1:0] rsv_tt;
  reg [CELL_COUNT_W-1:0] rsv_pcf;
  reg [4*CELL_COUNT_W-1:0] quota;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsv_tt  <= {CELL_COUNT_W{1'b0}};
      rsv_pcf <= {CELL_COUNT_W{1'b0}};
      quota   <= {(4 * CELL_COUNT_W) {1'b0}};
    end else begin
      rsv_tt  <= cfg_rsv_tt;
      rsv_pcf <= cfg_rsv_pcf;
      quota   <= cfg_quota;
    end
  end

  // Pick one request per cycle. The port picked last cycle is still
  // being decided, so it is masked.
  reg op_valid;
  reg [PORT_W-1:0] op_port;
  reg [ACC_OP_W-1:0] op_code;
  reg [ACLASS_W-1:0] op_aclass;
  reg [FRAME_CELLS_W-1:0] op_n;
  reg [CELL_W-1:0] op_head;
  reg [CELL_W-1:0] op_tail;
  reg [PORT_W-1:0] pick_ptr;

  wire [ALL_PORTS-1:0] pick_req = acc_req & ~({{(ALL_PORTS - 1) {1'b0}}, op_valid} << op_port);
  reg pick_found;
  reg [PORT_W-1:0] pick_port;
  reg pick_upper_found;
  reg [PORT_W-1:0] pick_upper;
  reg [PORT_W-1:0] pick_any;

  always @(*) begin
    pick_upper_found = 1'b0;
    pick_found = 1'b0;
    pick_upper = {PORT_W{1'b0}};
    pick_any = {PORT_W{1'b0}};
    for (i = ALL_PORTS - 1; i >= 0; i = i - 1) begin
      if (pick_req[i] && (i >= pick_ptr)) begin
        pick_upper_found = 1'b1;
        pick_upper = i[PORT_W-1:0];
      end
      if (pick_req[i]) begin
        pick_found = 1'b1;
        pick_any   = i[PORT_W-1:0];
      end
    end
    pick_port = pick_upper_found ? pick_upper : pick_any;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid  <= 1'b0;
      op_port   <= {PORT_W{1'b0}};
      op_code   <= ACC_STEP;
      op_aclass <= ACLASS_PRE;
      op_n      <= {FRAME_CELLS_W{1'b0}};
      op_head   <= {CELL_W{1'b0}};
      op_tail   <= {CELL_W{1'b0}};
      pick_ptr  <= {PORT_W{1'b0}};
    end else begin
      op_valid <= pick_found;
      if (pick_found) begin
        op_port   <= pick_port;
        op_code   <= acc_op[pick_port*ACC_OP_W+:ACC_OP_W];
        op_aclass <= acc_aclass[pick_port*ACLASS_W+:ACLASS_W];
        op_n      <= acc_n[pick_port*FRAME_CELLS_W+:FRAME_CELLS_W];
        op_head   <= acc_head[pick_port*CELL_W+:CELL_W];
        op_tail   <= acc_tail[pick_port*CELL_W+:CELL_W];
        pick_ptr  <= (pick_port == ALL_PORTS - 1) ? {PORT_W{1'b0}} : pick_port + 1'b1;
      end
    end
  end

  // Supply of free cells, filled from the never-used counter or the free list
  reg [CELL_W-1:0] supply_cell[0:SUPPLY_DEPTH-1];
  reg [SUPPLY_W-1:0] supply_rd;
  reg [SUPPLY_W-1:0] supply_wr;
  reg [SUPPLY_W:0] supply_count;
  reg [CELL_W:0] fresh_next;
  wire supply_ready = supply_count != 0;
  assign acc_cell = supply_cell[supply_rd];

  // Reserve and room of the decided operation
  wire [CNT_W-1:0] op_n_cnt = {{(CNT_W - FRAME_CELLS_W) {1'b0}}, op_n};
  wire [CNT_W-1:0] rel_n_cnt = {{(CNT_W - FRAME_CELLS_W) {1'b0}}, rel_free_n};
  wire [CLASS_W-1:0] op_class = op_aclass[CLASS_W-1:0];
  wire op_is_pre = op_aclass == ACLASS_PRE;
  wire [PRE_W-1:0] op_rsv = (op_port < FIRST_XGMII_PORT) ? PRE_RSV_1G : PRE_RSV_FAST;
  wire [PRE_W-1:0] op_pre = pre_cells[op_port];
  wire [PRE_W-1:0] op_pre_after = op_pre - op_n;
  wire [PRE_W-1:0] unused_before = (op_pre < op_rsv) ? op_rsv - op_pre : {PRE_W{1'b0}};
  wire [PRE_W-1:0] unused_after = (op_pre_after < op_rsv) ? op_rsv - op_pre_after : {PRE_W{1'b0}};
  wire [PRE_W-1:0] op_back_to_rsv = unused_after - unused_before;

  wire [CNT_W-1:0] used_tt = class_cells[CLASS_TT];
  wire [CNT_W-1:0] used_pcf = class_cells[CLASS_PCF];
  wire [CNT_W-1:0] unused_tt = (used_tt < rsv_tt) ? rsv_tt - used_tt : {CNT_W{1'b0}};
  wire [CNT_W-1:0] unused_pcf = (used_pcf < rsv_pcf) ? rsv_pcf - used_pcf : {CNT_W{1'b0}};

  // Cells nobody has reserved; a reconfigured reserve can make it negative
  wire signed [SHARED_W-1:0] shared = $signed(
      {2'b00, free_cells}
  ) - $signed(
      {2'b00, unused_tt}
  ) - $signed(
      {2'b00, unused_pcf}
  ) - $signed(
      {{(SHARED_W - PRE_RSV_SUM_W) {1'b0}}, pre_unused}
  );
  wire shared_positive = !shared[SHARED_W-1] && (shared != 0);

  wire [CNT_W-1:0] op_used = class_cells[op_class];
  wire [CNT_W-1:0] op_quota = quota[op_class*CNT_W+:CNT_W];
  wire [CNT_W-1:0] op_unused_rsv = (op_class == CLASS_TT) ? unused_tt :
      (op_class == CLASS_PCF) ? unused_pcf : {CNT_W{1'b0}};
  wire [CNT_W-1:0] op_take = (op_n_cnt < op_unused_rsv) ? op_n_cnt : op_unused_rsv;
  wire [CNT_W:0] op_used_plus = {1'b0, op_used} + {1'b0, op_n_cnt};
  wire signed [SHARED_W:0] charge_room = $signed(
      {shared[SHARED_W-1], shared}
  ) + $signed(
      {3'b000, op_take}
  ) - $signed(
      {{(SHARED_W + 1 - PRE_W) {1'b0}}, op_back_to_rsv}
  );

  wire step_class_ok = (op_used < op_quota) && ((op_unused_rsv != 0) || shared_positive);
  wire step_pre_ok = ((op_pre < op_rsv) ? (free_cells != 0) : shared_positive) &&
      (op_pre < PRE_MAX);
  wire charge_ok = (op_used_plus <= {1'b0, op_quota}) && !charge_room[SHARED_W];
  wire free_room = (splice_count <= SPLICE_DEPTH - 2) && !rel_free_valid;

  always @(*) begin
    acc_result = ACC_RETRY;
    case (op_code)
      ACC_STEP: begin
        if (op_is_pre) begin
          acc_result = (step_pre_ok && supply_ready) ? ACC_OK : ACC_RETRY;
        end else if (!step_class_ok) begin
          acc_result = ACC_DENY;
        end else begin
          acc_result = supply_ready ? ACC_OK : ACC_RETRY;
        end
      end
      ACC_CHARGE: acc_result = (charge_ok || op_is_pre) ? ACC_OK : ACC_DENY;
      default: acc_result = free_room ? ACC_OK : ACC_RETRY;
    endcase
    acc_done = {ALL_PORTS{1'b0}};
    acc_done[op_port] = op_valid;
  end

  wire done_ok = op_valid && (acc_result == ACC_OK);
  wire step_done = done_ok && (op_code == ACC_STEP);
  wire charge_done = done_ok && (op_code == ACC_CHARGE) && !op_is_pre;
  // Written out so the free count does not wait for the charge arithmetic
  wire free_done = op_valid && (op_code == ACC_FREE) && free_room;

  // Accounting update
  reg [CNT_W-1:0] class_add[0:3];
  reg [CNT_W-1:0] class_sub[0:3];
  always @(*) begin
    for (i = 0; i < 4; i = i + 1) begin
      class_add[i] = {CNT_W{1'b0}};
      class_sub[i] = {CNT_W{1'b0}};
      if (op_class == i[CLASS_W-1:0] && !op_is_pre) begin
        if (step_done) class_add[i] = 1;
        if (charge_done) class_add[i] = op_n_cnt;
        if (free_done) class_sub[i] = op_n_cnt;
      end
      if (rel_free_valid && rel_free_class == i[CLASS_W-1:0]) begin
        class_sub[i] = class_sub[i] + rel_n_cnt;
      end
    end
  end

  wire [CNT_W-1:0] free_add = (free_done ? op_n_cnt : {CNT_W{1'b0}}) +
      (rel_free_valid ? rel_n_cnt : {CNT_W{1'b0}});

  // The step decision comes late, so it picks between two finished sums
  // instead of entering the carry chain.
  wire [CNT_W-1:0] free_next = free_cells + free_add;
  wire [CNT_W-1:0] free_next_step = free_next - 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_cells <= CELLS;
      for (i = 0; i < 4; i = i + 1) begin
        class_cells[i] <= {CNT_W{1'b0}};
      end
      for (i = 0; i < ALL_PORTS; i = i + 1) begin
        pre_cells[i] <= {PRE_W{1'b0}};
      end
      pre_unused <= 8 * PRE_RSV_1G + 3 * PRE_RSV_FAST;
    end else begin
      free_cells <= step_done ? free_next_step : free_next;
      for (i = 0; i < 4; i = i + 1) begin
        class_cells[i] <= class_cells[i] + class_add[i] - class_sub[i];
      end
      if (op_is_pre) begin
        if (step_done) begin
          pre_cells[op_port] <= op_pre + 1'b1;
          pre_unused <= pre_unused - (op_pre < op_rsv);
        end
        if (free_done) begin
          pre_cells[op_port] <= op_pre_after;
          pre_unused <= pre_unused + op_back_to_rsv;
        end
      end else if (charge_done) begin
        pre_cells[op_port] <= op_pre_after;
        pre_unused <= pre_unused + op_back_to_rsv;
      end
    end
  end

  // Splice queue of freed chains
  reg [CELL_W-1:0] splice_head[0:SPLICE_DEPTH-1];
  reg [CELL_W-1:0] splice_tail[0:SPLICE_DEPTH-1];
  reg [FRAME_CELLS_W-1:0] splice_n[0:SPLICE_DEPTH-1];
  reg [SPLICE_W-1:0] splice_rd;
  reg [SPLICE_W-1:0] splice_wr;

  wire splice_push = free_done || rel_free_valid;
  wire [CELL_W-1:0] push_head = free_done ? op_head : rel_free_head;
  wire [CELL_W-1:0] push_tail = free_done ? op_tail : rel_free_tail;
  wire [FRAME_CELLS_W-1:0] push_n = free_done ? op_n : rel_free_n;
  wire [CNT_W-1:0] splice_n_cnt = {{(CNT_W - FRAME_CELLS_W) {1'b0}}, splice_n[splice_rd]};

  // Free list
  reg [CELL_W-1:0] list_head;
  reg [CELL_W-1:0] list_tail;
  reg [CNT_W-1:0] list_len;
  reg pop_pending;
  reg pop_keep;

  wire fresh_left = !fresh_next[CELL_W];
  wire supply_room = supply_count < SUPPLY_DEPTH;
  wire supply_pop = step_done;
  wire fresh_push = supply_room && fresh_left;
  wire list_pop = supply_room && !fresh_left && (list_len != 0) && !pop_pending && !link_rd_busy;
  wire supply_push = fresh_push || list_pop;

  assign pop_rd_en   = list_pop;
  assign pop_rd_addr = list_head;

  wire splice_go = (splice_count != 0) && !link_wr_busy;
  wire [CNT_W-1:0] len_after_pop = list_len - list_pop;
  wire splice_link = splice_go && (len_after_pop != 0);
  assign splice_wr_en = splice_link;
  assign splice_wr_addr = list_tail;
  assign splice_wr_data = splice_head[splice_rd];
  assign link_block = splice_count >= SPLICE_DEPTH - 2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      supply_rd <= {SUPPLY_W{1'b0}};
      supply_wr <= {SUPPLY_W{1'b0}};
      supply_count <= {(SUPPLY_W + 1) {1'b0}};
      fresh_next <= {(CELL_W + 1) {1'b0}};
      splice_rd <= {SPLICE_W{1'b0}};
      splice_wr <= {SPLICE_W{1'b0}};
      splice_count <= {(SPLICE_W + 1) {1'b0}};
      list_head <= {CELL_W{1'b0}};
      list_tail <= {CELL_W{1'b0}};
      list_len <= {CNT_W{1'b0}};
      pop_pending <= 1'b0;
      pop_keep <= 1'b0;
    end else begin
      // supply queue
      if (supply_push) begin
        supply_wr <= supply_wr + 1'b1;
      end
      if (supply_pop) begin
        supply_rd <= supply_rd + 1'b1;
      end
      supply_count <= supply_count + supply_push - supply_pop;
      if (fresh_push) begin
        fresh_next <= fresh_next + 1'b1;
      end

      // splice queue
      if (splice_push) begin
        splice_wr <= splice_wr + 1'b1;
      end
      if (splice_go) begin
        splice_rd <= splice_rd + 1'b1;
      end
      splice_count <= splice_count + splice_push - splice_go;

      // free list; a pop leaves the old head until the link read returns
      pop_pending <= list_pop;
      pop_keep <= list_pop && (list_len > 1);
      list_len <= len_after_pop + (splice_go ? splice_n_cnt : {CNT_W{1'b0}});
      if (splice_go) begin
        list_tail <= splice_tail[splice_rd];
        if (len_after_pop == 0) begin
          list_head <= splice_head[splice_rd];
        end
      end
      if (pop_pending && pop_keep) begin
        list_head <= link_rd_data;
      end
    end
  end

  // Queue storage needs no reset
  always @(posedge clk) begin
    if (supply_push) begin
      supply_cell[supply_wr] <= fresh_push ? fresh_next[CELL_W-1:0] : list_head;
    end
    if (splice_push) begin
      splice_head[splice_wr] <= push_head;
      splice_tail[splice_wr] <= push_tail;
      splice_n[splice_wr] <= push_n;
    end
  end

  assign sts_free_cells = free_cells;
  generate
    for (gi = 0; gi < 4; gi = gi + 1) begin : g_sts
      assign sts_class_cells[gi*CNT_W+:CNT_W] = class_cells[gi];
    end
  endgenerate

endmodule
