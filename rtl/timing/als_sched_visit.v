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
    la_idx,
    la_ofs,
    la_cc3,
    la_base16,
    la_start,
    la_prev,
    la_next,
    la_next2,
    la_now,
    sc_bank_active,
    sc_switch_pending,
    sw_cc3,
    sw_decide,
    sw_cand3,
    committed_next,
    bank_used,
    desc_base,
    desc_count,
    ram_d_read,
    ram_d_addr,
    ram_d_rdata,
    ram_r_read,
    ram_r_addr,
    ram_r_rdata,
    out_free,
    visit_busy,
    iss_valid,
    iss_port,
    iss_kind,
    iss_flow,
    iss_cycle,
    iss_launch,
    look_valid,
    look_port,
    look_v0,
    look_t0,
    look_v1,
    look_t1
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
  input wire [6:0] la_idx;
  input wire [31:0] la_ofs;
  input wire [2:0] la_cc3;
  input wire [15:0] la_base16;
  input wire [LW-1:0] la_start;
  input wire [LW-1:0] la_prev;
  input wire [LW-1:0] la_next;
  input wire [LW-1:0] la_next2;
  input wire [LW-1:0] la_now;
  input wire sc_bank_active;
  input wire sc_switch_pending;
  input wire [2:0] sw_cc3;
  input wire sw_decide;
  input wire [2:0] sw_cand3;
  output reg committed_next;
  output reg [1:0] bank_used;
  input wire [ND*DW-1:0] desc_base;
  input wire [ND*DW-1:0] desc_count;
  output wire ram_d_read;
  output wire [SCH_DISPATCH_ADDR_W:0] ram_d_addr;
  input wire [EW-1:0] ram_d_rdata;
  output wire ram_r_read;
  output wire [SCH_RELEASE_ADDR_W:0] ram_r_addr;
  input wire [EW-1:0] ram_r_rdata;
  input wire out_free;
  output wire visit_busy;
  output wire iss_valid;
  output wire [PORT_W-1:0] iss_port;
  output wire iss_kind;
  output wire [FLOW_W-1:0] iss_flow;
  output wire [CYCLE_TAG_W-1:0] iss_cycle;
  output wire [LW-1:0] iss_launch;
  output reg look_valid;
  output reg [PORT_W-1:0] look_port;
  output reg look_v0;
  output reg [LW-1:0] look_t0;
  output reg look_v1;
  output reg [LW-1:0] look_t1;

  integer i;

  // List state, index kind * NP + port
  reg ls_bank[0:NL-1];
  reg [2:0] list_cluster_cycle[0:NL-1];
  reg [DW-1:0] ls_addr[0:NL-1];
  reg [DW-1:0] ls_end[0:NL-1];
  reg ls_parked[0:NL-1];
  reg [LW-1:0] list_launch[0:NL-1];
  reg list_launch_valid[0:NL-1];

  // The list state is read through these rows, with the lists picked by
  // constant indexes, so that a 5-bit list number never reads past the 22
  // lists; a number past them, which the port numbers never give, reads
  // zero. Rows 0 and 1: the visit; 2 and 3: the head read; 4 and 5: the
  // lookahead.
  localparam ROW_W = 1 + 3 + DW + DW + 1 + LW + 1;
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
            ls_bank[k],
            list_cluster_cycle[k],
            ls_addr[k],
            ls_end[k],
            ls_parked[k],
            list_launch[k],
            list_launch_valid[k]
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
  localparam ROW_PARKED = LW + 1;
  localparam ROW_LAUNCH = LW;
  localparam ROW_LAUNCH_VALID = 0;

  // Lists with entries that have moved to the next cluster cycle, and banks in use
  reg [2:0] c_ahead;

  always @* begin
    committed_next = 1'b0;
    bank_used = 2'b00;
    for (i = 0; i < NL; i = i + 1) begin
      c_ahead = list_cluster_cycle[i] - la_cc3;
      if (!ls_parked[i] && c_ahead == 3'd1) begin
        committed_next = 1'b1;
      end
      bank_used[ls_bank[i]] = 1'b1;
    end
  end

  // One field of the descriptor bus; an index past the 44 descriptors, which
  // the port numbers never give, reads zero
  function [DW-1:0] desc_field;
    input [ND*DW-1:0] bus;
    input [5:0] index;
    integer d;
    begin
      desc_field = {DW{1'b0}};
      for (d = 0; d < ND; d = d + 1) begin
        if (index == d[5:0]) begin
          desc_field = bus[d*DW+:DW];
        end
      end
    end
  endfunction

  // Bank of a cluster cycle: the new bank from the decided switch cycle on.
  // The differences are taken modulo 8, and below 4 means at or after.
  function bank_of;
    input [2:0] cc;
    input [2:0] switch_cc;
    input [2:0] cand_cc;
    input switch_pending;
    input decide;
    input bank_active;
    reg [2:0] d_pend, d_cand;
    begin
      d_pend = cc - switch_cc;
      d_cand = cc - cand_cc;
      if ((switch_pending && d_pend < 3'd4) || (decide && d_cand < 3'd4)) begin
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

  assign ram_d_read = visit_read && !row[2][ROW_PARKED];
  assign ram_d_addr = {row[2][ROW_BANK], row[2][ROW_END+SCH_DISPATCH_ADDR_W-:SCH_DISPATCH_ADDR_W]};
  assign ram_r_read = visit_read && !row[3][ROW_PARKED];
  assign ram_r_addr = {row[3][ROW_BANK], row[3][ROW_END+SCH_RELEASE_ADDR_W-:SCH_RELEASE_ADDR_W]};
  assign visit_busy = visit_read;

  // Visit stage 1: list state of one port
  reg              v1_valid;
  reg [PORT_W-1:0] v1_port;
  reg [       2:0] v1_cc        [0:1];
  reg [    DW-1:0] v1_addr      [0:1];
  reg [    DW-1:0] v1_end       [0:1];
  reg              v1_parked    [0:1];
  reg [    EW-1:0] v1_head      [0:1];
  reg [    LW-1:0] v1_la        [0:1];
  reg [       4:0] visit_list_s1[0:1];

  always @* begin
    visit_list_s1[0] = {1'b0, visit_port};
    visit_list_s1[1] = NP5 + {1'b0, visit_port};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v1_valid <= 1'b0;
      v1_port  <= {PORT_W{1'b0}};
      for (i = 0; i < 2; i = i + 1) begin
        v1_cc[i]     <= 3'd0;
        v1_addr[i]   <= {DW{1'b0}};
        v1_end[i]    <= {DW{1'b0}};
        v1_parked[i] <= 1'b1;
        v1_head[i]   <= {EW{1'b0}};
        v1_la[i]     <= {LW{1'b0}};
      end
    end else begin
      v1_valid <= visit_start;
      v1_port  <= visit_port;
      if (visit_start) begin
        for (i = 0; i < 2; i = i + 1) begin
          v1_cc[i]     <= row[i][ROW_CC-:3];
          v1_addr[i]   <= row[i][ROW_ADDR-:DW];
          v1_end[i]    <= row[i][ROW_END-:DW];
          v1_parked[i] <= row[i][ROW_PARKED];
          v1_head[i]   <= (i == 0) ? ram_d_rdata : ram_r_rdata;
          v1_la[i]     <= row[i][ROW_LAUNCH-:LW];
        end
      end
    end
  end

  // Visit stage 2: due check, cycle distance and launch base
  reg              v2_valid;
  reg [PORT_W-1:0] v2_port;
  reg [       2:0] v2_cc              [0:1];
  reg [    DW-1:0] v2_addr            [0:1];
  reg [    DW-1:0] v2_end             [0:1];
  reg              v2_parked          [0:1];
  reg              v2_due             [0:1];
  reg              v2_behind          [0:1];
  reg [      11:0] v2_delta           [0:1];
  reg [      15:0] v2_cycle_number    [0:1];
  reg [    LW-1:0] v2_base            [0:1];
  reg [      31:0] v2_offset          [0:1];
  reg [    EW-1:0] v2_head            [0:1];
  reg              v2_past            [0:1];
  reg [    LW-1:0] v2_prev;

  reg [       2:0] c2_rel             [0:1];
  reg              c2_due             [0:1];
  reg [      11:0] c2_delta           [0:1];
  reg [      15:0] cycle_number_s2    [0:1];
  reg [      11:0] cluster_offset_s2  [0:1];
  reg [    LW-1:0] launch_past_diff_s2[0:1];
  reg [       6:0] c2_index           [0:1];
  reg [      31:0] c2_offset          [0:1];

  always @* begin
    for (i = 0; i < 2; i = i + 1) begin
      c2_index[i] = v1_head[i][SCH_E_INDEX_LSB+:SCH_E_INDEX_W];
      c2_offset[i] = v1_head[i][SCH_E_OFFSET_LSB+:SCH_E_OFFSET_W];
      c2_rel[i] = v1_cc[i] - la_cc3;
      c2_due[i] = !v1_parked[i] && (c2_rel[i][2] ||
          (c2_rel[i] == 3'd0 && {c2_index[i], c2_offset[i]} <= {la_idx, la_ofs}));
      cluster_offset_s2[i] = {{9{c2_rel[i][2]}}, c2_rel[i]} << cfg_cluster_k;
      c2_delta[i] = cluster_offset_s2[i] + {5'd0, c2_index[i]} - {5'd0, la_idx};
      cycle_number_s2[i] = la_base16 + {{4{cluster_offset_s2[i][11]}}, cluster_offset_s2[i]} + {9'd0, c2_index[i]};
      launch_past_diff_s2[i] = v1_la[i] - la_now;
    end
  end

  // A parked list is placed at the lookahead's cluster cycle and counts as
  // behind, so it always waits at the next one. A change of the cluster
  // size would otherwise leave it ahead and skip a cluster cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v2_valid <= 1'b0;
      v2_port  <= {PORT_W{1'b0}};
      v2_prev  <= {LW{1'b0}};
      for (i = 0; i < 2; i = i + 1) begin
        v2_cc[i]           <= 3'd0;
        v2_addr[i]         <= {DW{1'b0}};
        v2_end[i]          <= {DW{1'b0}};
        v2_parked[i]       <= 1'b1;
        v2_due[i]          <= 1'b0;
        v2_behind[i]       <= 1'b0;
        v2_delta[i]        <= 12'd0;
        v2_cycle_number[i] <= 16'd0;
        v2_base[i]         <= {LW{1'b0}};
        v2_offset[i]       <= 32'd0;
        v2_head[i]         <= {EW{1'b0}};
        v2_past[i]         <= 1'b0;
      end
    end else begin
      v2_valid <= v1_valid;
      v2_port  <= v1_port;
      v2_prev  <= la_prev;
      for (i = 0; i < 2; i = i + 1) begin
        v2_cc[i]           <= v1_parked[i] ? la_cc3 : v1_cc[i];
        v2_addr[i]         <= v1_addr[i];
        v2_end[i]          <= v1_end[i];
        v2_parked[i]       <= v1_parked[i];
        v2_due[i]          <= c2_due[i];
        v2_behind[i]       <= c2_rel[i][2] || c2_rel[i] == 3'd0 || v1_parked[i];
        v2_delta[i]        <= c2_delta[i];
        v2_cycle_number[i] <= cycle_number_s2[i];
        v2_head[i]         <= v1_head[i];
        v2_past[i]         <= launch_past_diff_s2[i][LW-1] || launch_past_diff_s2[i] == {LW{1'b0}};
        v2_offset[i]       <= c2_offset[i];
        if (c2_delta[i] == 12'd0) begin
          v2_base[i] <= la_start;
        end else if (c2_delta[i] == 12'd1) begin
          v2_base[i] <= la_next;
        end else if (!c2_delta[i][11]) begin
          v2_base[i]   <= la_next2;
          v2_offset[i] <= 32'd0;
        end else begin
          v2_base[i] <= la_prev;
        end
      end
    end
  end

  // Visit stage 3: launch times and the choice between the two heads
  reg v3_valid;
  reg [PORT_W-1:0] v3_port;
  reg [2:0] v3_cc[0:1];
  reg [DW-1:0] v3_addr[0:1];
  reg [DW-1:0] v3_end[0:1];
  reg v3_parked[0:1];
  reg v3_behind[0:1];
  reg [31:0] v3_launch_lo[0:1];
  reg v3_launch_carry[0:1];
  reg [LW-33:0] v3_launch_hi[0:1];
  reg [LW-33:0] v3_launch_hi_inc[0:1];
  reg [LW-1:0] v3_launch[0:1];
  reg [15:0] v3_cycle[0:1];
  reg [EW-1:0] v3_head[0:1];
  reg v3_past[0:1];
  reg [LW-1:0] v3_prev;
  reg v3_due;
  reg v3_kind;

  wire [31:0] ofs0 = v2_head[0][SCH_E_OFFSET_LSB+:SCH_E_OFFSET_W];
  wire [31:0] ofs1 = v2_head[1][SCH_E_OFFSET_LSB+:SCH_E_OFFSET_W];
  wire d_first = v2_delta[0][11] != v2_delta[1][11] ? v2_delta[0][11] :
      (v2_delta[0] != v2_delta[1]) ? (v2_delta[0] < v2_delta[1]) : (ofs0 <= ofs1);

  reg [15:0] c3_pmask[0:1];

  always @* begin
    for (i = 0; i < 2; i = i + 1) begin
      c3_pmask[i] = 16'hffff << v2_head[i][SCH_E_PLOG2_LSB+:SCH_E_PLOG2_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v3_valid <= 1'b0;
      v3_port  <= {PORT_W{1'b0}};
      v3_due   <= 1'b0;
      v3_kind  <= 1'b0;
      v3_prev  <= {LW{1'b0}};
      for (i = 0; i < 2; i = i + 1) begin
        v3_cc[i]            <= 3'd0;
        v3_addr[i]          <= {DW{1'b0}};
        v3_end[i]           <= {DW{1'b0}};
        v3_parked[i]        <= 1'b1;
        v3_behind[i]        <= 1'b0;
        v3_launch_lo[i]     <= 32'd0;
        v3_launch_carry[i]  <= 1'b0;
        v3_launch_hi[i]     <= {(LW - 32) {1'b0}};
        v3_launch_hi_inc[i] <= {(LW - 32) {1'b0}};
        v3_cycle[i]         <= 16'd0;
        v3_head[i]          <= {EW{1'b0}};
        v3_past[i]          <= 1'b0;
      end
    end else begin
      v3_valid <= v2_valid;
      v3_port  <= v2_port;
      v3_prev  <= v2_prev;
      v3_due   <= v2_due[0] || v2_due[1];
      v3_kind  <= !(v2_due[0] && (!v2_due[1] || d_first));
      for (i = 0; i < 2; i = i + 1) begin
        v3_cc[i] <= v2_cc[i];
        v3_addr[i] <= v2_addr[i];
        v3_end[i] <= v2_end[i];
        v3_parked[i] <= v2_parked[i];
        v3_behind[i] <= v2_behind[i];
        {v3_launch_carry[i], v3_launch_lo[i]} <= {1'b0, v2_base[i][31:0]} + {1'b0, v2_offset[i]};
        v3_launch_hi[i] <= v2_base[i][LW-1:32];
        v3_launch_hi_inc[i] <= v2_base[i][LW-1:32] + 1'b1;
        v3_cycle[i] <= v2_cycle_number[i] & c3_pmask[i];
        v3_head[i] <= v2_head[i];
        v3_past[i] <= v2_past[i];
      end
    end
  end

  // The launch time's upper bits take the carry of the lower 32 here
  always @* begin
    for (i = 0; i < 2; i = i + 1) begin
      v3_launch[i] = {v3_launch_carry[i] ? v3_launch_hi_inc[i] : v3_launch_hi[i], v3_launch_lo[i]};
    end
  end

  // Visit stage 4: issue, list update and the next entry's read. With TT
  // dispatch disabled a due head is taken without an event, so the lists
  // keep pace with cluster time.
  wire v4_take = v3_valid && v3_due && (out_free || !cfg_sc_tt_en);

  assign iss_valid  = v4_take && cfg_sc_tt_en;
  assign iss_port   = v3_port;
  assign iss_kind   = v3_kind;
  assign iss_flow   = v3_head[v3_kind][SCH_E_FLOW_LSB+:FLOW_W];
  assign iss_cycle  = v3_cycle[v3_kind];
  assign iss_launch = v3_launch[v3_kind];

  reg          c4_consume[0:1];
  reg          c4_move   [0:1];
  reg [   2:0] c4_cc     [0:1];
  reg          c4_bank   [0:1];
  reg [   5:0] c4_d      [0:1];
  reg [   5:0] c4_d1     [0:1];
  reg [DW-1:0] c4_base   [0:1];
  reg [DW-1:0] c4_count  [0:1];
  reg [DW-1:0] c4_next   [0:1];
  reg [   4:0] c4_list   [0:1];

  always @* begin
    for (i = 0; i < 2; i = i + 1) begin
      c4_list[i] = (i == 0) ? {1'b0, v3_port} : NP5 + {1'b0, v3_port};
      c4_consume[i] = v4_take && (v3_kind == (i == 1));
      c4_next[i] = v3_addr[i] + 1'b1;
      c4_move[i] = v3_valid && ((c4_consume[i] && c4_next[i] == v3_end[i]) || v3_parked[i]);
      c4_cc[i] = (c4_consume[i] || v3_behind[i]) ? v3_cc[i] + 1'b1 : v3_cc[i];
      c4_bank[i] =
          bank_of(c4_cc[i], sw_cc3, sw_cand3, sc_switch_pending, sw_decide, sc_bank_active);
      // both banks' descriptors are read, and the bank picks one late
      c4_d[i] = ((i == 1) ? NP6 : 6'd0) + {2'd0, v3_port};
      c4_d1[i] = 6'd2 * NP6 + c4_d[i];
      c4_base[i] = c4_bank[i] ? desc_field(desc_base, c4_d1[i]) : desc_field(desc_base, c4_d[i]);
      c4_count[i] = c4_bank[i] ? desc_field(desc_count, c4_d1[i]) : desc_field(desc_count, c4_d[i]);
    end
  end

  // The new base and count are formed for both outcomes of the take and
  // chosen last, so sev_ready does not run through the descriptor lookup;
  // their sum, the list end, is taken in stage 5.
  reg [   2:0] c4_cc_take   [0:1];
  reg [   2:0] c4_cc_wait   [0:1];
  reg          c4_bank_take [0:1];
  reg          c4_bank_wait [0:1];
  reg [DW-1:0] c4_base_take [0:1];
  reg [DW-1:0] c4_base_wait [0:1];
  reg [DW-1:0] c4_count_take[0:1];
  reg [DW-1:0] c4_count_wait[0:1];
  reg [DW-1:0] c4_move_base [0:1];
  reg [DW-1:0] c4_move_count[0:1];

  always @* begin
    for (i = 0; i < 2; i = i + 1) begin
      c4_cc_take[i] = v3_cc[i] + 1'b1;
      c4_cc_wait[i] = v3_behind[i] ? v3_cc[i] + 1'b1 : v3_cc[i];
      c4_bank_take[i] =
          bank_of(c4_cc_take[i], sw_cc3, sw_cand3, sc_switch_pending, sw_decide, sc_bank_active);
      c4_bank_wait[i] =
          bank_of(c4_cc_wait[i], sw_cc3, sw_cand3, sc_switch_pending, sw_decide, sc_bank_active);
      c4_base_take[i] = c4_bank_take[i] ? desc_field(desc_base, c4_d1[i]) :
          desc_field(desc_base, c4_d[i]);
      c4_base_wait[i] = c4_bank_wait[i] ? desc_field(desc_base, c4_d1[i]) :
          desc_field(desc_base, c4_d[i]);
      c4_count_take[i] = c4_bank_take[i] ? desc_field(desc_count, c4_d1[i]) :
          desc_field(desc_count, c4_d[i]);
      c4_count_wait[i] = c4_bank_wait[i] ? desc_field(desc_count, c4_d1[i]) :
          desc_field(desc_count, c4_d[i]);
      c4_move_base[i] = c4_consume[i] ? c4_base_take[i] : c4_base_wait[i];
      c4_move_count[i] = c4_consume[i] ? c4_count_take[i] : c4_count_wait[i];
    end
  end

  // Stage 5: the new list end and the head's launch time are written.
  // The next visit of the port is seven cycles later, and the lookahead
  // below takes the launch time from these registers in the meantime.
  reg              v5_valid;
  reg [PORT_W-1:0] v5_port;
  reg [       4:0] v5_list      [0:1];
  reg              v5_move      [0:1];
  reg [    DW-1:0] v5_base      [0:1];
  reg [    DW-1:0] v5_count     [0:1];
  reg              v5_launch_set[0:1];
  reg              v5_launch_clr[0:1];
  reg [    LW-1:0] v5_launch    [0:1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v5_valid <= 1'b0;
      v5_port  <= {PORT_W{1'b0}};
      for (i = 0; i < 2; i = i + 1) begin
        v5_list[i]       <= 5'd0;
        v5_move[i]       <= 1'b0;
        v5_base[i]       <= {DW{1'b0}};
        v5_count[i]      <= {DW{1'b0}};
        v5_launch_set[i] <= 1'b0;
        v5_launch_clr[i] <= 1'b0;
        v5_launch[i]     <= {LW{1'b0}};
      end
    end else begin
      v5_valid <= v3_valid;
      v5_port  <= v3_port;
      for (i = 0; i < 2; i = i + 1) begin
        v5_list[i] <= c4_list[i];
        v5_move[i] <= c4_move[i];
        v5_base[i] <= c4_move_base[i];
        v5_count[i] <= c4_move_count[i];
        v5_launch_set[i] <= v3_valid && ((!v3_parked[i] && !c4_consume[i]) ||
            (c4_move[i] && v3_parked[i] && c4_count[i] != {DW{1'b0}}));
        v5_launch_clr[i] <= v3_valid && !c4_consume[i] && v3_past[i];
        v5_launch[i] <= (!v3_parked[i] && !c4_consume[i]) ? v3_launch[i] : v3_prev;
      end
    end
  end

  // List state updates. A head's launch time is kept as lookahead until
  // the head is consumed, and the previous cycle start stands in for the
  // first entry of a list that has just left its parked state.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < NL; i = i + 1) begin
        ls_bank[i]            <= 1'b0;
        list_cluster_cycle[i] <= 3'd0;
        ls_addr[i]            <= {DW{1'b0}};
        ls_end[i]             <= {DW{1'b0}};
        ls_parked[i]          <= 1'b1;
        list_launch[i]        <= {LW{1'b0}};
        list_launch_valid[i]  <= 1'b0;
      end
    end else begin
      for (i = 0; i < 2; i = i + 1) begin
        if (v3_valid) begin
          if (c4_move[i]) begin
            list_cluster_cycle[c4_list[i]] <= c4_cc[i];
            ls_bank[c4_list[i]]            <= c4_bank[i];
            ls_addr[c4_list[i]]            <= c4_base[i];
            ls_parked[c4_list[i]]          <= c4_count[i] == {DW{1'b0}};
          end else if (c4_consume[i]) begin
            ls_addr[c4_list[i]] <= c4_next[i];
          end
        end
        if (v5_move[i]) begin
          ls_end[v5_list[i]] <= v5_base[i] + v5_count[i];
        end
        if (v5_launch_set[i]) begin
          list_launch[v5_list[i]]       <= v5_launch[i];
          list_launch_valid[v5_list[i]] <= 1'b1;
        end else if (v5_launch_clr[i]) begin
          list_launch_valid[v5_list[i]] <= 1'b0;
        end
      end
    end
  end

  // Lookahead of the port of stage 5, with its writes taken first, one
  // cycle later
  wire [4:0] look_list0 = {1'b0, v5_port};
  wire [4:0] look_list1 = NP5 + {1'b0, v5_port};

  always @* begin
    row_list[0] = visit_list_s1[0];
    row_list[1] = visit_list_s1[1];
    row_list[2] = read_list0;
    row_list[3] = read_list1;
    row_list[4] = look_list0;
    row_list[5] = look_list1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_valid <= 1'b0;
      look_port  <= {PORT_W{1'b0}};
      look_v0    <= 1'b0;
      look_t0    <= {LW{1'b0}};
      look_v1    <= 1'b0;
      look_t1    <= {LW{1'b0}};
    end else begin
      look_valid <= v5_valid;
      look_port  <= v5_port;
      look_v0    <= v5_launch_set[0] || (!v5_launch_clr[0] && row[4][ROW_LAUNCH_VALID]);
      look_t0    <= v5_launch_set[0] ? v5_launch[0] : row[4][ROW_LAUNCH-:LW];
      look_v1    <= v5_launch_set[1] || (!v5_launch_clr[1] && row[5][ROW_LAUNCH_VALID]);
      look_t1    <= v5_launch_set[1] ? v5_launch[1] : row[5][ROW_LAUNCH-:LW];
    end
  end

endmodule
