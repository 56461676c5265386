// Synchronization unit: states, reject reasons, registers and limits
// Needs als_params.vh included first.

// Synchronization states, as read in SYNC_STATUS.STATE and counted in
// SYNC_STATE by the state entered
localparam SYNC_STATE_W = 3;
localparam SYNC_DISABLED = 3'd0;
localparam SYNC_LISTEN = 3'd1;
localparam SYNC_CS_SENT = 3'd2;
localparam SYNC_CS_WAIT = 3'd3;
localparam SYNC_ACKED = 3'd4;
localparam SYNC_TENTATIVE = 3'd5;
localparam SYNC_STABLE = 3'd6;

// Sender slots: masters 0 to 15, then the compression master of a
// switch that is not one itself
localparam SYNC_SLOTS = SYNC_MASTERS + 1;
localparam SYNC_SLOT_W = 5;
localparam SYNC_SLOT_CM = 5'd16;

// Reject reasons, the index of counter SYNC_REJECT and the low bits of
// the FLOW field of error log entry PCF_REJECT, in the order checked
localparam SYNC_REASON_W = 4;
localparam SYNC_REJ_LENGTH = 4'd0;
localparam SYNC_REJ_TYPE = 4'd1;
localparam SYNC_REJ_DOMAIN = 4'd2;
localparam SYNC_REJ_PRIORITY = 4'd3;
localparam SYNC_REJ_SENDER = 4'd4;
localparam SYNC_REJ_PORT = 4'd5;
localparam SYNC_REJ_MEMBERSHIP = 4'd6;
localparam SYNC_REJ_AGE = 4'd7;
localparam SYNC_REJ_CYCLE = 4'd8;
localparam SYNC_REJ_DUPLICATE = 4'd9;
localparam SYNC_REJ_RELAY_LATE = 4'd10;
localparam SYNC_REJ_RELAY_FULL = 4'd11;
// log entries of the unit lost in a burst, not a reason of a PCF
localparam SYNC_REJ_LOG_LOST = 4'd12;
localparam SYNC_REASONS = 13;

// Clique kinds, the index of counter SYNC_CLIQUE
localparam SYNC_CLIQUE_SYNCHRONOUS = 1'b0;
localparam SYNC_CLIQUE_ASYNCHRONOUS = 1'b1;

// Register offsets inside the block at 0x800 (byte address bits 7:0)
localparam SYNC_REG_CTRL = 8'h00;
localparam SYNC_REG_ID = 8'h04;
localparam SYNC_REG_PORTS = 8'h08;
localparam SYNC_REG_MEMBERS = 8'h0C;
localparam SYNC_REG_MAX_DELAY = 8'h10;
localparam SYNC_REG_ACCEPT = 8'h14;
localparam SYNC_REG_COMP_DELAY = 8'h18;
localparam SYNC_REG_THRESH = 8'h1C;
localparam SYNC_REG_TIMERS = 8'h20;
localparam SYNC_REG_RATE = 8'h24;
localparam SYNC_REG_DMAC_LO = 8'h28;
localparam SYNC_REG_DMAC_HI = 8'h2C;
localparam SYNC_REG_CM_PORTS = 8'h30;
localparam SYNC_REG_SENDER_PORTS = 8'h40;  // + 4 * master, 16 registers
localparam SYNC_REG_STATUS = 8'h80;
localparam SYNC_REG_SEEN = 8'h84;
localparam SYNC_REG_LAST_CORR = 8'h88;
localparam SYNC_REG_RATE_ADJ = 8'h8C;

// SYNC_CTRL bits
localparam SYNC_CTRL_EN_BIT = 0;
localparam SYNC_CTRL_CM_BIT = 1;
localparam SYNC_CTRL_CS_EN_BIT = 2;
localparam SYNC_CTRL_CORR_EN_BIT = 3;
localparam SYNC_CTRL_RATE_EN_BIT = 4;
localparam SYNC_CTRL_RESTART_BIT = 5;

// Field positions
localparam SYNC_ID_OWN_LSB = 0;
localparam SYNC_ID_DOMAIN_LSB = 8;
localparam SYNC_ID_PRIORITY_LSB = 16;
localparam SYNC_ID_CM_LSB = 24;
localparam SYNC_THRESH_INT_MIN_LSB = 0;
localparam SYNC_THRESH_SYNC_MIN_LSB = 8;
localparam SYNC_THRESH_W = 5;
localparam SYNC_TIMERS_LISTEN_LSB = 0;
localparam SYNC_TIMERS_TENTATIVE_LSB = 8;
localparam SYNC_TIMERS_STABLE_LSB = 16;
localparam SYNC_TIMER_W = 8;
localparam SYNC_RATE_SHIFT_W = 6;
localparam SYNC_STATUS_STATE_LSB = 0;
localparam SYNC_STATUS_GOOD_LSB = 8;
localparam SYNC_STATUS_MEMBERS_LSB = 16;
localparam SYNC_SEEN_IN_LSB = 0;
localparam SYNC_SEEN_OUT_LSB = 16;

// Widths of the timing parameters, in ns
localparam SYNC_DELAY_W = 24;
localparam SYNC_ACCEPT_W = 24;
localparam SYNC_COMP_DELAY_W = 16;

// Reset values
localparam SYNC_RST_CTRL = 32'h00000000;
localparam SYNC_RST_ID = 32'h10000010;
localparam SYNC_RST_PORTS = 32'h00000000;
localparam SYNC_RST_MEMBERS = 32'h00000000;
localparam SYNC_RST_MAX_DELAY = 32'h00005DC0;
localparam SYNC_RST_ACCEPT = 32'h000003E8;
localparam SYNC_RST_COMP_DELAY = 32'h00000100;
localparam SYNC_RST_THRESH = 32'h00000202;
localparam SYNC_RST_TIMERS = 32'h00020302;
localparam SYNC_RST_RATE = 32'h00000014;
localparam SYNC_RST_DMAC_LO = 32'h00000001;
localparam SYNC_RST_DMAC_HI = 32'h00000300;
localparam SYNC_RST_CM_PORTS = 32'h000003FF;
localparam SYNC_RST_SENDER_PORTS = 32'h000003FF;

// Fault-tolerant median: values dropped at each end by count
localparam SYNC_DEV_W = 32;  // deviation, ns with 8 fraction bits, signed
localparam SYNC_DEV_FRAC_W = 8;

// Rate adjustment limit: TB_RATE >> SYNC_RATE_LIMIT_SHIFT (about 244 ppm)
localparam SYNC_RATE_LIMIT_SHIFT = 12;

// Frame side. A slot keeps bits FRAC_W+SYNC_KEY_W-1:FRAC_W of its
// permanence point (whole ns modulo 2^SYNC_KEY_W) in flops as its compare
// key and the fraction in its RAM row. Held points lie within
// 2^(SYNC_KEY_W-1) ns of local time, because D is below 2^24 ns, so the
// bits above the key are taken from local time when a point is read.
localparam SYNC_KEY_W = 25;
localparam SYNC_POINT_W = FRAC_W + SYNC_KEY_W;
localparam SYNC_POINT_HI_W = TIME_W - SYNC_POINT_W;
// Slot RAM, one row per slot, and the deviation RAM, one deviation and its
// window flag per slot. Both are deeper than the slots need so that they
// map to macros.
localparam SYNC_RAM_DEPTH = 64;
localparam SYNC_RAM_ADDR_W = 6;
localparam SYNC_DEV_RAM_DEPTH = 128;
localparam SYNC_DEV_RAM_ADDR_W = 7;
// The fraction lies above every field that the clear after reset must set.
localparam SYNC_ROW_ICYCLE_LSB = 0;
localparam SYNC_ROW_MEMBERSHIP_LSB = SYNC_ROW_ICYCLE_LSB + ICYCLE_W;
localparam SYNC_ROW_TYPE_LSB = SYNC_ROW_MEMBERSHIP_LSB + 16;
localparam SYNC_ROW_TYPE_W = 2;
localparam SYNC_ROW_PORT_LSB = SYNC_ROW_TYPE_LSB + SYNC_ROW_TYPE_W;
localparam SYNC_ROW_FRAC_LSB = SYNC_ROW_PORT_LSB + PORT_W;
localparam SYNC_ROW_W = SYNC_ROW_FRAC_LSB + FRAC_W;
// Relay queue: places in arrival order
localparam SYNC_RELAY_DEPTH = 32;
localparam SYNC_RELAY_POINTER_W = 5;
// Longest wait, in core cycles, from local time reaching a permanence point
// to permanent_valid at the control side: one for the compare in whole ns, two
// to find the slot due, up to sixteen behind PCFs that fell due with it and
// one for the RAM read
localparam SYNC_PERM_LAG_CYCLES = 20;
// A relay starts only while local time is at least this many ns before
// the PCF's permanence point: 256 core cycles of 2.78 ns, which cover the
// longest wait behind a host frame (SYNC_HOST_WAIT_CYCLES and its cut), the
// builder's five cycles and the host ingress taking the cut and the header
localparam SYNC_RELAY_LEAD_NS = 712;
// Longest wait of a unit frame behind a host frame before the host bridge
// cuts it
localparam SYNC_HOST_WAIT_CYCLES = 224;
// Frame builder: a host header beat and eight data beats
localparam SYNC_FRAME_BEATS = 9;

// Control side: time relative to the line reference, signed, 34 ns bits
// and 16 fraction bits
localparam SYNC_RELATIVE_W = 50;
localparam SYNC_RELATIVE_NS_W = SYNC_RELATIVE_W - FRAC_W;
// Configured times kept in half ns, signed
localparam SYNC_HALF_W = 28;
// Core cycles from the end of an acceptance window to its close, so that
// every PCF whose permanence point lies in the window has been delivered
localparam SYNC_CLOSE_MARGIN = 24;
// Core cycles after a change of the line reference until the relative
// time is valid again
localparam SYNC_HOLD_CYCLES = 3;
// Cycle number of the acknowledges of the own coldstart, which opens the
// own time line at cycle 0
localparam [ICYCLE_W-1:0] SYNC_OWN_ACK_CYCLE = 1;

// Control side: how a frame that enters the frame pipeline changes the line.
// Its point becomes the window start of a new candidate, the scheduled point
// of a master frame, or the scheduled point of a compressed frame.
localparam SYNC_CHANGE_NONE = 2'd0;
localparam SYNC_CHANGE_CANDIDATE = 2'd1;
localparam SYNC_CHANGE_MASTER = 2'd2;
localparam SYNC_CHANGE_COMPRESSED = 2'd3;
localparam SYNC_COUNT_W = 5;
localparam SYNC_SUM_SEGMENT = 13;

// Number of members in a membership
function [SYNC_COUNT_W-1:0] sync_popcount16;
  input [15:0] bits;
  integer b;
  begin
    sync_popcount16 = {SYNC_COUNT_W{1'b0}};
    for (b = 0; b < 16; b = b + 1) begin
      sync_popcount16 = sync_popcount16 + {{(SYNC_COUNT_W - 1) {1'b0}}, bits[b]};
    end
  end
endfunction

// Sum of four relative times plus two, the way a multi-operand adder is
// built: two carry-save stages, then a carry-select add in four segments.
// Subtrahends come in inverted, each with one of the two.
function [SYNC_RELATIVE_W-1:0] sync_sum4;
  input [SYNC_RELATIVE_W-1:0] a;
  input [SYNC_RELATIVE_W-1:0] b;
  input [SYNC_RELATIVE_W-1:0] c;
  input [SYNC_RELATIVE_W-1:0] d;
  input [1:0] ones;
  reg [SYNC_RELATIVE_W-1:0] s1;
  reg [SYNC_RELATIVE_W-1:0] k1;
  reg [SYNC_RELATIVE_W-1:0] s2;
  reg [SYNC_RELATIVE_W-1:0] k2;
  reg [SYNC_SUM_SEGMENT:0] seg0;
  reg [SYNC_SUM_SEGMENT:0] seg1_0;
  reg [SYNC_SUM_SEGMENT:0] seg1_1;
  reg [SYNC_SUM_SEGMENT:0] seg2_0;
  reg [SYNC_SUM_SEGMENT:0] seg2_1;
  reg [SYNC_RELATIVE_W-3*SYNC_SUM_SEGMENT-1:0] seg3_0;
  reg [SYNC_RELATIVE_W-3*SYNC_SUM_SEGMENT-1:0] seg3_1;
  reg carry1;
  reg carry2;
  begin
    s1 = a ^ b ^ c;
    k1 = {
      (a[SYNC_RELATIVE_W-2:0] & b[SYNC_RELATIVE_W-2:0]) | (a[SYNC_RELATIVE_W-2:0] & c[SYNC_RELATIVE_W-2:0]) |
          (b[SYNC_RELATIVE_W-2:0] & c[SYNC_RELATIVE_W-2:0]),
      ones[0]
    };
    s2 = s1 ^ k1 ^ d;
    k2 = {
      (s1[SYNC_RELATIVE_W-2:0] & k1[SYNC_RELATIVE_W-2:0]) | (s1[SYNC_RELATIVE_W-2:0] & d[SYNC_RELATIVE_W-2:0]) |
          (k1[SYNC_RELATIVE_W-2:0] & d[SYNC_RELATIVE_W-2:0]),
      ones[1]
    };
    seg0 = {1'b0, s2[SYNC_SUM_SEGMENT-1:0]} + {1'b0, k2[SYNC_SUM_SEGMENT-1:0]};
    seg1_0 = {1'b0, s2[2*SYNC_SUM_SEGMENT-1:SYNC_SUM_SEGMENT]} +
        {1'b0, k2[2*SYNC_SUM_SEGMENT-1:SYNC_SUM_SEGMENT]};
    seg1_1 = {1'b0, s2[2*SYNC_SUM_SEGMENT-1:SYNC_SUM_SEGMENT]} +
        {1'b0, k2[2*SYNC_SUM_SEGMENT-1:SYNC_SUM_SEGMENT]} + 1'b1;
    seg2_0 = {1'b0, s2[3*SYNC_SUM_SEGMENT-1:2*SYNC_SUM_SEGMENT]} +
        {1'b0, k2[3*SYNC_SUM_SEGMENT-1:2*SYNC_SUM_SEGMENT]};
    seg2_1 = {1'b0, s2[3*SYNC_SUM_SEGMENT-1:2*SYNC_SUM_SEGMENT]} +
        {1'b0, k2[3*SYNC_SUM_SEGMENT-1:2*SYNC_SUM_SEGMENT]} + 1'b1;
    seg3_0 = s2[SYNC_RELATIVE_W-1:3*SYNC_SUM_SEGMENT] + k2[SYNC_RELATIVE_W-1:3*SYNC_SUM_SEGMENT];
    seg3_1 = s2[SYNC_RELATIVE_W-1:3*SYNC_SUM_SEGMENT] + k2[SYNC_RELATIVE_W-1:3*SYNC_SUM_SEGMENT] + 1'b1;
    carry1 = seg0[SYNC_SUM_SEGMENT] ? seg1_1[SYNC_SUM_SEGMENT] : seg1_0[SYNC_SUM_SEGMENT];
    carry2 = carry1 ? seg2_1[SYNC_SUM_SEGMENT] : seg2_0[SYNC_SUM_SEGMENT];
    sync_sum4 = {
      carry2 ? seg3_1 : seg3_0,
      carry1 ? seg2_1[SYNC_SUM_SEGMENT-1:0] : seg2_0[SYNC_SUM_SEGMENT-1:0],
      seg0[SYNC_SUM_SEGMENT] ? seg1_1[SYNC_SUM_SEGMENT-1:0] : seg1_0[SYNC_SUM_SEGMENT-1:0],
      seg0[SYNC_SUM_SEGMENT-1:0]
    };
  end
endfunction
