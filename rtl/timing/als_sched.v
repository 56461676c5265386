// Schedule engine. Every port has a dispatch list and a release list in
// each of two banks. The list visits (als_sched_visit) check every list
// head once per 12-cycle round and issue the due ones as schedule events,
// and the tables (als_sched_table) hold the entries and descriptors. This
// level keeps the lookahead position, the bank switch, the event register
// and, per port, the pending launch and the protected launch for egress.
module als_sched (
    clk,
    rst_n,
    lead_ns,
    cfg_icycle_len,
    cfg_cluster_k,
    cfg_sc_switch_req,
    cfg_sc_tt_en,
    position_number,
    position_offset,
    position_start,
    position_now,
    tb_cycle_num,
    tb_cycle_jump,
    schedule_bank_active,
    schedule_switch_pending,
    schedule_bank_switch_cycle,
    table_req_valid,
    table_req_target,
    table_req_op,
    table_req_addr,
    table_req_wdata,
    table_done,
    table_status,
    table_rdata,
    schedule_event_valid,
    schedule_event_ready,
    schedule_event_data,
    event_done_valid,
    event_done_port,
    protected_valid,
    protected_time,
    init_done
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_timing_tables.vh"

  input wire clk;
  input wire rst_n;
  input wire [SCH_LEAD_W-1:0] lead_ns;
  input wire [31:0] cfg_icycle_len;
  input wire [2:0] cfg_cluster_k;
  input wire cfg_sc_switch_req;
  input wire cfg_sc_tt_en;
  input wire [ICYCLE_W-1:0] position_number;
  input wire [31:0] position_offset;
  input wire [LAUNCH_W-1:0] position_start;
  input wire [LAUNCH_W-1:0] position_now;
  input wire [ICYCLE_W-1:0] tb_cycle_num;
  input wire tb_cycle_jump;
  output reg schedule_bank_active;
  output reg schedule_switch_pending;
  output reg [ICYCLE_W-1:0] schedule_bank_switch_cycle;
  input wire table_req_valid;
  input wire [2:0] table_req_target;
  input wire [2:0] table_req_op;
  input wire [15:0] table_req_addr;
  input wire [TBL_DATA_W-1:0] table_req_wdata;
  output wire table_done;
  output wire [1:0] table_status;
  output wire [TBL_DATA_W-1:0] table_rdata;
  output reg schedule_event_valid;
  input wire schedule_event_ready;
  output reg [SEV_W-1:0] schedule_event_data;
  input wire event_done_valid;
  input wire [PORT_W-1:0] event_done_port;
  output wire [ALL_PORTS-1:0] protected_valid;
  output wire [ALL_PORTS*LAUNCH_W-1:0] protected_time;
  output wire init_done;

  localparam NP = ALL_PORTS;
  localparam ND = 2 * SCH_LISTS;
  localparam LW = LAUNCH_W;
  localparam EW = SCH_ENTRY_W;
  localparam DW = SCH_D_FIELD_W;
  localparam [3:0] LAST_SLOT = SCH_SLOTS - 1;
  localparam [PORT_W-1:0] NP4 = NP;

  // Upper part of a cycle start plus or minus a multiple of the length,
  // given the carry or borrow out of the lower 16 bits, which were added a
  // stage earlier. The length reaches bit 32 at most, and the upper 8 bits
  // take the carry or borrow from increments made beside the sum.
  function [LW-17:0] start_move_upper;
    input [LW-17:0] start;
    input [16:0] length;
    input low_carry;
    input down;
    reg [17:0] middle;
    reg [LW-33:0] high;
    begin
      high = start[LW-17:16];
      if (down) begin
        middle = {2'b00, start[15:0]} - {1'b0, length} - {17'd0, low_carry};
        start_move_upper = {middle[17] ? high - 1'b1 : high, middle[15:0]};
      end else begin
        middle = {2'b00, start[15:0]} + {1'b0, length} + {17'd0, low_carry};
        start_move_upper = {
          middle[17] ? high + {{(LW - 34) {1'b0}}, 2'd2} : middle[16] ? high + 1'b1 : high,
          middle[15:0]
        };
      end
    end
  endfunction

  // Lookahead position: cluster position plus the lead, in three stages
  wire [6:0] k_mask = (7'd1 << cfg_cluster_k) - 7'd1;
  wire [31:0] lookahead_offset_s0 = position_offset + {{(32 - SCH_LEAD_W) {1'b0}}, lead_ns};

  // The offset plus the lead minus the cycle length is added in halves
  // across two stages. The three operands are first reduced to a sum word
  // and a carry word, whose free bit 0 takes the +1 of the subtraction, so
  // the lower 17 bits are one add here and the upper 17 bits are added
  // with and without the carry between the halves.
  wire [33:0] lookahead_wrapped_offset_s0 = {2'b00, position_offset};
  wire [33:0] lookahead_wrapped_lead_s0 = {{(34 - SCH_LEAD_W) {1'b0}}, lead_ns};
  wire [33:0] lookahead_wrapped_length_s0 = ~{2'b00, cfg_icycle_len};
  wire [33:0] lookahead_wrapped_sum_s0 = lookahead_wrapped_offset_s0 ^ lookahead_wrapped_lead_s0 ^
      lookahead_wrapped_length_s0;
  wire [32:0] lookahead_wrapped_majority_s0 =
      (lookahead_wrapped_offset_s0[32:0] & lookahead_wrapped_lead_s0[32:0]) |
      (lookahead_wrapped_offset_s0[32:0] & lookahead_wrapped_length_s0[32:0]) |
      (lookahead_wrapped_lead_s0[32:0] & lookahead_wrapped_length_s0[32:0]);
  wire [33:0] lookahead_wrapped_carry_s0 = {lookahead_wrapped_majority_s0, 1'b1};

  reg [31:0] lookahead_offset_s1;
  reg [17:0] lookahead_wrapped_low_s1;
  reg [16:0] lookahead_wrapped_high_s1;
  reg [16:0] lookahead_wrapped_high_plus_s1;
  reg [ICYCLE_W-1:0] lookahead_number_s1;
  reg [LW-1:0] lookahead_start_s1, lookahead_now_s1;
  reg [16:0] lookahead_next_half_s1;
  reg [16:0] lookahead_next_upper_s1, lookahead_next_upper_plus_s1;
  reg [LW-33:0] lookahead_start_high_plus_s1;
  reg [ICYCLE_W-1:0] lookahead_number_s2;
  reg [31:0] lookahead_offset_s2;
  reg [LW-1:0] lookahead_start_s2, lookahead_now_s2;
  reg [2:0] lookahead_cluster_cycle3;
  reg [ICYCLE_W-1:0] lookahead_cluster_next, lookahead_cluster_next2;
  reg [15:0] lookahead_base16;
  reg [ 6:0] lookahead_index;
  reg [31:0] lookahead_offset;
  reg [LW-1:0] lookahead_start, lookahead_previous, lookahead_next, lookahead_next2, lookahead_now;
  reg [16:0] lookahead_previous_low_s2, lookahead_next_low_s2, lookahead_next2_low_s2;

  // the sum minus the cycle length is not negative: the lookahead is in the next cycle
  wire [16:0] lookahead_wrapped_upper_s1 = lookahead_wrapped_low_s1[17] ?
      lookahead_wrapped_high_plus_s1 : lookahead_wrapped_high_s1;
  wire lookahead_wrap_s1 = lookahead_wrapped_upper_s1 < {1'b1, 16'd0};

  // The next cycle's start, low 32 bits and carry, from halves of 16 bits
  wire [16:0] lookahead_next_upper_pick_s1 = lookahead_next_half_s1[16] ?
      lookahead_next_upper_plus_s1 : lookahead_next_upper_s1;
  wire [31:0] lookahead_next_low_s1 = {
    lookahead_next_upper_pick_s1[15:0], lookahead_next_half_s1[15:0]
  };
  wire lookahead_next_carry_s1 = lookahead_next_upper_pick_s1[16];

  // The two cluster cycles after the lookahead's are registered beside it,
  // so the switch candidate is a pick between them and no add follows the
  // compare of the lists.
  wire [ICYCLE_W-1:0] lookahead_cluster_s2 = lookahead_number_s2 >> cfg_cluster_k;

  // The cycle starts around the lookahead's are added in two stages, the
  // lower 16 bits here from the start about to be registered
  wire [15:0] lookahead_start_low_s1 = lookahead_wrap_s1 ? lookahead_next_low_s1[15:0] : lookahead_start_s1[15:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookahead_offset_s1            <= 32'd0;
      lookahead_wrapped_low_s1       <= 18'd0;
      lookahead_wrapped_high_s1      <= 17'd0;
      lookahead_wrapped_high_plus_s1 <= 17'd0;
      lookahead_number_s1            <= {ICYCLE_W{1'b0}};
      lookahead_start_s1             <= {LW{1'b0}};
      lookahead_now_s1               <= {LW{1'b0}};
      lookahead_next_half_s1         <= 17'd0;
      lookahead_next_upper_s1        <= 17'd0;
      lookahead_next_upper_plus_s1   <= 17'd0;
      lookahead_start_high_plus_s1   <= {(LW - 32) {1'b0}};
      lookahead_number_s2            <= {ICYCLE_W{1'b0}};
      lookahead_offset_s2            <= 32'd0;
      lookahead_start_s2             <= {LW{1'b0}};
      lookahead_now_s2               <= {LW{1'b0}};
      lookahead_previous_low_s2      <= 17'd0;
      lookahead_next_low_s2          <= 17'd0;
      lookahead_next2_low_s2         <= 17'd0;
      lookahead_base16               <= 16'd0;
      lookahead_cluster_cycle3       <= 3'd0;
      lookahead_cluster_next         <= {{(ICYCLE_W - 1) {1'b0}}, 1'b1};
      lookahead_cluster_next2        <= {{(ICYCLE_W - 2) {1'b0}}, 2'd2};
      lookahead_index                <= 7'd0;
      lookahead_offset               <= 32'd0;
      lookahead_start                <= {LW{1'b0}};
      lookahead_previous             <= {LW{1'b0}};
      lookahead_next                 <= {LW{1'b0}};
      lookahead_next2                <= {LW{1'b0}};
      lookahead_now                  <= {LW{1'b0}};
    end else begin
      lookahead_offset_s1 <= lookahead_offset_s0;
      lookahead_wrapped_low_s1 <= {1'b0, lookahead_wrapped_sum_s0[16:0]} +
          {1'b0, lookahead_wrapped_carry_s0[16:0]};
      lookahead_wrapped_high_s1 <= lookahead_wrapped_sum_s0[33:17] + lookahead_wrapped_carry_s0[33:17];
      lookahead_wrapped_high_plus_s1 <= lookahead_wrapped_sum_s0[33:17] +
          lookahead_wrapped_carry_s0[33:17] + 17'd1;
      lookahead_number_s1 <= position_number;
      lookahead_start_s1 <= position_start;
      lookahead_now_s1 <= position_now;
      lookahead_next_half_s1 <= {1'b0, position_start[15:0]} + {1'b0, cfg_icycle_len[15:0]};
      lookahead_next_upper_s1 <= {1'b0, position_start[31:16]} + {1'b0, cfg_icycle_len[31:16]};
      lookahead_next_upper_plus_s1 <= {1'b0, position_start[31:16]} + {1'b0, cfg_icycle_len[31:16]} + 17'd1;
      lookahead_start_high_plus_s1 <= position_start[LW-1:32] + 1'b1;
      lookahead_number_s2 <= lookahead_number_s1 + {{(ICYCLE_W - 1) {1'b0}}, lookahead_wrap_s1};
      lookahead_offset_s2 <= lookahead_wrap_s1 ?
          {lookahead_wrapped_upper_s1[14:0], lookahead_wrapped_low_s1[16:0]} : lookahead_offset_s1;
      lookahead_start_s2  <= !lookahead_wrap_s1 ? lookahead_start_s1 :
          {lookahead_next_carry_s1 ? lookahead_start_high_plus_s1 : lookahead_start_s1[LW-1:32], lookahead_next_low_s1};
      lookahead_now_s2 <= lookahead_now_s1;
      lookahead_previous_low_s2 <= {1'b0, lookahead_start_low_s1} - {1'b0, cfg_icycle_len[15:0]};
      lookahead_next_low_s2 <= {1'b0, lookahead_start_low_s1} + {1'b0, cfg_icycle_len[15:0]};
      lookahead_next2_low_s2 <= {1'b0, lookahead_start_low_s1} + {1'b0, cfg_icycle_len[14:0], 1'b0};
      lookahead_base16 <= lookahead_number_s2[15:0] & ~{9'd0, k_mask};
      lookahead_cluster_cycle3 <= lookahead_cluster_s2[2:0];
      lookahead_cluster_next <= lookahead_cluster_s2 + 1'b1;
      lookahead_cluster_next2 <= lookahead_cluster_s2 + {{(ICYCLE_W - 2) {1'b0}}, 2'd2};
      lookahead_index <= lookahead_number_s2[6:0] & k_mask;
      lookahead_offset <= lookahead_offset_s2;
      lookahead_start <= lookahead_start_s2;
      lookahead_previous <= {
        start_move_upper(
            lookahead_start_s2[LW-1:16],
            {
              1'b0, cfg_icycle_len[31:16]
            },
            lookahead_previous_low_s2[16],
            1'b1
        ),
        lookahead_previous_low_s2[15:0]
      };
      lookahead_next <= {
        start_move_upper(
            lookahead_start_s2[LW-1:16],
            {
              1'b0, cfg_icycle_len[31:16]
            },
            lookahead_next_low_s2[16],
            1'b0
        ),
        lookahead_next_low_s2[15:0]
      };
      lookahead_next2 <= {
        start_move_upper(
            lookahead_start_s2[LW-1:16], cfg_icycle_len[31:15], lookahead_next2_low_s2[16], 1'b0
        ),
        lookahead_next2_low_s2[15:0]
      };
      lookahead_now <= lookahead_now_s2;
    end
  end

  // Cycle jump. A load or derivation that moves the cycle reaches the
  // lookahead SCH_JUMP_DELAY_CYCLES later; then its position is kept and
  // every list is placed again at that cluster cycle.
  reg [SCH_JUMP_DELAY_CYCLES-1:0] jump_delay;
  reg jump_place;
  reg [2:0] jump_cluster_cycle3;
  reg [6:0] jump_index;
  reg [31:0] jump_offset;
  reg [ICYCLE_W-1:0] jump_switch_cluster_cycle;
  wire jump_busy = tb_cycle_jump || |jump_delay;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jump_delay                <= {SCH_JUMP_DELAY_CYCLES{1'b0}};
      jump_place                <= 1'b0;
      jump_cluster_cycle3       <= 3'd0;
      jump_index                <= 7'd0;
      jump_offset               <= 32'd0;
      jump_switch_cluster_cycle <= {ICYCLE_W{1'b0}};
    end else begin
      jump_delay <= {jump_delay[SCH_JUMP_DELAY_CYCLES-2:0], tb_cycle_jump};
      jump_place <= jump_delay[SCH_JUMP_DELAY_CYCLES-1];
      jump_switch_cluster_cycle <= lookahead_cluster_next;
      if (jump_delay[SCH_JUMP_DELAY_CYCLES-1]) begin
        jump_cluster_cycle3 <= lookahead_cluster_cycle3;
        jump_index          <= lookahead_index;
        jump_offset         <= lookahead_offset;
      end
    end
  end

  // Bank switch. A switch pending across a jump is moved to the first
  // cluster-cycle boundary after the jump, because the lists are placed
  // again at the jump's cluster cycle. A request edge waits while a jump
  // reaches the lookahead and is decided after it, so no switch is decided
  // on the old position.
  wire committed_next;
  wire [1:0] bank_used;
  reg switch_request_q;
  reg switch_request_wait;
  wire switch_edge = init_done && cfg_sc_switch_req && !switch_request_q;
  reg [2:0] switch_cluster_cycle3;
  wire switch_decide = (switch_edge || switch_request_wait) && !schedule_switch_pending && !jump_busy &&
      !jump_place;
  wire [ICYCLE_W-1:0] switch_candidate = committed_next ? lookahead_cluster_next2 : lookahead_cluster_next;
  // The switch cycle is published only when the switch takes effect, so the
  // lookup engine gives a frame that arrives while a switch is pending the
  // bank that is still active
  reg [ICYCLE_W-1:0] switch_cycle_pending;
  wire [ICYCLE_W-1:0] switch_diff = tb_cycle_num - switch_cycle_pending;
  wire switch_reached = switch_diff < {1'b1, {(ICYCLE_W - 1) {1'b0}}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      switch_request_q           <= 1'b0;
      switch_request_wait        <= 1'b0;
      switch_cluster_cycle3      <= 3'd0;
      schedule_switch_pending    <= 1'b0;
      schedule_bank_active       <= 1'b0;
      schedule_bank_switch_cycle <= {ICYCLE_W{1'b0}};
      switch_cycle_pending       <= {ICYCLE_W{1'b0}};
    end else begin
      switch_request_q <= cfg_sc_switch_req;
      switch_request_wait <= !switch_decide && (switch_request_wait ||
          (switch_edge && !schedule_switch_pending && (jump_busy || jump_place)));
      if (switch_decide) begin
        schedule_switch_pending <= 1'b1;
        switch_cluster_cycle3   <= switch_candidate[2:0];
        switch_cycle_pending    <= switch_candidate << cfg_cluster_k;
      end else if (schedule_switch_pending && jump_place) begin
        switch_cluster_cycle3 <= jump_switch_cluster_cycle[2:0];
        switch_cycle_pending  <= jump_switch_cluster_cycle << cfg_cluster_k;
      end else if (schedule_switch_pending && switch_reached && !jump_busy) begin
        schedule_switch_pending    <= 1'b0;
        schedule_bank_active       <= ~schedule_bank_active;
        schedule_bank_switch_cycle <= switch_cycle_pending;
      end
    end
  end

  // Visit round: ports 0 to 10, then one slot left to table access. The
  // heads of a port are read from the tables in the cycle before its visit.
  reg  [PORT_W-1:0] slot;
  reg               visit_read_q;
  wire [PORT_W-1:0] slot_next = (slot == LAST_SLOT) ? {PORT_W{1'b0}} : slot + 1'b1;
  wire              visit_read = init_done && slot_next < NP4;
  wire              visit_start = visit_read_q && slot < NP4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot         <= {PORT_W{1'b0}};
      visit_read_q <= 1'b0;
    end else begin
      visit_read_q <= visit_read;
      if (init_done) begin
        slot <= slot_next;
      end
    end
  end

  // List visits and tables
  wire [ND*DW-1:0] descriptor_base;
  wire [ND*DW-1:0] descriptor_count;
  wire ram_dispatch_read;
  wire [SCH_DISPATCH_ADDR_W:0] ram_dispatch_address;
  wire [EW-1:0] ram_dispatch_read_data;
  wire ram_release_read;
  wire [SCH_RELEASE_ADDR_W:0] ram_release_address;
  wire [EW-1:0] ram_release_read_data;
  wire visit_busy;
  wire out_free = !schedule_event_valid || schedule_event_ready;
  wire visit_issue_s4;
  wire [PORT_W-1:0] visit_port_s4;
  wire issue_kind;
  wire [FLOW_W-1:0] issue_flow;
  wire [CYCLE_TAG_W-1:0] issue_cycle;
  wire [LW-1:0] issue_launch;
  wire upcoming_valid;
  wire [PORT_W-1:0] upcoming_port;
  wire upcoming_dispatch_valid;
  wire upcoming_release_valid;
  wire [LW-1:0] upcoming_dispatch_time;
  wire [LW-1:0] upcoming_release_time;

  als_sched_visit u_visit (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cfg_cluster_k           (cfg_cluster_k),
      .cfg_sc_tt_en            (cfg_sc_tt_en),
      .visit_start             (visit_start),
      .visit_port              (slot),
      .visit_read              (visit_read),
      .visit_read_port         (slot_next),
      .lookahead_index         (lookahead_index),
      .lookahead_offset        (lookahead_offset),
      .lookahead_cluster_cycle3(lookahead_cluster_cycle3),
      .lookahead_base16        (lookahead_base16),
      .lookahead_start         (lookahead_start),
      .lookahead_previous      (lookahead_previous),
      .lookahead_next          (lookahead_next),
      .lookahead_next2         (lookahead_next2),
      .lookahead_now           (lookahead_now),
      .jump_place              (jump_place),
      .jump_cluster_cycle3     (jump_cluster_cycle3),
      .jump_index              (jump_index),
      .jump_offset             (jump_offset),
      .schedule_bank_active    (schedule_bank_active),
      .schedule_switch_pending (schedule_switch_pending),
      .switch_cluster_cycle3   (switch_cluster_cycle3),
      .switch_decide           (switch_decide),
      .switch_candidate3       (switch_candidate[2:0]),
      .committed_next          (committed_next),
      .bank_used               (bank_used),
      .descriptor_base         (descriptor_base),
      .descriptor_count        (descriptor_count),
      .ram_dispatch_read       (ram_dispatch_read),
      .ram_dispatch_address    (ram_dispatch_address),
      .ram_dispatch_read_data  (ram_dispatch_read_data),
      .ram_release_read        (ram_release_read),
      .ram_release_address     (ram_release_address),
      .ram_release_read_data   (ram_release_read_data),
      .out_free                (out_free),
      .visit_busy              (visit_busy),
      .issue_valid             (visit_issue_s4),
      .issue_port              (visit_port_s4),
      .issue_kind              (issue_kind),
      .issue_flow              (issue_flow),
      .issue_cycle             (issue_cycle),
      .issue_launch            (issue_launch),
      .upcoming_valid          (upcoming_valid),
      .upcoming_port           (upcoming_port),
      .upcoming_dispatch_valid (upcoming_dispatch_valid),
      .upcoming_dispatch_time  (upcoming_dispatch_time),
      .upcoming_release_valid  (upcoming_release_valid),
      .upcoming_release_time   (upcoming_release_time)
  );

  als_sched_table u_table (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .table_req_valid        (table_req_valid),
      .table_req_target       (table_req_target),
      .table_req_op           (table_req_op),
      .table_req_addr         (table_req_addr),
      .table_req_wdata        (table_req_wdata),
      .table_done             (table_done),
      .table_status           (table_status),
      .table_rdata            (table_rdata),
      .schedule_bank_active   (schedule_bank_active),
      .schedule_switch_pending(schedule_switch_pending),
      .bank_used              (bank_used),
      .visit_busy             (visit_busy),
      .ram_dispatch_read      (ram_dispatch_read),
      .ram_dispatch_address   (ram_dispatch_address),
      .ram_dispatch_read_data (ram_dispatch_read_data),
      .ram_release_read       (ram_release_read),
      .ram_release_address    (ram_release_address),
      .ram_release_read_data  (ram_release_read_data),
      .descriptor_base        (descriptor_base),
      .descriptor_count       (descriptor_count),
      .init_done              (init_done)
  );

  // Event output
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      schedule_event_valid <= 1'b0;
      schedule_event_data  <= {SEV_W{1'b0}};
    end else begin
      if (schedule_event_valid && schedule_event_ready) begin
        schedule_event_valid <= 1'b0;
      end
      if (visit_issue_s4) begin
        schedule_event_valid                            <= 1'b1;
        schedule_event_data[SEV_PORT_LSB+:PORT_W]       <= visit_port_s4;
        schedule_event_data[SEV_FLOW_LSB+:FLOW_W]       <= issue_flow;
        schedule_event_data[SEV_KIND_BIT]               <= issue_kind;
        schedule_event_data[SEV_CYCLE_LSB+:CYCLE_TAG_W] <= issue_cycle;
        schedule_event_data[SEV_LAUNCH_LSB+:LAUNCH_W]   <= issue_launch;
      end
    end
  end

  // The issue reaches the pending launches one cycle after the event
  // register, which the held lookahead of the consumed head covers.
  reg              pending_issue;
  reg [PORT_W-1:0] pending_port;
  reg [    LW-1:0] pending_launch;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_issue  <= 1'b0;
      pending_port   <= {PORT_W{1'b0}};
      pending_launch <= {LW{1'b0}};
    end else begin
      pending_issue  <= visit_issue_s4;
      pending_port   <= visit_port_s4;
      pending_launch <= issue_launch;
    end
  end

  // Per port: pending launch, lookahead of the two heads, protected launch
  genvar gp;
  generate
    for (gp = 0; gp < NP; gp = gp + 1) begin : g_port
      localparam [PORT_W-1:0] PN = gp;

      reg [2:0] pending_count;
      reg [LW-1:0] pending_time;
      reg [LW-1:0] upcoming_time;
      reg upcoming_any;
      reg port_protected_valid;
      reg [LW-1:0] port_protected_time;

      wire issue_here = pending_issue && pending_port == PN;
      wire done_here = event_done_valid && event_done_port == PN && pending_count != 3'd0;
      wire [LW-1:0] issue_diff = pending_launch - pending_time;
      wire issue_first = pending_count == 3'd0 || (done_here && pending_count == 3'd1);
      wire issue_earlier = issue_diff >= {1'b1, {(LW - 1) {1'b0}}};

      // the earlier of the two heads
      wire [LW-1:0] upcoming_diff = upcoming_dispatch_time - upcoming_release_time;
      wire upcoming_pick_dispatch = upcoming_dispatch_valid && (!upcoming_release_valid || upcoming_diff >= {1'b1, {(LW - 1) {1'b0}}});

      // the pending launch against the lookahead
      wire upcoming_on = upcoming_any && cfg_sc_tt_en;
      wire [LW-1:0] pending_diff = pending_time - upcoming_time;
      wire pending_first = pending_count != 3'd0 && (!upcoming_on || pending_diff >= {1'b1, {(LW - 1) {1'b0}}});

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pending_count  <= 3'd0;
          pending_time <= {LW{1'b0}};
          upcoming_time <= {LW{1'b0}};
          upcoming_any  <= 1'b0;
          port_protected_valid    <= 1'b0;
          port_protected_time    <= {LW{1'b0}};
        end else begin
          if (issue_here && !done_here) begin
            pending_count <= pending_count + 1'b1;
          end else if (!issue_here && done_here) begin
            pending_count <= pending_count - 1'b1;
          end
          if (issue_here && (issue_first || issue_earlier)) begin
            pending_time <= pending_launch;
          end

          if (upcoming_valid && upcoming_port == PN) begin
            upcoming_any <= upcoming_dispatch_valid || upcoming_release_valid;
            upcoming_time <= upcoming_pick_dispatch ? upcoming_dispatch_time : upcoming_release_time;
          end

          port_protected_valid <= upcoming_on || pending_count != 3'd0;
          port_protected_time  <= pending_first ? pending_time : upcoming_time;
        end
      end

      assign protected_valid[gp]       = port_protected_valid;
      assign protected_time[gp*LW+:LW] = port_protected_time;
    end
  endgenerate

endmodule
