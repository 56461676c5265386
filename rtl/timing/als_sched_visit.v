// Schedule list visits. The head entry and position of all 22 lists are
// held in flops; every visit reads the two lists of one port, decides in
// three stages whether a head is due and computes its launch time, and in
// the fourth stage issues the earlier due head, moves the list on and
// starts the RAM read of its next entry. The read data is written back as
// the new head one cycle later.
module als_sched_visit (
    clk,
    rst_n,
    cfg_cluster_k,
    cfg_sc_tt_en,
    visit_start,
    visit_port,
    visit_read,
    visit_read_port,
    lookahead_index,
    lookahead_offset,
    lookahead_cluster_cycle3,
    lookahead_base16,
    lookahead_start,
    lookahead_previous,
    lookahead_next,
    lookahead_next2,
    lookahead_now,
    jump_place,
    jump_cluster_cycle3,
    jump_index,
    jump_offset,
    schedule_bank_active,
    schedule_switch_pending,
    switch_cluster_cycle3,
    switch_decide,
    switch_candidate3,
    committed_next,
    bank_used,
    descriptor_base,
    descriptor_count,
    ram_dispatch_read,
    ram_dispatch_address,
    ram_dispatch_read_data,
    ram_release_read,
    ram_release_address,
    ram_release_read_data,
    out_free,
    visit_busy,
    issue_valid,
    issue_port,
    issue_kind,
    issue_flow,
    issue_cycle,
    issue_launch,
    upcoming_valid,
    upcoming_port,
    upcoming_dispatch_valid,
    upcoming_dispatch_time,
    upcoming_release_valid,
    upcoming_release_time
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_timing_tables.vh"

  localparam NP = ALL_PORTS;
  localparam NL = SCH_LISTS;
  localparam ND = 2 * SCH_LISTS;
  localparam LW = LAUNCH_W;
  localparam EW = SCH_ENTRY_W;
  localparam DW = SCH_D_FIELD_W;
  localparam [4:0] NP5 = NP;
  localparam [5:0] NP6 = NP;

  input wire clk;
  input wire rst_n;
  input wire [2:0] cfg_cluster_k;
  input wire cfg_sc_tt_en;
  input wire visit_start;
  input wire [PORT_W-1:0] visit_port;
  input wire visit_read;
  input wire [PORT_W-1:0] visit_read_port;
  input wire [6:0] lookahead_index;
  input wire [31:0] lookahead_offset;
  input wire [2:0] lookahead_cluster_cycle3;
  input wire [15:0] lookahead_base16;
  input wire [LW-1:0] lookahead_start;
  input wire [LW-1:0] lookahead_previous;
  input wire [LW-1:0] lookahead_next;
  input wire [LW-1:0] lookahead_next2;
  input wire [LW-1:0] lookahead_now;
  input wire jump_place;
  input wire [2:0] jump_cluster_cycle3;
  input wire [6:0] jump_index;
  input wire [31:0] jump_offset;
  input wire schedule_bank_active;
  input wire schedule_switch_pending;
  input wire [2:0] switch_cluster_cycle3;
  input wire switch_decide;
  input wire [2:0] switch_candidate3;
  output reg committed_next;
  output reg [1:0] bank_used;
  input wire [ND*DW-1:0] descriptor_base;
  input wire [ND*DW-1:0] descriptor_count;
  output wire ram_dispatch_read;
  output wire [SCH_DISPATCH_ADDR_W:0] ram_dispatch_address;
  input wire [EW-1:0] ram_dispatch_read_data;
  output wire ram_release_read;
  output wire [SCH_RELEASE_ADDR_W:0] ram_release_address;
  input wire [EW-1:0] ram_release_read_data;
  input wire out_free;
  output wire visit_busy;
  output wire issue_valid;
  output wire [PORT_W-1:0] issue_port;
  output wire issue_kind;
  output wire [FLOW_W-1:0] issue_flow;
  output wire [CYCLE_TAG_W-1:0] issue_cycle;
  output wire [LW-1:0] issue_launch;
  output reg upcoming_valid;
  output reg [PORT_W-1:0] upcoming_port;
  output reg upcoming_dispatch_valid;
  output reg [LW-1:0] upcoming_dispatch_time;
  output reg upcoming_release_valid;
  output reg [LW-1:0] upcoming_release_time;

  integer i;

  // List state, index kind * NP + port
  reg list_bank[0:NL-1];
  reg [2:0] list_cluster_cycle[0:NL-1];
  reg [DW-1:0] list_address[0:NL-1];
  reg [DW-1:0] list_end[0:NL-1];
  reg list_parked[0:NL-1];
  reg [LW-1:0] list_launch[0:NL-1];
  reg list_launch_valid[0:NL-1];
  reg list_realign[0:NL-1];
  reg list_skip[0:NL-1];

  // The list state is read through these rows, with the lists picked by
  // constant indexes, so that a 5-bit list number never reads past the 22
  // lists; a number past them, which the port numbers never give, reads
  // zero. Rows 0 and 1: the visit; 2 and 3: the head read; 4 and 5: the
  // lookahead.
  localparam ROW_W = 1 + 3 + DW + DW + 1 + LW + 1 + 2;
  reg [4:0] row_list[0:5];
  reg [ROW_W-1:0] row[0:5];
  integer r;
  integer k;

  always @* begin
    for (r = 0; r < 6; r = r + 1) begin
      row[r] = {ROW_W{1'b0}};
      for (k = 0; k < NL; k = k + 1) begin
        if (row_list[r] == k[4:0]) begin
          row[r] = {
            list_bank[k],
            list_cluster_cycle[k],
            list_address[k],
            list_end[k],
            list_parked[k],
            list_launch[k],
            list_launch_valid[k],
            list_realign[k],
            list_skip[k]
          };
        end
      end
    end
  end

  // fields of a row
  localparam ROW_BANK = ROW_W - 1;
  localparam ROW_CC = ROW_W - 2;
  localparam ROW_ADDR = ROW_W - 5;
  localparam ROW_END = ROW_W - 5 - DW;
  localparam ROW_PARKED = LW + 3;
  localparam ROW_LAUNCH = LW + 2;
  localparam ROW_LAUNCH_VALID = 2;
  localparam ROW_REALIGN = 1;
  localparam ROW_SKIP = 0;

  // Lists with entries that have moved to the next cluster cycle, and banks
  // in use. A list still to be placed after a jump holds a stale cycle.
  reg [2:0] cycles_ahead;

  always @* begin
    committed_next = 1'b0;
    bank_used = 2'b00;
    for (i = 0; i < NL; i = i + 1) begin
      cycles_ahead = list_cluster_cycle[i] - lookahead_cluster_cycle3;
      if (!list_parked[i] && !list_realign[i] && cycles_ahead == 3'd1) begin
        committed_next = 1'b1;
      end
      bank_used[list_bank[i]] = 1'b1;
    end
  end

  // One field of the descriptor bus; an index past the 44 descriptors, which
  // the port numbers never give, reads zero
  function [DW-1:0] descriptor_field;
    input [ND*DW-1:0] bus;
    input [5:0] index;
    integer d;
    begin
      descriptor_field = {DW{1'b0}};
      for (d = 0; d < ND; d = d + 1) begin
        if (index == d[5:0]) begin
          descriptor_field = bus[d*DW+:DW];
        end
      end
    end
  endfunction

  // Bank of a cluster cycle: the new bank from the decided switch cycle on.
  // The differences are taken modulo 8, and below 4 means at or after.
  function bank_of;
    input [2:0] list_cycle;
    input [2:0] switch_cycle;
    input [2:0] candidate_cycle;
    input switch_pending;
    input decide;
    input bank_active;
    reg [2:0] pending_distance, candidate_distance;
    begin
      pending_distance   = list_cycle - switch_cycle;
      candidate_distance = list_cycle - candidate_cycle;
      if ((switch_pending && pending_distance < 3'd4) || (decide && candidate_distance < 3'd4)) begin
        bank_of = ~bank_active;
      end else begin
        bank_of = bank_active;
      end
    end
  endfunction

  // The heads are read from the tables one cycle ahead of the visit, with
  // the address and bank of each list, so the entry arrives with the list
  // state. A parked list reads nothing.
  wire [4:0] read_list0 = {1'b0, visit_read_port};
  wire [4:0] read_list1 = NP5 + {1'b0, visit_read_port};

  // The region fits its RAM half, so the top address bits are zero

  assign ram_dispatch_read = visit_read && !row[2][ROW_PARKED];
  assign ram_dispatch_address = {
    row[2][ROW_BANK], row[2][ROW_END+SCH_DISPATCH_ADDR_W-:SCH_DISPATCH_ADDR_W]
  };
  assign ram_release_read = visit_read && !row[3][ROW_PARKED];
  assign ram_release_address = {
    row[3][ROW_BANK], row[3][ROW_END+SCH_RELEASE_ADDR_W-:SCH_RELEASE_ADDR_W]
  };
  assign visit_busy = visit_read;

  // Visit stage 1: list state of one port
  reg              visit_valid_s2;
  reg [PORT_W-1:0] visit_port_s2;
  reg [       2:0] visit_cluster_cycle_s2[0:1];
  reg [    DW-1:0] visit_address_s2      [0:1];
  reg [    DW-1:0] visit_end_s2          [0:1];
  reg              visit_parked_s2       [0:1];
  reg [    EW-1:0] visit_head_s2         [0:1];
  reg [    LW-1:0] visit_lookahead_s2    [0:1];
  reg              visit_realign_s2      [0:1];
  reg              visit_skip_list_s2    [0:1];
  reg [       4:0] visit_list_s1         [0:1];

  always @* begin
    visit_list_s1[0] = {1'b0, visit_port};
    visit_list_s1[1] = NP5 + {1'b0, visit_port};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visit_valid_s2 <= 1'b0;
      visit_port_s2  <= {PORT_W{1'b0}};
      for (i = 0; i < 2; i = i + 1) begin
        visit_cluster_cycle_s2[i] <= 3'd0;
        visit_address_s2[i]       <= {DW{1'b0}};
        visit_end_s2[i]           <= {DW{1'b0}};
        visit_parked_s2[i]        <= 1'b1;
        visit_head_s2[i]          <= {EW{1'b0}};
        visit_lookahead_s2[i]     <= {LW{1'b0}};
        visit_realign_s2[i]       <= 1'b0;
        visit_skip_list_s2[i]     <= 1'b0;
      end
    end else begin
      visit_valid_s2 <= visit_start;
      visit_port_s2  <= visit_port;
      if (visit_start) begin
        for (i = 0; i < 2; i = i + 1) begin
          visit_cluster_cycle_s2[i] <= row[i][ROW_CC-:3];
          visit_address_s2[i]       <= row[i][ROW_ADDR-:DW];
          visit_end_s2[i]           <= row[i][ROW_END-:DW];
          visit_parked_s2[i]        <= row[i][ROW_PARKED];
          visit_head_s2[i]          <= (i == 0) ? ram_dispatch_read_data : ram_release_read_data;
          visit_lookahead_s2[i]     <= row[i][ROW_LAUNCH-:LW];
          visit_realign_s2[i]       <= row[i][ROW_REALIGN];
          visit_skip_list_s2[i]     <= row[i][ROW_SKIP];
        end
      end
    end
  end

  // Visit stage 2: due check, cycle distance and launch base
  reg              visit_valid_s3;
  reg [PORT_W-1:0] visit_port_s3;
  reg [       2:0] visit_cluster_cycle_s3   [0:1];
  reg [    DW-1:0] visit_address_s3         [0:1];
  reg [    DW-1:0] visit_end_s3             [0:1];
  reg              visit_parked_s3          [0:1];
  reg              visit_due_s3             [0:1];
  reg              visit_behind_s3          [0:1];
  reg [      11:0] visit_delta_s3           [0:1];
  reg [      15:0] visit_cycle_number_s3    [0:1];
  reg [    LW-1:0] visit_base_s3            [0:1];
  reg [      31:0] visit_offset_s3          [0:1];
  reg [    EW-1:0] visit_head_s3            [0:1];
  reg              visit_past_s3            [0:1];
  reg              visit_realign_s3         [0:1];
  reg              visit_skip_s3            [0:1];
  reg [    LW-1:0] visit_previous_start_s3;

  reg [       2:0] visit_relative_cycle_s2  [0:1];
  reg              visit_due_s2             [0:1];
  reg [      11:0] visit_delta_s2           [0:1];
  reg [      15:0] visit_cycle_number_s2    [0:1];
  reg [      11:0] visit_cluster_offset_s2  [0:1];
  reg [    LW-1:0] visit_launch_past_diff_s2[0:1];
  reg              visit_skip_s2            [0:1];
  reg [       6:0] visit_index_s2           [0:1];
  reg [      31:0] visit_offset_s2          [0:1];

  always @* begin
    for (i = 0; i < 2; i = i + 1) begin
      visit_index_s2[i] = visit_head_s2[i][SCH_E_INDEX_LSB+:SCH_E_INDEX_W];
      visit_offset_s2[i] = visit_head_s2[i][SCH_E_OFFSET_LSB+:SCH_E_OFFSET_W];
      visit_relative_cycle_s2[i] = visit_cluster_cycle_s2[i] - lookahead_cluster_cycle3;
      visit_due_s2[i] = !visit_parked_s2[i] && !visit_realign_s2[i] && (visit_relative_cycle_s2[i][2] ||
          (visit_relative_cycle_s2[i] == 3'd0 && {visit_index_s2[i], visit_offset_s2[i]} <= {lookahead_index, lookahead_offset}));
      visit_cluster_offset_s2[i] = {{9{visit_relative_cycle_s2[i][2]}}, visit_relative_cycle_s2[i]} << cfg_cluster_k;
      visit_delta_s2[i] = visit_cluster_offset_s2[i] + {5'd0, visit_index_s2[i]} - {5'd0, lookahead_index};
      visit_cycle_number_s2[i] = lookahead_base16 + {{4{visit_cluster_offset_s2[i][11]}}, visit_cluster_offset_s2[i]} + {9'd0, visit_index_s2[i]};
      visit_launch_past_diff_s2[i] = visit_lookahead_s2[i] - lookahead_now;
      visit_skip_s2[i] = visit_skip_list_s2[i] &&
          {visit_index_s2[i], visit_offset_s2[i]} <= {jump_index, jump_offset};
    end
  end

  // A parked list is placed at the lookahead's cluster cycle and counts as
  // behind, so it always waits at the next one. A change of the cluster
  // size would otherwise leave it ahead and skip a cluster cycle. A list to
  // be realigned after a jump goes the same way from the cluster cycle
  // before the jump's, so it starts again at the first entry of the jump's
  // cluster cycle and passes over the entries that lay before the jump.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visit_valid_s3 <= 1'b0;
      visit_port_s3 <= {PORT_W{1'b0}};
      visit_previous_start_s3 <= {LW{1'b0}};
      for (i = 0; i < 2; i = i + 1) begin
        visit_cluster_cycle_s3[i] <= 3'd0;
        visit_address_s3[i]       <= {DW{1'b0}};
        visit_end_s3[i]           <= {DW{1'b0}};
        visit_parked_s3[i]        <= 1'b1;
        visit_due_s3[i]           <= 1'b0;
        visit_behind_s3[i]        <= 1'b0;
        visit_delta_s3[i]         <= 12'd0;
        visit_cycle_number_s3[i]  <= 16'd0;
        visit_base_s3[i]          <= {LW{1'b0}};
        visit_offset_s3[i]        <= 32'd0;
        visit_head_s3[i]          <= {EW{1'b0}};
        visit_past_s3[i]          <= 1'b0;
        visit_realign_s3[i]       <= 1'b0;
        visit_skip_s3[i]          <= 1'b0;
      end
    end else begin
      visit_valid_s3 <= visit_valid_s2;
      visit_port_s3 <= visit_port_s2;
      visit_previous_start_s3 <= lookahead_previous;
      for (i = 0; i < 2; i = i + 1) begin
        if (visit_realign_s2[i]) begin
          visit_cluster_cycle_s3[i] <= jump_cluster_cycle3 - 1'b1;
        end else if (visit_parked_s2[i]) begin
          visit_cluster_cycle_s3[i] <= lookahead_cluster_cycle3;
        end else begin
          visit_cluster_cycle_s3[i] <= visit_cluster_cycle_s2[i];
        end
        visit_address_s3[i] <= visit_address_s2[i];
        visit_end_s3[i] <= visit_end_s2[i];
        visit_parked_s3[i] <= visit_parked_s2[i] || visit_realign_s2[i];
        visit_realign_s3[i] <= visit_realign_s2[i];
        visit_skip_s3[i] <= visit_skip_s2[i];
        visit_due_s3[i] <= visit_due_s2[i];
        visit_behind_s3[i]       <= visit_relative_cycle_s2[i][2] || visit_relative_cycle_s2[i] == 3'd0 ||
            visit_parked_s2[i] || visit_realign_s2[i];
        visit_delta_s3[i] <= visit_delta_s2[i];
        visit_cycle_number_s3[i] <= visit_cycle_number_s2[i];
        visit_head_s3[i] <= visit_head_s2[i];
        visit_past_s3[i]         <= visit_launch_past_diff_s2[i][LW-1] || visit_launch_past_diff_s2[i] == {LW{1'b0}};
        visit_offset_s3[i] <= visit_offset_s2[i];
        if (visit_delta_s2[i] == 12'd0) begin
          visit_base_s3[i] <= lookahead_start;
        end else if (visit_delta_s2[i] == 12'd1) begin
          visit_base_s3[i] <= lookahead_next;
        end else if (!visit_delta_s2[i][11]) begin
          visit_base_s3[i]   <= lookahead_next2;
          visit_offset_s3[i] <= 32'd0;
        end else begin
          visit_base_s3[i] <= lookahead_previous;
        end
      end
    end
  end

  // Visit stage 3: launch times and the choice between the two heads
  reg visit_valid_s4;
  reg [PORT_W-1:0] visit_port_s4;
  reg [2:0] visit_cluster_cycle_s4[0:1];
  reg [DW-1:0] visit_address_s4[0:1];
  reg [DW-1:0] visit_end_s4[0:1];
  reg visit_parked_s4[0:1];
  reg visit_behind_s4[0:1];
  reg [31:0] visit_launch_low_s4[0:1];
  reg visit_launch_carry_s4[0:1];
  reg [LW-33:0] visit_launch_high_s4[0:1];
  reg [LW-33:0] visit_launch_high_plus_s4[0:1];
  reg [LW-1:0] visit_launch_s4[0:1];
  reg [15:0] visit_cycle_s4[0:1];
  reg [EW-1:0] visit_head_s4[0:1];
  reg visit_past_s4[0:1];
  reg [LW-1:0] visit_previous_start_s4;
  reg visit_due_s4;
  reg visit_kind_s4;
  reg visit_skip_s4;
  reg visit_realign_s4[0:1];

  wire [31:0] visit_head_offset0_s3 = visit_head_s3[0][SCH_E_OFFSET_LSB+:SCH_E_OFFSET_W];
  wire [31:0] visit_head_offset1_s3 = visit_head_s3[1][SCH_E_OFFSET_LSB+:SCH_E_OFFSET_W];
  wire visit_dispatch_first_s3 = visit_delta_s3[0][11] != visit_delta_s3[1][11] ? visit_delta_s3[0][11] :
      (visit_delta_s3[0] != visit_delta_s3[1]) ? (visit_delta_s3[0] < visit_delta_s3[1]) : (visit_head_offset0_s3 <= visit_head_offset1_s3);

  reg [15:0] visit_period_mask_s3[0:1];

  always @* begin
    for (i = 0; i < 2; i = i + 1) begin
      visit_period_mask_s3[i] = 16'hffff << visit_head_s3[i][SCH_E_PLOG2_LSB+:SCH_E_PLOG2_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visit_valid_s4 <= 1'b0;
      visit_port_s4 <= {PORT_W{1'b0}};
      visit_due_s4 <= 1'b0;
      visit_kind_s4 <= 1'b0;
      visit_skip_s4 <= 1'b0;
      visit_previous_start_s4 <= {LW{1'b0}};
      for (i = 0; i < 2; i = i + 1) begin
        visit_cluster_cycle_s4[i]    <= 3'd0;
        visit_address_s4[i]          <= {DW{1'b0}};
        visit_end_s4[i]              <= {DW{1'b0}};
        visit_parked_s4[i]           <= 1'b1;
        visit_behind_s4[i]           <= 1'b0;
        visit_launch_low_s4[i]       <= 32'd0;
        visit_launch_carry_s4[i]     <= 1'b0;
        visit_launch_high_s4[i]      <= {(LW - 32) {1'b0}};
        visit_launch_high_plus_s4[i] <= {(LW - 32) {1'b0}};
        visit_cycle_s4[i]            <= 16'd0;
        visit_head_s4[i]             <= {EW{1'b0}};
        visit_past_s4[i]             <= 1'b0;
        visit_realign_s4[i]          <= 1'b0;
      end
    end else begin
      visit_valid_s4 <= visit_valid_s3;
      visit_port_s4 <= visit_port_s3;
      visit_previous_start_s4 <= visit_previous_start_s3;
      visit_due_s4 <= visit_due_s3[0] || visit_due_s3[1];
      visit_kind_s4 <= !(visit_due_s3[0] && (!visit_due_s3[1] || visit_dispatch_first_s3));
      visit_skip_s4 <= (visit_due_s3[0] && (!visit_due_s3[1] || visit_dispatch_first_s3)) ?
          visit_skip_s3[0] : visit_skip_s3[1];
      for (i = 0; i < 2; i = i + 1) begin
        visit_cluster_cycle_s4[i] <= visit_cluster_cycle_s3[i];
        visit_address_s4[i] <= visit_address_s3[i];
        visit_end_s4[i] <= visit_end_s3[i];
        visit_parked_s4[i] <= visit_parked_s3[i];
        visit_behind_s4[i] <= visit_behind_s3[i];
        {visit_launch_carry_s4[i], visit_launch_low_s4[i]} <= {1'b0, visit_base_s3[i][31:0]} + {1'b0, visit_offset_s3[i]};
        visit_launch_high_s4[i] <= visit_base_s3[i][LW-1:32];
        visit_launch_high_plus_s4[i] <= visit_base_s3[i][LW-1:32] + 1'b1;
        visit_cycle_s4[i] <= visit_cycle_number_s3[i] & visit_period_mask_s3[i];
        visit_head_s4[i] <= visit_head_s3[i];
        visit_past_s4[i] <= visit_past_s3[i];
        visit_realign_s4[i] <= visit_realign_s3[i];
      end
    end
  end

  // The launch time's upper bits take the carry of the lower 32 here
  always @* begin
    for (i = 0; i < 2; i = i + 1) begin
      visit_launch_s4[i] = {
        visit_launch_carry_s4[i] ? visit_launch_high_plus_s4[i] : visit_launch_high_s4[i],
        visit_launch_low_s4[i]
      };
    end
  end

  // Visit stage 4: issue, list update and the next entry's read. With TT
  // dispatch disabled a due head is taken without an event, so the lists
  // keep pace with cluster time, and so is a head that lay before a jump.
  wire visit_take_s4 = visit_valid_s4 && visit_due_s4 && (out_free || !cfg_sc_tt_en || visit_skip_s4);

  assign issue_valid  = visit_take_s4 && cfg_sc_tt_en && !visit_skip_s4;
  assign issue_port   = visit_port_s4;
  assign issue_kind   = visit_kind_s4;
  assign issue_flow   = visit_head_s4[visit_kind_s4][SCH_E_FLOW_LSB+:FLOW_W];
  assign issue_cycle  = visit_cycle_s4[visit_kind_s4];
  assign issue_launch = visit_launch_s4[visit_kind_s4];

  reg          visit_consume_s4           [0:1];
  reg          visit_move_s4              [0:1];
  reg [   2:0] visit_next_cluster_cycle_s4[0:1];
  reg          visit_next_bank_s4         [0:1];
  reg [   5:0] visit_descriptor_s4        [0:1];
  reg [   5:0] visit_descriptor_bank1_s4  [0:1];
  reg [DW-1:0] visit_next_base_s4         [0:1];
  reg [DW-1:0] visit_next_count_s4        [0:1];
  reg [DW-1:0] visit_next_address_s4      [0:1];
  reg [   4:0] visit_list_s4              [0:1];

  always @* begin
    for (i = 0; i < 2; i = i + 1) begin
      visit_list_s4[i] = (i == 0) ? {1'b0, visit_port_s4} : NP5 + {1'b0, visit_port_s4};
      visit_consume_s4[i] = visit_take_s4 && (visit_kind_s4 == (i == 1));
      visit_next_address_s4[i] = visit_address_s4[i] + 1'b1;
      visit_move_s4[i] = visit_valid_s4 && ((visit_consume_s4[i] && visit_next_address_s4[i] == visit_end_s4[i]) || visit_parked_s4[i]);
      visit_next_cluster_cycle_s4[i] = (visit_consume_s4[i] || visit_behind_s4[i]) ? visit_cluster_cycle_s4[i] + 1'b1 : visit_cluster_cycle_s4[i];
      visit_next_bank_s4[i] = bank_of(
        visit_next_cluster_cycle_s4[i],
        switch_cluster_cycle3,
        switch_candidate3,
        schedule_switch_pending,
        switch_decide,
        schedule_bank_active
      );
      // both banks' descriptors are read, and the bank picks one late
      visit_descriptor_s4[i] = ((i == 1) ? NP6 : 6'd0) + {2'd0, visit_port_s4};
      visit_descriptor_bank1_s4[i] = 6'd2 * NP6 + visit_descriptor_s4[i];
      visit_next_base_s4[i] = visit_next_bank_s4[i] ?
          descriptor_field(descriptor_base, visit_descriptor_bank1_s4[i]) :
          descriptor_field(descriptor_base, visit_descriptor_s4[i]);
      visit_next_count_s4[i] = visit_next_bank_s4[i] ?
          descriptor_field(descriptor_count, visit_descriptor_bank1_s4[i]) :
          descriptor_field(descriptor_count, visit_descriptor_s4[i]);
    end
  end

  // The new base and count are formed for both outcomes of the take and
  // chosen last, so schedule_event_ready does not run through the descriptor lookup;
  // their sum, the list end, is taken in stage 5.
  reg [   2:0] visit_cluster_cycle_take_s4[0:1];
  reg [   2:0] visit_cluster_cycle_wait_s4[0:1];
  reg          visit_bank_take_s4         [0:1];
  reg          visit_bank_wait_s4         [0:1];
  reg [DW-1:0] visit_base_take_s4         [0:1];
  reg [DW-1:0] visit_base_wait_s4         [0:1];
  reg [DW-1:0] visit_count_take_s4        [0:1];
  reg [DW-1:0] visit_count_wait_s4        [0:1];
  reg [DW-1:0] visit_move_base_s4         [0:1];
  reg [DW-1:0] visit_move_count_s4        [0:1];

  always @* begin
    for (i = 0; i < 2; i = i + 1) begin
      visit_cluster_cycle_take_s4[i] = visit_cluster_cycle_s4[i] + 1'b1;
      visit_cluster_cycle_wait_s4[i] = visit_behind_s4[i] ? visit_cluster_cycle_s4[i] + 1'b1 : visit_cluster_cycle_s4[i];
      visit_bank_take_s4[i] = bank_of(
        visit_cluster_cycle_take_s4[i],
        switch_cluster_cycle3,
        switch_candidate3,
        schedule_switch_pending,
        switch_decide,
        schedule_bank_active
      );
      visit_bank_wait_s4[i] = bank_of(
        visit_cluster_cycle_wait_s4[i],
        switch_cluster_cycle3,
        switch_candidate3,
        schedule_switch_pending,
        switch_decide,
        schedule_bank_active
      );
      visit_base_take_s4[i] = visit_bank_take_s4[i] ?
          descriptor_field(descriptor_base, visit_descriptor_bank1_s4[i]) :
          descriptor_field(descriptor_base, visit_descriptor_s4[i]);
      visit_base_wait_s4[i] = visit_bank_wait_s4[i] ?
          descriptor_field(descriptor_base, visit_descriptor_bank1_s4[i]) :
          descriptor_field(descriptor_base, visit_descriptor_s4[i]);
      visit_count_take_s4[i] = visit_bank_take_s4[i] ?
          descriptor_field(descriptor_count, visit_descriptor_bank1_s4[i]) :
          descriptor_field(descriptor_count, visit_descriptor_s4[i]);
      visit_count_wait_s4[i] = visit_bank_wait_s4[i] ?
          descriptor_field(descriptor_count, visit_descriptor_bank1_s4[i]) :
          descriptor_field(descriptor_count, visit_descriptor_s4[i]);
      visit_move_base_s4[i] = visit_consume_s4[i] ? visit_base_take_s4[i] : visit_base_wait_s4[i];
      visit_move_count_s4[i] = visit_consume_s4[i] ? visit_count_take_s4[i] : visit_count_wait_s4[i];
    end
  end

  // Stage 5: the new list end and the head's launch time are written.
  // The next visit of the port is seven cycles later, and the lookahead
  // below takes the launch time from these registers in the meantime.
  reg              visit_valid_s5;
  reg [PORT_W-1:0] visit_port_s5;
  reg [       4:0] visit_list_s5        [0:1];
  reg              visit_move_s5        [0:1];
  reg [    DW-1:0] visit_base_s5        [0:1];
  reg [    DW-1:0] visit_count_s5       [0:1];
  reg              visit_launch_set_s5  [0:1];
  reg              visit_launch_clear_s5[0:1];
  reg [    LW-1:0] visit_launch_s5      [0:1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visit_valid_s5 <= 1'b0;
      visit_port_s5  <= {PORT_W{1'b0}};
      for (i = 0; i < 2; i = i + 1) begin
        visit_list_s5[i]         <= 5'd0;
        visit_move_s5[i]         <= 1'b0;
        visit_base_s5[i]         <= {DW{1'b0}};
        visit_count_s5[i]        <= {DW{1'b0}};
        visit_launch_set_s5[i]   <= 1'b0;
        visit_launch_clear_s5[i] <= 1'b0;
        visit_launch_s5[i]       <= {LW{1'b0}};
      end
    end else begin
      visit_valid_s5 <= visit_valid_s4;
      visit_port_s5  <= visit_port_s4;
      for (i = 0; i < 2; i = i + 1) begin
        visit_list_s5[i] <= visit_list_s4[i];
        visit_move_s5[i] <= visit_move_s4[i];
        visit_base_s5[i] <= visit_move_base_s4[i];
        visit_count_s5[i] <= visit_move_count_s4[i];
        visit_launch_set_s5[i] <= visit_valid_s4 && ((!visit_parked_s4[i] && !visit_consume_s4[i]) ||
            (visit_move_s4[i] && visit_parked_s4[i] && visit_next_count_s4[i] != {DW{1'b0}}));
        visit_launch_clear_s5[i] <= visit_valid_s4 && !visit_consume_s4[i] &&
            (visit_past_s4[i] || visit_realign_s4[i]);
        visit_launch_s5[i] <= (!visit_parked_s4[i] && !visit_consume_s4[i]) ? visit_launch_s4[i] : visit_previous_start_s4;
      end
    end
  end

  // List state updates. A head's launch time is kept as lookahead until
  // the head is consumed, and the previous cycle start stands in for the
  // first entry of a list that has just left its parked state.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < NL; i = i + 1) begin
        list_bank[i]          <= 1'b0;
        list_cluster_cycle[i] <= 3'd0;
        list_address[i]       <= {DW{1'b0}};
        list_end[i]           <= {DW{1'b0}};
        list_parked[i]        <= 1'b1;
        list_launch[i]        <= {LW{1'b0}};
        list_launch_valid[i]  <= 1'b0;
        list_realign[i]       <= 1'b0;
        list_skip[i]          <= 1'b0;
      end
    end else begin
      for (i = 0; i < 2; i = i + 1) begin
        if (visit_valid_s4) begin
          if (visit_realign_s4[i]) begin
            list_realign[visit_list_s4[i]] <= 1'b0;
          end
          if (visit_move_s4[i]) begin
            list_cluster_cycle[visit_list_s4[i]] <= visit_next_cluster_cycle_s4[i];
            list_bank[visit_list_s4[i]]          <= visit_next_bank_s4[i];
            list_address[visit_list_s4[i]]       <= visit_next_base_s4[i];
            list_parked[visit_list_s4[i]]        <= visit_next_count_s4[i] == {DW{1'b0}};
            list_skip[visit_list_s4[i]]          <= visit_realign_s4[i];
          end else if (visit_consume_s4[i]) begin
            list_address[visit_list_s4[i]] <= visit_next_address_s4[i];
          end
        end
        if (visit_move_s5[i]) begin
          list_end[visit_list_s5[i]] <= visit_base_s5[i] + visit_count_s5[i];
        end
        if (visit_launch_set_s5[i]) begin
          list_launch[visit_list_s5[i]]       <= visit_launch_s5[i];
          list_launch_valid[visit_list_s5[i]] <= 1'b1;
        end else if (visit_launch_clear_s5[i]) begin
          list_launch_valid[visit_list_s5[i]] <= 1'b0;
        end
      end
      if (jump_place) begin
        for (i = 0; i < NL; i = i + 1) begin
          list_realign[i] <= 1'b1;
        end
      end
    end
  end

  // Lookahead of the port of stage 5, with its writes taken first, one
  // cycle later
  wire [4:0] upcoming_list_dispatch = {1'b0, visit_port_s5};
  wire [4:0] upcoming_list_release = NP5 + {1'b0, visit_port_s5};

  always @* begin
    row_list[0] = visit_list_s1[0];
    row_list[1] = visit_list_s1[1];
    row_list[2] = read_list0;
    row_list[3] = read_list1;
    row_list[4] = upcoming_list_dispatch;
    row_list[5] = upcoming_list_release;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upcoming_valid <= 1'b0;
      upcoming_port  <= {PORT_W{1'b0}};
      upcoming_dispatch_valid    <= 1'b0;
      upcoming_dispatch_time    <= {LW{1'b0}};
      upcoming_release_valid    <= 1'b0;
      upcoming_release_time    <= {LW{1'b0}};
    end else begin
      upcoming_valid <= visit_valid_s5;
      upcoming_port <= visit_port_s5;
      upcoming_dispatch_valid <= visit_launch_set_s5[0] || (!visit_launch_clear_s5[0] && row[4][ROW_LAUNCH_VALID]);
      upcoming_dispatch_time <= visit_launch_set_s5[0] ? visit_launch_s5[0] : row[4][ROW_LAUNCH-:LW];
      upcoming_release_valid <= visit_launch_set_s5[1] || (!visit_launch_clear_s5[1] && row[5][ROW_LAUNCH_VALID]);
      upcoming_release_time <= visit_launch_set_s5[1] ? visit_launch_s5[1] : row[5][ROW_LAUNCH-:LW];
    end
  end

endmodule
