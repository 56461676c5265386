// Verdict of stage 1: the decision on a commit (length, sequence window,
// due period, slot choice and copies), the slot matching an event, and the
// sweep's changes to a flow state word.
module als_rfilt_verdict (
    op,
    word,
    request,
    event_word,
    port,
    table_write,
    table_data,
    cycle,
    due_passed,
    due,
    hold,
    race,
    too_long,
    window_low,
    cfg_seq_resync,
    word_next,
    no_copies,
    accept,
    alloc_enable,
    alloc_slot,
    evict_enable,
    evict_slot,
    evict_head,
    want,
    queue_type,
    entry,
    verdict_valid,
    verdict_code,
    late,
    ref_fields,
    match_enable,
    match_slot
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_events.vh"
  `include "als_fwd_tables.vh"

  input wire [RF_OP_W-1:0] op;
  input wire [FS_W-1:0] word;
  input wire [CMQ_W-1:0] request;
  input wire [SEV_W-1:0] event_word;
  input wire [PORT_W-1:0] port;
  input wire table_write;
  input wire [FS_SEQ_PART_W-1:0] table_data;
  input wire [PERIOD_W-1:0] cycle;
  input wire due_passed;
  input wire [PERIOD_W-1:0] due;
  input wire [PORT_MASK_W-1:0] hold;
  input wire [PORT_MASK_W-1:0] race;
  input wire too_long;
  input wire [SEQ_W:0] window_low;
  input wire [7:0] cfg_seq_resync;
  output reg [FS_W-1:0] word_next;
  output reg no_copies;
  output reg accept;
  output reg alloc_enable;
  output reg alloc_slot;
  output reg evict_enable;
  output reg evict_slot;
  output reg [CELL_W-1:0] evict_head;
  output reg [PORT_MASK_W-1:0] want;
  output reg [QTYPE_W-1:0] queue_type;
  output reg [QE_W-1:0] entry;
  output reg verdict_valid;
  output reg [CEV_CODE_W-1:0] verdict_code;
  output reg late;
  output wire [REF_COUNT_LSB-1:0] ref_fields;
  output wire match_enable;
  output wire match_slot;
  wire stored_sync;
  wire request_tag;
  wire [SEQ_W-1:0] request_seq;
  wire [CELL_W-1:0] request_head;



  // Period of a 9-bit cycle number has passed the current period
  function period_passed;
    input [PERIOD_W-1:0] period;
    input [PERIOD_W-1:0] current_period;
    reg [PERIOD_W-1:0] difference;
    begin
      difference = current_period - period;
      period_passed = !difference[PERIOD_W-1] && (difference != {PERIOD_W{1'b0}});
    end
  endfunction

  // flow state fields
  wire [SEQ_W-1:0] stored_seq = word[FS_SEQ_LSB+:SEQ_W];
  assign stored_sync = word[FS_SYNC_BIT];
  wire [FS_IDLE_W-1:0] stored_idle = word[FS_IDLE_LSB+:FS_IDLE_W];
  wire [FS_PLOG2_W-1:0] stored_period_log2 = word[FS_PLOG2_LSB+:FS_PLOG2_W];
  wire stored_dispatch_valid = word[FS_DISP_VALID_BIT];
  wire [PERIOD_W-1:0] stored_dispatch = word[FS_DISP_LSB+:PERIOD_W];
  wire [HS_W-1:0] stored_slot0 = word[FS_SLOT0_LSB+:HS_W];
  wire [HS_W-1:0] stored_slot1 = word[FS_SLOT1_LSB+:HS_W];
  wire [1:0] stored_slot_valid = {stored_slot1[HS_VALID_BIT], stored_slot0[HS_VALID_BIT]};
  wire [PERIOD_W-1:0] stored_due0 = stored_slot0[HS_DUE_LSB+:PERIOD_W];
  wire [PERIOD_W-1:0] stored_due1 = stored_slot1[HS_DUE_LSB+:PERIOD_W];

  // commit fields
  wire [CLASS_W-1:0] request_class = request[CMQ_LKR_LSB+LKR_CLASS_LSB+:CLASS_W];
  wire request_drop = request[CMQ_LKR_LSB+LKR_DROP_BIT];
  wire [PORT_MASK_W-1:0] request_mask = request[CMQ_LKR_LSB+LKR_MASK_LSB+:PORT_MASK_W];
  wire request_flow_valid = request[CMQ_LKR_LSB+LKR_FLOW_VALID_BIT];
  wire [FS_PLOG2_W-1:0] request_period_log2 = request[CMQ_LKR_LSB+LKR_PERIOD_LOG2_LSB+:FS_PLOG2_W];
  wire [1:0] request_reason = request[CMQ_LKR_LSB+LKR_HOST_REASON_LSB+:2];
  assign request_head = request[CMQ_HEAD_LSB+:CELL_W];
  wire [CELL_W-1:0] request_tail = request[CMQ_TAIL_LSB+:CELL_W];
  wire [FRAME_CELLS_W-1:0] request_ncells = request[CMQ_NCELLS_LSB+:FRAME_CELLS_W];
  wire [LEN_W-1:0] request_len = request[CMQ_LEN_LSB+:LEN_W];
  wire request_vlan = request[CMQ_VLAN_BIT];
  assign request_tag = request[CMQ_RTAG_BIT];
  assign request_seq = request[CMQ_SEQ_LSB+:SEQ_W];

  // event fields
  wire event_release = event_word[SEV_KIND_BIT];
  wire [PERIOD_W-1:0] event_cycle = event_word[SEV_CYCLE_LSB+:PERIOD_W];

  // Periods are kept modulo 2^PERIOD_W, so the high cycle tag bits are not read
  wire unused_ok = &{1'b0, event_word[SEV_CYCLE_LSB+PERIOD_W+:CYCLE_TAG_W-PERIOD_W]};

  // current period of the flow
  wire [FS_PLOG2_W-1:0] period_log2 = (op == RF_OP_COMMIT) ? request_period_log2 : stored_period_log2;
  wire [PERIOD_W-1:0] period_mask = {PERIOD_W{1'b1}} << period_log2;
  wire [PERIOD_W-1:0] period_now = cycle & period_mask;
  wire [1:0] slot_passed = {
    stored_slot_valid[1] & period_passed(stored_due1, period_now),
    stored_slot_valid[0] & period_passed(stored_due0, period_now)
  };

  // due period and copies, judged in stage 0
  wire request_due_passed = due_passed;
  wire [PERIOD_W-1:0] request_due = due;

  wire [PERIOD_W-1:0] request_due_minus_dispatch = request_due - stored_dispatch;
  wire request_dispatch_late = stored_dispatch_valid & (request_due_minus_dispatch[PERIOD_W-1] | (request_due_minus_dispatch == 0));
  wire [1:0] request_live = stored_slot_valid & ~slot_passed;
  wire request_same_due = (request_live[0] & (stored_due0 == request_due)) | (request_live[1] & (stored_due1 == request_due));
  wire [1:0] request_free = ~request_live;

  // sequence window
  // The window holds stored numbers L with 1 <= (S - L) mod 2^16 <= W. With
  // A = S - W, found in stage 0 as a signed number, that is A <= L < S,
  // or L > S with L >= A + 2^16 when A is negative. The three compares of
  // L run side by side instead of after a subtraction.
  wire window_low_negative = window_low[SEQ_W];
  wire stored_below = stored_seq < request_seq;
  wire stored_above = stored_seq > request_seq;
  wire stored_from_low = stored_seq >= window_low[SEQ_W-1:0];
  wire request_seq_dup = stored_sync & !stored_below & !stored_above;
  wire request_seq_in = !stored_sync | (stored_below & (window_low_negative | stored_from_low)) |
      (stored_above & window_low_negative & stored_from_low);

  // queue entry of the frame
  wire [QE_W-1:0] entry_plain;
  assign entry_plain[QE_HEAD_LSB+:CELL_W] = request_head;
  assign entry_plain[QE_LEN_LSB+:LEN_W] = request_len;
  assign entry_plain[QE_TAG_SET_BIT] = 1'b0;
  assign entry_plain[QE_TAG_KIND_BIT] = KIND_ORIGINAL;
  assign entry_plain[QE_TC_ADD_BIT] = (request_class == CLASS_PCF);
  assign entry_plain[QE_VLAN_BIT] = request_vlan;
  assign entry_plain[QE_SRC_PORT_LSB+:PORT_W] = port;
  assign entry_plain[QE_REASON_LSB+:2] = request_reason;

  // event fields against the slots
  wire [1:0] event_match;
  assign event_match = stored_slot_valid & {
    stored_due1[TAG_PERIOD_W-1:0] == event_cycle[TAG_PERIOD_W-1:0],
    stored_due0[TAG_PERIOD_W-1:0] == event_cycle[TAG_PERIOD_W-1:0]
  };

  wire [PERIOD_W-1:0] event_minus_dispatch = event_cycle[PERIOD_W-1:0] - stored_dispatch;
  wire event_dispatch_newer = !stored_dispatch_valid | (!event_minus_dispatch[PERIOD_W-1] & (event_minus_dispatch != 0));

  // sweep
  wire [FS_IDLE_W-1:0] sweep_idle = (stored_idle == FS_IDLE_MAX) ? stored_idle : stored_idle + 1'b1;
  wire sweep_dispatch_passed = stored_dispatch_valid & period_passed(stored_dispatch, period_now);
  wire sweep_resync = (cfg_seq_resync != 8'd0) & (sweep_idle >= cfg_seq_resync);

  // decision
  reg [HS_W-1:0] slot_next;

  always @(*) begin
    word_next = word;
    no_copies = 1'b1;
    accept = 1'b0;
    alloc_enable = 1'b0;
    alloc_slot = 1'b0;
    evict_enable = 1'b0;
    evict_slot = 1'b0;
    evict_head = stored_slot0[HS_HEAD_LSB+:CELL_W];
    want = {PORT_MASK_W{1'b0}};
    queue_type = QTYPE_BE;
    entry = entry_plain;
    verdict_valid = 1'b0;
    verdict_code = CEV_FLOW_ACCEPT;
    late = 1'b0;
    slot_next = {HS_W{1'b0}};

    case (op)
      RF_OP_COMMIT: begin
        if (request_drop) begin
          no_copies = 1'b1;
        end else if (too_long) begin
          verdict_valid = 1'b1;
          verdict_code  = CEV_FLOW_MAXLEN;
        end else if (request_class != CLASS_TT) begin
          no_copies = 1'b0;
          want = request_mask;
          case (request_class)
            CLASS_PCF: queue_type = QTYPE_PCF;
            CLASS_RC:  queue_type = QTYPE_RC;
            default:   queue_type = QTYPE_BE;
          endcase
        end else begin
          queue_type = QTYPE_RACE;
          entry[QE_TAG_SET_BIT] = request_tag;
          entry[QE_TAG_KIND_BIT] = KIND_CLONE;
          if (!request_flow_valid) begin
            no_copies = 1'b0;
            want = race;
          end else begin
            verdict_valid = 1'b1;
            if (request_tag & request_seq_dup) begin
              verdict_code = CEV_FLOW_DUP;
            end else if (request_tag & !request_seq_in) begin
              verdict_code = CEV_FLOW_STALE;
            end else if ((hold != {PORT_MASK_W{1'b0}}) &
                         (request_due_passed | request_dispatch_late | request_same_due | (request_free == 2'b00))) begin
              verdict_code = CEV_FLOW_LATE;
              late = 1'b1;
            end else begin
              verdict_code = CEV_FLOW_ACCEPT;
              no_copies = 1'b0;
              accept = 1'b1;
              want = race;
              if (request_tag) begin
                word_next[FS_SEQ_LSB+:SEQ_W] = request_seq;
                word_next[FS_SYNC_BIT] = 1'b1;
              end
              word_next[FS_IDLE_LSB+:FS_IDLE_W]   = {FS_IDLE_W{1'b0}};
              word_next[FS_PLOG2_LSB+:FS_PLOG2_W] = request_period_log2;
              if (hold != {PORT_MASK_W{1'b0}}) begin
                alloc_enable = 1'b1;
                alloc_slot = !request_free[0];
                evict_enable = stored_slot_valid[!request_free[0]];
                evict_slot = !request_free[0];
                evict_head = request_free[0] ? stored_slot0[HS_HEAD_LSB+:CELL_W] :
                    stored_slot1[HS_HEAD_LSB+:CELL_W];
                slot_next[HS_VALID_BIT] = 1'b1;
                slot_next[HS_DUE_LSB+:PERIOD_W] = request_due;
                slot_next[HS_HEAD_LSB+:CELL_W] = request_head;
                slot_next[HS_LEN_LSB+:LEN_W] = request_len;
                slot_next[HS_TAG_BIT] = request_tag;
                slot_next[HS_VLAN_BIT] = request_vlan;
                if (request_free[0]) begin
                  word_next[FS_SLOT0_LSB+:HS_W]  = slot_next;
                  word_next[FS_SRC0_LSB+:PORT_W] = port;
                end else begin
                  word_next[FS_SLOT1_LSB+:HS_W]  = slot_next;
                  word_next[FS_SRC1_LSB+:PORT_W] = port;
                end
              end
            end
          end
        end
      end

      RF_OP_EVENT: begin
        if (!event_release & event_dispatch_newer) begin
          word_next[FS_DISP_VALID_BIT] = 1'b1;
          word_next[FS_DISP_LSB+:PERIOD_W] = event_cycle[PERIOD_W-1:0];
        end
      end

      RF_OP_TABLE: begin
        if (table_write) begin
          word_next[FS_SEQ_PART_W-1:0] = table_data;
        end
      end

      default: begin
        word_next[FS_IDLE_LSB+:FS_IDLE_W] = sweep_idle;
        if (sweep_resync) begin
          word_next[FS_SYNC_BIT] = 1'b0;
        end
        if (sweep_dispatch_passed) begin
          word_next[FS_DISP_VALID_BIT] = 1'b0;
        end
        if (slot_passed != 2'b00) begin
          evict_enable = 1'b1;
          evict_slot = !slot_passed[0];
          evict_head = slot_passed[0] ? stored_slot0[HS_HEAD_LSB+:CELL_W] :
              stored_slot1[HS_HEAD_LSB+:CELL_W];
          if (slot_passed[0]) begin
            word_next[FS_SLOT0_LSB+HS_VALID_BIT] = 1'b0;
          end else begin
            word_next[FS_SLOT1_LSB+HS_VALID_BIT] = 1'b0;
          end
        end
      end
    endcase
  end

  assign ref_fields[REF_HEAD_LSB+:CELL_W] = request_head;
  assign ref_fields[REF_TAIL_LSB+:CELL_W] = request_tail;
  assign ref_fields[REF_NCELLS_LSB+:FRAME_CELLS_W] = request_ncells;
  assign ref_fields[REF_CLASS_LSB+:CLASS_W] = request_class;

  assign match_enable = event_match != 2'b00;
  assign match_slot = !event_match[0];


endmodule
