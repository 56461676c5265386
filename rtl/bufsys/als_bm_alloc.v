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
    acc_class,
    acc_cells,
    acc_head,
    acc_tail,
    acc_done,
    acc_result,
    acc_cell,
    cfg_quota,
    cfg_rsv_tt,
    cfg_rsv_pcf,
    release_free_valid,
    release_free_head,
    release_free_tail,
    release_free_cells,
    release_free_class,
    splice_count,
    link_read_busy,
    link_write_busy,
    pop_read_en,
    pop_read_address,
    link_read_data,
    splice_write_en,
    splice_write_address,
    splice_write_data,
    link_block,
    status_free_cells,
    status_class_cells
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_bufsys.vh"

  // Cell index width, narrowed only by the formal harness
  parameter CELL_ADDR_W = CELL_W;
  localparam [CELL_COUNT_W-1:0] CELL_TOTAL = 1 << CELL_ADDR_W;

  input wire clk;
  input wire rst_n;
  input wire [ALL_PORTS-1:0] acc_req;
  input wire [ALL_PORTS*ACC_OP_W-1:0] acc_op;
  input wire [ALL_PORTS*ACLASS_W-1:0] acc_class;
  input wire [ALL_PORTS*FRAME_CELLS_W-1:0] acc_cells;
  input wire [ALL_PORTS*CELL_ADDR_W-1:0] acc_head;
  input wire [ALL_PORTS*CELL_ADDR_W-1:0] acc_tail;
  output reg [ALL_PORTS-1:0] acc_done;
  output reg [ACC_RESULT_W-1:0] acc_result;
  output reg [CELL_ADDR_W-1:0] acc_cell;
  input wire [4*CELL_COUNT_W-1:0] cfg_quota;
  input wire [CELL_COUNT_W-1:0] cfg_rsv_tt;
  input wire [CELL_COUNT_W-1:0] cfg_rsv_pcf;
  input wire release_free_valid;
  input wire [CELL_ADDR_W-1:0] release_free_head;
  input wire [CELL_ADDR_W-1:0] release_free_tail;
  input wire [FRAME_CELLS_W-1:0] release_free_cells;
  input wire [CLASS_W-1:0] release_free_class;
  output reg [SPLICE_W:0] splice_count;
  input wire link_read_busy;
  input wire link_write_busy;
  output wire pop_read_en;
  output wire [CELL_ADDR_W-1:0] pop_read_address;
  input wire [CELL_ADDR_W-1:0] link_read_data;
  output wire splice_write_en;
  output wire [CELL_ADDR_W-1:0] splice_write_address;
  output wire [CELL_ADDR_W-1:0] splice_write_data;
  output wire link_block;
  output wire [CELL_COUNT_W-1:0] status_free_cells;
  output wire [4*CELL_COUNT_W-1:0] status_class_cells;

  localparam COUNT_W = CELL_COUNT_W;
  localparam PRE_UNUSED_RESET = FIRST_XGMII_PORT * PRE_RSV_1G + (ALL_PORTS - FIRST_XGMII_PORT) * PRE_RSV_FAST;
  genvar gi;
  integer i;

  // Reserves are registered on entry, because they start the long sums of
  // the shared bounds. The quotas go straight into their headroom.
  reg [CELL_COUNT_W-1:0] reserve_tt;
  reg [CELL_COUNT_W-1:0] reserve_pcf;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserve_tt  <= {CELL_COUNT_W{1'b0}};
      reserve_pcf <= {CELL_COUNT_W{1'b0}};
    end else begin
      reserve_tt  <= cfg_rsv_tt;
      reserve_pcf <= cfg_rsv_pcf;
    end
  end

  // Accounting state
  reg [COUNT_W-1:0] free_cells;
  reg [COUNT_W-1:0] class_cells[0:3];
  reg [PRE_W-1:0] pre_cells[0:ALL_PORTS-1];
  reg [PRE_RSV_SUM_W-1:0] pre_unused;

  // Per-port request buses padded to every value of a port number, so
  // no index can pass their end
  localparam PORT_SLOTS = 1 << PORT_W;
  localparam PAD = PORT_SLOTS - ALL_PORTS;
  wire [PORT_SLOTS*ACC_OP_W-1:0] acc_op_slots = {{(PAD * ACC_OP_W) {1'b0}}, acc_op};
  wire [PORT_SLOTS*ACLASS_W-1:0] acc_class_slots = {{(PAD * ACLASS_W) {1'b0}}, acc_class};
  wire [PORT_SLOTS*FRAME_CELLS_W-1:0] acc_cells_slots = {{(PAD * FRAME_CELLS_W) {1'b0}}, acc_cells};
  wire [PORT_SLOTS*CELL_ADDR_W-1:0] acc_head_slots = {{(PAD * CELL_ADDR_W) {1'b0}}, acc_head};
  wire [PORT_SLOTS*CELL_ADDR_W-1:0] acc_tail_slots = {{(PAD * CELL_ADDR_W) {1'b0}}, acc_tail};
  wire [PORT_SLOTS*PRE_W-1:0] pre_cells_slots;
  generate
    for (gi = 0; gi < PORT_SLOTS; gi = gi + 1) begin : g_pre_slots
      if (gi < ALL_PORTS) begin : g_port
        assign pre_cells_slots[gi*PRE_W+:PRE_W] = pre_cells[gi];
      end else begin : g_none
        assign pre_cells_slots[gi*PRE_W+:PRE_W] = {PRE_W{1'b0}};
      end
    end
  endgenerate

  // Pick one request per cycle. The ports picked in the last two cycles
  // are still being decided or answered, so they are masked.
  reg operation_valid;
  reg [PORT_W-1:0] operation_port;
  reg [CELL_ADDR_W-1:0] operation_head;
  reg [CELL_ADDR_W-1:0] operation_tail;
  reg [FRAME_CELLS_W-1:0] operation_cells;
  reg [PORT_W-1:0] pick_pointer;

  wire [ALL_PORTS-1:0] pick_request = acc_req & ~acc_done &
      ~({{(ALL_PORTS - 1) {1'b0}}, operation_valid} << operation_port);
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
      if (pick_request[i] && (i >= pick_pointer)) begin
        pick_upper_found = 1'b1;
        pick_upper = i[PORT_W-1:0];
      end
      if (pick_request[i]) begin
        pick_found = 1'b1;
        pick_any   = i[PORT_W-1:0];
      end
    end
    pick_port = pick_upper_found ? pick_upper : pick_any;
  end

  wire [ACC_OP_W-1:0] pick_code = acc_op_slots[pick_port*ACC_OP_W+:ACC_OP_W];
  wire [ACLASS_W-1:0] pick_account_class = acc_class_slots[pick_port*ACLASS_W+:ACLASS_W];
  wire [FRAME_CELLS_W-1:0] pick_cells = acc_cells_slots[pick_port*FRAME_CELLS_W+:FRAME_CELLS_W];
  wire [CLASS_W-1:0] pick_class = pick_account_class[CLASS_W-1:0];
  wire pick_is_pre = pick_account_class == ACLASS_PRE;
  wire pick_step = pick_code == ACC_STEP;
  wire pick_charge = pick_code == ACC_CHARGE;
  wire pick_free = !pick_step && !pick_charge;

  // The pre-class count of the port is read at the pick. The port's own
  // operations are the only ones that change it, and the port is masked
  // until its answer is out.
  wire [PRE_W-1:0] pick_pre = pre_cells_slots[pick_port*PRE_W+:PRE_W];
  wire [PRE_W-1:0] pick_reserve = (pick_port < FIRST_XGMII_PORT) ? PRE_RSV_1G : PRE_RSV_FAST;

  // Of n pre-class cells given back, back return to the port's reserve
  // and n - back leave the part above it:
  //   pre < reserve             back = n
  //   pre - reserve >= n        back = 0
  //   otherwise                 back = reserve + n - pre
  // The three differences are formed side by side.
  wire [PRE_W:0] pick_cells_wide = {{(PRE_W + 1 - FRAME_CELLS_W) {1'b0}}, pick_cells};
  wire [PRE_W:0] pick_over = {1'b0, pick_pre} - {1'b0, pick_reserve};
  wire [PRE_W:0] pick_back_middle = {1'b0, pick_reserve} + pick_cells_wide - {1'b0, pick_pre};
  wire [PRE_W:0] pick_minus_back_middle = {1'b0, pick_pre} - {1'b0, pick_reserve} - pick_cells_wide;
  wire pick_pre_below = pick_over[PRE_W];
  wire pick_pre_over_cells = pick_back_middle[PRE_W] || (pick_back_middle == {(PRE_W + 1) {1'b0}});
  wire [FRAME_CELLS_W-1:0] pick_cells_less_back = pick_pre_below ? {FRAME_CELLS_W{1'b0}} :
      pick_pre_over_cells ? pick_cells : pick_over[FRAME_CELLS_W-1:0];
  wire [FRAME_CELLS_W-1:0] pick_back = pick_pre_below ? pick_cells :
      pick_pre_over_cells ? {FRAME_CELLS_W{1'b0}} : pick_back_middle[FRAME_CELLS_W-1:0];

  // Change of every count if the operation goes through. A cell of a
  // class whose reserve room is in a shared bound moves free and the room
  // alike, so that bound stays.
  wire [PENDING_W-1:0] pick_cells_change = {{(PENDING_W - FRAME_CELLS_W) {1'b0}}, pick_cells};
  wire [PENDING_W-1:0] pick_back_change = {{(PENDING_W - FRAME_CELLS_W) {1'b0}}, pick_back};
  wire [PENDING_W-1:0] pick_less_back_change = {
    {(PENDING_W - FRAME_CELLS_W) {1'b0}}, pick_cells_less_back
  };
  wire [PENDING_W-1:0] pick_minus_back_change = pick_pre_below ? -pick_cells_change :
      pick_pre_over_cells ? {PENDING_W{1'b0}} :
      {{(PENDING_W - PRE_W - 1) {pick_minus_back_middle[PRE_W]}}, pick_minus_back_middle};
  wire [PENDING_W-1:0] one_change = {{(PENDING_W - 1) {1'b0}}, 1'b1};
  wire [PENDING_W-1:0] zero_change = {PENDING_W{1'b0}};
  wire [PENDING_W-1:0] minus_one_change = {PENDING_W{1'b1}};

  reg [PENDING_W-1:0] pick_effect_free;
  reg [PENDING_W-1:0] pick_effect_pre_unused;
  reg [PENDING_W-1:0] pick_effect_class[0:3];
  reg [PENDING_W-1:0] pick_effect_shared[0:3];
  reg pick_in_bound;

  always @(*) begin
    pick_effect_free = zero_change;
    pick_effect_pre_unused = zero_change;
    if (pick_step) begin
      pick_effect_free = minus_one_change;
      if (pick_is_pre && pick_pre_below) begin
        pick_effect_pre_unused = minus_one_change;
      end
    end else if (pick_free) begin
      pick_effect_free = pick_cells_change;
      if (pick_is_pre) begin
        pick_effect_pre_unused = pick_back_change;
      end
    end else if (!pick_is_pre) begin
      pick_effect_pre_unused = pick_back_change;
    end

    for (i = 0; i < 4; i = i + 1) begin
      pick_effect_class[i] = zero_change;
      if (!pick_is_pre && (pick_class == i[CLASS_W-1:0])) begin
        pick_effect_class[i] = pick_step ? one_change : pick_free ? -pick_cells_change : pick_cells_change;
      end

      pick_in_bound = !pick_is_pre && (((pick_class == CLASS_TT) && i[0]) || ((pick_class == CLASS_PCF) && i[1]));
      if (pick_step) begin
        pick_effect_shared[i] = (pick_is_pre ? !pick_pre_below : !pick_in_bound) ? minus_one_change : zero_change;
      end else if (pick_free) begin
        pick_effect_shared[i] = pick_is_pre ? pick_less_back_change : pick_in_bound ? zero_change : pick_cells_change;
      end else if (!pick_is_pre) begin
        pick_effect_shared[i] = pick_in_bound ? pick_less_back_change : pick_minus_back_change;
      end else begin
        pick_effect_shared[i] = zero_change;
      end
    end
  end

  // Operation terms registered at the pick
  reg operation_step_pre;
  reg operation_step_class;
  reg operation_charge_class;
  reg operation_charge_pre;
  reg operation_free;
  reg operation_free_pre;
  reg [3:0] operation_class_select;
  reg [3:0] operation_charge_bounds;
  reg operation_pre_below;
  reg operation_pre_full;
  reg [FRAME_CELLS_W-1:0] operation_add;
  reg [FRAME_CELLS_W-1:0] operation_back;
  reg [FRAME_CELLS_W-1:0] operation_cells_less_back;
  reg [PRE_W-1:0] operation_pre_step;
  reg [PRE_W-1:0] operation_pre_after;
  reg [PENDING_W-1:0] operation_effect_free;
  reg [PENDING_W-1:0] operation_effect_pre_unused;
  reg [PENDING_W-1:0] operation_effect_class[0:3];
  reg [PENDING_W-1:0] operation_effect_shared[0:3];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      operation_valid             <= 1'b0;
      operation_port              <= {PORT_W{1'b0}};
      operation_head              <= {CELL_ADDR_W{1'b0}};
      operation_tail              <= {CELL_ADDR_W{1'b0}};
      operation_cells             <= {FRAME_CELLS_W{1'b0}};
      operation_step_pre          <= 1'b0;
      operation_step_class        <= 1'b0;
      operation_charge_class      <= 1'b0;
      operation_charge_pre        <= 1'b0;
      operation_free              <= 1'b0;
      operation_free_pre          <= 1'b0;
      operation_class_select      <= 4'b0000;
      operation_charge_bounds     <= 4'b0000;
      operation_pre_below         <= 1'b0;
      operation_pre_full          <= 1'b0;
      operation_add               <= {FRAME_CELLS_W{1'b0}};
      operation_back              <= {FRAME_CELLS_W{1'b0}};
      operation_cells_less_back   <= {FRAME_CELLS_W{1'b0}};
      operation_pre_step          <= {PRE_W{1'b0}};
      operation_pre_after         <= {PRE_W{1'b0}};
      operation_effect_free       <= {PENDING_W{1'b0}};
      operation_effect_pre_unused <= {PENDING_W{1'b0}};
      for (i = 0; i < 4; i = i + 1) begin
        operation_effect_class[i]  <= {PENDING_W{1'b0}};
        operation_effect_shared[i] <= {PENDING_W{1'b0}};
      end
      pick_pointer <= {PORT_W{1'b0}};
    end else begin
      operation_valid <= pick_found;
      if (pick_found) begin
        operation_port <= pick_port;
        operation_head <= acc_head_slots[pick_port*CELL_ADDR_W+:CELL_ADDR_W];
        operation_tail <= acc_tail_slots[pick_port*CELL_ADDR_W+:CELL_ADDR_W];
        operation_cells <= pick_cells;
        operation_step_pre <= pick_step && pick_is_pre;
        operation_step_class <= pick_step && !pick_is_pre;
        operation_charge_class <= pick_charge && !pick_is_pre;
        operation_charge_pre <= pick_charge && pick_is_pre;
        operation_free <= pick_free;
        operation_free_pre <= pick_free && pick_is_pre;
        operation_class_select <= pick_is_pre ? 4'b0000 : 4'b0001 << pick_class;
        // bounds that hold the class's own unused reserve
        operation_charge_bounds     <= (pick_class == CLASS_TT) ? 4'b0101 :
            (pick_class == CLASS_PCF) ? 4'b0011 : 4'b1111;
        operation_pre_below <= pick_pre_below;
        operation_pre_full <= pick_pre >= PRE_MAX;
        operation_add <= pick_step ? {{(FRAME_CELLS_W - 1) {1'b0}}, 1'b1} : pick_cells;
        operation_back <= pick_back;
        operation_cells_less_back <= pick_cells_less_back;
        operation_pre_step <= pick_pre + 1'b1;
        operation_pre_after <= pick_pre - {{(PRE_W - FRAME_CELLS_W) {1'b0}}, pick_cells};
        operation_effect_free <= pick_effect_free;
        operation_effect_pre_unused <= pick_effect_pre_unused;
        for (i = 0; i < 4; i = i + 1) begin
          operation_effect_class[i]  <= pick_effect_class[i];
          operation_effect_shared[i] <= pick_effect_shared[i];
        end
        pick_pointer <= (pick_port == ALL_PORTS - 1) ? {PORT_W{1'b0}} : pick_port + 1'b1;
      end
    end
  end

  // Supply of free cells, filled from the never-used counter or the free list
  reg [CELL_ADDR_W-1:0] supply_cell[0:SUPPLY_DEPTH-1];
  reg [SUPPLY_W-1:0] supply_read;
  reg [SUPPLY_W-1:0] supply_write;
  reg [SUPPLY_W:0] supply_count;
  reg [CELL_ADDR_W:0] fresh_next;
  wire supply_ready = supply_count != 0;
  wire [CELL_ADDR_W-1:0] supply_head = supply_cell[supply_read];

  // The counts are kept as a base that lags one cycle and the pending
  // change of the cycle before. A decision only selects the next pending
  // change, and the base and its headroom are summed from registers, so
  // no adder waits for a decision.
  reg [PENDING_W-1:0] pending_free;
  reg [PENDING_W-1:0] pending_pre_unused;
  reg [PENDING_W-1:0] pending_class[0:3];
  reg [PENDING_W-1:0] pending_shared[0:3];

  // Headroom of the current counts, less the pending change, clipped to
  // PENDING_W bits:
  //   quota_clip[c]   quota - cells of class c
  //   reserve_clip_*  registered reserve - cells of TT, likewise PCF
  //   shared_clip[b]  free - pre_unused, less the TT reserve room when
  //                   b[0] and the PCF reserve room when b[1]
  //   free_clip       free
  // shared is the least of the four shared bounds, because an unused
  // reserve is the larger of 0 and its room. Each rule of the accounting
  // table is then a sign test of headroom + pending + an operation term.
  // A pending change and an operation term together stay within 100 cells,
  // so a headroom clipped to 255 or -256 gives every test the same sign.
  reg [PENDING_W-1:0] quota_clip[0:3];
  reg [PENDING_W-1:0] reserve_clip_tt;
  reg [PENDING_W-1:0] reserve_clip_pcf;
  reg [PENDING_W-1:0] shared_clip[0:3];
  reg [PENDING_W-1:0] free_clip;

  localparam TEST_W = PENDING_W + 1;

  function [TEST_W-1:0] widen;
    input [PENDING_W-1:0] value;
    begin
      widen = {value[PENDING_W-1], value};
    end
  endfunction

  function [PENDING_W-1:0] clip;
    input [HEADROOM_W-1:0] value;
    begin
      if (value[HEADROOM_W-1:PENDING_W-1] == {(HEADROOM_W - PENDING_W + 1) {1'b0}} ||
          value[HEADROOM_W-1:PENDING_W-1] == {(HEADROOM_W - PENDING_W + 1) {1'b1}}) begin
        clip = value[PENDING_W-1:0];
      end else begin
        clip = {value[HEADROOM_W-1], {(PENDING_W - 1) {!value[HEADROOM_W-1]}}};
      end
    end
  endfunction

  // Tests of the decided operation
  wire [TEST_W-1:0] add_term = {{(TEST_W - FRAME_CELLS_W) {1'b0}}, operation_add};
  wire [TEST_W-1:0] back_term = {{(TEST_W - FRAME_CELLS_W) {1'b0}}, operation_back};
  wire [TEST_W-1:0] less_back_term = {{(TEST_W - FRAME_CELLS_W) {1'b0}}, operation_cells_less_back};
  wire [TEST_W-1:0] one_term = {{(TEST_W - 1) {1'b0}}, 1'b1};

  wire [3:0] quota_fits;
  wire [3:0] shared_above_zero;
  wire [3:0] shared_takes_cells;
  wire [3:0] shared_takes_back;
  generate
    for (gi = 0; gi < 4; gi = gi + 1) begin : g_tests
      wire [TEST_W-1:0] quota_left = widen(quota_clip[gi]) - widen(pending_class[gi]) - add_term;
      wire [TEST_W-1:0] shared_less_one = widen(
          shared_clip[gi]
      ) + widen(
          pending_shared[gi]
      ) - one_term;
      wire [TEST_W-1:0] shared_with_cells = widen(
          shared_clip[gi]
      ) + widen(
          pending_shared[gi]
      ) + less_back_term;
      wire [TEST_W-1:0] shared_less_back = widen(
          shared_clip[gi]
      ) + widen(
          pending_shared[gi]
      ) - back_term;
      assign quota_fits[gi] = !quota_left[TEST_W-1];
      assign shared_above_zero[gi] = !shared_less_one[TEST_W-1];
      assign shared_takes_cells[gi] = !shared_with_cells[TEST_W-1];
      assign shared_takes_back[gi] = !shared_less_back[TEST_W-1];
    end
  endgenerate

  wire [TEST_W-1:0] free_less_one = widen(free_clip) + widen(pending_free) - one_term;
  wire [TEST_W-1:0] tt_reserve_less_one = widen(
      reserve_clip_tt
  ) - widen(
      pending_class[CLASS_TT]
  ) - one_term;
  wire [TEST_W-1:0] pcf_reserve_less_one = widen(
      reserve_clip_pcf
  ) - widen(
      pending_class[CLASS_PCF]
  ) - one_term;
  wire free_nonzero = !free_less_one[TEST_W-1];
  wire tt_reserve_left = !tt_reserve_less_one[TEST_W-1];
  wire pcf_reserve_left = !pcf_reserve_less_one[TEST_W-1];

  // Rules of the accounting table. A charge of cells to a class needs the
  // shared count plus the lesser of the cells and the class's unused reserve
  // to cover the cells going back, so both sums must cover them, and shared
  // plus that unused reserve is the least of the bounds keeping its room.
  wire shared_positive = &shared_above_zero;
  wire quota_ok = |(quota_fits & operation_class_select);
  wire reserve_ok = (operation_class_select[CLASS_TT] && tt_reserve_left) ||
      (operation_class_select[CLASS_PCF] && pcf_reserve_left);
  wire step_class_ok = quota_ok && (reserve_ok || shared_positive);
  wire step_pre_ok = (operation_pre_below ? free_nonzero : shared_positive) && !operation_pre_full;
  wire charge_ok = quota_ok && (&shared_takes_cells) && (&(shared_takes_back | ~operation_charge_bounds));
  wire splice_room = (splice_count <= SPLICE_DEPTH - 2) && !release_free_valid;

  wire step_pre_go = operation_step_pre && step_pre_ok && supply_ready;
  wire step_class_go = operation_step_class && step_class_ok && supply_ready;
  wire charge_go = operation_charge_class && charge_ok;
  wire free_go = operation_free && splice_room;
  wire operation_denied = (operation_step_class && !step_class_ok) || (operation_charge_class && !charge_ok);

  wire [ACC_RESULT_W-1:0] operation_result = (step_pre_go || step_class_go || charge_go || free_go ||
      operation_charge_pre) ? ACC_OK : operation_denied ? ACC_DENY : ACC_RETRY;

  // The answer is registered, so the decision does not reach the ingress
  // logic in the same cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_done   <= {ALL_PORTS{1'b0}};
      acc_result <= ACC_RETRY;
      acc_cell   <= {CELL_ADDR_W{1'b0}};
    end else begin
      acc_done   <= {{(ALL_PORTS - 1) {1'b0}}, operation_valid} << operation_port;
      acc_result <= operation_result;
      acc_cell   <= supply_head;
    end
  end

  wire step_done = operation_valid && (step_pre_go || step_class_go);
  wire charge_done = operation_valid && charge_go;
  wire free_done = operation_valid && free_go;
  wire operation_applies = operation_valid && (step_pre_go || step_class_go || charge_go || free_go);

  // Pending change of this cycle: a freed frame of the frame table plus
  // the decided operation when it goes through. The ingress free waits
  // while the frame table frees, so the two never meet.
  wire [PENDING_W-1:0] release_change = release_free_valid ?
      {{(PENDING_W - FRAME_CELLS_W) {1'b0}}, release_free_cells} : zero_change;
  wire [3:0] release_in_bound;
  generate
    for (gi = 0; gi < 4; gi = gi + 1) begin : g_release_bound
      assign release_in_bound[gi] = ((release_free_class == CLASS_TT) && ((gi & 1) != 0)) ||
          ((release_free_class == CLASS_PCF) && ((gi & 2) != 0));
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_free <= {PENDING_W{1'b0}};
      pending_pre_unused <= {PENDING_W{1'b0}};
      for (i = 0; i < 4; i = i + 1) begin
        pending_class[i]  <= {PENDING_W{1'b0}};
        pending_shared[i] <= {PENDING_W{1'b0}};
      end
    end else begin
      pending_free <= release_change + (operation_applies ? operation_effect_free : zero_change);
      pending_pre_unused <= operation_applies ? operation_effect_pre_unused : zero_change;
      for (i = 0; i < 4; i = i + 1) begin
        pending_class[i] <= ((release_free_class == i[CLASS_W-1:0]) ? -release_change : zero_change) +
            (operation_applies ? operation_effect_class[i] : zero_change);
        pending_shared[i] <= (release_in_bound[i] ? zero_change : release_change) +
            (operation_applies ? operation_effect_shared[i] : zero_change);
      end
    end
  end

  // Base of the next cycle and its headroom, from registers only
  function [HEADROOM_W-1:0] count_term;
    input [COUNT_W-1:0] value;
    begin
      count_term = {{(HEADROOM_W - COUNT_W) {1'b0}}, value};
    end
  endfunction

  function [HEADROOM_W-1:0] pending_term;
    input [PENDING_W-1:0] value;
    begin
      pending_term = {{(HEADROOM_W - PENDING_W) {value[PENDING_W-1]}}, value};
    end
  endfunction

  wire [HEADROOM_W-1:0] pre_unused_term = {{(HEADROOM_W - PRE_RSV_SUM_W) {1'b0}}, pre_unused};
  wire [HEADROOM_W-1:0] pre_unused_pending = pending_term(pending_pre_unused);
  wire [HEADROOM_W-1:0] tt_room_base = count_term(reserve_tt) - count_term(class_cells[CLASS_TT]);
  wire [HEADROOM_W-1:0] pcf_room_base = count_term(
      reserve_pcf
  ) - count_term(
      class_cells[CLASS_PCF]
  );
  wire [HEADROOM_W-1:0] free_full = count_term(free_cells) + pending_term(pending_free);
  reg [HEADROOM_W-1:0] class_full[0:3];
  always @(*) begin
    for (i = 0; i < 4; i = i + 1) begin
      class_full[i] = count_term(class_cells[i]) + pending_term(pending_class[i]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_cells <= CELL_TOTAL;
      pre_unused <= PRE_UNUSED_RESET;
      free_clip <= {1'b0, {(PENDING_W - 1) {1'b1}}};
      reserve_clip_tt <= {PENDING_W{1'b0}};
      reserve_clip_pcf <= {PENDING_W{1'b0}};
      for (i = 0; i < 4; i = i + 1) begin
        class_cells[i] <= {COUNT_W{1'b0}};
        quota_clip[i]  <= {PENDING_W{1'b0}};
        shared_clip[i] <= {1'b0, {(PENDING_W - 1) {1'b1}}};
      end
    end else begin
      free_cells <= free_full[COUNT_W-1:0];
      pre_unused <= pre_unused + pending_pre_unused[PRE_RSV_SUM_W-1:0];
      free_clip <= clip(free_full);
      reserve_clip_tt <= clip(tt_room_base - pending_term(pending_class[CLASS_TT]));
      reserve_clip_pcf <= clip(pcf_room_base - pending_term(pending_class[CLASS_PCF]));
      for (i = 0; i < 4; i = i + 1) begin
        class_cells[i] <= class_full[i][COUNT_W-1:0];
        quota_clip[i] <= clip(
            count_term(
                cfg_quota[i*CELL_COUNT_W+:CELL_COUNT_W]
            ) - count_term(
                class_cells[i]
            ) - pending_term(
                pending_class[i])
        );
        shared_clip[i] <= clip(
            count_term(
                free_cells
            ) - pre_unused_term - (i[0] ? tt_room_base : {HEADROOM_W{1'b0}}) -
                (i[1] ? pcf_room_base : {HEADROOM_W{1'b0}}) + pending_term(
                pending_shared[i])
        );
      end
    end
  end

  // Pre-class cells of the ports
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < ALL_PORTS; i = i + 1) begin
        pre_cells[i] <= {PRE_W{1'b0}};
      end
    end else begin
      if (step_done && operation_step_pre) begin
        pre_cells[operation_port] <= operation_pre_step;
      end
      if (charge_done || (free_done && operation_free_pre)) begin
        pre_cells[operation_port] <= operation_pre_after;
      end
    end
  end

  // Splice queue of freed chains
  reg [CELL_ADDR_W-1:0] splice_head[0:SPLICE_DEPTH-1];
  reg [CELL_ADDR_W-1:0] splice_tail[0:SPLICE_DEPTH-1];
  reg [FRAME_CELLS_W-1:0] splice_cells[0:SPLICE_DEPTH-1];
  reg [SPLICE_W-1:0] splice_read;
  reg [SPLICE_W-1:0] splice_write;

  wire splice_push = free_done || release_free_valid;
  wire [CELL_ADDR_W-1:0] push_head = free_done ? operation_head : release_free_head;
  wire [CELL_ADDR_W-1:0] push_tail = free_done ? operation_tail : release_free_tail;
  wire [FRAME_CELLS_W-1:0] push_cells = free_done ? operation_cells : release_free_cells;
  wire [COUNT_W-1:0] splice_cells_count = {
    {(COUNT_W - FRAME_CELLS_W) {1'b0}}, splice_cells[splice_read]
  };

  // Free list
  reg [CELL_ADDR_W-1:0] list_head;
  reg [CELL_ADDR_W-1:0] list_tail;
  reg [COUNT_W-1:0] list_length;
  reg pop_pending;
  reg pop_keep;

  wire fresh_left = !fresh_next[CELL_ADDR_W];
  wire supply_room = supply_count < SUPPLY_DEPTH;
  wire supply_pop = step_done;
  wire fresh_push = supply_room && fresh_left;
  wire list_pop = supply_room && !fresh_left && (list_length != 0) && !pop_pending && !link_read_busy;
  wire supply_push = fresh_push || list_pop;

  assign pop_read_en = list_pop;
  assign pop_read_address = list_head;

  wire splice_go = (splice_count != 0) && !link_write_busy;
  wire [COUNT_W-1:0] length_after_pop = list_length - list_pop;
  wire splice_link = splice_go && (length_after_pop != 0);
  assign splice_write_en = splice_link;
  assign splice_write_address = list_tail;
  assign splice_write_data = splice_head[splice_read];
  assign link_block = splice_count >= SPLICE_DEPTH - 2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      supply_read <= {SUPPLY_W{1'b0}};
      supply_write <= {SUPPLY_W{1'b0}};
      supply_count <= {(SUPPLY_W + 1) {1'b0}};
      fresh_next <= {(CELL_ADDR_W + 1) {1'b0}};
      splice_read <= {SPLICE_W{1'b0}};
      splice_write <= {SPLICE_W{1'b0}};
      splice_count <= {(SPLICE_W + 1) {1'b0}};
      list_head <= {CELL_ADDR_W{1'b0}};
      list_tail <= {CELL_ADDR_W{1'b0}};
      list_length <= {COUNT_W{1'b0}};
      pop_pending <= 1'b0;
      pop_keep <= 1'b0;
    end else begin
      // supply queue
      if (supply_push) begin
        supply_write <= supply_write + 1'b1;
      end
      if (supply_pop) begin
        supply_read <= supply_read + 1'b1;
      end
      supply_count <= supply_count + supply_push - supply_pop;
      if (fresh_push) begin
        fresh_next <= fresh_next + 1'b1;
      end

      // splice queue
      if (splice_push) begin
        splice_write <= splice_write + 1'b1;
      end
      if (splice_go) begin
        splice_read <= splice_read + 1'b1;
      end
      splice_count <= splice_count + splice_push - splice_go;

      // free list; a pop leaves the old head until the link read returns
      pop_pending <= list_pop;
      pop_keep <= list_pop && (list_length > 1);
      list_length <= length_after_pop + (splice_go ? splice_cells_count : {COUNT_W{1'b0}});
      if (splice_go) begin
        list_tail <= splice_tail[splice_read];
        if (length_after_pop == 0) begin
          list_head <= splice_head[splice_read];
        end
      end
      if (pop_pending && pop_keep) begin
        list_head <= link_read_data;
      end
    end
  end

  // Queue storage needs no reset
  always @(posedge clk) begin
    if (supply_push) begin
      supply_cell[supply_write] <= fresh_push ? fresh_next[CELL_ADDR_W-1:0] : list_head;
    end
    if (splice_push) begin
      splice_head[splice_write]  <= push_head;
      splice_tail[splice_write]  <= push_tail;
      splice_cells[splice_write] <= push_cells;
    end
  end

  assign status_free_cells = free_cells;
  generate
    for (gi = 0; gi < 4; gi = gi + 1) begin : g_sts
      assign status_class_cells[gi*COUNT_W+:COUNT_W] = class_cells[gi];
    end
  endgenerate

endmodule
