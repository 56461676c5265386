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
  output wire tbl_done;
  output wire [1:0] tbl_status;
  output wire [TBL_DATA_W-1:0] tbl_rdata;
  output reg sev_valid;
  input wire sev_ready;
  output reg [SEV_W-1:0] sev_data;
  input wire ev_done_valid;
  input wire [PORT_W-1:0] ev_done_port;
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

  // A cycle start plus or minus a multiple of the length. The length
  // reaches the lower 32 bits only, and the upper 8 take the carry or
  // borrow from increments made beside the sum.
  function [LW-1:0] start_move;
    input [LW-1:0] start;
    input [32:0] length;
    input down;
    reg [33:0] low;
    reg [LW-33:0] high;
    begin
      high = start[LW-1:32];
      if (down) begin
        low = {2'b00, start[31:0]} - {1'b0, length};
        start_move = {low[33] ? high - 1'b1 : high, low[31:0]};
      end else begin
        low = {2'b00, start[31:0]} + {1'b0, length};
        start_move = {
          low[33] ? high + {{(LW - 34) {1'b0}}, 2'd2} : low[32] ? high + 1'b1 : high, low[31:0]
        };
      end
    end
  endfunction

  // Lookahead position: cluster position plus the lead, in three stages
  wire [6:0] k_mask = (7'd1 << cfg_cluster_k) - 7'd1;
  wire [31:0] lookahead_offset_s0 = pos_ofs + {{(32 - SCH_LEAD_W) {1'b0}}, lead_ns};
  wire [33:0] lookahead_wrapped_s0 = {2'b00, pos_ofs} + {{(34 - SCH_LEAD_W) {1'b0}}, lead_ns} -
      {2'b00, cfg_icycle_len};

  reg [31:0] lookahead_offset_s1;
  reg [33:0] lookahead_wrapped_s1;
  reg [ICYCLE_W-1:0] lookahead_number_s1;
  reg [LW-1:0] lookahead_start_s1, lookahead_now_s1;
  reg [31:0] lookahead_next_low_s1;
  reg lookahead_next_carry_s1;
  reg [LW-33:0] lookahead_start_high_plus_s1;
  reg [ICYCLE_W-1:0] lookahead_number_s2;
  reg [31:0] lookahead_offset_s2;
  reg [LW-1:0] lookahead_start_s2, lookahead_now_s2;
  reg [ICYCLE_W-1:0] la_cc;
  reg [15:0] la_base16;
  reg [6:0] la_idx;
  reg [31:0] la_ofs;
  reg [LW-1:0] la_start, la_prev, la_next, la_next2, la_now;

  // the sum minus the cycle length is not negative: the lookahead is in the next cycle
  wire lookahead_wrap_s1 = lookahead_wrapped_s1 < {1'b1, 33'd0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookahead_offset_s1          <= 32'd0;
      lookahead_wrapped_s1         <= 34'd0;
      lookahead_number_s1          <= {ICYCLE_W{1'b0}};
      lookahead_start_s1           <= {LW{1'b0}};
      lookahead_now_s1             <= {LW{1'b0}};
      lookahead_next_low_s1        <= 32'd0;
      lookahead_next_carry_s1      <= 1'b0;
      lookahead_start_high_plus_s1 <= {(LW - 32) {1'b0}};
      lookahead_number_s2          <= {ICYCLE_W{1'b0}};
      lookahead_offset_s2          <= 32'd0;
      lookahead_start_s2           <= {LW{1'b0}};
      lookahead_now_s2             <= {LW{1'b0}};
      la_base16                    <= 16'd0;
      la_cc                        <= {ICYCLE_W{1'b0}};
      la_idx                       <= 7'd0;
      la_ofs                       <= 32'd0;
      la_start                     <= {LW{1'b0}};
      la_prev                      <= {LW{1'b0}};
      la_next                      <= {LW{1'b0}};
      la_next2                     <= {LW{1'b0}};
      la_now                       <= {LW{1'b0}};
    end else begin
      lookahead_offset_s1 <= lookahead_offset_s0;
      lookahead_wrapped_s1 <= lookahead_wrapped_s0;
      lookahead_number_s1 <= pos_num;
      lookahead_start_s1 <= pos_start;
      lookahead_now_s1 <= pos_now;
      {lookahead_next_carry_s1, lookahead_next_low_s1} <= {1'b0, pos_start[31:0]} + {1'b0, cfg_icycle_len};
      lookahead_start_high_plus_s1 <= pos_start[LW-1:32] + 1'b1;
      lookahead_number_s2 <= lookahead_number_s1 + {{(ICYCLE_W - 1) {1'b0}}, lookahead_wrap_s1};
      lookahead_offset_s2 <= lookahead_wrap_s1 ? lookahead_wrapped_s1[31:0] : lookahead_offset_s1;
      lookahead_start_s2  <= !lookahead_wrap_s1 ? lookahead_start_s1 :
          {lookahead_next_carry_s1 ? lookahead_start_high_plus_s1 : lookahead_start_s1[LW-1:32], lookahead_next_low_s1};
      lookahead_now_s2 <= lookahead_now_s1;
      la_base16 <= lookahead_number_s2[15:0] & ~{9'd0, k_mask};
      la_cc <= lookahead_number_s2 >> cfg_cluster_k;
      la_idx <= lookahead_number_s2[6:0] & k_mask;
      la_ofs <= lookahead_offset_s2;
      la_start <= lookahead_start_s2;
      la_prev <= start_move(lookahead_start_s2, {1'b0, cfg_icycle_len}, 1'b1);
      la_next <= start_move(lookahead_start_s2, {1'b0, cfg_icycle_len}, 1'b0);
      la_next2 <= start_move(lookahead_start_s2, {cfg_icycle_len, 1'b0}, 1'b0);
      la_now <= lookahead_now_s2;
    end
  end

  // Bank switch
  wire                committed_next;
  wire [         1:0] bank_used;
  reg                 sw_req_q;
  reg  [         2:0] sw_cc3;
  wire                sw_decide = init_done && cfg_sc_switch_req && !sw_req_q && !sc_switch_pending;
  wire [ICYCLE_W-1:0] sw_cand = la_cc + (committed_next ? 32'd2 : 32'd1);
  // The switch cycle is published only when the switch takes effect, so the
  // lookup engine gives a frame that arrives while a switch is pending the
  // bank that is still active
  reg  [ICYCLE_W-1:0] sw_cycle_pending;
  wire [ICYCLE_W-1:0] sw_diff = tb_cycle_num - sw_cycle_pending;
  wire                sw_reached = sw_diff < {1'b1, {(ICYCLE_W - 1) {1'b0}}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sw_req_q             <= 1'b0;
      sw_cc3               <= 3'd0;
      sc_switch_pending    <= 1'b0;
      sc_bank_active       <= 1'b0;
      sc_bank_switch_cycle <= {ICYCLE_W{1'b0}};
      sw_cycle_pending     <= {ICYCLE_W{1'b0}};
    end else begin
      sw_req_q <= cfg_sc_switch_req;
      if (sw_decide) begin
        sc_switch_pending <= 1'b1;
        sw_cc3            <= sw_cand[2:0];
        sw_cycle_pending  <= sw_cand << cfg_cluster_k;
      end else if (sc_switch_pending && sw_reached) begin
        sc_switch_pending    <= 1'b0;
        sc_bank_active       <= ~sc_bank_active;
        sc_bank_switch_cycle <= sw_cycle_pending;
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
  wire [ND*DW-1:0] desc_base;
  wire [ND*DW-1:0] desc_count;
  wire ram_d_read;
  wire [SCH_DISPATCH_ADDR_W:0] ram_d_addr;
  wire [EW-1:0] ram_d_rdata;
  wire ram_r_read;
  wire [SCH_RELEASE_ADDR_W:0] ram_r_addr;
  wire [EW-1:0] ram_r_rdata;
  wire visit_busy;
  wire out_free = !sev_valid || sev_ready;
  wire visit_issue_s4;
  wire [PORT_W-1:0] visit_port_s4;
  wire iss_kind;
  wire [FLOW_W-1:0] iss_flow;
  wire [CYCLE_TAG_W-1:0] iss_cycle;
  wire [LW-1:0] iss_launch;
  wire look_valid;
  wire [PORT_W-1:0] look_port;
  wire look_v0;
  wire look_v1;
  wire [LW-1:0] look_t0;
  wire [LW-1:0] look_t1;

  als_sched_visit u_visit (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_cluster_k    (cfg_cluster_k),
      .cfg_sc_tt_en     (cfg_sc_tt_en),
      .visit_start      (visit_start),
      .visit_port       (slot),
      .visit_read       (visit_read),
      .visit_read_port  (slot_next),
      .la_idx           (la_idx),
      .la_ofs           (la_ofs),
      .la_cc3           (la_cc[2:0]),
      .la_base16        (la_base16),
      .la_start         (la_start),
      .la_prev          (la_prev),
      .la_next          (la_next),
      .la_next2         (la_next2),
      .la_now           (la_now),
      .sc_bank_active   (sc_bank_active),
      .sc_switch_pending(sc_switch_pending),
      .sw_cc3           (sw_cc3),
      .sw_decide        (sw_decide),
      .sw_cand3         (sw_cand[2:0]),
      .committed_next   (committed_next),
      .bank_used        (bank_used),
      .desc_base        (desc_base),
      .desc_count       (desc_count),
      .ram_d_read       (ram_d_read),
      .ram_d_addr       (ram_d_addr),
      .ram_d_rdata      (ram_d_rdata),
      .ram_r_read       (ram_r_read),
      .ram_r_addr       (ram_r_addr),
      .ram_r_rdata      (ram_r_rdata),
      .out_free         (out_free),
      .visit_busy       (visit_busy),
      .iss_valid        (visit_issue_s4),
      .iss_port         (visit_port_s4),
      .iss_kind         (iss_kind),
      .iss_flow         (iss_flow),
      .iss_cycle        (iss_cycle),
      .iss_launch       (iss_launch),
      .look_valid       (look_valid),
      .look_port        (look_port),
      .look_v0          (look_v0),
      .look_t0          (look_t0),
      .look_v1          (look_v1),
      .look_t1          (look_t1)
  );

  als_sched_table u_table (
      .clk              (clk),
      .rst_n            (rst_n),
      .tbl_req_valid    (tbl_req_valid),
      .tbl_req_target   (tbl_req_target),
      .tbl_req_op       (tbl_req_op),
      .tbl_req_addr     (tbl_req_addr),
      .tbl_req_wdata    (tbl_req_wdata),
      .tbl_done         (tbl_done),
      .tbl_status       (tbl_status),
      .tbl_rdata        (tbl_rdata),
      .sc_bank_active   (sc_bank_active),
      .sc_switch_pending(sc_switch_pending),
      .bank_used        (bank_used),
      .visit_busy       (visit_busy),
      .ram_d_read       (ram_d_read),
      .ram_d_addr       (ram_d_addr),
      .ram_d_rdata      (ram_d_rdata),
      .ram_r_read       (ram_r_read),
      .ram_r_addr       (ram_r_addr),
      .ram_r_rdata      (ram_r_rdata),
      .desc_base        (desc_base),
      .desc_count       (desc_count),
      .init_done        (init_done)
  );

  // Event output
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sev_valid <= 1'b0;
      sev_data  <= {SEV_W{1'b0}};
    end else begin
      if (sev_valid && sev_ready) begin
        sev_valid <= 1'b0;
      end
      if (visit_issue_s4) begin
        sev_valid                            <= 1'b1;
        sev_data[SEV_PORT_LSB+:PORT_W]       <= visit_port_s4;
        sev_data[SEV_FLOW_LSB+:FLOW_W]       <= iss_flow;
        sev_data[SEV_KIND_BIT]               <= iss_kind;
        sev_data[SEV_CYCLE_LSB+:CYCLE_TAG_W] <= iss_cycle;
        sev_data[SEV_LAUNCH_LSB+:LAUNCH_W]   <= iss_launch;
      end
    end
  end

  // The issue reaches the pending launches one cycle after the event
  // register, which the held lookahead of the consumed head covers.
  reg              pend_issue;
  reg [PORT_W-1:0] pend_port;
  reg [    LW-1:0] pend_launch;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_issue  <= 1'b0;
      pend_port   <= {PORT_W{1'b0}};
      pend_launch <= {LW{1'b0}};
    end else begin
      pend_issue  <= visit_issue_s4;
      pend_port   <= visit_port_s4;
      pend_launch <= iss_launch;
    end
  end

  // Per port: pending launch, lookahead of the two heads, protected launch
  genvar gp;
  generate
    for (gp = 0; gp < NP; gp = gp + 1) begin : g_port
      localparam [PORT_W-1:0] PN = gp;

      reg [2:0] pend_cnt;
      reg [LW-1:0] pend_time;
      reg [LW-1:0] look_time;
      reg look_any;
      reg port_protected_valid;
      reg [LW-1:0] port_protected_time;

      wire issue_p = pend_issue && pend_port == PN;
      wire done_p = ev_done_valid && ev_done_port == PN && pend_cnt != 3'd0;
      wire [LW-1:0] issue_diff = pend_launch - pend_time;
      wire issue_first = pend_cnt == 3'd0 || (done_p && pend_cnt == 3'd1);
      wire issue_earlier = issue_diff >= {1'b1, {(LW - 1) {1'b0}}};

      // the earlier of the two heads
      wire [LW-1:0] look_diff = look_t0 - look_t1;
      wire look_pick0 = look_v0 && (!look_v1 || look_diff >= {1'b1, {(LW - 1) {1'b0}}});

      // the pending launch against the lookahead
      wire look_on = look_any && cfg_sc_tt_en;
      wire [LW-1:0] pend_diff = pend_time - look_time;
      wire pend_first = pend_cnt != 3'd0 && (!look_on || pend_diff >= {1'b1, {(LW - 1) {1'b0}}});

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pend_cnt  <= 3'd0;
          pend_time <= {LW{1'b0}};
          look_time <= {LW{1'b0}};
          look_any  <= 1'b0;
          port_protected_valid    <= 1'b0;
          port_protected_time    <= {LW{1'b0}};
        end else begin
          if (issue_p && !done_p) begin
            pend_cnt <= pend_cnt + 1'b1;
          end else if (!issue_p && done_p) begin
            pend_cnt <= pend_cnt - 1'b1;
          end
          if (issue_p && (issue_first || issue_earlier)) begin
            pend_time <= pend_launch;
          end

          if (look_valid && look_port == PN) begin
            look_any  <= look_v0 || look_v1;
            look_time <= look_pick0 ? look_t0 : look_t1;
          end

          port_protected_valid <= look_on || pend_cnt != 3'd0;
          port_protected_time  <= pend_first ? pend_time : look_time;
        end
      end

      assign protected_valid[gp]       = port_protected_valid;
      assign protected_time[gp*LW+:LW] = port_protected_time;
    end
  endgenerate

endmodule
