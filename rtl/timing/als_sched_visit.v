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
  output wire look_v0;
  output wire [LW-1:0] look_t0;
  output wire look_v1;
  output wire [LW-1:0] look_t1;

  integer i;

  // List state, index kind * NP + port
  reg ls_bank[0:NL-1];
  reg [2:0] ls_cc[0:NL-1];
  reg [DW-1:0] ls_addr[0:NL-1];
  reg [DW-1:0] ls_end[0:NL-1];
  reg ls_parked[0:NL-1];
  reg ls_hvalid[0:NL-1];
  reg [EW-1:0] ls_head[0:NL-1];
  reg [LW-1:0] ls_la[0:NL-1];
  reg ls_lav[0:NL-1];

  // Lists with entries that have moved to the next cluster cycle, and banks in use
  reg [2:0] c_ahead;

  always @* begin
    committed_next = 1'b0;
    bank_used = 2'b00;
    for (i = 0; i < NL; i = i + 1) begin
      c_ahead = ls_cc[i] - la_cc3;
      if (!ls_parked[i] && c_ahead == 3'd1) begin
        committed_next = 1'b1;
      end
      bank_used[ls_bank[i]] = 1'b1;
    end
  end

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

  // Visit stage 1: list state of one port
  reg              v1_valid;
  reg [PORT_W-1:0] v1_port;
  reg              v1_bank  [0:1];
  reg [       2:0] v1_cc    [0:1];
  reg [    DW-1:0] v1_addr  [0:1];
  reg [    DW-1:0] v1_end   [0:1];
  reg              v1_parked[0:1];
  reg              v1_hvalid[0:1];
  reg [    EW-1:0] v1_head  [0:1];
  reg [    LW-1:0] v1_la    [0:1];
  reg [       4:0] c1_list  [0:1];

  always @* begin
    c1_list[0] = {1'b0, visit_port};
    c1_list[1] = NP5 + {1'b0, visit_port};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v1_valid <= 1'b0;
      v1_port  <= {PORT_W{1'b0}};
      for (i = 0; i < 2; i = i + 1) begin
        v1_bank[i]   <= 1'b0;
        v1_cc[i]     <= 3'd0;
        v1_addr[i]   <= {DW{1'b0}};
        v1_end[i]    <= {DW{1'b0}};
        v1_parked[i] <= 1'b1;
        v1_hvalid[i] <= 1'b0;
        v1_head[i]   <= {EW{1'b0}};
        v1_la[i]     <= {LW{1'b0}};
      end
    end else begin
      v1_valid <= visit_start;
      v1_port  <= visit_port;
      if (visit_start) begin
        for (i = 0; i < 2; i = i + 1) begin
          v1_bank[i]   <= ls_bank[c1_list[i]];
          v1_cc[i]     <= ls_cc[c1_list[i]];
          v1_addr[i]   <= ls_addr[c1_list[i]];
          v1_end[i]    <= ls_end[c1_list[i]];
          v1_parked[i] <= ls_parked[c1_list[i]];
          v1_hvalid[i] <= ls_hvalid[c1_list[i]];
          v1_head[i]   <= ls_head[c1_list[i]];
          v1_la[i]     <= ls_la[c1_list[i]];
        end
      end
    end
  end

  // Visit stage 2: due check, cycle distance and launch base
  reg              v2_valid;
  reg [PORT_W-1:0] v2_port;
  reg              v2_bank  [0:1];
  reg [       2:0] v2_cc    [0:1];
  reg [    DW-1:0] v2_addr  [0:1];
  reg [    DW-1:0] v2_end   [0:1];
  reg              v2_parked[0:1];
  reg              v2_hvalid[0:1];
  reg              v2_due   [0:1];
  reg              v2_behind[0:1];
  reg [      11:0] v2_delta [0:1];
  reg [      15:0] v2_m16   [0:1];
  reg [    LW-1:0] v2_base  [0:1];
  reg [      31:0] v2_offset[0:1];
  reg [    EW-1:0] v2_head  [0:1];
  reg              v2_past  [0:1];
  reg [    LW-1:0] v2_prev;

  reg [       2:0] c2_rel   [0:1];
  reg              c2_due   [0:1];
  reg [      11:0] c2_delta [0:1];
  reg [      15:0] c2_m16   [0:1];
  reg [      11:0] c2_relk  [0:1];
  reg [    LW-1:0] c2_pastd [0:1];
  reg [       6:0] c2_index [0:1];
  reg [      31:0] c2_offset[0:1];

  always @* begin
    for (i = 0; i < 2; i = i + 1) begin
      c2_index[i] = v1_head[i][SCH_E_INDEX_LSB+:SCH_E_INDEX_W];
      c2_offset[i] = v1_head[i][SCH_E_OFFSET_LSB+:SCH_E_OFFSET_W];
      c2_rel[i] = v1_cc[i] - la_cc3;
      c2_due[i] = v1_hvalid[i] && !v1_parked[i] && (c2_rel[i][2] ||
          (c2_rel[i] == 3'd0 && {c2_index[i], c2_offset[i]} <= {la_idx, la_ofs}));
      c2_relk[i] = {{9{c2_rel[i][2]}}, c2_rel[i]} << cfg_cluster_k;
      c2_delta[i] = c2_relk[i] + {5'd0, c2_index[i]} - {5'd0, la_idx};
      c2_m16[i] = la_base16 + {{4{c2_relk[i][11]}}, c2_relk[i]} + {9'd0, c2_index[i]};
      c2_pastd[i] = v1_la[i] - la_now;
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
        v2_bank[i]   <= 1'b0;
        v2_cc[i]     <= 3'd0;
        v2_addr[i]   <= {DW{1'b0}};
        v2_end[i]    <= {DW{1'b0}};
        v2_parked[i] <= 1'b1;
        v2_hvalid[i] <= 1'b0;
        v2_due[i]    <= 1'b0;
        v2_behind[i] <= 1'b0;
        v2_delta[i]  <= 12'd0;
        v2_m16[i]    <= 16'd0;
        v2_base[i]   <= {LW{1'b0}};
        v2_offset[i] <= 32'd0;
        v2_head[i]   <= {EW{1'b0}};
        v2_past[i]   <= 1'b0;
      end
    end else begin
      v2_valid <= v1_valid;
      v2_port  <= v1_port;
      v2_prev  <= la_prev;
      for (i = 0; i < 2; i = i + 1) begin
        v2_bank[i]   <= v1_bank[i];
        v2_cc[i]     <= v1_parked[i] ? la_cc3 : v1_cc[i];
        v2_addr[i]   <= v1_addr[i];
        v2_end[i]    <= v1_end[i];
        v2_parked[i] <= v1_parked[i];
        v2_hvalid[i] <= v1_hvalid[i];
        v2_due[i]    <= c2_due[i];
        v2_behind[i] <= c2_rel[i][2] || c2_rel[i] == 3'd0 || v1_parked[i];
        v2_delta[i]  <= c2_delta[i];
        v2_m16[i]    <= c2_m16[i];
        v2_head[i]   <= v1_head[i];
        v2_past[i]   <= c2_pastd[i][LW-1] || c2_pastd[i] == {LW{1'b0}};
        v2_offset[i] <= c2_offset[i];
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
  reg v3_bank[0:1];
  reg [2:0] v3_cc[0:1];
  reg [DW-1:0] v3_addr[0:1];
  reg [DW-1:0] v3_end[0:1];
  reg v3_parked[0:1];
  reg v3_hvalid[0:1];
  reg v3_behind[0:1];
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
        v3_bank[i]   <= 1'b0;
        v3_cc[i]     <= 3'd0;
        v3_addr[i]   <= {DW{1'b0}};
        v3_end[i]    <= {DW{1'b0}};
        v3_parked[i] <= 1'b1;
        v3_hvalid[i] <= 1'b0;
        v3_behind[i] <= 1'b0;
        v3_launch[i] <= {LW{1'b0}};
        v3_cycle[i]  <= 16'd0;
        v3_head[i]   <= {EW{1'b0}};
        v3_past[i]   <= 1'b0;
      end
    end else begin
      v3_valid <= v2_valid;
      v3_port  <= v2_port;
      v3_prev  <= v2_prev;
      v3_due   <= v2_due[0] || v2_due[1];
      v3_kind  <= !(v2_due[0] && (!v2_due[1] || d_first));
      for (i = 0; i < 2; i = i + 1) begin
        v3_bank[i] <= v2_bank[i];
        v3_cc[i] <= v2_cc[i];
        v3_addr[i] <= v2_addr[i];
        v3_end[i] <= v2_end[i];
        v3_parked[i] <= v2_parked[i];
        v3_hvalid[i] <= v2_hvalid[i];
        v3_behind[i] <= v2_behind[i];
        v3_launch[i] <= v2_base[i] + {{(LW - 32) {1'b0}}, v2_offset[i]};
        v3_cycle[i] <= v2_m16[i] & c3_pmask[i];
        v3_head[i] <= v2_head[i];
        v3_past[i] <= v2_past[i];
      end
    end
  end

  // Visit stage 4: issue, list update and the next entry's read. With TT
  // dispatch disabled a due head is taken without an event, so the lists
  // keep pace with cluster time.
  wire v4_take = v3_valid && v3_due && (out_free || !cfg_sc_tt_en);

  assign visit_busy = v3_valid;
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
  reg          c4_read   [0:1];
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
      c4_base[i] = c4_bank[i] ? desc_base[c4_d1[i]*DW+:DW] : desc_base[c4_d[i]*DW+:DW];
      c4_count[i] = c4_bank[i] ? desc_count[c4_d1[i]*DW+:DW] : desc_count[c4_d[i]*DW+:DW];
      c4_read[i] = 1'b0;
      if (c4_move[i]) begin
        c4_read[i] = c4_count[i] != {DW{1'b0}};
      end else if (c4_consume[i]) begin
        c4_read[i] = 1'b1;
      end
    end
  end

  // The read address is formed for both outcomes of the take and chosen
  // last, so sev_ready does not run through the descriptor lookup on its
  // way to the RAM address.
  reg [   2:0] c4_cc_take  [0:1];
  reg [   2:0] c4_cc_wait  [0:1];
  reg          c4_bank_take[0:1];
  reg          c4_bank_wait[0:1];
  reg          c4_move_take[0:1];
  reg          c4_move_wait[0:1];
  reg [DW-1:0] c4_base_take[0:1];
  reg [DW-1:0] c4_base_wait[0:1];
  reg [  DW:0] c4_addr_take[0:1];
  reg [  DW:0] c4_addr_wait[0:1];
  reg [  DW:0] c4_addr     [0:1];

  always @* begin
    for (i = 0; i < 2; i = i + 1) begin
      c4_cc_take[i] = v3_cc[i] + 1'b1;
      c4_cc_wait[i] = v3_behind[i] ? v3_cc[i] + 1'b1 : v3_cc[i];
      c4_bank_take[i] =
          bank_of(c4_cc_take[i], sw_cc3, sw_cand3, sc_switch_pending, sw_decide, sc_bank_active);
      c4_bank_wait[i] =
          bank_of(c4_cc_wait[i], sw_cc3, sw_cand3, sc_switch_pending, sw_decide, sc_bank_active);
      c4_base_take[i] = c4_bank_take[i] ? desc_base[c4_d1[i]*DW+:DW] : desc_base[c4_d[i]*DW+:DW];
      c4_base_wait[i] = c4_bank_wait[i] ? desc_base[c4_d1[i]*DW+:DW] : desc_base[c4_d[i]*DW+:DW];
      c4_move_take[i] = c4_next[i] == v3_end[i] || v3_parked[i];
      c4_move_wait[i] = v3_parked[i];
      c4_addr_take[i] = c4_move_take[i] ? {c4_bank_take[i], c4_base_take[i]} :
          {v3_bank[i], c4_next[i]};
      c4_addr_wait[i] = c4_move_wait[i] ? {c4_bank_wait[i], c4_base_wait[i]} :
          {v3_bank[i], c4_next[i]};
      c4_addr[i] = c4_consume[i] ? c4_addr_take[i] : c4_addr_wait[i];
    end
  end

  // The region fits its RAM half, so the top address bits are zero
  assign ram_d_read = c4_read[0];
  assign ram_d_addr = {c4_addr[0][DW], c4_addr[0][SCH_DISPATCH_ADDR_W-1:0]};
  assign ram_r_read = c4_read[1];
  assign ram_r_addr = {c4_addr[1][DW], c4_addr[1][SCH_RELEASE_ADDR_W-1:0]};

  // Stage 5: the list that each read belongs to
  reg       v5_read[0:1];
  reg [4:0] v5_list[0:1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_valid <= 1'b0;
      look_port  <= {PORT_W{1'b0}};
      for (i = 0; i < 2; i = i + 1) begin
        v5_read[i] <= 1'b0;
        v5_list[i] <= 5'd0;
      end
    end else begin
      look_valid <= v3_valid;
      look_port  <= v3_port;
      for (i = 0; i < 2; i = i + 1) begin
        v5_read[i] <= c4_read[i];
        v5_list[i] <= c4_list[i];
      end
    end
  end

  // List state updates. A head's launch time is kept as lookahead until
  // the head is consumed, and the previous cycle start stands in for the
  // first entry of a list that has just left its parked state.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < NL; i = i + 1) begin
        ls_bank[i]   <= 1'b0;
        ls_cc[i]     <= 3'd0;
        ls_addr[i]   <= {DW{1'b0}};
        ls_end[i]    <= {DW{1'b0}};
        ls_parked[i] <= 1'b1;
        ls_hvalid[i] <= 1'b0;
        ls_head[i]   <= {EW{1'b0}};
        ls_la[i]     <= {LW{1'b0}};
        ls_lav[i]    <= 1'b0;
      end
    end else begin
      for (i = 0; i < 2; i = i + 1) begin
        if (v3_valid) begin
          if (v3_hvalid[i] && !c4_consume[i]) begin
            ls_la[c4_list[i]]  <= v3_launch[i];
            ls_lav[c4_list[i]] <= 1'b1;
          end else if (c4_move[i] && v3_parked[i] && c4_count[i] != {DW{1'b0}}) begin
            ls_la[c4_list[i]]  <= v3_prev;
            ls_lav[c4_list[i]] <= 1'b1;
          end else if (!c4_consume[i] && v3_past[i]) begin
            ls_lav[c4_list[i]] <= 1'b0;
          end

          if (c4_move[i]) begin
            ls_cc[c4_list[i]]     <= c4_cc[i];
            ls_bank[c4_list[i]]   <= c4_bank[i];
            ls_addr[c4_list[i]]   <= c4_base[i];
            ls_end[c4_list[i]]    <= c4_base[i] + c4_count[i];
            ls_parked[c4_list[i]] <= c4_count[i] == {DW{1'b0}};
            ls_hvalid[c4_list[i]] <= 1'b0;
          end else if (c4_consume[i]) begin
            ls_addr[c4_list[i]]   <= c4_next[i];
            ls_hvalid[c4_list[i]] <= 1'b0;
          end
        end
        if (v5_read[i]) begin
          ls_head[v5_list[i]]   <= (i == 0) ? ram_d_rdata : ram_r_rdata;
          ls_hvalid[v5_list[i]] <= 1'b1;
        end
      end
    end
  end

  // Lookahead of the port visited two cycles ago
  wire [4:0] look_list1 = NP5 + {1'b0, look_port};

  assign look_v0 = ls_lav[{1'b0, look_port}];
  assign look_t0 = ls_la[{1'b0, look_port}];
  assign look_v1 = ls_lav[look_list1];
  assign look_t1 = ls_la[look_list1];

endmodule
