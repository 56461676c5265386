// Host register map, counter numbering and counter bank layout
// Byte addresses on the AXI4-Lite port; every register is 32 bits wide.
// sw/include/als_regs.h carries the same names with an ALS_ prefix.

// System
localparam REG_ID = 16'h0000;
localparam REG_SYS_STATUS = 16'h0004;
localparam REG_IRQ_STATUS = 16'h0008;
localparam REG_IRQ_ENABLE = 16'h000C;
localparam REG_CNT_LOST = 16'h0010;

localparam RST_ID = 32'h414C5301;
localparam SYS_STATUS_READY_BIT = 0;
localparam SYS_STATUS_CNT_CLEAR_BIT = 1;
localparam SYS_STATUS_INIT_LSB = 2;
localparam SYS_STATUS_INIT_W = 3;

localparam IRQ_ELOG_BIT = 0;
localparam IRQ_ELOG_OVF_BIT = 1;
localparam IRQ_TBL_DONE_BIT = 2;
localparam IRQ_CNT_LOST_BIT = 3;
localparam IRQ_SYNC_STATE_BIT = 4;
localparam IRQ_CORR_REFUSED_BIT = 5;
localparam IRQ_W = 6;
localparam RST_IRQ_ENABLE = 32'h00000000;

// Ports
localparam REG_PORT_EN = 16'h0100;
localparam REG_PORT_ES = 16'h0104;
localparam REG_PORT_HOLD = 16'h0108;
localparam REG_PORT_SHUFFLE = 16'h010C;
localparam REG_HOST_CTRL = 16'h0110;
localparam REG_FLOOD_MASK_BASE = 16'h0140;
localparam REG_SWITCH_MAC_LO = 16'h0180;
localparam REG_SWITCH_MAC_HI = 16'h0184;
localparam REG_RTAG_ETYPE = 16'h0188;
localparam REG_PCF_ETYPE = 16'h018C;

localparam RST_PORT_EN = 32'h000007FF;
localparam RST_PORT_ES = 32'h00000000;
localparam RST_PORT_HOLD = 32'h00000000;
localparam RST_PORT_SHUFFLE = 32'h00000000;
localparam HOST_CTRL_PCF_TO_HOST_BIT = 0;
localparam RST_HOST_CTRL = 32'h00000000;
// Flood mask of port p: every network port except p
localparam RST_FLOOD_NET = 32'h000003FF;
localparam RST_SWITCH_MAC_LO = 32'h00000000;
localparam RST_SWITCH_MAC_HI = 32'h00000200;
localparam RST_RTAG_ETYPE = 32'h000088B5;
localparam RST_PCF_ETYPE = 32'h000088B6;

// Buffer and queue resources, counted in cells or pool entries
localparam REG_QUOTA_BASE = 16'h0200;
localparam REG_RSV_TT = 16'h0210;
localparam REG_RSV_PCF = 16'h0214;
localparam REG_POOL_RSV_PCF = 16'h0218;
localparam REG_POOL_RSV_RACE = 16'h021C;
localparam REG_QLIM_BASE = 16'h0300;

localparam RST_QUOTA_BE = 32'h00000400;
localparam RST_QUOTA_RC = 32'h00000400;
localparam RST_QUOTA_TT = 32'h00000400;
localparam RST_QUOTA_PCF = 32'h00000100;
localparam RST_RSV_TT = 32'h00000100;
localparam RST_RSV_PCF = 32'h00000040;
localparam RST_POOL_RSV_PCF = 32'h00000100;
localparam RST_POOL_RSV_RACE = 32'h00000200;
// Queue limits by queue type; each is at most an eighth of its class quota
localparam RST_QLIM_PCF = 32'h00000010;
localparam RST_QLIM_RACE = 32'h00000040;
localparam RST_QLIM_RC = 32'h00000080;
localparam RST_QLIM_BE = 32'h00000080;

// Time base, schedule and redundancy filter
localparam REG_TB_RATE_LO = 16'h0400;
localparam REG_TB_RATE_HI = 16'h0404;
localparam REG_ICYCLE_LEN = 16'h0408;
localparam REG_CLUSTER_K = 16'h040C;
localparam REG_TB_CORR_LO = 16'h0410;
localparam REG_TB_CORR_HI = 16'h0414;
localparam REG_TB_CORR_CTRL = 16'h0418;
localparam REG_SC_CTRL = 16'h0420;
localparam REG_SC_STATUS = 16'h0424;
localparam REG_SEQ_WINDOW = 16'h0430;
localparam REG_SEQ_RESYNC = 16'h0434;

// 1e9 / 360e6 ns in 8.32 fixed point
localparam RST_TB_RATE_LO = 32'hC71C71C7;
localparam RST_TB_RATE_HI = 32'h00000002;
localparam RST_ICYCLE_LEN = 32'h000F4240;
localparam RST_CLUSTER_K = 32'h00000000;
localparam TB_CORR_APPLY_BIT = 0;
localparam SC_CTRL_TT_EN_BIT = 0;
localparam SC_CTRL_SWITCH_BIT = 1;
localparam RST_SC_CTRL = 32'h00000000;
localparam SC_STATUS_BANK_BIT = 0;
localparam SC_STATUS_PENDING_BIT = 1;
localparam RST_SEQ_WINDOW = 32'h00000010;
localparam RST_SEQ_RESYNC = 32'h00000008;

// Status
localparam REG_FREE_CELLS = 16'h0500;
localparam REG_POOL_FREE = 16'h0504;
localparam REG_CLASS_CELLS_BASE = 16'h0510;
localparam REG_CLUSTER_NS_LO = 16'h0520;
localparam REG_CLUSTER_NS_HI = 16'h0524;
localparam REG_ICYCLE_NUM = 16'h0528;

// Table command
localparam REG_TBL_DATA_BASE = 16'h0600;
localparam REG_TBL_ADDR = 16'h0610;
localparam REG_TBL_CMD = 16'h0614;
localparam REG_TBL_STATUS = 16'h0618;

localparam TBL_CMD_TARGET_LSB = 0;
localparam TBL_CMD_OP_LSB = 4;
localparam TBL_CMD_GO_BIT = 31;
localparam TBL_STATUS_BUSY_BIT = 0;
localparam TBL_STATUS_DONE_BIT = 1;
localparam TBL_STATUS_RESULT_LSB = 4;
localparam TBL_STATUS_TIMEOUT_BIT = 6;
// Cycles before an unanswered table command ends with TBL_ERROR
localparam TBL_TIMEOUT_CYCLES = 4096;
localparam TBL_TIMEOUT_W = 13;

// Error log
localparam REG_ELOG_STATUS = 16'h0700;
localparam REG_ELOG_TIME_LO = 16'h0704;
localparam REG_ELOG_TIME_HI = 16'h0708;
localparam REG_ELOG_INFO = 16'h070C;
localparam REG_ELOG_POP = 16'h0710;
localparam REG_ELOG_OVERFLOW = 16'h0714;

localparam ELOG_STATUS_COUNT_LSB = 0;
localparam ELOG_INFO_CODE_LSB = 0;
localparam ELOG_INFO_PORT_LSB = 4;
localparam ELOG_INFO_FLOW_LSB = 8;
localparam ELOG_INFO_VALID_BIT = 31;
localparam ELOG_DEPTH = 32;
localparam ELOG_ADDR_W = 5;
localparam ELOG_COUNT_W = 6;
// The log RAM has twice the entries the log uses, so that it is larger than
// 4,096 bits and maps to register-file macros instead of flops
localparam ELOG_RAM_DEPTH = 64;

// Synchronization registers: byte addresses 0x800 to 0x8FF go to the
// synchronization unit, which decodes the low eight bits
localparam REG_SYNC_BASE = 16'h0800;
localparam SYNC_REG_ADDR_W = 8;

// Counter numbers for target TBL_COUNTER: code * 1024 + index
localparam CNT_CODE_STRIDE = 32'h00000400;
localparam CNT_COUNT_W = 48;
localparam CNT_SUM_W = 48;
localparam CNT_FLOW_COUNT_W = 32;
localparam CNT_RDATA_SUM_LSB = 64;
// Field of a counter word: one wide count (and sum), or one of two 32-bit
// counts packed in a 64-bit word
localparam CNT_FIELD_WIDE = 2'd0;
localparam CNT_FIELD_LOW = 2'd1;
localparam CNT_FIELD_HIGH = 2'd2;

// Counter banks. Lanes take the port streams and the pulses by stream and
// hold the codes those streams report. A stream bank takes one stream that
// may report in every cycle and holds every code of that stream. A counter
// is the sum of every bank that holds it.
localparam CNT_BANKS = 12;
localparam CNT_BANK_W = 4;
localparam CBANK_RX_LO = 4'd0;  // ingress streams 0 to 5, codes 0 to 7 and RX_DROP
localparam CBANK_RX_HI = 4'd1;  // ingress streams 6 to 10
localparam CBANK_TX_LO = 4'd2;  // egress streams 0 to 5, codes 16 to 19
localparam CBANK_TX_HI = 4'd3;  // egress streams 6 to 10
localparam CBANK_PULSE = 4'd4;  // tx_late_pulse, tx_abort_pulse, rx_drop_pulse
localparam CBANK_MAXLEN_LO = 4'd5;  // FLOW_MAXLEN of ingress streams 0 to 5
localparam CBANK_MAXLEN_HI = 4'd6;  // FLOW_MAXLEN of ingress streams 6 to 10
localparam CBANK_LOOKUP = 4'd7;  // lookup stream
localparam CBANK_COMMIT0 = 4'd8;  // commit stream 0
localparam CBANK_COMMIT1 = 4'd9;  // commit stream 1
localparam CBANK_SYNC_FRAME = 4'd10;  // synchronization stream 0
localparam CBANK_SYNC_STATE = 4'd11;  // synchronization stream 1
localparam LANE_BANKS = 7;

// Lane layouts: receive lanes hold codes 0 to 7 and RX_DROP, transmit
// lanes 16 to 19, the pulse lane codes 18, 19 and 22, each at code bits *
// 16 + index. RX_DROP shares the receive lane rows of RX_NOCELL, whose
// classes take only words 0 to 3, and runs down from the top word
// (cnt_rx_lane_word), so ports 0 to 10 take words 15 to 5 of that row.
// The pulse lane word of RX_DROP[10] has no pulse and changes only by a
// write. The pulse lane and the small stream banks are sized past 4,096
// bits so that they map to one register-file macro, which is smaller than
// the flops.
localparam LANE_INDEX_W = 4;
localparam PORT_BANK_DEPTH = 16;
localparam RX_LANE_DEPTH = 128;
localparam RX_LANE_ADDR_W = 7;
localparam TX_LANE_DEPTH = 64;
localparam TX_LANE_ADDR_W = 6;
localparam PULSE_LANE_DEPTH = 128;
localparam PULSE_LANE_ADDR_W = 7;
localparam LANE_WORD_W = 96;
localparam CNT_WORD_W = 64;

// Flow counters sit two to a word, 512 words a code
localparam FLOW_WORDS = 512;
localparam FLOW_WORD_W = 9;
localparam MAXLEN_LANE_DEPTH = 512;
localparam MAXLEN_LANE_ADDR_W = 9;

// Stream banks: flow codes in slots of FLOW_WORDS, then the wide counters
localparam LOOKUP_BANK_DEPTH = 1040;  // WINDOW, POLICED, 16 LOOKUP_MISS
localparam LOOKUP_BANK_ADDR_W = 11;
localparam COMMIT0_BANK_DEPTH = 2576;  // MAXLEN, ACCEPT, DUP, STALE, LATE, 16 TT_MISS
localparam COMMIT0_BANK_ADDR_W = 12;
localparam COMMIT1_BANK_DEPTH = 576;  // OVERDUE, 64 QUEUE_FULL
localparam COMMIT1_BANK_ADDR_W = 10;
localparam QUEUE_INDEXES = 64;
localparam SYNC_BANK_DEPTH = 128;
localparam SYNC_BANK_ADDR_W = 7;
localparam SYNC_INDEX_W = 5;
localparam CNT_PLACE_ADDR_W = 12;

// Index ranges of the counter codes. The banks have more words than these
// ranges, so a number is checked against its code's range, not the bank.
localparam CNT_PORT_INDEXES = 11;
localparam CNT_CLASS_INDEXES = 4;
localparam CNT_QUEUE_INDEXES = 44;
localparam SYNC_REJECT_INDEXES = 13;
localparam SYNC_STATE_INDEX_FIRST = 1;
localparam SYNC_STATE_INDEX_LAST = 6;
localparam SYNC_CLIQUE_INDEXES = 2;
localparam SYNC_SLOT_INDEXES = 17;

// Stream numbers of the counter inputs
localparam CEV_STREAMS = 27;
localparam EEV_STREAMS = 3;
localparam CEV_INGRESS_FIRST = 0;
localparam CEV_LOOKUP = 11;
localparam CEV_COMMIT_FIRST = 12;
localparam CEV_EGRESS_FIRST = 14;
localparam CEV_SYNC_FIRST = 25;
localparam LANE_STREAMS_LO = 6;
localparam LANE_STREAMS_HI = 5;

// Event FIFO depths, from the stream rates
localparam PORT_EVENT_DEPTH = 2;
localparam ELOG_EVENT_DEPTH = 4;

// A counter read ends within this many cycles of its start (bound assertion)
localparam CNT_READ_BOUND = 12;

// Add of two 48-bit values in halves with a carry select, so that a wide
// add fits in a cycle behind the multiplexers in front of it
function [47:0] cnt_split_add;
  input [47:0] a;
  input [47:0] b;
  reg [24:0] low;
  reg [23:0] high_plain;
  reg [23:0] high_carry;
  begin
    low = {1'b0, a[23:0]} + {1'b0, b[23:0]};
    high_plain = a[47:24] + b[47:24];
    high_carry = a[47:24] + b[47:24] + 24'd1;
    cnt_split_add = {low[24] ? high_carry : high_plain, low[23:0]};
  end
endfunction

// Index in the range of its code. Needs als_events.vh included first.
function cnt_index_valid;
  input [4:0] code;
  input [9:0] index;
  begin
    case (code)
      CEV_RX_OK, CEV_RX_FCS, CEV_RX_SYMBOL, CEV_RX_RUNT, CEV_RX_GIANT, CEV_RX_ABORT,
          CEV_RX_DISABLED, CEV_TT_MISS, CEV_TX_OK, CEV_TX_LATE, CEV_TX_ABORT, CEV_LOOKUP_MISS,
          CEV_RX_DROP:
      cnt_index_valid = (index < CNT_PORT_INDEXES);
      CEV_RX_NOCELL: cnt_index_valid = (index < CNT_CLASS_INDEXES);
      CEV_FLOW_MAXLEN, CEV_FLOW_ACCEPT, CEV_FLOW_DUP, CEV_FLOW_STALE, CEV_FLOW_WINDOW,
          CEV_FLOW_POLICED, CEV_FLOW_OVERDUE, CEV_FLOW_LATE:
      cnt_index_valid = 1'b1;
      CEV_QUEUE_FULL: cnt_index_valid = (index < CNT_QUEUE_INDEXES);
      CEV_SYNC_REJECT: cnt_index_valid = (index < SYNC_REJECT_INDEXES);
      CEV_SYNC_STATE:
      cnt_index_valid = (index >= SYNC_STATE_INDEX_FIRST) && (index <= SYNC_STATE_INDEX_LAST);
      CEV_SYNC_CLIQUE: cnt_index_valid = (index < SYNC_CLIQUE_INDEXES);
      CEV_SYNC_WINDOW, CEV_SYNC_ACCEPT: cnt_index_valid = (index < SYNC_SLOT_INDEXES);
      default: cnt_index_valid = 1'b0;
    endcase
  end
endfunction

// Receive lane codes and their words. Needs als_events.vh included first.
function cnt_rx_lane_code;
  input [4:0] code;
  begin
    cnt_rx_lane_code = (code <= CEV_RX_DISABLED) || (code == CEV_RX_DROP);
  end
endfunction

function [RX_LANE_ADDR_W-1:0] cnt_rx_lane_word;
  input [4:0] code;
  input [LANE_INDEX_W-1:0] index;
  begin
    if (code == CEV_RX_DROP) begin
      cnt_rx_lane_word = {CEV_RX_NOCELL[2:0], ~index};
    end else begin
      cnt_rx_lane_word = {code[2:0], index};
    end
  end
endfunction

// Place of a counter in a bank: held flag, field and word address. A
// counter is held only at an index in its code's range. Needs als_events.vh
// included first.
function [CNT_PLACE_ADDR_W+2:0] cnt_place;
  input [CNT_BANK_W-1:0] bank;
  input [4:0] code;
  input [9:0] index;
  reg place_held;
  reg [1:0] place_field;
  reg [CNT_PLACE_ADDR_W-1:0] place_addr;
  reg [1:0] flow_field;
  reg [CNT_PLACE_ADDR_W-1:0] flow_word;
  begin
    place_held  = 1'b0;
    place_field = CNT_FIELD_WIDE;
    place_addr  = {CNT_PLACE_ADDR_W{1'b0}};
    flow_field  = index[0] ? CNT_FIELD_HIGH : CNT_FIELD_LOW;
    flow_word   = {{(CNT_PLACE_ADDR_W - FLOW_WORD_W) {1'b0}}, index[9:1]};
    case (bank)
      CBANK_RX_LO, CBANK_RX_HI: begin
        place_held = cnt_rx_lane_code(code);
        place_addr[RX_LANE_ADDR_W-1:0] = cnt_rx_lane_word(code, index[LANE_INDEX_W-1:0]);
      end
      CBANK_TX_LO, CBANK_TX_HI: begin
        place_held = (code >= CEV_TT_MISS) && (code <= CEV_TX_ABORT);
        place_addr[TX_LANE_ADDR_W-1:0] = {code[1:0], index[LANE_INDEX_W-1:0]};
      end
      CBANK_PULSE: begin
        place_held = (code == CEV_TX_LATE) || (code == CEV_TX_ABORT) || (code == CEV_RX_DROP);
        place_addr[PULSE_LANE_ADDR_W-1:0] = {code[2:0], index[LANE_INDEX_W-1:0]};
      end
      CBANK_MAXLEN_LO, CBANK_MAXLEN_HI: begin
        place_held  = (code == CEV_FLOW_MAXLEN);
        place_field = flow_field;
        place_addr  = flow_word;
      end
      CBANK_LOOKUP: begin
        place_field = flow_field;
        case (code)
          CEV_FLOW_WINDOW: begin
            place_held = 1'b1;
            place_addr = flow_word;
          end
          CEV_FLOW_POLICED: begin
            place_held = 1'b1;
            place_addr = flow_word + FLOW_WORDS;
          end
          CEV_LOOKUP_MISS: begin
            place_held  = 1'b1;
            place_field = CNT_FIELD_WIDE;
            place_addr  = 2 * FLOW_WORDS + {8'd0, index[LANE_INDEX_W-1:0]};
          end
          default: place_held = 1'b0;
        endcase
      end
      CBANK_COMMIT0: begin
        place_field = flow_field;
        case (code)
          CEV_FLOW_MAXLEN: begin
            place_held = 1'b1;
            place_addr = flow_word;
          end
          CEV_FLOW_ACCEPT: begin
            place_held = 1'b1;
            place_addr = flow_word + FLOW_WORDS;
          end
          CEV_FLOW_DUP: begin
            place_held = 1'b1;
            place_addr = flow_word + 2 * FLOW_WORDS;
          end
          CEV_FLOW_STALE: begin
            place_held = 1'b1;
            place_addr = flow_word + 3 * FLOW_WORDS;
          end
          CEV_FLOW_LATE: begin
            place_held = 1'b1;
            place_addr = flow_word + 4 * FLOW_WORDS;
          end
          CEV_TT_MISS: begin
            place_held  = 1'b1;
            place_field = CNT_FIELD_WIDE;
            place_addr  = 5 * FLOW_WORDS + {8'd0, index[LANE_INDEX_W-1:0]};
          end
          default: place_held = 1'b0;
        endcase
      end
      CBANK_COMMIT1: begin
        place_field = flow_field;
        case (code)
          CEV_FLOW_OVERDUE: begin
            place_held = 1'b1;
            place_addr = flow_word;
          end
          CEV_QUEUE_FULL: begin
            place_held  = 1'b1;
            place_field = CNT_FIELD_WIDE;
            place_addr  = FLOW_WORDS + {6'd0, index[5:0]};
          end
          default: place_held = 1'b0;
        endcase
      end
      CBANK_SYNC_FRAME: begin
        place_held = (code == CEV_SYNC_REJECT) || (code == CEV_SYNC_ACCEPT);
        place_addr[SYNC_BANK_ADDR_W-1:0] = {1'b0, code == CEV_SYNC_ACCEPT, index[SYNC_INDEX_W-1:0]};
      end
      CBANK_SYNC_STATE: begin
        case (code)
          CEV_SYNC_STATE: begin
            place_held = 1'b1;
            place_addr[SYNC_BANK_ADDR_W-1:0] = {2'd0, index[SYNC_INDEX_W-1:0]};
          end
          CEV_SYNC_CLIQUE: begin
            place_held = 1'b1;
            place_addr[SYNC_BANK_ADDR_W-1:0] = {2'd1, index[SYNC_INDEX_W-1:0]};
          end
          CEV_SYNC_WINDOW: begin
            place_held = 1'b1;
            place_addr[SYNC_BANK_ADDR_W-1:0] = {2'd2, index[SYNC_INDEX_W-1:0]};
          end
          default: place_held = 1'b0;
        endcase
      end
      default: place_held = 1'b0;
    endcase
    cnt_place = {place_held && cnt_index_valid(code, index), place_field, place_addr};
  end
endfunction
