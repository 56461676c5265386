// Stage 1 of the commit stage: the verdict on a commit (length, sequence
// window, due period, slot choice and copies), the slot matching an event,
// and the sweep's changes to a flow state word.
module als_rfilt_judge (
    op,
    word,
    cmq,
    sev,
    port,
    tbl_write,
    tbl_wdata,
    cycle,
    pre_due_passed,
    pre_due,
    pre_hold,
    pre_race_trim,
    pre_race_all,
    pre_too_long,
    cfg_seq_window,
    cfg_seq_resync,
    n_word,
    n_zero,
    n_accept_tt,
    n_alloc_en,
    n_alloc_idx,
    n_evict_en,
    n_evict_idx,
    n_evict_head,
    n_want_base,
    n_want_full,
    n_qtype,
    n_entry,
    n_cev0_valid,
    n_cev0_code,
    n_late,
    c_ref,
    match_en,
    match_idx
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_events.vh"
  `include "als_fwd_tables.vh"

  input wire [RF_OP_W-1:0] op;
  input wire [FS_W-1:0] word;
  input wire [CMQ_W-1:0] cmq;
  input wire [SEV_W-1:0] sev;
  input wire [PORT_W-1:0] port;
  input wire tbl_write;
  input wire [FS_SEQ_PART_W-1:0] tbl_wdata;
  input wire [PERIOD_W-1:0] cycle;
  input wire pre_due_passed;
  input wire [PERIOD_W-1:0] pre_due;
  input wire [PORT_MASK_W-1:0] pre_hold;
  input wire [PORT_MASK_W-1:0] pre_race_trim;
  input wire [PORT_MASK_W-1:0] pre_race_all;
  input wire pre_too_long;
  input wire [15:0] cfg_seq_window;
  input wire [7:0] cfg_seq_resync;
  output reg [FS_W-1:0] n_word;
  output reg n_zero;
  output reg n_accept_tt;
  output reg n_alloc_en;
  output reg n_alloc_idx;
  output reg n_evict_en;
  output reg n_evict_idx;
  output reg [CELL_W-1:0] n_evict_head;
  output reg [PORT_MASK_W-1:0] n_want_base;
  output reg [PORT_MASK_W-1:0] n_want_full;
  output reg [QTYPE_W-1:0] n_qtype;
  output reg [QE_W-1:0] n_entry;
  output reg n_cev0_valid;
  output reg [CEV_CODE_W-1:0] n_cev0_code;
  output reg n_late;
  output wire [REF_COUNT_LSB-1:0] c_ref;
  output wire match_en;
  output wire match_idx;
  wire w_sync;
  wire c_rtag;
  wire [SEQ_W-1:0] c_seq;
  wire [CELL_W-1:0] c_head;



  // Period of a 9-bit cycle number has passed the current period
  function period_passed;
    input [PERIOD_W-1:0] period;
    input [PERIOD_W-1:0] current_period;
    reg [PERIOD_W-1:0] diff;
    begin
      diff = current_period - period;
      period_passed = !diff[PERIOD_W-1] && (diff != {PERIOD_W{1'b0}});
    end
  endfunction

  // flow state fields
  wire [SEQ_W-1:0] w_seq = word[FS_SEQ_LSB+:SEQ_W];
  assign w_sync = word[FS_SYNC_BIT];
  wire [FS_IDLE_W-1:0] w_idle = word[FS_IDLE_LSB+:FS_IDLE_W];
  wire [FS_PLOG2_W-1:0] w_plog2 = word[FS_PLOG2_LSB+:FS_PLOG2_W];
  wire w_disp_valid = word[FS_DISP_VALID_BIT];
  wire [PERIOD_W-1:0] w_disp = word[FS_DISP_LSB+:PERIOD_W];
  wire [HS_W-1:0] w_slot0 = word[FS_SLOT0_LSB+:HS_W];
  wire [HS_W-1:0] w_slot1 = word[FS_SLOT1_LSB+:HS_W];
  wire [1:0] w_slot_valid = {w_slot1[HS_VALID_BIT], w_slot0[HS_VALID_BIT]};
  wire [PERIOD_W-1:0] w_due0 = w_slot0[HS_DUE_LSB+:PERIOD_W];
  wire [PERIOD_W-1:0] w_due1 = w_slot1[HS_DUE_LSB+:PERIOD_W];

  // commit fields
  wire [CLASS_W-1:0] c_class = cmq[CMQ_LKR_LSB+LKR_CLASS_LSB+:CLASS_W];
  wire c_drop = cmq[CMQ_LKR_LSB+LKR_DROP_BIT];
  wire [PORT_MASK_W-1:0] c_mask = cmq[CMQ_LKR_LSB+LKR_MASK_LSB+:PORT_MASK_W];
  wire c_flow_valid = cmq[CMQ_LKR_LSB+LKR_FLOW_VALID_BIT];
  wire [FS_PLOG2_W-1:0] c_plog2 = cmq[CMQ_LKR_LSB+LKR_PERIOD_LOG2_LSB+:FS_PLOG2_W];
  wire [1:0] c_reason = cmq[CMQ_LKR_LSB+LKR_HOST_REASON_LSB+:2];
  assign c_head = cmq[CMQ_HEAD_LSB+:CELL_W];
  wire [CELL_W-1:0] c_tail = cmq[CMQ_TAIL_LSB+:CELL_W];
  wire [FRAME_CELLS_W-1:0] c_ncells = cmq[CMQ_NCELLS_LSB+:FRAME_CELLS_W];
  wire [LEN_W-1:0] c_len = cmq[CMQ_LEN_LSB+:LEN_W];
  wire c_vlan = cmq[CMQ_VLAN_BIT];
  assign c_rtag = cmq[CMQ_RTAG_BIT];
  assign c_seq  = cmq[CMQ_SEQ_LSB+:SEQ_W];

  // event fields
  wire e_release = sev[SEV_KIND_BIT];
  wire [PERIOD_W-1:0] e_cycle = sev[SEV_CYCLE_LSB+:PERIOD_W];

  // Periods are kept modulo 2^PERIOD_W, so the high cycle tag bits are not read
  wire unused_ok = &{1'b0, sev[SEV_CYCLE_LSB+PERIOD_W+:CYCLE_TAG_W-PERIOD_W]};

  // current period of the flow
  wire [FS_PLOG2_W-1:0] s1_plog2 = (op == RF_OP_COMMIT) ? c_plog2 : w_plog2;
  wire [PERIOD_W-1:0] s1_kmask = {PERIOD_W{1'b1}} << s1_plog2;
  wire [PERIOD_W-1:0] s1_pnow = cycle & s1_kmask;
  wire [1:0] s1_slot_passed = {
    w_slot_valid[1] & period_passed(w_due1, s1_pnow),
    w_slot_valid[0] & period_passed(w_due0, s1_pnow)
  };

  // due period and copies, judged in stage 0
  wire c_due_passed = pre_due_passed;
  wire [PERIOD_W-1:0] c_due = pre_due;

  wire [PERIOD_W-1:0] c_due_minus_disp = c_due - w_disp;
  wire c_disp_late = w_disp_valid & (c_due_minus_disp[PERIOD_W-1] | (c_due_minus_disp == 0));
  wire [1:0] c_live = w_slot_valid & ~s1_slot_passed;
  wire c_same_due = (c_live[0] & (w_due0 == c_due)) | (c_live[1] & (w_due1 == c_due));
  wire [1:0] c_free = ~c_live;

  // sequence window
  wire [SEQ_W-1:0] c_seq_diff = c_seq - w_seq;
  wire c_seq_dup = w_sync & (c_seq_diff == {SEQ_W{1'b0}});
  wire c_seq_in = !w_sync | ((c_seq_diff != {SEQ_W{1'b0}}) & (c_seq_diff <= cfg_seq_window));

  // queue entry of the frame
  wire [QE_W-1:0] c_entry_plain;
  assign c_entry_plain[QE_HEAD_LSB+:CELL_W] = c_head;
  assign c_entry_plain[QE_LEN_LSB+:LEN_W] = c_len;
  assign c_entry_plain[QE_TAG_SET_BIT] = 1'b0;
  assign c_entry_plain[QE_TAG_KIND_BIT] = KIND_ORIGINAL;
  assign c_entry_plain[QE_TC_ADD_BIT] = (c_class == CLASS_PCF);
  assign c_entry_plain[QE_VLAN_BIT] = c_vlan;
  assign c_entry_plain[QE_SRC_PORT_LSB+:PORT_W] = port;
  assign c_entry_plain[QE_REASON_LSB+:2] = c_reason;

  // event fields against the slots
  wire [1:0] e_match;
  assign e_match = w_slot_valid & {
    w_due1[TAG_PERIOD_W-1:0] == e_cycle[TAG_PERIOD_W-1:0],
    w_due0[TAG_PERIOD_W-1:0] == e_cycle[TAG_PERIOD_W-1:0]
  };

  wire [PERIOD_W-1:0] e_minus_disp = e_cycle[PERIOD_W-1:0] - w_disp;
  wire e_disp_newer = !w_disp_valid | (!e_minus_disp[PERIOD_W-1] & (e_minus_disp != 0));

  // sweep
  wire [FS_IDLE_W-1:0] sw_idle = (w_idle == FS_IDLE_MAX) ? w_idle : w_idle + 1'b1;
  wire sw_disp_passed = w_disp_valid & period_passed(w_disp, s1_pnow);
  wire sw_resync = (cfg_seq_resync != 8'd0) & (sw_idle >= cfg_seq_resync);

  // decision
  reg [HS_W-1:0] n_slot;

  always @(*) begin
    n_word = word;
    n_zero = 1'b1;
    n_accept_tt = 1'b0;
    n_alloc_en = 1'b0;
    n_alloc_idx = 1'b0;
    n_evict_en = 1'b0;
    n_evict_idx = 1'b0;
    n_evict_head = w_slot0[HS_HEAD_LSB+:CELL_W];
    n_want_base = {PORT_MASK_W{1'b0}};
    n_want_full = {PORT_MASK_W{1'b0}};
    n_qtype = QTYPE_BE;
    n_entry = c_entry_plain;
    n_cev0_valid = 1'b0;
    n_cev0_code = CEV_FLOW_ACCEPT;
    n_late = 1'b0;
    n_slot = {HS_W{1'b0}};

    case (op)
      RF_OP_COMMIT: begin
        if (c_drop) begin
          n_zero = 1'b1;
        end else if (pre_too_long) begin
          n_cev0_valid = 1'b1;
          n_cev0_code  = CEV_FLOW_MAXLEN;
        end else if (c_class != CLASS_TT) begin
          n_zero = 1'b0;
          n_want_base = c_mask;
          n_want_full = c_mask;
          case (c_class)
            CLASS_PCF: n_qtype = QTYPE_PCF;
            CLASS_RC:  n_qtype = QTYPE_RC;
            default:   n_qtype = QTYPE_BE;
          endcase
        end else begin
          n_qtype = QTYPE_RACE;
          n_entry[QE_TAG_SET_BIT] = c_rtag;
          n_entry[QE_TAG_KIND_BIT] = KIND_CLONE;
          if (!c_flow_valid) begin
            n_zero = 1'b0;
            n_want_base = pre_race_all;
            n_want_full = pre_race_all;
          end else begin
            n_cev0_valid = 1'b1;
            if (c_rtag & c_seq_dup) begin
              n_cev0_code = CEV_FLOW_DUP;
            end else if (c_rtag & !c_seq_in) begin
              n_cev0_code = CEV_FLOW_STALE;
            end else if ((pre_hold != {PORT_MASK_W{1'b0}}) &
                         (c_due_passed | c_disp_late | c_same_due | (c_free == 2'b00))) begin
              n_cev0_code = CEV_FLOW_LATE;
              n_late = 1'b1;
            end else begin
              n_cev0_code = CEV_FLOW_ACCEPT;
              n_zero = 1'b0;
              n_accept_tt = 1'b1;
              n_want_base = pre_race_trim;
              n_want_full = pre_race_all;
              if (c_rtag) begin
                n_word[FS_SEQ_LSB+:SEQ_W] = c_seq;
                n_word[FS_SYNC_BIT] = 1'b1;
              end
              n_word[FS_IDLE_LSB+:FS_IDLE_W]   = {FS_IDLE_W{1'b0}};
              n_word[FS_PLOG2_LSB+:FS_PLOG2_W] = c_plog2;
              if (pre_hold != {PORT_MASK_W{1'b0}}) begin
                n_alloc_en = 1'b1;
                n_alloc_idx = !c_free[0];
                n_evict_en = w_slot_valid[!c_free[0]];
                n_evict_idx = !c_free[0];
                n_evict_head = c_free[0] ? w_slot0[HS_HEAD_LSB+:CELL_W] :
                    w_slot1[HS_HEAD_LSB+:CELL_W];
                n_slot[HS_VALID_BIT] = 1'b1;
                n_slot[HS_DUE_LSB+:PERIOD_W] = c_due;
                n_slot[HS_HEAD_LSB+:CELL_W] = c_head;
                n_slot[HS_LEN_LSB+:LEN_W] = c_len;
                n_slot[HS_TAG_BIT] = c_rtag;
                n_slot[HS_VLAN_BIT] = c_vlan;
                if (c_free[0]) begin
                  n_word[FS_SLOT0_LSB+:HS_W] = n_slot;
                end else begin
                  n_word[FS_SLOT1_LSB+:HS_W] = n_slot;
                end
              end
            end
          end
        end
      end

      RF_OP_EVENT: begin
        if (!e_release & e_disp_newer) begin
          n_word[FS_DISP_VALID_BIT] = 1'b1;
          n_word[FS_DISP_LSB+:PERIOD_W] = e_cycle[PERIOD_W-1:0];
        end
      end

      RF_OP_TABLE: begin
        if (tbl_write) begin
          n_word[FS_SEQ_PART_W-1:0] = tbl_wdata;
        end
      end

      default: begin
        n_word[FS_IDLE_LSB+:FS_IDLE_W] = sw_idle;
        if (sw_resync) begin
          n_word[FS_SYNC_BIT] = 1'b0;
        end
        if (sw_disp_passed) begin
          n_word[FS_DISP_VALID_BIT] = 1'b0;
        end
        if (s1_slot_passed != 2'b00) begin
          n_evict_en = 1'b1;
          n_evict_idx = !s1_slot_passed[0];
          n_evict_head = s1_slot_passed[0] ? w_slot0[HS_HEAD_LSB+:CELL_W] :
              w_slot1[HS_HEAD_LSB+:CELL_W];
          if (s1_slot_passed[0]) begin
            n_word[FS_SLOT0_LSB+HS_VALID_BIT] = 1'b0;
          end else begin
            n_word[FS_SLOT1_LSB+HS_VALID_BIT] = 1'b0;
          end
        end
      end
    endcase
  end

  assign c_ref[REF_HEAD_LSB+:CELL_W] = c_head;
  assign c_ref[REF_TAIL_LSB+:CELL_W] = c_tail;
  assign c_ref[REF_NCELLS_LSB+:FRAME_CELLS_W] = c_ncells;
  assign c_ref[REF_CLASS_LSB+:CLASS_W] = c_class;

  assign match_en = e_match != 2'b00;
  assign match_idx = !e_match[0];


endmodule
