// Ingress, core side of one port. The receive side packs 64-bit beats into
// 256-bit words and writes them into cells taken from the buffer manager,
// always holding one spare cell so each cell's link is written once, with
// the first word of the next cell. It asks for the lookup once the first
// 24 bytes are in. A finished frame passes to the commit side, which waits
// for the lookup result, charges the frame's cells to its class and sends
// the commit request, or frees the chain and counts the reason.
module als_ingress (
    clk,
    rst_n,
    sys_ready,
    cfg_port_en,
    cfg_rtag_etype,
    cfg_pcf_etype,
    tb_local,
    rxq_valid,
    rxq_ready,
    rxq_data,
    rxq_flush,
    lkq_valid,
    lkq_ready,
    lkq_data,
    lkr_valid,
    lkr_data,
    cmq_valid,
    cmq_ready,
    cmq_data,
    wr_req,
    wr_addr,
    wr_data,
    wr_tier,
    wr_link_en,
    wr_link_prev,
    wr_gnt,
    acc_req,
    acc_op,
    acc_aclass,
    acc_n,
    acc_head,
    acc_tail,
    acc_done,
    acc_result,
    acc_cell,
    cev_valid,
    cev_data
);

  parameter PORT = 0;

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_events.vh"
  `include "als_bufsys.vh"

  localparam IS_HOST = (PORT == HOST_PORT);

  input wire clk;
  input wire rst_n;
  input wire sys_ready;
  input wire [ALL_PORTS-1:0] cfg_port_en;
  input wire [ETYPE_W-1:0] cfg_rtag_etype;
  input wire [ETYPE_W-1:0] cfg_pcf_etype;
  input wire [TIME_W-1:0] tb_local;
  input wire rxq_valid;
  output reg rxq_ready;
  input wire [RXB_W-1:0] rxq_data;
  input wire rxq_flush;
  output wire lkq_valid;
  input wire lkq_ready;
  output wire [LKQ_W-1:0] lkq_data;
  input wire lkr_valid;
  input wire [LKR_W-1:0] lkr_data;
  output wire cmq_valid;
  input wire cmq_ready;
  output wire [CMQ_W-1:0] cmq_data;
  output wire wr_req;
  output wire [BUF_ADDR_W-1:0] wr_addr;
  output wire [BUF_WORD_W-1:0] wr_data;
  output wire [WR_TIER_W-1:0] wr_tier;
  output wire wr_link_en;
  output wire [CELL_W-1:0] wr_link_prev;
  input wire wr_gnt;
  output wire acc_req;
  output wire [ACC_OP_W-1:0] acc_op;
  output wire [ACLASS_W-1:0] acc_aclass;
  output wire [FRAME_CELLS_W-1:0] acc_n;
  output wire [CELL_W-1:0] acc_head;
  output wire [CELL_W-1:0] acc_tail;
  input wire acc_done;
  input wire [ACC_RES_W-1:0] acc_result;
  input wire [CELL_W-1:0] acc_cell;
  output reg cev_valid;
  output reg [CEV_W-1:0] cev_data;

  // Receive beat
  wire [RXB_DATA_W-1:0] beat_data = rxq_data[RXB_DATA_LSB+:RXB_DATA_W];
  wire [RXB_NB_W-1:0] beat_nb = rxq_data[RXB_NB_LSB+:RXB_NB_W];
  wire beat_hdr = rxq_data[RXB_HDR_BIT];
  wire beat_eof = rxq_data[RXB_EOF_BIT];
  wire [RXB_ERR_W-1:0] beat_err = rxq_data[RXB_ERR_LSB+:RXB_ERR_W];
  wire [3:0] beat_bytes = (beat_nb == 0) ? 4'd8 : {1'b0, beat_nb};

  // Receive side state
  reg [ING_F_W-1:0] f_state;
  reg [CELL_W-1:0] f_head;
  reg [CELL_W-1:0] f_tail;
  reg [FRAME_CELLS_W-1:0] f_ncells;
  reg [ING_LEN_W-1:0] f_len;
  reg [ING_BEAT_W-1:0] f_beat;
  reg [TIME_W-1:0] f_ts;
  reg f_dir;
  reg [PORT_MASK_W-1:0] f_mask;
  reg f_ended;
  reg [RXB_ERR_W-1:0] f_err;
  reg f_giant;
  reg f_trunc;
  reg [CLASS_W-1:0] f_trunc_class;
  reg f_dropped;
  reg [ACLASS_W-1:0] f_aclass;
  reg f_charge_pend;
  reg [ING_LK_W-1:0] f_lk;
  reg [LKR_W-1:0] f_lkr;
  reg f_lkq_ended;
  reg f_step_need;
  reg f_link_pend;
  reg [CELL_W-1:0] f_link_prev;
  reg [CELL_W-1:0] spare;
  reg spare_valid;

  // Parsed header bytes, big-endian pairs
  reg [MAC_W-1:0] h_dmac;
  reg [15:0] h_b12;
  reg [15:0] h_b14;
  reg [15:0] h_b16;
  reg [15:0] h_b18;
  reg [15:0] h_b20;
  reg [15:0] h_b22;
  reg [7:0] h_b24;
  reg [7:0] h_b25;
  reg [31:0] h_tc_hi;
  reg [31:0] h_tc_lo;
  reg [31:0] tc_diff_hi;
  reg [31:0] tc_diff_hi_borrow;
  reg tc_fix;
  reg tc_lo_borrow;

  // Word assembly and the word waiting for its write grant
  reg [BUF_WORD_W-1:0] asm_data;
  reg [1:0] asm_cnt;
  reg asm_full;
  reg asm_last;
  reg [ING_WORD_W-1:0] asm_word;
  reg wq_valid;
  reg [BUF_WORD_W-1:0] wq_data;
  reg [CELL_W-1:0] wq_cell;
  reg wq_half;
  reg wq_last;
  reg wq_link_en;
  reg [CELL_W-1:0] wq_link_prev;
  reg wq_hold;

  // Accounting request
  reg op_valid;
  reg [ING_OWN_W-1:0] op_owner;
  reg [ACC_OP_W-1:0] op_code;
  reg [ACLASS_W-1:0] op_aclass;
  reg [FRAME_CELLS_W-1:0] op_n;
  reg [CELL_W-1:0] op_head;
  reg [CELL_W-1:0] op_tail;

  // Commit side state
  reg [ING_B_W-1:0] b_state;
  reg [LKR_W-1:0] b_lkr;
  reg [CELL_W-1:0] b_head;
  reg [CELL_W-1:0] b_tail;
  reg [FRAME_CELLS_W-1:0] b_ncells;
  reg [LEN_W-1:0] b_len;
  reg [ACLASS_W-1:0] b_aclass;
  reg b_bad;
  reg b_trunc;
  reg [CLASS_W-1:0] b_trunc_class;
  reg b_ev_valid;
  reg [CEV_CODE_W-1:0] b_ev_code;
  reg [CEV_INDEX_W-1:0] b_ev_index;
  reg [CMQ_W-1:CMQ_VLAN_BIT] b_cmq;

  // Front counter event, waiting for a free cycle
  reg fev_valid;

  // Header fields
  wire h_vlan = h_b12 == ETYPE_VLAN;
  wire [VID_W-1:0] h_vid = h_vlan ? h_b14[VID_W-1:0] : {VID_W{1'b0}};
  wire [15:0] h_tpid = h_vlan ? h_b16 : h_b12;
  wire h_rtag = h_tpid == cfg_rtag_etype;
  wire [15:0] h_ctrl = h_vlan ? h_b18 : h_b14;
  wire [SEQ_W-1:0] h_seq = h_vlan ? h_b20 : h_b16;
  wire [ETYPE_W-1:0] h_etype = h_rtag ? (h_vlan ? h_b22 : h_b18) : h_tpid;
  wire h_kind = h_rtag && h_ctrl[RTAG_CTRL_KIND_BIT];
  wire [TAG_PERIOD_W-1:0] h_period = h_rtag ? h_ctrl[RTAG_CTRL_PERIOD_LSB+:TAG_PERIOD_W] :
      {TAG_PERIOD_W{1'b0}};
  wire h_pcf = h_b12 == cfg_pcf_etype;
  wire [PCF_TYPE_W-1:0] h_pcf_type = (h_b24[7:PCF_TYPE_W] == 0) ? h_b24[PCF_TYPE_W-1:0] :
      {PCF_TYPE_W{1'b0}};

  // Lookup result fields
  wire lkr_mine = lkr_valid && (lkr_data[LKR_PORT_LSB+:PORT_W] == PORT);
  wire lkr_to_back = lkr_mine && (b_state == ING_B_WAIT);
  wire lkr_to_front = lkr_mine && !lkr_to_back && (f_lk == ING_LK_WAIT);
  wire f_is_dir = IS_HOST && f_dir;
  wire f_active = (f_state == ING_F_DATA) || (f_state == ING_F_END);
  wire local_now = f_is_dir && f_active && (f_lk == ING_LK_IDLE) &&
      ((f_len >= OFS_ETYPE + 2) || f_ended);

  reg [LKR_W-1:0] local_lkr;
  always @(*) begin
    local_lkr = {LKR_W{1'b0}};
    local_lkr[LKR_PORT_LSB+:PORT_W] = PORT;
    local_lkr[LKR_CLASS_LSB+:CLASS_W] = h_pcf ? CLASS_PCF : CLASS_BE;
    local_lkr[LKR_MASK_LSB+:PORT_MASK_W] = f_mask & cfg_port_en;
  end

  wire front_result = lkr_to_front || local_now;
  wire [LKR_W-1:0] front_lkr = lkr_to_front ? lkr_data : local_lkr;
  wire [CLASS_W-1:0] f_class = f_lkr[LKR_CLASS_LSB+:CLASS_W];
  wire f_urgent = (f_lk == ING_LK_DONE) && !f_lkr[LKR_DROP_BIT] &&
      ((f_class == CLASS_TT) || (f_class == CLASS_PCF));
  wire f_nostore = f_giant || f_trunc || f_dropped || f_ended;

  // Lookup request
  wire eof_bad = (f_err != RXERR_NONE) || f_giant || (f_len < MIN_FRAME_STORED);
  wire lk_raise = (f_lk == ING_LK_IDLE) && f_active && !f_is_dir && (f_len >= KEY_BYTES) &&
      !(f_ended && eof_bad) && (b_state != ING_B_WAIT);

  assign lkq_valid = f_lk == ING_LK_REQ;
  assign lkq_data[LKQ_PORT_LSB+:PORT_W] = PORT;
  assign lkq_data[LKQ_DMAC_LSB+:MAC_W] = h_dmac;
  assign lkq_data[LKQ_VID_LSB+:VID_W] = h_vid;
  assign lkq_data[LKQ_VLAN_BIT] = h_vlan;
  assign lkq_data[LKQ_ETYPE_LSB+:ETYPE_W] = h_etype;
  assign lkq_data[LKQ_RTAG_BIT] = h_rtag;
  assign lkq_data[LKQ_KIND_BIT] = h_kind;
  assign lkq_data[LKQ_TS_LSB+:TIME_W] = f_ts;
  assign lkq_data[LKQ_ENDED_BIT] = f_lkq_ended;

  // Accounting request
  assign acc_req = op_valid;
  assign acc_op = op_code;
  assign acc_aclass = op_aclass;
  assign acc_n = op_n;
  assign acc_head = op_head;
  assign acc_tail = op_tail;

  wire op_done = op_valid && acc_done;
  wire op_ok = op_done && (acc_result == ACC_OK);
  wire op_deny = op_done && (acc_result == ACC_DENY);
  wire step_busy = op_valid && (op_owner == ING_OWN_STEP);
  wire step_ok = op_ok && (op_owner == ING_OWN_STEP);
  wire step_deny = op_deny && (op_owner == ING_OWN_STEP);
  wire fcharge_ok = op_ok && (op_owner == ING_OWN_FCHARGE);
  wire fcharge_deny = op_deny && (op_owner == ING_OWN_FCHARGE);
  wire bcharge_ok = op_ok && (op_owner == ING_OWN_BCHARGE);
  wire bcharge_deny = op_deny && (op_owner == ING_OWN_BCHARGE);
  wire bfree_ok = op_ok && (op_owner == ING_OWN_BFREE);

  // Write request
  assign wr_req = wq_valid && !(wq_hold && !f_nostore);
  assign wr_addr = {wq_cell, wq_half};
  assign wr_data = wq_data;
  assign wr_tier = !wq_last ? WR_TIER_NONE : f_urgent ? WR_TIER_URGENT : WR_TIER_LAST;
  assign wr_link_en = wq_link_en;
  assign wr_link_prev = wq_link_prev;
  wire wq_done = wq_valid && wr_gnt;

  // Beat acceptance
  wire move_now = asm_full && !wq_valid && !f_step_need;
  wire start_ok = spare_valid || !sys_ready || !cfg_port_en[PORT];

  always @(*) begin
    case (f_state)
      ING_F_IDLE: rxq_ready = rxq_flush || !beat_hdr || (!fev_valid && start_ok);
      ING_F_DATA: rxq_ready = rxq_flush || (!beat_hdr && (f_nostore || !asm_full || move_now));
      ING_F_DISCARD: rxq_ready = rxq_flush || !beat_hdr;
      default: rxq_ready = 1'b0;
    endcase
  end

  wire take = rxq_valid && rxq_ready;
  wire take_start = take && (f_state == ING_F_IDLE) && beat_hdr && !rxq_flush;
  wire take_data = take && (f_state == ING_F_DATA) && !rxq_flush;
  wire abort_now = (f_state == ING_F_DATA) && (rxq_flush || (rxq_valid && beat_hdr));

  wire [ING_LEN_W-1:0] len_next = f_len + {{(ING_LEN_W - 4) {1'b0}}, beat_bytes};
  wire over_len = len_next > MAX_FRAME_STORED;
  wire store_beat = take_data && !f_nostore && !over_len;
  wire [1:0] slot = move_now ? 2'd0 : asm_cnt;
  wire [ING_WORD_W-1:0] slot_word = move_now ? asm_word + 1'b1 : asm_word;
  wire new_cell_beat = store_beat && (slot == 0) && !slot_word[0] && (slot_word != 0);

  // Transparent clock: subtract the receive time from the field in bytes
  // 28 to 35, split at the word boundary. The upper half waits in the
  // held first word and is patched one cycle after the lower half, from
  // the registered borrow, to keep the 32-bit subtract and the borrow
  // select out of one cycle.
  wire [32:0] tc_lo_diff = {1'b0, beat_data[7:0], beat_data[15:8], beat_data[23:16],
      beat_data[31:24]} - {1'b0, f_ts[31:0]};
  wire [31:0] tc_hi_new = tc_lo_borrow ? tc_diff_hi_borrow : tc_diff_hi;
  wire tc_patch = take_data && (f_beat == 4) && h_pcf && !f_nostore;
  wire [RXB_DATA_W-1:0] beat_stored = tc_patch ? {
    beat_data[63:32],
    tc_lo_diff[7:0],
    tc_lo_diff[15:8],
    tc_lo_diff[23:16],
    tc_lo_diff[31:24]
  } : beat_data;
  wire [31:0] beat_tc_hi = {beat_data[39:32], beat_data[47:40], beat_data[55:48], beat_data[63:56]};

  // Events that stop storing the frame
  wire stop_now = !f_nostore && (abort_now || (take_data && over_len) ||
      (take_data && beat_eof && (beat_err != RXERR_NONE)) ||
      (front_result && front_lkr[LKR_DROP_BIT]) || fcharge_deny || step_deny);
  wire f_halt = f_giant || f_trunc || f_dropped || (f_err != RXERR_NONE);
  wire halt_now = f_halt || stop_now;
  wire step_retry = op_done && (acc_result == ACC_RETRY) && (op_owner == ING_OWN_STEP);
  wire keep_word = f_link_pend && !move_now && ((asm_cnt != 0) || store_beat);

  // Commit side handoff
  wire lk_handoff_ok = (f_lk == ING_LK_WAIT) || (f_lk == ING_LK_DONE) ||
      ((f_lk == ING_LK_IDLE) && eof_bad);
  wire handoff = (f_state == ING_F_END) && (b_state == ING_B_IDLE) && !asm_full &&
      (asm_cnt == 0) && !wq_valid && !f_step_need && !local_now && lk_handoff_ok &&
      !(op_valid && ((op_owner == ING_OWN_STEP) || (op_owner == ING_OWN_FCHARGE)));

  // Receive side
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_state <= ING_F_IDLE;
      f_head <= {CELL_W{1'b0}};
      f_tail <= {CELL_W{1'b0}};
      f_ncells <= {FRAME_CELLS_W{1'b0}};
      f_len <= {ING_LEN_W{1'b0}};
      f_beat <= {ING_BEAT_W{1'b0}};
      f_ts <= {TIME_W{1'b0}};
      f_dir <= 1'b0;
      f_mask <= {PORT_MASK_W{1'b0}};
      f_ended <= 1'b0;
      f_err <= RXERR_NONE;
      f_giant <= 1'b0;
      f_trunc <= 1'b0;
      f_trunc_class <= CLASS_BE;
      f_dropped <= 1'b0;
      f_aclass <= ACLASS_PRE;
      f_charge_pend <= 1'b0;
      f_lk <= ING_LK_IDLE;
      f_lkr <= {LKR_W{1'b0}};
      f_lkq_ended <= 1'b0;
      f_step_need <= 1'b0;
      f_link_pend <= 1'b0;
      f_link_prev <= {CELL_W{1'b0}};
      spare <= {CELL_W{1'b0}};
      spare_valid <= 1'b0;
      asm_cnt <= 2'd0;
      asm_full <= 1'b0;
      asm_last <= 1'b0;
      asm_word <= {ING_WORD_W{1'b0}};
      wq_valid <= 1'b0;
      wq_cell <= {CELL_W{1'b0}};
      wq_half <= 1'b0;
      wq_last <= 1'b0;
      wq_link_en <= 1'b0;
      wq_link_prev <= {CELL_W{1'b0}};
      wq_hold <= 1'b0;
      tc_fix <= 1'b0;
      fev_valid <= 1'b0;
      op_valid <= 1'b0;
      op_owner <= ING_OWN_REFILL;
      op_code <= ACC_STEP;
      op_aclass <= ACLASS_PRE;
      op_n <= {FRAME_CELLS_W{1'b0}};
      op_head <= {CELL_W{1'b0}};
      op_tail <= {CELL_W{1'b0}};
      h_dmac <= {MAC_W{1'b0}};
      h_b12 <= 16'd0;
      h_b14 <= 16'd0;
      h_b16 <= 16'd0;
      h_b18 <= 16'd0;
      h_b20 <= 16'd0;
      h_b22 <= 16'd0;
      h_b24 <= 8'd0;
      h_b25 <= 8'd0;
      h_tc_hi <= 32'd0;
      h_tc_lo <= 32'd0;
    end else begin
      // frame start
      if (take_start) begin
        if (!sys_ready) begin
          f_state <= ING_F_DISCARD;
        end else if (!cfg_port_en[PORT]) begin
          f_state   <= ING_F_DISCARD;
          fev_valid <= 1'b1;
        end else begin
          f_state <= ING_F_DATA;
          f_head <= spare;
          f_tail <= spare;
          spare_valid <= 1'b0;
          f_ncells <= 1;
          f_len <= {ING_LEN_W{1'b0}};
          f_beat <= {ING_BEAT_W{1'b0}};
          f_ts <= IS_HOST ? tb_local : beat_data;
          f_dir <= IS_HOST && beat_data[HRX_DIRECTED_BIT];
          f_mask <= beat_data[HRX_MASK_LSB+:PORT_MASK_W];
          f_ended <= 1'b0;
          f_err <= RXERR_NONE;
          f_giant <= 1'b0;
          f_trunc <= 1'b0;
          f_dropped <= 1'b0;
          f_aclass <= ACLASS_PRE;
          f_charge_pend <= 1'b0;
          f_lk <= ING_LK_IDLE;
          f_step_need <= 1'b0;
          f_link_pend <= 1'b0;
          asm_cnt <= 2'd0;
          asm_full <= 1'b0;
          asm_last <= 1'b0;
          asm_word <= {ING_WORD_W{1'b0}};
        end
      end
      if (fev_valid && !(bfree_ok && b_ev_valid) && !(cmq_valid && cmq_ready)) begin
        fev_valid <= 1'b0;
      end

      // discarded frame
      if ((f_state == ING_F_DISCARD) && ((take && beat_eof) || rxq_flush ||
          (rxq_valid && beat_hdr))) begin
        f_state <= ING_F_IDLE;
      end

      // data beats and header parsing
      if (take_data) begin
        f_len <= over_len ? f_len : len_next;
        if (f_beat != {ING_BEAT_W{1'b1}}) begin
          f_beat <= f_beat + 1'b1;
        end
        case (f_beat)
          3'd0:
          h_dmac <= {
            beat_data[7:0],
            beat_data[15:8],
            beat_data[23:16],
            beat_data[31:24],
            beat_data[39:32],
            beat_data[47:40]
          };
          3'd1: begin
            h_b12 <= {beat_data[39:32], beat_data[47:40]};
            h_b14 <= {beat_data[55:48], beat_data[63:56]};
          end
          3'd2: begin
            h_b16 <= {beat_data[7:0], beat_data[15:8]};
            h_b18 <= {beat_data[23:16], beat_data[31:24]};
            h_b20 <= {beat_data[39:32], beat_data[47:40]};
            h_b22 <= {beat_data[55:48], beat_data[63:56]};
          end
          3'd3: begin
            h_b24   <= beat_data[7:0];
            h_b25   <= beat_data[15:8];
            h_tc_hi <= beat_tc_hi;
          end
          3'd4: h_tc_lo <= {beat_data[7:0], beat_data[15:8], beat_data[23:16], beat_data[31:24]};
          default: ;
        endcase
        if (over_len) begin
          f_giant <= 1'b1;
        end
        if (beat_eof) begin
          f_ended <= 1'b1;
          f_err   <= beat_err;
          f_state <= ING_F_END;
        end
      end
      if (abort_now) begin
        f_ended <= 1'b1;
        f_err   <= RXERR_ABORT;
        f_state <= ING_F_END;
      end

      // lookup request and result
      if (lk_raise) begin
        f_lk <= ING_LK_REQ;
        f_lkq_ended <= f_ended;
      end
      if (lkq_valid && lkq_ready) begin
        f_lk <= ING_LK_WAIT;
      end
      if (front_result) begin
        f_lk  <= ING_LK_DONE;
        f_lkr <= front_lkr;
        if (front_lkr[LKR_DROP_BIT]) begin
          f_dropped <= 1'b1;
        end else begin
          f_charge_pend <= 1'b1;
        end
      end

      // word assembly
      if (move_now) begin
        asm_full <= 1'b0;
        asm_cnt  <= 2'd0;
        asm_word <= asm_word + 1'b1;
      end
      if (store_beat) begin
        asm_cnt  <= slot + 1'b1;
        asm_full <= (slot == 2'd3) || beat_eof;
        asm_last <= beat_eof;
        asm_word <= slot_word;
      end
      if (new_cell_beat) begin
        f_step_need <= 1'b1;
      end

      // A stop keeps a started first word of a cell, whose write carries
      // the cell's link, and drops anything else not yet in the queue.
      if (stop_now && !step_busy) begin
        if (keep_word) begin
          asm_full <= 1'b1;
          asm_last <= 1'b1;
        end else begin
          asm_full <= 1'b0;
          asm_cnt <= 2'd0;
          f_step_need <= 1'b0;
        end
      end
      if (step_retry && halt_now) begin
        asm_full <= 1'b0;
        asm_cnt <= 2'd0;
        f_step_need <= 1'b0;
      end

      // write queue
      if (wq_done) begin
        wq_valid <= 1'b0;
      end
      if (move_now) begin
        wq_valid <= 1'b1;
        wq_cell <= f_tail;
        wq_half <= asm_word[0];
        wq_last <= asm_last;
        wq_link_en <= f_link_pend;
        wq_link_prev <= f_link_prev;
        wq_hold <= (asm_word == 0) && h_pcf && !asm_last;
        f_link_pend <= 1'b0;
      end
      tc_fix <= tc_patch;
      if (tc_fix) begin
        wq_hold <= 1'b0;
      end

      // accounting results
      if (op_done) begin
        op_valid <= 1'b0;
      end
      if (op_ok && (op_owner == ING_OWN_REFILL)) begin
        spare <= acc_cell;
        spare_valid <= 1'b1;
      end
      if (step_ok) begin
        f_link_prev <= f_tail;
        f_tail <= spare;
        f_ncells <= f_ncells + 1'b1;
        spare <= acc_cell;
        f_link_pend <= 1'b1;
        f_step_need <= 1'b0;
        if (halt_now && !asm_full) begin
          asm_full <= 1'b1;
          asm_last <= 1'b1;
        end
      end
      if (step_deny) begin
        f_trunc <= 1'b1;
        f_trunc_class <= op_aclass[CLASS_W-1:0];
        f_step_need <= 1'b0;
        asm_full <= 1'b0;
        asm_cnt <= 2'd0;
      end
      if (fcharge_ok) begin
        f_aclass <= op_aclass;
        f_charge_pend <= 1'b0;
      end
      if (fcharge_deny) begin
        f_trunc <= 1'b1;
        f_trunc_class <= op_aclass[CLASS_W-1:0];
        f_charge_pend <= 1'b0;
      end

      // next accounting request; the commit side goes first
      if (!op_valid) begin
        if (b_state == ING_B_CHARGE) begin
          op_valid <= 1'b1;
          op_owner <= ING_OWN_BCHARGE;
          op_code <= ACC_CHARGE;
          op_aclass <= {1'b0, b_lkr[LKR_CLASS_LSB+:CLASS_W]};
          op_n <= b_ncells;
        end else if (b_state == ING_B_FREE) begin
          op_valid <= 1'b1;
          op_owner <= ING_OWN_BFREE;
          op_code <= ACC_FREE;
          op_aclass <= b_aclass;
          op_n <= b_ncells;
          op_head <= b_head;
          op_tail <= b_tail;
        end else if (f_charge_pend && f_active && !f_trunc && !f_dropped && !handoff) begin
          // A frame handed off in this cycle is charged by the commit
          // side, so charging it here as well would count its cells twice.
          op_valid <= 1'b1;
          op_owner <= ING_OWN_FCHARGE;
          op_code <= ACC_CHARGE;
          op_aclass <= {1'b0, f_class};
          op_n <= f_ncells;
        end else if (!spare_valid) begin
          op_valid  <= 1'b1;
          op_owner  <= ING_OWN_REFILL;
          op_code   <= ACC_STEP;
          op_aclass <= ACLASS_PRE;
        end else if (f_step_need && !f_halt && !f_charge_pend) begin
          op_valid  <= 1'b1;
          op_owner  <= ING_OWN_STEP;
          op_code   <= ACC_STEP;
          op_aclass <= f_aclass;
        end
      end

      // frame passes to the commit side
      if (handoff) begin
        f_state <= ING_F_IDLE;
        f_lk <= ING_LK_IDLE;
        f_charge_pend <= 1'b0;
      end
    end
  end

  // Word data and the transparent clock sums. Each is written before it
  // is read, so they are not reset.
  always @(posedge clk) begin
    if (take_data && (f_beat == 3'd3)) begin
      tc_diff_hi <= beat_tc_hi - f_ts[63:32];
      tc_diff_hi_borrow <= beat_tc_hi + ~f_ts[63:32];
    end

    if (store_beat) begin
      asm_data[slot*RXB_DATA_W+:RXB_DATA_W] <= beat_stored;
    end
    if (move_now) begin
      wq_data <= asm_data;
    end
    if (tc_patch) begin
      tc_lo_borrow <= tc_lo_diff[32];
    end
    if (tc_fix) begin
      wq_data[255:224] <= {tc_hi_new[7:0], tc_hi_new[15:8], tc_hi_new[23:16], tc_hi_new[31:24]};
    end
  end

  // Verdict known at the end of the frame
  reg pre_bad;
  reg [CEV_CODE_W-1:0] pre_code;
  always @(*) begin
    pre_bad  = 1'b1;
    pre_code = CEV_RX_ABORT;
    case (f_err)
      RXERR_NONE: begin
        if (f_giant) begin
          pre_code = CEV_RX_GIANT;
        end else if (f_len < MIN_FRAME_STORED) begin
          pre_code = CEV_RX_RUNT;
        end else begin
          pre_bad = 1'b0;
        end
      end
      RXERR_FCS: pre_code = CEV_RX_FCS;
      RXERR_SYMBOL: pre_code = CEV_RX_SYMBOL;
      RXERR_RUNT: pre_code = CEV_RX_RUNT;
      RXERR_GIANT: pre_code = CEV_RX_GIANT;
      default: pre_code = CEV_RX_ABORT;
    endcase
  end

  // Lookup verdict on the commit side
  wire b_drop = b_lkr[LKR_DROP_BIT];
  wire [LKR_DROP_WHY_W-1:0] b_why = b_lkr[LKR_DROP_WHY_LSB+:LKR_DROP_WHY_W];
  wire [FLOW_W-1:0] b_flow = b_lkr[LKR_FLOW_LSB+:FLOW_W];
  wire b_too_long = b_lkr[LKR_FLOW_VALID_BIT] && (b_len > b_lkr[LKR_MAX_LEN_LSB+:LEN_W]);

  // Commit side
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_state <= ING_B_IDLE;
      b_lkr <= {LKR_W{1'b0}};
      b_head <= {CELL_W{1'b0}};
      b_tail <= {CELL_W{1'b0}};
      b_ncells <= {FRAME_CELLS_W{1'b0}};
      b_len <= {LEN_W{1'b0}};
      b_aclass <= ACLASS_PRE;
      b_bad <= 1'b0;
      b_trunc <= 1'b0;
      b_trunc_class <= CLASS_BE;
      b_ev_valid <= 1'b0;
      b_ev_code <= CEV_RX_OK;
      b_ev_index <= {CEV_INDEX_W{1'b0}};
      b_cmq <= {(CMQ_W - CMQ_VLAN_BIT) {1'b0}};
    end else begin
      case (b_state)
        ING_B_WAIT: begin
          if (lkr_to_back) begin
            b_lkr   <= lkr_data;
            b_state <= ING_B_EVAL;
          end
        end
        ING_B_EVAL: begin
          b_ev_valid <= 1'b1;
          b_ev_index <= PORT;
          b_state <= ING_B_FREE;
          if (b_bad) begin
            b_ev_valid <= 1'b1;
          end else if (b_drop) begin
            // Window and policer drops are counted by the lookup engine
            case (b_why)
              LKR_DROP_DISABLED: b_ev_code <= CEV_RX_DISABLED;
              default: b_ev_valid <= 1'b0;
            endcase
          end else if (b_too_long) begin
            b_ev_code  <= CEV_FLOW_MAXLEN;
            b_ev_index <= b_flow;
          end else if (b_trunc) begin
            b_ev_code  <= CEV_RX_NOCELL;
            b_ev_index <= {{(CEV_INDEX_W - CLASS_W) {1'b0}}, b_trunc_class};
          end else if (b_aclass == ACLASS_PRE) begin
            b_state <= ING_B_CHARGE;
          end else begin
            b_state <= ING_B_COMMIT;
          end
        end
        ING_B_CHARGE: begin
          if (bcharge_ok) begin
            b_aclass <= {1'b0, b_lkr[LKR_CLASS_LSB+:CLASS_W]};
            b_state  <= ING_B_COMMIT;
          end
          if (bcharge_deny) begin
            b_ev_valid <= 1'b1;
            b_ev_code <= CEV_RX_NOCELL;
            b_ev_index <= {{(CEV_INDEX_W - CLASS_W) {1'b0}}, b_lkr[LKR_CLASS_LSB+:CLASS_W]};
            b_state <= ING_B_FREE;
          end
        end
        ING_B_FREE: begin
          if (bfree_ok) begin
            b_state <= ING_B_IDLE;
          end
        end
        ING_B_COMMIT: begin
          if (cmq_ready) begin
            b_state <= ING_B_IDLE;
          end
        end
        default: ;
      endcase

      if (handoff) begin
        b_state <= (f_lk == ING_LK_WAIT && !lkr_to_front) ? ING_B_WAIT : ING_B_EVAL;
        b_lkr <= lkr_to_front ? lkr_data : f_lkr;
        b_head <= f_head;
        b_tail <= f_tail;
        b_ncells <= f_ncells;
        b_len <= f_len[LEN_W-1:0];
        b_aclass <= f_aclass;
        b_bad <= pre_bad;
        b_ev_code <= pre_code;
        b_trunc <= f_trunc;
        b_trunc_class <= f_trunc_class;
        b_cmq[CMQ_VLAN_BIT] <= h_vlan;
        b_cmq[CMQ_RTAG_BIT] <= h_rtag;
        b_cmq[CMQ_KIND_BIT] <= h_kind;
        b_cmq[CMQ_SEQ_LSB+:SEQ_W] <= h_rtag ? h_seq : {SEQ_W{1'b0}};
        b_cmq[CMQ_TAG_PERIOD_LSB+:TAG_PERIOD_W] <= h_period;
        b_cmq[CMQ_TS_LSB+:TIME_W] <= f_ts;
        b_cmq[CMQ_PCF_TYPE_LSB+:PCF_TYPE_W] <= h_pcf_type;
        b_cmq[CMQ_PCF_SENDER_LSB+:PCF_SENDER_W] <= h_b25;
        b_cmq[CMQ_PCF_ICYCLE_LSB+:ICYCLE_W] <= {h_b14, h_b16};
        b_cmq[CMQ_PCF_MEMBERSHIP_LSB+:PCF_MEMBERSHIP_W] <= {h_b18, h_b20};
        b_cmq[CMQ_PCF_PRIORITY_LSB+:PCF_PRIORITY_W] <= h_b22[15:8];
        b_cmq[CMQ_PCF_DOMAIN_LSB+:PCF_DOMAIN_W] <= h_b22[7:0];
        b_cmq[CMQ_PCF_TC_LSB+:TIME_W] <= {h_tc_hi, h_tc_lo};
      end
    end
  end

  assign cmq_valid = b_state == ING_B_COMMIT;
  assign cmq_data[CMQ_LKR_LSB+:LKR_W] = b_lkr;
  assign cmq_data[CMQ_HEAD_LSB+:CELL_W] = b_head;
  assign cmq_data[CMQ_TAIL_LSB+:CELL_W] = b_tail;
  assign cmq_data[CMQ_NCELLS_LSB+:FRAME_CELLS_W] = b_ncells;
  assign cmq_data[CMQ_LEN_LSB+:LEN_W] = b_len;
  assign cmq_data[CMQ_W-1:CMQ_VLAN_BIT] = b_cmq[CMQ_W-1:CMQ_VLAN_BIT];

  // Counter events: the commit side first, a start-of-frame event waits
  always @(*) begin
    cev_valid = 1'b0;
    cev_data  = {CEV_W{1'b0}};
    if (cmq_valid && cmq_ready) begin
      cev_valid = 1'b1;
      cev_data[CEV_CODE_LSB+:CEV_CODE_W] = CEV_RX_OK;
      cev_data[CEV_INDEX_LSB+:CEV_INDEX_W] = PORT;
      cev_data[CEV_VALUE_LSB+:CEV_VALUE_W] = {{(CEV_VALUE_W - LEN_W) {1'b0}}, b_len};
    end else if (bfree_ok && b_ev_valid) begin
      cev_valid = 1'b1;
      cev_data[CEV_CODE_LSB+:CEV_CODE_W] = b_ev_code;
      cev_data[CEV_INDEX_LSB+:CEV_INDEX_W] = b_ev_index;
      cev_data[CEV_VALUE_LSB+:CEV_VALUE_W] = 1;
    end else if (fev_valid) begin
      cev_valid = 1'b1;
      cev_data[CEV_CODE_LSB+:CEV_CODE_W] = CEV_RX_DISABLED;
      cev_data[CEV_INDEX_LSB+:CEV_INDEX_W] = PORT;
      cev_data[CEV_VALUE_LSB+:CEV_VALUE_W] = 1;
    end
  end

endmodule
