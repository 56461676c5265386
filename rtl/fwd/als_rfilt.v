// Commit stage and redundancy filter. One operation starts per cycle (a
// commit, a schedule event, a table access or a sweep step) and reads its
// flow state word while the commit's due period is found. A commit request
// waits one cycle in a register between its handshake and its start. Stage 1 judges
// the sequence window and the slots, stage 2 admits the copies against the
// queue manager and writes the word back, and stage 3 hands out
// references, releases and launch requests. Every word written is
// forwarded to the operations behind it, so operations on one flow act in
// the order they started.
module als_rfilt (
    clk,
    rst_n,
    cmq_valid,
    cmq_ready,
    cmq_data,
    ref_valid,
    ref_ready,
    ref_data,
    rel_valid,
    rel_ready,
    rel_data,
    sev_valid,
    sev_ready,
    sev_data,
    ev_done_valid,
    ev_done_port,
    ttq_valid,
    ttq_ready,
    ttq_data,
    adm_valid,
    adm_data,
    adm_grant,
    adm_room,
    enq_go_valid,
    enq_go_hi,
    cfg_port_es,
    cfg_port_hold,
    cfg_seq_window,
    cfg_seq_resync,
    tb_cycle_num,
    tb_cycle_pulse,
    tbl_req_valid,
    tbl_req_target,
    tbl_req_op,
    tbl_req_addr,
    tbl_req_wdata,
    tbl_done,
    tbl_status,
    tbl_rdata,
    cev_valid,
    cev_data,
    eev_valid,
    eev_data,
    init_done
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_events.vh"
  `include "als_fwd_tables.vh"

  input wire clk;
  input wire rst_n;
  input wire [ALL_PORTS-1:0] cmq_valid;
  output wire [ALL_PORTS-1:0] cmq_ready;
  input wire [ALL_PORTS*CMQ_W-1:0] cmq_data;
  output wire ref_valid;
  input wire ref_ready;
  output wire [REF_W-1:0] ref_data;
  output wire rel_valid;
  input wire rel_ready;
  output wire [REL_W-1:0] rel_data;
  input wire sev_valid;
  output wire sev_ready;
  input wire [SEV_W-1:0] sev_data;
  output wire ev_done_valid;
  output wire [PORT_W-1:0] ev_done_port;
  output wire ttq_valid;
  input wire ttq_ready;
  output wire [TTQ_W-1:0] ttq_data;
  output wire adm_valid;
  output wire [ADM_W-1:0] adm_data;
  input wire [PORT_MASK_W-1:0] adm_grant;
  input wire [QM_CMD_CNT_W-1:0] adm_room;
  output wire enq_go_valid;
  output wire enq_go_hi;
  input wire [PORT_MASK_W-1:0] cfg_port_es;
  input wire [PORT_MASK_W-1:0] cfg_port_hold;
  input wire [15:0] cfg_seq_window;
  input wire [7:0] cfg_seq_resync;
  input wire [ICYCLE_W-1:0] tb_cycle_num;
  input wire tb_cycle_pulse;
  input wire tbl_req_valid;
  input wire [TBL_TARGET_W-1:0] tbl_req_target;
  input wire [TBL_OP_W-1:0] tbl_req_op;
  input wire [TBL_ADDR_W-1:0] tbl_req_addr;
  input wire [TBL_DATA_W-1:0] tbl_req_wdata;
  output reg tbl_done;
  output reg [TBL_STATUS_W-1:0] tbl_status;
  output reg [TBL_DATA_W-1:0] tbl_rdata;
  output wire [1:0] cev_valid;
  output wire [2*CEV_W-1:0] cev_data;
  output reg eev_valid;
  output reg [EEV_W-1:0] eev_data;
  output wire init_done;

  localparam HOST_BIT = {1'b1, {(PORT_MASK_W - 1) {1'b0}}};
  localparam PEND0_LSB = FS_SLOT0_LSB + HS_PEND_LSB;
  localparam PEND1_LSB = FS_SLOT1_LSB + HS_PEND_LSB;

  // Periods are kept modulo 2^PERIOD_W, and a table write replaces only the
  // sequence part of a flow word, so the remaining input bits are not read
  wire unused_ok = &{
    1'b0, tb_cycle_num[ICYCLE_W-1:PERIOD_W], tbl_req_wdata[TBL_DATA_W-1:FS_SEQ_PART_W]
  };

  // Counting helpers
  `include "als_popcount.vh"


  // ---------------------------------------------------------------------
  // Post-reset clear of the flow state RAM
  // ---------------------------------------------------------------------
  reg init_busy;
  reg [FLOW_W-1:0] init_ptr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy <= 1'b1;
      init_ptr  <= {FLOW_W{1'b0}};
    end else if (init_busy) begin
      init_ptr <= init_ptr + 1'b1;
      if (&init_ptr) begin
        init_busy <= 1'b0;
      end
    end
  end

  assign init_done = !init_busy;

  // ---------------------------------------------------------------------
  // Pipeline registers
  // ---------------------------------------------------------------------
  reg s1_valid;
  reg [RF_OP_W-1:0] s1_op;
  reg s1_fs;
  reg [FLOW_W-1:0] s1_flow;
  reg [PORT_W-1:0] s1_port;
  reg [CMQ_W-1:0] s1_cmq;
  reg [SEV_W-1:0] s1_sev;
  reg s1_tbl_write;
  reg [FS_SEQ_PART_W-1:0] s1_tbl_wdata;
  reg [PERIOD_W-1:0] s1_cycle;
  reg s1_hit2;
  reg s1_hit3;
  reg s1_pre_due_passed;
  reg [PERIOD_W-1:0] s1_pre_due;
  reg [PORT_MASK_W-1:0] s1_pre_hold;
  reg [PORT_MASK_W-1:0] s1_pre_es_race;
  reg [PORT_MASK_W-1:0] s1_pre_race_trim;
  reg [PORT_MASK_W-1:0] s1_pre_race_all;
  reg s1_pre_too_long;

  reg s2_valid;
  reg [RF_OP_W-1:0] s2_op;
  reg s2_fs;
  reg [FLOW_W-1:0] s2_flow;
  reg [PORT_W-1:0] s2_port;
  reg [FS_W-1:0] s2_word;
  reg [PORT_MASK_W-1:0] s2_pend0;
  reg [PORT_MASK_W-1:0] s2_pend1;
  reg s2_hit23;
  reg s2_tbl_write;
  reg s2_zero;
  reg s2_accept_tt;
  reg s2_alloc_en;
  reg s2_alloc_idx;
  reg s2_evict_en;
  reg s2_evict_idx;
  reg [CELL_W-1:0] s2_evict_head;
  reg [PORT_MASK_W-1:0] s2_hold;
  reg [PORT_MASK_W-1:0] s2_es_race;
  reg [PORT_MASK_W-1:0] s2_want_base;
  reg [PORT_MASK_W-1:0] s2_want_full;
  reg [QTYPE_W-1:0] s2_qtype;
  reg [QE_W-1:0] s2_entry;
  reg [REF_COUNT_LSB-1:0] s2_ref;
  reg s2_cev0_valid;
  reg [CEV_CODE_W-1:0] s2_cev0_code;
  reg s2_late;
  reg s2_match_en;
  reg s2_match_idx;
  reg s2_ev_release;
  reg [PORT_W-1:0] s2_ev_port;
  reg [LAUNCH_W-1:0] s2_ev_launch;

  reg s3_valid;
  reg [FS_W-1:0] s3_word;

  // ---------------------------------------------------------------------
  // Output queues and their room
  // ---------------------------------------------------------------------
  wire [RF_FIFO_CNT_W-1:0] ref_count;
  wire [RF_FIFO_CNT_W-1:0] rel_count;
  wire [RF_FIFO_CNT_W-1:0] evq_count;

  wire s1_commit = s1_valid & (s1_op == RF_OP_COMMIT);
  wire s2_commit = s2_valid & (s2_op == RF_OP_COMMIT);
  wire s1_event = s1_valid & (s1_op == RF_OP_EVENT);
  wire s2_event = s2_valid & (s2_op == RF_OP_EVENT);
  reg s3_commit;
  reg s3_event;

  wire [2:0] inflight_all = {2'd0, s1_valid} + {2'd0, s2_valid} + {2'd0, s3_valid};
  wire [2:0] inflight_commit = {2'd0, s1_commit} + {2'd0, s2_commit} + {2'd0, s3_commit};
  wire [2:0] inflight_adm = {2'd0, s1_commit} + {2'd0, s2_commit};
  wire [2:0] inflight_event = {2'd0, s1_event} + {2'd0, s2_event} + {2'd0, s3_event};

  // room of the release and event queues, found a cycle ahead
  reg room_rel;
  reg room_evq;

  // ---------------------------------------------------------------------
  // Table requests
  // ---------------------------------------------------------------------
  reg tbl_busy;
  reg tbl_wait;
  reg tbl_op_write;
  reg [FLOW_W-1:0] tbl_flow;
  reg [FS_SEQ_PART_W-1:0] tbl_wdata;
  reg tbl_error_done;

  wire tbl_take = tbl_req_valid & (tbl_req_target == TBL_SEQ) & !tbl_busy & init_done;
  wire tbl_op_ok = ((tbl_req_op == TBL_OP_READ) | (tbl_req_op == TBL_OP_WRITE)) &
      (tbl_req_addr[TBL_ADDR_W-1:FLOW_W] == {(TBL_ADDR_W - FLOW_W) {1'b0}});

  // ---------------------------------------------------------------------
  // Sweep passes, one started by each integration cycle
  // ---------------------------------------------------------------------
  reg sweep_active;
  reg sweep_again;
  reg [FLOW_W-1:0] sweep_ptr;

  // ---------------------------------------------------------------------
  // Stage 0: choose the operation
  // ---------------------------------------------------------------------
  reg [2:0] ev_wait;
  wire [ALL_PORTS-1:0] arb_grant;
  wire [PORT_W-1:0] arb_port;
  reg [ALL_PORTS-1:0] cmq_hi;
  integer p;

  always @(*) begin
    for (p = 0; p < ALL_PORTS; p = p + 1) begin
      cmq_hi[p] = (cmq_data[p*CMQ_W+CMQ_LKR_LSB+LKR_CLASS_LSB+:CLASS_W] == CLASS_PCF) |
          (cmq_data[p*CMQ_W+CMQ_LKR_LSB+LKR_CLASS_LSB+:CLASS_W] == CLASS_TT);
    end
  end

  // The granted request is registered before it reads the flow state RAM,
  // because the arbiter and the RAM address do not fit in one cycle. A
  // request is taken only when it is sure to start in the next cycle, so
  // every commit starts exactly one cycle after its handshake and the
  // start needs no further check.
  reg pick_valid;
  reg [CMQ_W-1:0] pick_cmq;
  reg [PORT_W-1:0] pick_port;

  wire can_start = init_done & room_rel;
  wire issue_commit = pick_valid;

  // An event starts from its second cycle of valid on, so a commit request
  // offered with it is taken first and starts ahead of it, and the start
  // needs no valid from the port, because a valid stays high until taken.
  // A waiting commit is held back once the event is due to become urgent.
  wire event_ok = can_start & room_evq & (ev_wait != 3'd0);
  wire issue_event = event_ok & !pick_valid;

  // room in the next cycle, counting any operation started now
  wire rel_taken_now = rel_valid & rel_ready;
  wire ref_taken_now = ref_valid & ref_ready;
  wire [RF_FIFO_CNT_W:0] next_rel_fill = {1'b0, rel_count} + {2'd0, inflight_all} -
      {{RF_FIFO_CNT_W{1'b0}}, rel_taken_now};
  wire [RF_FIFO_CNT_W:0] next_ref_fill = {1'b0, ref_count} + {2'd0, inflight_commit} +
      {{RF_FIFO_CNT_W{1'b0}}, pick_valid} - {{RF_FIFO_CNT_W{1'b0}}, ref_taken_now};
  wire [RF_FIFO_CNT_W:0] next_evq_fill = {1'b0, evq_count} + {2'd0, inflight_event} -
      {{RF_FIFO_CNT_W{1'b0}}, ev_done_valid};
  wire [RF_FIFO_CNT_W:0] next_adm_need = {2'd0, inflight_adm} + {{RF_FIFO_CNT_W{1'b0}}, pick_valid};
  wire next_room_rel = next_rel_fill < (RF_REL_DEPTH - 1);
  wire next_room_ref = next_ref_fill < RF_REF_DEPTH;
  wire next_room_adm = {1'b0, adm_room} > next_adm_need;
  wire next_urgent = sev_valid & !issue_event & (ev_wait >= RF_EVENT_WAIT_MAX - 1) &
      (next_evq_fill < RF_EVQ_DEPTH);
  wire take_ok = init_done & next_room_rel & next_room_ref & next_room_adm & !next_urgent;
  wire cmq_take = take_ok & (|cmq_valid);

  wire issue_table = can_start & tbl_wait & !pick_valid & !event_ok;
  wire issue_sweep = can_start & sweep_active & !pick_valid & !event_ok & !tbl_wait;

  als_rfilt_arb u_arb (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (cmq_valid),
      .req_hi    (cmq_hi),
      .enable    (take_ok),
      .grant     (arb_grant),
      .grant_port(arb_port)
  );

  assign cmq_ready = arb_grant;
  assign sev_ready = issue_event;

  reg [CMQ_W-1:0] cmq_sel;
  always @(*) begin
    cmq_sel = {CMQ_W{1'b0}};
    for (p = 0; p < ALL_PORTS; p = p + 1) begin
      cmq_sel = cmq_sel | (cmq_data[p*CMQ_W+:CMQ_W] & {CMQ_W{arb_grant[p]}});
    end
  end

  // pick register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid <= 1'b0;
    end else begin
      pick_valid <= cmq_take;
    end
  end

  always @(posedge clk) begin
    if (cmq_take) begin
      pick_cmq  <= cmq_sel;
      pick_port <= arb_port;
    end
  end

  wire [CLASS_W-1:0] pick_class = pick_cmq[CMQ_LKR_LSB+LKR_CLASS_LSB+:CLASS_W];
  wire pick_fs = (pick_class == CLASS_TT) & pick_cmq[CMQ_LKR_LSB+LKR_FLOW_VALID_BIT];

  wire issue_any = issue_commit | issue_event | issue_table | issue_sweep;
  reg [RF_OP_W-1:0] s0_op;
  reg [FLOW_W-1:0] s0_flow;
  always @(*) begin
    if (issue_commit) begin
      s0_op   = RF_OP_COMMIT;
      s0_flow = pick_cmq[CMQ_LKR_LSB+LKR_FLOW_LSB+:FLOW_W];
    end else if (issue_event) begin
      s0_op   = RF_OP_EVENT;
      s0_flow = sev_data[SEV_FLOW_LSB+:FLOW_W];
    end else if (issue_table) begin
      s0_op   = RF_OP_TABLE;
      s0_flow = tbl_flow;
    end else begin
      s0_op   = RF_OP_SWEEP;
      s0_flow = sweep_ptr;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_wait <= 3'd0;
    end else if (!sev_valid | issue_event) begin
      ev_wait <= 3'd0;
    end else if (ev_wait != 3'd7) begin
      ev_wait <= ev_wait + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active <= 1'b0;
      sweep_again  <= 1'b0;
      sweep_ptr    <= {FLOW_W{1'b0}};
    end else begin
      if (issue_sweep) begin
        sweep_ptr <= sweep_ptr + 1'b1;
      end
      if (issue_sweep & (&sweep_ptr)) begin
        sweep_active <= sweep_again | tb_cycle_pulse;
        sweep_again  <= 1'b0;
      end else if (tb_cycle_pulse & init_done) begin
        if (sweep_active) begin
          sweep_again <= 1'b1;
        end else begin
          sweep_active <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_busy       <= 1'b0;
      tbl_wait       <= 1'b0;
      tbl_op_write   <= 1'b0;
      tbl_flow       <= {FLOW_W{1'b0}};
      tbl_wdata      <= {FS_SEQ_PART_W{1'b0}};
      tbl_error_done <= 1'b0;
    end else begin
      tbl_error_done <= tbl_take & !tbl_op_ok;
      if (tbl_take) begin
        tbl_busy     <= 1'b1;
        tbl_wait     <= tbl_op_ok;
        tbl_op_write <= (tbl_req_op == TBL_OP_WRITE);
        tbl_flow     <= tbl_req_addr[FLOW_W-1:0];
        tbl_wdata    <= tbl_req_wdata[FS_SEQ_PART_W-1:0];
      end else begin
        if (issue_table) begin
          tbl_wait <= 1'b0;
        end
        if (tbl_done) begin
          tbl_busy <= 1'b0;
        end
      end
    end
  end

  // commit request alone
  wire pre_due_passed;
  wire [PERIOD_W-1:0] pre_due;
  wire [PORT_MASK_W-1:0] pre_hold;
  wire [PORT_MASK_W-1:0] pre_es_race;
  wire [PORT_MASK_W-1:0] pre_race_trim;
  wire [PORT_MASK_W-1:0] pre_race_all;
  wire pre_too_long;

  als_rfilt_prep u_prep (
      .cmq          (pick_cmq),
      .cycle        (tb_cycle_num[PERIOD_W-1:0]),
      .cfg_port_es  (cfg_port_es),
      .cfg_port_hold(cfg_port_hold),
      .due_passed   (pre_due_passed),
      .due          (pre_due),
      .hold         (pre_hold),
      .es_race      (pre_es_race),
      .race_trim    (pre_race_trim),
      .race_all     (pre_race_all),
      .too_long     (pre_too_long)
  );

  // Same-flow matches against the operations ahead, found a stage early:
  // the operation now in stage 1 will be in stage 2 and the one in stage 2
  // in stage 3 when this one reaches stage 1.
  wire s0_fs = !issue_commit | pick_fs;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_hit2 <= 1'b0;
      s1_hit3 <= 1'b0;
    end else begin
      s1_hit2 <= issue_any & s1_valid & s1_fs & s0_fs & (s1_flow == s0_flow);
      s1_hit3 <= issue_any & s2_valid & s2_fs & s0_fs & (s2_flow == s0_flow);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_op    <= RF_OP_COMMIT;
      s1_fs    <= 1'b0;
    end else begin
      s1_valid <= issue_any;
      s1_op    <= s0_op;
      s1_fs    <= s0_fs;
    end
  end

  always @(posedge clk) begin
    if (issue_any) begin
      s1_flow           <= s0_flow;
      s1_port           <= issue_event ? sev_data[SEV_PORT_LSB+:PORT_W] : pick_port;
      s1_cmq            <= pick_cmq;
      s1_sev            <= sev_data;
      s1_tbl_write      <= tbl_op_write;
      s1_tbl_wdata      <= tbl_wdata;
      s1_cycle          <= tb_cycle_num[PERIOD_W-1:0];
      s1_pre_due_passed <= pre_due_passed;
      s1_pre_due        <= pre_due;
      s1_pre_hold       <= pre_hold;
      s1_pre_es_race    <= pre_es_race;
      s1_pre_race_trim  <= pre_race_trim;
      s1_pre_race_all   <= pre_race_all;
      s1_pre_too_long   <= pre_too_long;
    end
  end

  // ---------------------------------------------------------------------
  // Flow state RAM
  // ---------------------------------------------------------------------
  wire [FS_W-1:0] fs_rd_data;
  reg fs_wr_en;
  reg [FLOW_W-1:0] fs_wr_addr;
  reg [FS_W-1:0] fs_wr_data;

  als_ram_1r1w #(
      .DEPTH (FLOWS),
      .WIDTH (FS_W),
      .ADDR_W(FLOW_W)
  ) u_fs_ram (
      .clk    (clk),
      .rd_en  (issue_any),
      .rd_addr(s0_flow),
      .rd_data(fs_rd_data),
      .wr_en  (fs_wr_en),
      .wr_addr(fs_wr_addr),
      .wr_data(fs_wr_data)
  );

  // ---------------------------------------------------------------------
  // Stage 1: forward, then judge
  // ---------------------------------------------------------------------
  wire hit2 = s1_hit2;
  wire hit3 = s1_hit3;
  wire [FS_W-1:0] s1_word = hit2 ? s2_word : hit3 ? s3_word : fs_rd_data;
  wire [PORT_MASK_W-1:0] s1_pend0 =
      hit3 ? s3_word[PEND0_LSB+:PORT_MASK_W] : fs_rd_data[PEND0_LSB+:PORT_MASK_W];
  wire [PORT_MASK_W-1:0] s1_pend1 =
      hit3 ? s3_word[PEND1_LSB+:PORT_MASK_W] : fs_rd_data[PEND1_LSB+:PORT_MASK_W];

  // verdict
  wire [FS_W-1:0] n_word;
  wire n_zero;
  wire n_accept_tt;
  wire n_alloc_en;
  wire n_alloc_idx;
  wire n_evict_en;
  wire n_evict_idx;
  wire [CELL_W-1:0] n_evict_head;
  wire [PORT_MASK_W-1:0] n_want_base;
  wire [PORT_MASK_W-1:0] n_want_full;
  wire [QTYPE_W-1:0] n_qtype;
  wire [QE_W-1:0] n_entry;
  wire n_cev0_valid;
  wire [CEV_CODE_W-1:0] n_cev0_code;
  wire n_late;
  wire [REF_COUNT_LSB-1:0] c_ref;
  wire e_match_en;
  wire e_match_idx;

  als_rfilt_judge u_judge (
      .op(s1_op),
      .word(s1_word),
      .cmq(s1_cmq),
      .sev(s1_sev),
      .port(s1_port),
      .tbl_write(s1_tbl_write),
      .tbl_wdata(s1_tbl_wdata),
      .cycle(s1_cycle),
      .pre_due_passed(s1_pre_due_passed),
      .pre_due(s1_pre_due),
      .pre_hold(s1_pre_hold),
      .pre_race_trim(s1_pre_race_trim),
      .pre_race_all(s1_pre_race_all),
      .pre_too_long(s1_pre_too_long),
      .cfg_seq_window(cfg_seq_window),
      .cfg_seq_resync(cfg_seq_resync),
      .n_word(n_word),
      .n_zero(n_zero),
      .n_accept_tt(n_accept_tt),
      .n_alloc_en(n_alloc_en),
      .n_alloc_idx(n_alloc_idx),
      .n_evict_en(n_evict_en),
      .n_evict_idx(n_evict_idx),
      .n_evict_head(n_evict_head),
      .n_want_base(n_want_base),
      .n_want_full(n_want_full),
      .n_qtype(n_qtype),
      .n_entry(n_entry),
      .n_cev0_valid(n_cev0_valid),
      .n_cev0_code(n_cev0_code),
      .n_late(n_late),
      .c_ref(c_ref),
      .match_en(e_match_en),
      .match_idx(e_match_idx)
  );

  wire e_release = s1_sev[SEV_KIND_BIT];
  wire [LAUNCH_W-1:0] e_launch = s1_sev[SEV_LAUNCH_LSB+:LAUNCH_W];


  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_hit23 <= 1'b0;
    end else begin
      s2_hit23 <= s1_valid & s2_valid & s2_fs & s1_fs & (s2_flow == s1_flow);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s2_op    <= RF_OP_COMMIT;
      s2_fs    <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
      s2_op    <= s1_op;
      s2_fs    <= s1_fs;
    end
  end

  always @(posedge clk) begin
    if (s1_valid) begin
      s2_flow       <= s1_flow;
      s2_port       <= s1_port;
      s2_word       <= n_word;
      s2_pend0      <= s1_pend0;
      s2_pend1      <= s1_pend1;
      s2_tbl_write  <= s1_tbl_write;
      s2_zero       <= n_zero;
      s2_accept_tt  <= n_accept_tt;
      s2_alloc_en   <= n_alloc_en;
      s2_alloc_idx  <= n_alloc_idx;
      s2_evict_en   <= n_evict_en;
      s2_evict_idx  <= n_evict_idx;
      s2_evict_head <= n_evict_head;
      s2_hold       <= s1_pre_hold;
      s2_es_race    <= s1_pre_es_race;
      s2_want_base  <= n_want_base;
      s2_want_full  <= n_want_full;
      s2_qtype      <= n_qtype;
      s2_entry      <= n_entry;
      s2_ref        <= c_ref[REF_COUNT_LSB-1:0];
      s2_cev0_valid <= n_cev0_valid;
      s2_cev0_code  <= n_cev0_code;
      s2_late       <= n_late;
      s2_match_en   <= e_match_en;
      s2_match_idx  <= e_match_idx;
      s2_ev_release <= e_release;
      s2_ev_port    <= s1_sev[SEV_PORT_LSB+:PORT_W];
      s2_ev_launch  <= e_launch;
    end
  end

  // ---------------------------------------------------------------------
  // Stage 2: pending ports, admission, write back
  // ---------------------------------------------------------------------
  wire hit23 = s2_hit23;
  wire [PORT_MASK_W-1:0] s2_pend_now0 = hit23 ? s3_word[PEND0_LSB+:PORT_MASK_W] : s2_pend0;
  wire [PORT_MASK_W-1:0] s2_pend_now1 = hit23 ? s3_word[PEND1_LSB+:PORT_MASK_W] : s2_pend1;

  wire [1:0] s2_slot_valid = {
    s2_word[FS_SLOT1_LSB+HS_VALID_BIT], s2_word[FS_SLOT0_LSB+HS_VALID_BIT]
  };

  // Launch requests decided lately, per port. A race copy to an end-system
  // port waits while an older frame is pending there or may still be
  // launched there, so it can never overtake the older frame on the wire.
  reg [RF_LAUNCH_GUARD_W-1:0] launch_guard[0:ALL_PORTS-1];
  reg [PORT_MASK_W-1:0] launch_recent;
  integer g;

  always @(*) begin
    for (g = 0; g < ALL_PORTS; g = g + 1) begin
      launch_recent[g] = launch_guard[g] != {RF_LAUNCH_GUARD_W{1'b0}};
    end
  end

  wire [PORT_MASK_W-1:0] s2_other_pend = s2_alloc_idx ?
      (s2_slot_valid[0] ? s2_pend_now0 : {PORT_MASK_W{1'b0}}) :
      (s2_slot_valid[1] ? s2_pend_now1 : {PORT_MASK_W{1'b0}});
  wire [PORT_MASK_W-1:0] s2_es_want =
      s2_accept_tt ? (s2_es_race & ~s2_other_pend & ~launch_recent) :
      {PORT_MASK_W{1'b0}};
  wire [PORT_MASK_W-1:0] s2_want = s2_want_base | s2_es_want;

  assign adm_valid = s2_commit & !s2_zero;
  assign adm_data[ADM_ENTRY_LSB+:QE_W] = s2_entry;
  assign adm_data[ADM_QTYPE_LSB+:QTYPE_W] = s2_qtype;
  assign adm_data[ADM_MASK_LSB+:PORT_MASK_W] = s2_want;

  wire [PORT_MASK_W-1:0] s2_grant = adm_valid ? (adm_grant & s2_want) : {PORT_MASK_W{1'b0}};
  wire [PORT_MASK_W-1:0] s2_alloc_pend = s2_hold & ~(s2_es_want & s2_grant);

  wire [PORT_MASK_W-1:0] s2_ev_bit = {{(PORT_MASK_W - 1) {1'b0}}, 1'b1} << s2_ev_port;
  wire [PORT_MASK_W-1:0] s2_match_pend = s2_match_idx ? s2_pend_now1 : s2_pend_now0;
  wire s2_launch = s2_event & s2_match_en & ((s2_match_pend & s2_ev_bit) != {PORT_MASK_W{1'b0}});
  wire s2_miss = s2_event & !s2_match_en & !s2_ev_release;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (g = 0; g < ALL_PORTS; g = g + 1) begin
        launch_guard[g] <= {RF_LAUNCH_GUARD_W{1'b0}};
      end
    end else begin
      for (g = 0; g < ALL_PORTS; g = g + 1) begin
        if (s2_launch && s2_ev_port == g[PORT_W-1:0]) begin
          launch_guard[g] <= RF_LAUNCH_GUARD;
        end else if (launch_recent[g]) begin
          launch_guard[g] <= launch_guard[g] - 1'b1;
        end
      end
    end
  end

  wire [PORT_MASK_W-1:0] s2_evict_pend = s2_evict_idx ? s2_pend_now1 : s2_pend_now0;
  wire s2_overdue = s2_valid & s2_evict_en & (s2_evict_pend != {PORT_MASK_W{1'b0}});

  reg [PORT_MASK_W-1:0] s2_new_pend0;
  reg [PORT_MASK_W-1:0] s2_new_pend1;
  always @(*) begin
    s2_new_pend0 = s2_pend_now0;
    s2_new_pend1 = s2_pend_now1;
    if (s2_evict_en) begin
      if (s2_evict_idx) begin
        s2_new_pend1 = {PORT_MASK_W{1'b0}};
      end else begin
        s2_new_pend0 = {PORT_MASK_W{1'b0}};
      end
    end
    if (s2_commit & s2_alloc_en) begin
      if (s2_alloc_idx) begin
        s2_new_pend1 = s2_alloc_pend;
      end else begin
        s2_new_pend0 = s2_alloc_pend;
      end
    end
    if (s2_launch) begin
      if (s2_match_idx) begin
        s2_new_pend1 = s2_pend_now1 & ~s2_ev_bit;
      end else begin
        s2_new_pend0 = s2_pend_now0 & ~s2_ev_bit;
      end
    end
  end

  reg [FS_W-1:0] s2_final;
  always @(*) begin
    s2_final = s2_word;
    s2_final[PEND0_LSB+:PORT_MASK_W] = s2_new_pend0;
    s2_final[PEND1_LSB+:PORT_MASK_W] = s2_new_pend1;
  end

  wire s2_write = s2_valid & s2_fs & ((s2_op != RF_OP_TABLE) | s2_tbl_write);

  always @(*) begin
    fs_wr_en   = init_busy | s2_write;
    fs_wr_addr = init_busy ? init_ptr : s2_flow;
    fs_wr_data = init_busy ? {FS_W{1'b0}} : s2_final;
  end

  // held slot as a launch request
  wire [HS_W-1:0] s2_match_slot =
      s2_match_idx ? s2_word[FS_SLOT1_LSB+:HS_W] : s2_word[FS_SLOT0_LSB+:HS_W];
  wire [QE_W-1:0] s2_tt_entry;
  assign s2_tt_entry[QE_HEAD_LSB+:CELL_W] = s2_match_slot[HS_HEAD_LSB+:CELL_W];
  assign s2_tt_entry[QE_LEN_LSB+:LEN_W] = s2_match_slot[HS_LEN_LSB+:LEN_W];
  assign s2_tt_entry[QE_TAG_SET_BIT] = s2_match_slot[HS_TAG_BIT];
  assign s2_tt_entry[QE_TAG_KIND_BIT] = KIND_ORIGINAL;
  assign s2_tt_entry[QE_TC_ADD_BIT] = 1'b0;
  assign s2_tt_entry[QE_VLAN_BIT] = s2_match_slot[HS_VLAN_BIT];
  assign s2_tt_entry[QE_SRC_PORT_LSB+:PORT_W] = {PORT_W{1'b0}};
  assign s2_tt_entry[QE_REASON_LSB+:2] = HOST_REASON_TABLE;

  wire [TTQ_W-1:0] s2_ttq;
  assign s2_ttq[TTQ_PORT_LSB+:PORT_W] = s2_ev_port;
  assign s2_ttq[TTQ_ENTRY_LSB+:QE_W] = s2_tt_entry;
  assign s2_ttq[TTQ_LAUNCH_LSB+:LAUNCH_W] = s2_ev_launch;
  assign s2_ttq[TTQ_RELEASE_BIT] = s2_ev_release;

  // ---------------------------------------------------------------------
  // Stage 3: results out
  // ---------------------------------------------------------------------
  reg s3_ref_push;
  reg [REF_COUNT_LSB-1:0] s3_ref;
  reg [PORT_MASK_W-1:0] s3_grant;
  reg [PORT_MASK_W-1:0] s3_alloc_pend;
  reg s3_hi;
  reg s3_rel_push;
  reg [CELL_W-1:0] s3_rel_head;
  reg [PORT_MASK_W-1:0] s3_rel_pend;
  reg s3_evq_push;
  reg s3_evq_launch;
  reg [TTQ_W-1:0] s3_ttq;
  reg [PORT_MASK_W-1:0] s3_refused;
  reg [QTYPE_W-1:0] s3_qtype;
  reg s3_cev0_valid;
  reg [CEV_W-1:0] s3_cev0;
  reg s3_ovd_valid;
  reg [CEV_W-1:0] s3_ovd;

  wire [PORT_MASK_W-1:0] s2_refused = adm_valid ? ((s2_want_full | s2_es_want) & ~s2_grant) :
      {PORT_MASK_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid      <= 1'b0;
      s3_commit     <= 1'b0;
      s3_event      <= 1'b0;
      s3_ref_push   <= 1'b0;
      s3_rel_push   <= 1'b0;
      s3_evq_push   <= 1'b0;
      s3_cev0_valid <= 1'b0;
      s3_ovd_valid  <= 1'b0;
      s3_refused    <= {PORT_MASK_W{1'b0}};
      eev_valid     <= 1'b0;
      tbl_done      <= 1'b0;
    end else begin
      s3_valid      <= s2_valid;
      s3_commit     <= s2_commit;
      s3_event      <= s2_event;
      s3_ref_push   <= s2_commit;
      s3_rel_push   <= s2_overdue;
      s3_evq_push   <= s2_event;
      s3_cev0_valid <= (s2_commit & s2_cev0_valid) | s2_miss;
      s3_ovd_valid  <= s2_overdue;
      s3_refused    <= s2_refused;
      eev_valid     <= (s2_commit & s2_late) | s2_miss | s2_overdue;
      tbl_done      <= (s2_valid & (s2_op == RF_OP_TABLE)) | tbl_error_done;
    end
  end

  always @(posedge clk) begin
    s3_word <= s2_final;
    s3_ref <= s2_ref;
    s3_grant <= s2_grant;
    s3_alloc_pend <= s2_alloc_en ? s2_alloc_pend : {PORT_MASK_W{1'b0}};
    s3_hi <= (s2_qtype == QTYPE_PCF) | (s2_qtype == QTYPE_RACE);
    s3_rel_head <= s2_evict_head;
    s3_rel_pend <= s2_evict_pend;
    s3_evq_launch <= s2_launch;
    s3_ttq <= s2_ttq;
    s3_qtype <= s2_qtype;
    s3_cev0[CEV_CODE_LSB+:CEV_CODE_W] <= s2_miss ? CEV_TT_MISS : s2_cev0_code;
    s3_cev0[CEV_INDEX_LSB+:CEV_INDEX_W] <= s2_miss ? {{(CEV_INDEX_W - PORT_W) {1'b0}}, s2_ev_port} :
        s2_flow;
    s3_cev0[CEV_VALUE_LSB+:CEV_VALUE_W] <= {{(CEV_VALUE_W - 1) {1'b0}}, 1'b1};
    s3_ovd[CEV_CODE_LSB+:CEV_CODE_W] <= CEV_FLOW_OVERDUE;
    s3_ovd[CEV_INDEX_LSB+:CEV_INDEX_W] <= s2_flow;
    s3_ovd[CEV_VALUE_LSB+:CEV_VALUE_W] <= {{(CEV_VALUE_W - 1) {1'b0}}, 1'b1};
    eev_data[EEV_CODE_LSB+:EEV_CODE_W] <=
        s2_miss ? EEV_TT_MISS : s2_overdue ? EEV_OVERDUE : EEV_FLOW_LATE;
    eev_data[EEV_PORT_LSB+:PORT_W] <= s2_event ? s2_ev_port : s2_overdue ? {PORT_W{1'b0}} : s2_port;
    eev_data[EEV_FLOW_LSB+:FLOW_W] <= s2_flow;
    tbl_status <= tbl_error_done ? TBL_ERROR : TBL_OK;
    tbl_rdata <= tbl_error_done ? {TBL_DATA_W{1'b0}} : s2_final;
  end

  // reference count: admitted entries plus held ports
  wire [REF_COUNT_W-1:0] s3_count = popcount11(s3_grant) + popcount11(s3_alloc_pend);
  wire [REF_W-1:0] s3_ref_out = {s3_count, s3_ref};
  wire s3_has_enq = s3_grant != {PORT_MASK_W{1'b0}};

  // ---------------------------------------------------------------------
  // Output FIFOs
  // ---------------------------------------------------------------------
  wire ref_head_valid;
  wire [REF_W+1:0] ref_head;

  als_fwd_fifo #(
      .WIDTH(REF_W + 2),
      .DEPTH(RF_REF_DEPTH),
      .CNT_W(RF_FIFO_CNT_W)
  ) u_ref_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (s3_ref_push),
      .push_data ({s3_hi, s3_has_enq, s3_ref_out}),
      .pop       (ref_ready),
      .head_valid(ref_head_valid),
      .head_data (ref_head),
      .count     (ref_count)
  );

  assign ref_valid = ref_head_valid;
  assign ref_data = ref_head[REF_W-1:0];
  assign enq_go_valid = ref_head_valid & ref_ready & ref_head[REF_W];
  assign enq_go_hi = ref_head[REF_W+1];

  wire [REL_W-1:0] s3_rel;
  assign s3_rel[REL_HEAD_LSB+:CELL_W] = s3_rel_head;
  assign s3_rel[REL_COUNT_LSB+:REF_COUNT_W] = {{(REF_COUNT_W - 4) {1'b0}}, popcount11(s3_rel_pend)};

  als_fwd_fifo #(
      .WIDTH(REL_W),
      .DEPTH(RF_REL_DEPTH),
      .CNT_W(RF_FIFO_CNT_W)
  ) u_rel_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (s3_rel_push),
      .push_data (s3_rel),
      .pop       (rel_ready),
      .head_valid(rel_valid),
      .head_data (rel_data),
      .count     (rel_count)
  );

  // refs in the FIFO after this cycle, all written before this event
  wire ref_taken = ref_head_valid & ref_ready;
  wire [RF_FIFO_CNT_W-1:0] refs_ahead = ref_count - {{(RF_FIFO_CNT_W - 1) {1'b0}}, ref_taken};

  als_rfilt_evq u_evq (
      .clk          (clk),
      .rst_n        (rst_n),
      .push         (s3_evq_push),
      .push_launch  (s3_evq_launch),
      .push_ttq     (s3_ttq),
      .refs_ahead   (refs_ahead),
      .ref_taken    (ref_taken),
      .ttq_valid    (ttq_valid),
      .ttq_ready    (ttq_ready),
      .ttq_data     (ttq_data),
      .ev_done_valid(ev_done_valid),
      .ev_done_port (ev_done_port),
      .count        (evq_count)
  );

  // Queue room of the next cycle, counting the operations in flight then.
  // It is registered to keep the counts off the path to the RAM address.
  wire [RF_FIFO_CNT_W:0] rel_fill_next = {1'b0, rel_count} +
      {{RF_FIFO_CNT_W{1'b0}}, s3_rel_push} - {{RF_FIFO_CNT_W{1'b0}}, rel_taken_now} +
      {{RF_FIFO_CNT_W{1'b0}}, issue_any} + {{RF_FIFO_CNT_W{1'b0}}, s1_valid} +
      {{RF_FIFO_CNT_W{1'b0}}, s2_valid};
  wire [RF_FIFO_CNT_W:0] evq_fill_next = {1'b0, evq_count} +
      {{RF_FIFO_CNT_W{1'b0}}, s3_evq_push} - {{RF_FIFO_CNT_W{1'b0}}, ev_done_valid} +
      {{RF_FIFO_CNT_W{1'b0}}, issue_event} + {{RF_FIFO_CNT_W{1'b0}}, s1_event} +
      {{RF_FIFO_CNT_W{1'b0}}, s2_event};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_rel <= 1'b1;
      room_evq <= 1'b1;
    end else begin
      room_rel <= rel_fill_next < RF_REL_DEPTH;
      room_evq <= evq_fill_next < RF_EVQ_DEPTH;
    end
  end

  // ---------------------------------------------------------------------
  // Counter streams
  // ---------------------------------------------------------------------
  wire qfull_valid;
  wire [CEV_W-1:0] qfull_cev;

  als_rfilt_qfull u_qfull (
      .clk        (clk),
      .rst_n      (rst_n),
      .add_mask   (s3_refused),
      .add_qtype  (s3_qtype),
      .take       (!s3_ovd_valid),
      .event_valid(qfull_valid),
      .event_data (qfull_cev)
  );

  assign cev_valid = {s3_ovd_valid | qfull_valid, s3_cev0_valid};
  assign cev_data  = {s3_ovd_valid ? s3_ovd : qfull_cev, s3_cev0};

endmodule
