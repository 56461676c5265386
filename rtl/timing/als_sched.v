// Schedule engine. Every port has a dispatch list and a release list in
// each of two banks; the engine keeps the head entry of all 22 lists in
// flops and visits the two lists of one port per cycle in a 12-cycle
// round (the twelfth slot is left to table access). A visit issues the
// due head, if any, reads the list's next entry and refreshes the port's
// lookahead, which together with the pending launch forms the protected
// launch that egress guards against.
module als_sched (
    clk,
    rst_n,
    cfg_tb_rate,
    cfg_icycle_len,
    cfg_cluster_k,
    cfg_sc_switch_req,
    cfg_sc_tt_en,
    pos_num,
    pos_ofs,
    pos_start,
    pos_now,
    tb_cycle_num,
    sc_bank_active,
    sc_switch_pending,
    sc_bank_switch_cycle,
    tbl_req_valid,
    tbl_req_target,
    tbl_req_op,
    tbl_req_addr,
    tbl_req_wdata,
    tbl_done,
    tbl_status,
    tbl_rdata,
    sev_valid,
    sev_ready,
    sev_data,
    ev_done_valid,
    ev_done_port,
    prot_valid,
    prot_time,
    init_done
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_timing_tables.vh"

  input wire clk;
  input wire rst_n;
  input wire [RATE_W-1:0] cfg_tb_rate;
  input wire [31:0] cfg_icycle_len;
  input wire [2:0] cfg_cluster_k;
  input wire cfg_sc_switch_req;
  input wire cfg_sc_tt_en;
  input wire [ICYCLE_W-1:0] pos_num;
  input wire [31:0] pos_ofs;
  input wire [LAUNCH_W-1:0] pos_start;
  input wire [LAUNCH_W-1:0] pos_now;
  input wire [ICYCLE_W-1:0] tb_cycle_num;
  output reg sc_bank_active;
  output reg sc_switch_pending;
  output reg [ICYCLE_W-1:0] sc_bank_switch_cycle;
  input wire tbl_req_valid;
  input wire [2:0] tbl_req_target;
  input wire [2:0] tbl_req_op;
  input wire [15:0] tbl_req_addr;
  input wire [TBL_DATA_W-1:0] tbl_req_wdata;
  output reg tbl_done;
  output reg [1:0] tbl_status;
  output reg [TBL_DATA_W-1:0] tbl_rdata;
  output reg sev_valid;
  input wire sev_ready;
  output reg [SEV_W-1:0] sev_data;
  input wire ev_done_valid;
  input wire [PORT_W-1:0] ev_done_port;
  output reg [ALL_PORTS-1:0] prot_valid;
  output reg [ALL_PORTS*LAUNCH_W-1:0] prot_time;
  output reg init_done;

  localparam NP = ALL_PORTS;
  localparam NL = SCH_LISTS;
  localparam ND = 2 * SCH_LISTS;
  localparam LW = LAUNCH_W;
  localparam EW = SCH_ENTRY_W;

  integer i;

  // Lookahead position: cluster position plus the lead
  wire [14:0] lead_ns = cfg_tb_rate[RATE_W-1:RATE_FRAC_W-SCH_LEAD_SHIFT];
  wire [33:0] la_sum1_c = {2'b00, pos_ofs} + {19'd0, lead_ns};
  wire [33:0] la_sum2_c = {2'b00, pos_ofs} + {19'd0, lead_ns} - {2'b00, cfg_icycle_len};
  wire [6:0] k_mask = (7'd1 << cfg_cluster_k) - 7'd1;

  reg [33:0] l1_sum1, l1_sum2;
  reg [ICYCLE_W-1:0] l1_num;
  reg [LW-1:0] l1_start, l1_now;
  reg [ICYCLE_W-1:0] l2_num;
  reg [31:0] l2_ofs;
  reg [LW-1:0] l2_start, l2_now;
  reg [ICYCLE_W-1:0] la_num, la_base, la_cc;
  reg [ 6:0] la_idx;
  reg [31:0] la_ofs;
  reg [LW-1:0] la_start, la_prev, la_next, la_next2, la_now;
  wire [LW-1:0] len_l = {{(LW - 32) {1'b0}}, cfg_icycle_len};
  wire          l2_wrap = !l1_sum2[33];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l1_sum1  <= 34'd0;
      l1_sum2  <= 34'd0;
      l1_num   <= {ICYCLE_W{1'b0}};
      l1_start <= {LW{1'b0}};
      l1_now   <= {LW{1'b0}};
      l2_num   <= {ICYCLE_W{1'b0}};
      l2_ofs   <= 32'd0;
      l2_start <= {LW{1'b0}};
      l2_now   <= {LW{1'b0}};
      la_num   <= {ICYCLE_W{1'b0}};
      la_base  <= {ICYCLE_W{1'b0}};
      la_cc    <= {ICYCLE_W{1'b0}};
      la_idx   <= 7'd0;
      la_ofs   <= 32'd0;
      la_start <= {LW{1'b0}};
      la_prev  <= {LW{1'b0}};
      la_next  <= {LW{1'b0}};
      la_next2 <= {LW{1'b0}};
      la_now   <= {LW{1'b0}};
    end else begin
      l1_sum1  <= la_sum1_c;
      l1_sum2  <= la_sum2_c;
      l1_num   <= pos_num;
      l1_start <= pos_start;
      l1_now   <= pos_now;
      l2_num   <= l1_num + {31'd0, l2_wrap};
      l2_ofs   <= l2_wrap ? l1_sum2[31:0] : l1_sum1[31:0];
      l2_start <= l2_wrap ? l1_start + len_l : l1_start;
      l2_now   <= l1_now;
      la_num   <= l2_num;
      la_base  <= l2_num & ~{25'd0, k_mask};
      la_cc    <= l2_num >> cfg_cluster_k;
      la_idx   <= l2_num[6:0] & k_mask;
      la_ofs   <= l2_ofs;
      la_start <= l2_start;
      la_prev  <= l2_start - len_l;
      la_next  <= l2_start + len_l;
      la_next2 <= l2_start + {len_l[LW-2:0], 1'b0};
      la_now   <= l2_now;
    end
  end

  wire [2:0] g3 = la_cc[2:0];

  // Descriptors, index {bank, list}
  reg [SCH_D_FIELD_W-1:0] d_base[0:ND-1];
  reg [SCH_D_FIELD_W-1:0] d_count[0:ND-1];

  // List state, index kind * NP + port
  reg ls_bank[0:NL-1];
  reg [2:0] ls_cc[0:NL-1];
  reg [11:0] ls_addr[0:NL-1];
  reg [11:0] ls_end[0:NL-1];
  reg ls_parked[0:NL-1];
  reg ls_hvalid[0:NL-1];
  reg ls_fetch[0:NL-1];
  reg [EW-1:0] ls_head[0:NL-1];
  reg [LW-1:0] ls_la[0:NL-1];
  reg ls_lav[0:NL-1];

  // Bank switch state
  reg sw_req_q;
  reg [2:0] sw_cc3;
  reg committed_next;
  reg [1:0] bank_used;
  wire decide_now = init_done && cfg_sc_switch_req && !sw_req_q && !sc_switch_pending;
  wire [ICYCLE_W-1:0] sw_cc_cand = la_cc + (committed_next ? 32'd2 : 32'd1);
  wire [ICYCLE_W-1:0] sw_diff = tb_cycle_num - sc_bank_switch_cycle;

  always @* begin
    committed_next = 1'b0;
    bank_used = 2'b00;
    for (i = 0; i < NL; i = i + 1) begin
      if (!ls_parked[i] && (ls_cc[i] - g3) == 3'd1) begin
        committed_next = 1'b1;
      end
      bank_used[ls_bank[i]] = 1'b1;
    end
  end

  function bank_of;
    input [2:0] cc;
    reg [2:0] d_pend, d_cand;
    begin
      d_pend = cc - sw_cc3;
      d_cand = cc - sw_cc_cand[2:0];
      if ((sc_switch_pending && !d_pend[2]) || (decide_now && !d_cand[2])) begin
        bank_of = ~sc_bank_active;
      end else begin
        bank_of = sc_bank_active;
      end
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sw_req_q             <= 1'b0;
      sw_cc3               <= 3'd0;
      sc_switch_pending    <= 1'b0;
      sc_bank_active       <= 1'b0;
      sc_bank_switch_cycle <= {ICYCLE_W{1'b0}};
    end else begin
      sw_req_q <= cfg_sc_switch_req;
      if (decide_now) begin
        sc_switch_pending    <= 1'b1;
        sw_cc3               <= sw_cc_cand[2:0];
        sc_bank_switch_cycle <= sw_cc_cand << cfg_cluster_k;
      end else if (sc_switch_pending && !sw_diff[ICYCLE_W-1]) begin
        sc_switch_pending <= 1'b0;
        sc_bank_active    <= ~sc_bank_active;
      end
    end
  end

  // RAM sweep and slot counter
  reg  [11:0] sweep_addr;
  reg         sweeping;
  reg  [ 3:0] slot;
  wire        visit_start = init_done && slot < NP;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_addr <= 12'd0;
      sweeping   <= 1'b1;
      init_done  <= 1'b0;
      slot       <= 4'd0;
    end else begin
      if (sweeping) begin
        sweep_addr <= sweep_addr + 1'b1;
        if (&sweep_addr) begin
          sweeping  <= 1'b0;
          init_done <= 1'b1;
        end
      end
      if (init_done) begin
        slot <= (slot == SCH_SLOTS - 1) ? 4'd0 : slot + 1'b1;
      end
    end
  end

  // Visit stage 1: list state of one port
  reg          v1_valid;
  reg [   3:0] v1_port;
  reg          v1_bank  [0:1];
  reg [   2:0] v1_cc    [0:1];
  reg [  11:0] v1_addr  [0:1];
  reg [  11:0] v1_end   [0:1];
  reg          v1_parked[0:1];
  reg          v1_hvalid[0:1];
  reg [EW-1:0] v1_head  [0:1];
  reg [LW-1:0] v1_la    [0:1];
  reg          v1_lav   [0:1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v1_valid <= 1'b0;
      v1_port  <= 4'd0;
      for (i = 0; i < 2; i = i + 1) begin
        v1_bank[i]   <= 1'b0;
        v1_cc[i]     <= 3'd0;
        v1_addr[i]   <= 12'd0;
        v1_end[i]    <= 12'd0;
        v1_parked[i] <= 1'b1;
        v1_hvalid[i] <= 1'b0;
        v1_head[i]   <= {EW{1'b0}};
        v1_la[i]     <= {LW{1'b0}};
        v1_lav[i]    <= 1'b0;
      end
    end else begin
      v1_valid <= visit_start;
      v1_port  <= slot;
      if (visit_start) begin
        for (i = 0; i < 2; i = i + 1) begin
          v1_bank[i]   <= ls_bank[i*NP+slot];
          v1_cc[i]     <= ls_cc[i*NP+slot];
          v1_addr[i]   <= ls_addr[i*NP+slot];
          v1_end[i]    <= ls_end[i*NP+slot];
          v1_parked[i] <= ls_parked[i*NP+slot];
          v1_hvalid[i] <= ls_hvalid[i*NP+slot];
          v1_head[i]   <= ls_head[i*NP+slot];
          v1_la[i]     <= ls_la[i*NP+slot];
          v1_lav[i]    <= ls_lav[i*NP+slot];
        end
      end
    end
  end

  // Visit stage 2: due check, cycle distance and launch base
  reg          v2_valid;
  reg [   3:0] v2_port;
  reg          v2_bank  [0:1];
  reg [   2:0] v2_cc    [0:1];
  reg [  11:0] v2_addr  [0:1];
  reg [  11:0] v2_end   [0:1];
  reg          v2_parked[0:1];
  reg          v2_hvalid[0:1];
  reg          v2_due   [0:1];
  reg          v2_behind[0:1];
  reg [  11:0] v2_delta [0:1];
  reg [  15:0] v2_m16   [0:1];
  reg [LW-1:0] v2_base  [0:1];
  reg          v2_bound [0:1];
  reg [EW-1:0] v2_head  [0:1];
  reg [LW-1:0] v2_la    [0:1];
  reg          v2_lav   [0:1];
  reg          v2_past  [0:1];
  reg [LW-1:0] v2_prev;

  reg [   2:0] c2_rel   [0:1];
  reg          c2_due   [0:1];
  reg [  11:0] c2_delta [0:1];
  reg [  15:0] c2_m16   [0:1];
  reg [  11:0] c2_relk  [0:1];
  reg [LW-1:0] c2_pastd [0:1];

  always @* begin
    for (i = 0; i < 2; i = i + 1) begin
      c2_rel[i] = v1_cc[i] - g3;
      c2_due[i] = v1_hvalid[i] && !v1_parked[i] && (c2_rel[i][2] || (c2_rel[i] == 3'd0 &&
          {v1_head[i][SCH_E_INDEX_LSB+:SCH_E_INDEX_W], v1_head[i][SCH_E_OFFSET_LSB+:SCH_E_OFFSET_W]}
          <= {la_idx, la_ofs}));
      c2_relk[i] = {{9{c2_rel[i][2]}}, c2_rel[i]} << cfg_cluster_k;
      c2_delta[i] = c2_relk[i] + {5'd0, v1_head[i][SCH_E_INDEX_LSB+:SCH_E_INDEX_W]} - {5'd0, la_idx};
      c2_m16[i] = la_base[15:0] + {{4{c2_relk[i][11]}}, c2_relk[i]} +
          {9'd0, v1_head[i][SCH_E_INDEX_LSB+:SCH_E_INDEX_W]};
      c2_pastd[i] = v1_la[i] - la_now;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v2_valid <= 1'b0;
      v2_port  <= 4'd0;
      v2_prev  <= {LW{1'b0}};
      for (i = 0; i < 2; i = i + 1) begin
        v2_bank[i]   <= 1'b0;
        v2_cc[i]     <= 3'd0;
        v2_addr[i]   <= 12'd0;
        v2_end[i]    <= 12'd0;
        v2_parked[i] <= 1'b1;
        v2_hvalid[i] <= 1'b0;
        v2_due[i]    <= 1'b0;
        v2_behind[i] <= 1'b0;
        v2_delta[i]  <= 12'd0;
        v2_m16[i]    <= 16'd0;
        v2_base[i]   <= {LW{1'b0}};
        v2_bound[i]  <= 1'b0;
        v2_head[i]   <= {EW{1'b0}};
        v2_la[i]     <= {LW{1'b0}};
        v2_lav[i]    <= 1'b0;
        v2_past[i]   <= 1'b0;
      end
    end else begin
      v2_valid <= v1_valid;
      v2_port  <= v1_port;
      v2_prev  <= la_prev;
      for (i = 0; i < 2; i = i + 1) begin
        v2_bank[i]   <= v1_bank[i];
        v2_cc[i]     <= v1_cc[i];
        v2_addr[i]   <= v1_addr[i];
        v2_end[i]    <= v1_end[i];
        v2_parked[i] <= v1_parked[i];
        v2_hvalid[i] <= v1_hvalid[i];
        v2_due[i]    <= c2_due[i];
        v2_behind[i] <= c2_rel[i][2] || c2_rel[i] == 3'd0;
        v2_delta[i]  <= c2_delta[i];
        v2_m16[i]    <= c2_m16[i];
        v2_head[i]   <= v1_head[i];
        v2_la[i]     <= v1_la[i];
        v2_lav[i]    <= v1_lav[i];
        v2_past[i]   <= c2_pastd[i][LW-1] || c2_pastd[i] == {LW{1'b0}};
        v2_bound[i]  <= 1'b0;
        if (c2_delta[i] == 12'd0) begin
          v2_base[i] <= la_start;
        end else if (c2_delta[i] == 12'd1) begin
          v2_base[i] <= la_next;
        end else if (!c2_delta[i][11]) begin
          v2_base[i]  <= la_next2;
          v2_bound[i] <= 1'b1;
        end else begin
          v2_base[i] <= la_prev;
        end
      end
    end
  end

  // Visit stage 3: launch times and the choice between the two heads
  reg v3_valid;
  reg [3:0] v3_port;
  reg v3_bank[0:1];
  reg [2:0] v3_cc[0:1];
  reg [11:0] v3_addr[0:1];
  reg [11:0] v3_end[0:1];
  reg v3_parked[0:1];
  reg v3_hvalid[0:1];
  reg v3_behind[0:1];
  reg [LW-1:0] v3_launch[0:1];
  reg [15:0] v3_cycle[0:1];
  reg [EW-1:0] v3_head[0:1];
  reg [LW-1:0] v3_la[0:1];
  reg v3_lav[0:1];
  reg v3_past[0:1];
  reg [LW-1:0] v3_prev;
  reg v3_due;
  reg v3_kind;

  wire         d_first = v2_delta[0][11] != v2_delta[1][11] ? v2_delta[0][11] :
      (v2_delta[0] != v2_delta[1]) ? (v2_delta[0] < v2_delta[1]) :
      (v2_head[0][SCH_E_OFFSET_LSB+:SCH_E_OFFSET_W] <= v2_head[1][SCH_E_OFFSET_LSB+:SCH_E_OFFSET_W]);

  reg [15:0] c3_pmask[0:1];

  always @* begin
    for (i = 0; i < 2; i = i + 1) begin
      c3_pmask[i] = 16'hffff << v2_head[i][SCH_E_PLOG2_LSB+:SCH_E_PLOG2_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v3_valid <= 1'b0;
      v3_port  <= 4'd0;
      v3_due   <= 1'b0;
      v3_kind  <= 1'b0;
      v3_prev  <= {LW{1'b0}};
      for (i = 0; i < 2; i = i + 1) begin
        v3_bank[i]   <= 1'b0;
        v3_cc[i]     <= 3'd0;
        v3_addr[i]   <= 12'd0;
        v3_end[i]    <= 12'd0;
        v3_parked[i] <= 1'b1;
        v3_hvalid[i] <= 1'b0;
        v3_behind[i] <= 1'b0;
        v3_launch[i] <= {LW{1'b0}};
        v3_cycle[i]  <= 16'd0;
        v3_head[i]   <= {EW{1'b0}};
        v3_la[i]     <= {LW{1'b0}};
        v3_lav[i]    <= 1'b0;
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
        v3_launch[i] <= v2_bound[i] ? v2_base[i] :
            v2_base[i] + {{(LW - 32) {1'b0}}, v2_head[i][SCH_E_OFFSET_LSB+:SCH_E_OFFSET_W]};
        v3_cycle[i] <= v2_m16[i] & c3_pmask[i];
        v3_head[i] <= v2_head[i];
        v3_la[i] <= v2_la[i];
        v3_lav[i] <= v2_lav[i];
        v3_past[i] <= v2_past[i];
      end
    end
  end

  // Visit stage 4: issue, list update and the next entry's read
  wire           out_free = !sev_valid || sev_ready;
  wire           v4_take = v3_valid && v3_due && (out_free || !cfg_sc_tt_en);
  wire           v4_issue = v4_take && cfg_sc_tt_en;

  reg            c4_consume                                                  [0:1];
  reg            c4_move                                                     [0:1];
  reg     [ 2:0] c4_cc                                                       [0:1];
  reg            c4_bank                                                     [0:1];
  reg     [11:0] c4_base                                                     [0:1];
  reg     [11:0] c4_count                                                    [0:1];
  reg     [11:0] c4_next                                                     [0:1];
  reg            c4_read                                                     [0:1];
  reg     [11:0] c4_raddr                                                    [0:1];
  reg            c4_rbank                                                    [0:1];
  integer        c4_d;

  always @* begin
    for (i = 0; i < 2; i = i + 1) begin
      c4_consume[i] = v4_take && (v3_kind == i[0]);
      c4_next[i]    = v3_addr[i] + 1'b1;
      c4_move[i]    = v3_valid && ((c4_consume[i] && c4_next[i] == v3_end[i]) || (v3_parked[i]));
      c4_cc[i]      = (c4_consume[i] || v3_behind[i]) ? v3_cc[i] + 1'b1 : v3_cc[i];
      c4_bank[i]    = bank_of(c4_cc[i]);
      c4_d          = {c4_bank[i], i[0]} * NP + v3_port;
      c4_base[i]    = d_base[c4_d];
      c4_count[i]   = d_count[c4_d];
      c4_read[i]    = 1'b0;
      c4_raddr[i]   = c4_next[i];
      c4_rbank[i]   = v3_bank[i];
      if (c4_move[i]) begin
        c4_read[i]  = c4_count[i] != 12'd0;
        c4_raddr[i] = c4_base[i];
        c4_rbank[i] = c4_bank[i];
      end else if (c4_consume[i]) begin
        c4_read[i] = 1'b1;
      end
    end
  end

  // RAM ports
  reg tq_ram_d;
  reg tq_ram_r;
  reg tq_we;
  reg [11:0] tq_ram_addr;
  reg [EW-1:0] tq_ram_wdata;
  wire [EW-1:0] ram_d_rdata;
  wire [EW-1:0] ram_r_rdata;
  wire bubble = !v3_valid;
  wire tbl_ram_d_go = tq_ram_d && bubble;
  wire tbl_ram_r_go = tq_ram_r && bubble;

  wire ram_d_en = sweeping || c4_read[0] || tbl_ram_d_go;
  wire ram_d_we = sweeping || (tbl_ram_d_go && tq_we);
  wire [11:0] ram_d_addr = sweeping ? sweep_addr : c4_read[0] ? {c4_rbank[0], c4_raddr[0][10:0]} :
      tq_ram_addr;
  wire ram_r_en = (sweeping && !sweep_addr[11]) || c4_read[1] || tbl_ram_r_go;
  wire ram_r_we = sweeping || (tbl_ram_r_go && tq_we);
  wire [10:0] ram_r_addr = sweeping ? sweep_addr[10:0] :
      c4_read[1] ? {c4_rbank[1], c4_raddr[1][9:0]} : tq_ram_addr[10:0];

  als_ram_sp #(
      .DEPTH (2 * SCHED_DISPATCH_ENTRIES),
      .WIDTH (EW),
      .ADDR_W(SCH_DISPATCH_ADDR_W + 1)
  ) u_ram_dispatch (
      .clk  (clk),
      .en   (ram_d_en),
      .we   (ram_d_we),
      .addr (ram_d_addr),
      .wdata(sweeping ? {EW{1'b0}} : tq_ram_wdata),
      .rdata(ram_d_rdata)
  );

  als_ram_sp #(
      .DEPTH (2 * SCHED_RELEASE_ENTRIES),
      .WIDTH (EW),
      .ADDR_W(SCH_RELEASE_ADDR_W + 1)
  ) u_ram_release (
      .clk  (clk),
      .en   (ram_r_en),
      .we   (ram_r_we),
      .addr (ram_r_addr),
      .wdata(sweeping ? {EW{1'b0}} : tq_ram_wdata),
      .rdata(ram_r_rdata)
  );

  // Stage 5 bookkeeping: which list a read belongs to
  reg       v5_read  [0:1];
  reg [4:0] v5_list  [0:1];
  reg       v5_valid;
  reg [3:0] v5_port;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v5_valid <= 1'b0;
      v5_port  <= 4'd0;
      for (i = 0; i < 2; i = i + 1) begin
        v5_read[i] <= 1'b0;
        v5_list[i] <= 5'd0;
      end
    end else begin
      v5_valid <= v3_valid;
      v5_port  <= v3_port;
      for (i = 0; i < 2; i = i + 1) begin
        v5_read[i] <= c4_read[i];
        v5_list[i] <= i * NP + v3_port;
      end
    end
  end

  // List state updates
  integer l4;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < NL; i = i + 1) begin
        ls_bank[i]   <= 1'b0;
        ls_cc[i]     <= 3'd0;
        ls_addr[i]   <= 12'd0;
        ls_end[i]    <= 12'd0;
        ls_parked[i] <= 1'b1;
        ls_hvalid[i] <= 1'b0;
        ls_fetch[i]  <= 1'b0;
        ls_head[i]   <= {EW{1'b0}};
        ls_la[i]     <= {LW{1'b0}};
        ls_lav[i]    <= 1'b0;
      end
    end else begin
      for (i = 0; i < 2; i = i + 1) begin
        l4 = i * NP + v3_port;
        if (v3_valid) begin
          // lookahead of the port's heads
          if (v3_hvalid[i] && !c4_consume[i]) begin
            ls_la[l4]  <= v3_launch[i];
            ls_lav[l4] <= 1'b1;
          end else if (c4_move[i] && v3_parked[i] && c4_count[i] != 12'd0) begin
            ls_la[l4]  <= v3_prev;
            ls_lav[l4] <= 1'b1;
          end else if (!c4_consume[i] && v3_past[i]) begin
            ls_lav[l4] <= 1'b0;
          end

          if (c4_move[i]) begin
            ls_cc[l4]     <= c4_cc[i];
            ls_bank[l4]   <= c4_bank[i];
            ls_addr[l4]   <= c4_base[i];
            ls_end[l4]    <= c4_base[i] + c4_count[i];
            ls_parked[l4] <= c4_count[i] == 12'd0;
            ls_hvalid[l4] <= 1'b0;
            ls_fetch[l4]  <= c4_count[i] != 12'd0;
          end else if (c4_consume[i]) begin
            ls_addr[l4]   <= c4_next[i];
            ls_hvalid[l4] <= 1'b0;
            ls_fetch[l4]  <= 1'b1;
          end
        end
        if (v5_read[i]) begin
          ls_head[v5_list[i]]   <= (i == 0) ? ram_d_rdata : ram_r_rdata;
          ls_hvalid[v5_list[i]] <= 1'b1;
          ls_fetch[v5_list[i]]  <= 1'b0;
        end
      end
    end
  end

  // Event output
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sev_valid <= 1'b0;
      sev_data  <= {SEV_W{1'b0}};
    end else begin
      if (sev_valid && sev_ready) begin
        sev_valid <= 1'b0;
      end
      if (v4_issue) begin
        sev_valid <= 1'b1;
        sev_data[SEV_PORT_LSB+:PORT_W] <= v3_port;
        sev_data[SEV_FLOW_LSB+:FLOW_W] <= v3_head[v3_kind][SCH_E_FLOW_LSB+:FLOW_W];
        sev_data[SEV_KIND_BIT] <= v3_kind;
        sev_data[SEV_CYCLE_LSB+:CYCLE_TAG_W] <= v3_cycle[v3_kind];
        sev_data[SEV_LAUNCH_LSB+:LAUNCH_W] <= v3_launch[v3_kind];
      end
    end
  end

  // Pending launch per port
  reg [   2:0] pend_cnt  [0:NP-1];
  reg [LW-1:0] pend_time [0:NP-1];
  reg          c_issue_p;
  reg          c_done_p;
  reg [LW-1:0] c_pd;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < NP; i = i + 1) begin
        pend_cnt[i]  <= 3'd0;
        pend_time[i] <= {LW{1'b0}};
      end
    end else begin
      for (i = 0; i < NP; i = i + 1) begin
        c_issue_p = v4_issue && v3_port == i;
        c_done_p  = ev_done_valid && ev_done_port == i && pend_cnt[i] != 3'd0;
        c_pd      = v3_launch[v3_kind] - pend_time[i];
        if (c_issue_p && !c_done_p) begin
          pend_cnt[i] <= pend_cnt[i] + 1'b1;
        end else if (!c_issue_p && c_done_p) begin
          pend_cnt[i] <= pend_cnt[i] - 1'b1;
        end
        if (c_issue_p) begin
          if (pend_cnt[i] == 3'd0 || (c_done_p && pend_cnt[i] == 3'd1) || c_pd[LW-1]) begin
            pend_time[i] <= v3_launch[v3_kind];
          end
        end
      end
    end
  end

  // Port lookahead, refreshed one cycle after the visit
  reg  [LW-1:0] la_port                   [0:NP-1];
  reg           la_portv                  [0:NP-1];
  wire [LW-1:0] la_d0 = ls_la[v5_port];
  wire [LW-1:0] la_d1 = ls_la[NP+v5_port];
  wire [LW-1:0] la_dd = la_d0 - la_d1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < NP; i = i + 1) begin
        la_port[i]  <= {LW{1'b0}};
        la_portv[i] <= 1'b0;
      end
    end else if (v5_valid) begin
      la_portv[v5_port] <= ls_lav[v5_port] || ls_lav[NP+v5_port];
      if (ls_lav[v5_port] && (!ls_lav[NP+v5_port] || la_dd[LW-1])) begin
        la_port[v5_port] <= la_d0;
      end else begin
        la_port[v5_port] <= la_d1;
      end
    end
  end

  // Protected launch from the engine's side
  reg [LW-1:0] c_pp;
  reg          c_lv;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prot_valid <= {NP{1'b0}};
      prot_time  <= {NP * LW{1'b0}};
    end else begin
      for (i = 0; i < NP; i = i + 1) begin
        c_lv = la_portv[i] && cfg_sc_tt_en;
        c_pp = pend_time[i] - la_port[i];
        prot_valid[i] <= c_lv || pend_cnt[i] != 3'd0;
        if (pend_cnt[i] != 3'd0 && (!c_lv || c_pp[LW-1])) begin
          prot_time[i*LW+:LW] <= pend_time[i];
        end else begin
          prot_time[i*LW+:LW] <= la_port[i];
        end
      end
    end
  end

  // Table access
  reg tq_valid;
  reg [2:0] tq_op;
  reg [15:0] tq_addr;
  reg [TBL_DATA_W-1:0] tq_wdata;
  reg tq_rd_wait;
  reg tq_rd_kind;
  wire [1:0] tq_kind = tq_addr[SCH_ADDR_KIND_LSB+:SCH_ADDR_KIND_W];
  wire tq_bank = tq_addr[SCH_ADDR_BANK_BIT];
  wire [11:0] tq_index = tq_addr[SCH_ADDR_INDEX_LSB+:SCH_ADDR_INDEX_W];
  wire tq_is_read = tq_op == TBL_OP_READ;
  wire tq_is_write = tq_op == TBL_OP_WRITE;
  wire tq_range = !tq_addr[SCH_ADDR_ZERO_BIT] && (
      (tq_kind == SCH_KIND_DISPATCH && !tq_index[11]) ||
      (tq_kind == SCH_KIND_RELEASE && tq_index[11:10] == 2'b00) ||
      (tq_kind == SCH_KIND_LIST && tq_index[11:5] == 7'd0 && tq_index[3:0] < NP));
  wire tq_bank_free = tq_bank != sc_bank_active && !sc_switch_pending && !bank_used[tq_bank];
  wire [12:0] tq_dsum = {1'b0, tq_wdata[SCH_D_BASE_LSB+:12]} + {1'b0, tq_wdata[SCH_D_COUNT_LSB+:12]};
  wire tq_dfit = tq_index[4] ? tq_dsum <= SCHED_RELEASE_ENTRIES : tq_dsum <= SCHED_DISPATCH_ENTRIES;
  wire tq_ok = (tq_is_read || tq_is_write) && tq_range &&
      (tq_is_read || (tq_bank_free && (tq_kind != SCH_KIND_LIST || tq_dfit)));
  wire [5:0] tq_d = {tq_bank, tq_index[4]} * NP + tq_index[3:0];

  always @* begin
    tq_ram_d    = tq_valid && init_done && tq_ok && tq_kind == SCH_KIND_DISPATCH && !tq_rd_wait;
    tq_ram_r    = tq_valid && init_done && tq_ok && tq_kind == SCH_KIND_RELEASE && !tq_rd_wait;
    tq_we       = tq_is_write;
    tq_ram_addr = {tq_bank, tq_index[10:0]};
    if (tq_kind == SCH_KIND_RELEASE) begin
      tq_ram_addr = {1'b0, tq_bank, tq_index[9:0]};
    end
    tq_ram_wdata = tq_wdata[EW-1:0];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tq_valid   <= 1'b0;
      tq_op      <= 3'd0;
      tq_addr    <= 16'd0;
      tq_wdata   <= {TBL_DATA_W{1'b0}};
      tq_rd_wait <= 1'b0;
      tq_rd_kind <= 1'b0;
      tbl_done   <= 1'b0;
      tbl_status <= TBL_OK;
      tbl_rdata  <= {TBL_DATA_W{1'b0}};
      for (i = 0; i < ND; i = i + 1) begin
        d_base[i]  <= {SCH_D_FIELD_W{1'b0}};
        d_count[i] <= {SCH_D_FIELD_W{1'b0}};
      end
    end else begin
      tbl_done <= 1'b0;
      if (tbl_req_valid && tbl_req_target == TBL_SCHED && !tq_valid) begin
        tq_valid <= 1'b1;
        tq_op    <= tbl_req_op;
        tq_addr  <= tbl_req_addr;
        tq_wdata <= tbl_req_wdata;
      end
      if (tq_valid && init_done) begin
        if (tq_rd_wait) begin
          tq_rd_wait <= 1'b0;
          tq_valid   <= 1'b0;
          tbl_done   <= 1'b1;
          tbl_status <= TBL_OK;
          tbl_rdata  <= {{(TBL_DATA_W - EW) {1'b0}}, tq_rd_kind ? ram_r_rdata : ram_d_rdata};
        end else if (!tq_ok) begin
          tq_valid   <= 1'b0;
          tbl_done   <= 1'b1;
          tbl_status <= TBL_ERROR;
          tbl_rdata  <= {TBL_DATA_W{1'b0}};
        end else if (tq_kind == SCH_KIND_LIST) begin
          tq_valid   <= 1'b0;
          tbl_done   <= 1'b1;
          tbl_status <= TBL_OK;
          tbl_rdata  <= {TBL_DATA_W{1'b0}};
          if (tq_is_write) begin
            d_base[tq_d]  <= tq_wdata[SCH_D_BASE_LSB+:SCH_D_FIELD_W];
            d_count[tq_d] <= tq_wdata[SCH_D_COUNT_LSB+:SCH_D_FIELD_W];
          end else begin
            tbl_rdata[SCH_D_BASE_LSB+:SCH_D_FIELD_W]  <= d_base[tq_d];
            tbl_rdata[SCH_D_COUNT_LSB+:SCH_D_FIELD_W] <= d_count[tq_d];
          end
        end else if (tbl_ram_d_go || tbl_ram_r_go) begin
          if (tq_is_write) begin
            tq_valid   <= 1'b0;
            tbl_done   <= 1'b1;
            tbl_status <= TBL_OK;
            tbl_rdata  <= {TBL_DATA_W{1'b0}};
          end else begin
            tq_rd_wait <= 1'b1;
            tq_rd_kind <= tbl_ram_r_go;
          end
        end
      end
    end
  end

endmodule
