// Frame stages 0 to 2 of the synchronization control side. A permanent
// PCF is taken from the slot RAM into flops, its line decision is made by
// the control side in stage 1, and stage 2 works out its deviation from the
// line's scheduled point, or the line offset that the frame sets. The time
// relative to the line reference is kept here too.
module als_sync_deviation (
    clk,
    rst_n,
    cfg_en,
    cfg_int_min,
    flush,
    tb_local,
    tb_cluster,
    line_reference,
    line_offset,
    master_shift_relative,
    half_window_half,
    half_window_negated,
    permanent_valid,
    permanent_slot,
    permanent_type,
    permanent_icycle,
    permanent_membership,
    permanent_point,
    frame_valid_s0,
    frame_slot_s0,
    frame_kind_s0,
    frame_icycle_s0,
    frame_membership_s0,
    frame_enough_s0,
    stage1_valid,
    stage1_match,
    stage1_own_line,
    stage1_change,
    frame_valid_s1,
    frame_change_s1,
    proposal,
    line_change_s2,
    frame_valid_s2,
    frame_slot_s2,
    frame_kind_s2,
    deviation_s2,
    frame_match_s2,
    frame_own_line_s2,
    frame_changed_s2,
    relative_line_ns
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_sync.vh"

  localparam RELATIVE_W = SYNC_RELATIVE_W;
  localparam RELATIVE_NS_W = SYNC_RELATIVE_NS_W;
  localparam HALF_W = SYNC_HALF_W;
  localparam [1:0] KIND_IN = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire cfg_en;
  input wire [SYNC_THRESH_W-1:0] cfg_int_min;
  input wire flush;
  // only the low half of local time is used, for the age of a frame
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [TIME_W-1:0] tb_local;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [TIME_W-1:0] tb_cluster;
  input wire [TIME_W-1:0] line_reference;
  input wire [RELATIVE_W-1:0] line_offset;
  input wire [RELATIVE_W-1:0] master_shift_relative;
  // AW/2 in half ns
  input wire [HALF_W-1:0] half_window_half;
  input wire [RELATIVE_W-1:0] half_window_negated;
  input wire permanent_valid;
  input wire [SYNC_SLOT_W-1:0] permanent_slot;
  // the filter passes types 1 to 3 only, and the age since the permanence
  // point is taken from the low half of local time
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PCF_TYPE_W-1:0] permanent_type;
  input wire [TIME_W-1:0] permanent_point;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [ICYCLE_W-1:0] permanent_icycle;
  input wire [15:0] permanent_membership;
  output reg frame_valid_s0;
  output reg [SYNC_SLOT_W-1:0] frame_slot_s0;
  output reg [1:0] frame_kind_s0;
  output reg [ICYCLE_W-1:0] frame_icycle_s0;
  output reg [15:0] frame_membership_s0;
  output reg frame_enough_s0;
  input wire stage1_valid;
  input wire stage1_match;
  input wire stage1_own_line;
  input wire [1:0] stage1_change;
  output reg frame_valid_s1;
  output reg [1:0] frame_change_s1;
  output wire [RELATIVE_W-1:0] proposal;
  output wire line_change_s2;
  output reg frame_valid_s2;
  output reg [SYNC_SLOT_W-1:0] frame_slot_s2;
  output reg [1:0] frame_kind_s2;
  output reg [RELATIVE_W-1:0] deviation_s2;
  output reg frame_match_s2;
  output reg frame_own_line_s2;
  output reg frame_changed_s2;
  output reg [RELATIVE_NS_W-1:0] relative_line_ns;

  // Relative time: cluster time minus the reference. The two halves are
  // subtracted side by side, the high half for either borrow of the low
  // one, and the borrow is only applied in the next cycle, so that no carry
  // runs from bit 0 to bit 49 in one cycle. Only the bits that survive the
  // saturation are kept.
  //
  // Cluster time comes late in the cycle, so the saturation flags are not
  // taken from a whole 32-bit difference of the high halves. The high half
  // is split at bit 18: the low part is subtracted in full, and of the top
  // 14 bits only the flags that tell whether the top difference, less the
  // low part's borrow, is 0 or all ones are kept.
  localparam RELATIVE_HIGH_W = RELATIVE_W - 32;
  localparam TOP_W = 32 - RELATIVE_HIGH_W;
  reg [31:0] relative_low_r1;
  // three copies of the borrow, one for each group of its readers, so
  // that its fan-out does not delay the frame sums
  (* keep *) reg [2:0] relative_borrow_r1;
  reg [RELATIVE_HIGH_W-1:0] relative_high_plain_r1;
  reg [RELATIVE_HIGH_W-1:0] relative_high_borrowed_r1;
  reg [1:0] relative_part_borrow_r1;
  reg relative_top_zero_r1;
  reg relative_top_one_r1;
  reg relative_top_ones_r1;
  reg relative_top_min_r1;
  reg relative_top_sign_r1;
  wire [32:0] relative_low_difference = {1'b0, tb_cluster[31:0]} - {1'b0, line_reference[31:0]};
  wire [RELATIVE_HIGH_W:0] relative_part_plain = {1'b0, tb_cluster[32+:RELATIVE_HIGH_W]} - {1'b0, line_reference[32+:RELATIVE_HIGH_W]};
  wire [RELATIVE_HIGH_W:0] relative_part_borrowed = {1'b0, tb_cluster[32+:RELATIVE_HIGH_W]} +
      {1'b1, ~line_reference[32+:RELATIVE_HIGH_W]};
  wire [TOP_W-1:0] relative_top = tb_cluster[63-:TOP_W] - line_reference[63-:TOP_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      relative_low_r1           <= 32'd0;
      relative_borrow_r1        <= 3'b000;
      relative_high_plain_r1    <= {RELATIVE_HIGH_W{1'b0}};
      relative_high_borrowed_r1 <= {RELATIVE_HIGH_W{1'b0}};
      relative_part_borrow_r1   <= 2'b00;
      relative_top_zero_r1      <= 1'b0;
      relative_top_one_r1       <= 1'b0;
      relative_top_ones_r1      <= 1'b0;
      relative_top_min_r1       <= 1'b0;
      relative_top_sign_r1      <= 1'b0;
    end else begin
      relative_low_r1 <= relative_low_difference[31:0];
      relative_borrow_r1 <= {3{relative_low_difference[32]}};
      relative_high_plain_r1 <= relative_part_plain[RELATIVE_HIGH_W-1:0];
      relative_high_borrowed_r1 <= relative_part_borrowed[RELATIVE_HIGH_W-1:0];
      relative_part_borrow_r1 <= {
        relative_part_borrowed[RELATIVE_HIGH_W], relative_part_plain[RELATIVE_HIGH_W]
      };
      relative_top_zero_r1 <= relative_top == {TOP_W{1'b0}};
      relative_top_one_r1 <= relative_top == {{(TOP_W - 1) {1'b0}}, 1'b1};
      relative_top_ones_r1 <= relative_top == {TOP_W{1'b1}};
      relative_top_min_r1 <= relative_top == {1'b1, {(TOP_W - 1) {1'b0}}};
      relative_top_sign_r1 <= relative_top[TOP_W-1];
    end
  end

  // The high half fits when its bits 31:17 are all equal. Its top bits are
  // the top difference less the borrow of the low part.
  wire relative_part_borrow = relative_part_borrow_r1[relative_borrow_r1[0]];
  wire relative_part_sign = relative_borrow_r1[0] ? relative_high_borrowed_r1[RELATIVE_HIGH_W-1] : relative_high_plain_r1[RELATIVE_HIGH_W-1];
  wire relative_top_zero = relative_part_borrow ? relative_top_one_r1 : relative_top_zero_r1;
  wire relative_top_ones = relative_part_borrow ? relative_top_zero_r1 : relative_top_ones_r1;
  wire relative_fits = (relative_top_zero && !relative_part_sign) || (relative_top_ones && relative_part_sign);
  wire relative_sign = relative_part_borrow ? relative_top_sign_r1 ^ (relative_top_zero_r1 || relative_top_min_r1) : relative_top_sign_r1;

  // The frame sums take the high half without the borrow and take the
  // borrow off the age instead, which is formed in the same cycle as the
  // borrow. They take the relative time unsaturated, and their results
  // saturate instead, because it only leaves its range far from every line.
  wire [RELATIVE_W-1:0] relative_unborrowed = {relative_high_plain_r1, relative_low_r1};

  // Time relative to the line point, in ns
  wire [RELATIVE_W-1:0] relative_value = {
    relative_borrow_r1[1] ? relative_high_borrowed_r1 : relative_high_plain_r1, relative_low_r1
  };
  wire relative_fraction_borrow = relative_value[FRAC_W-1:0] < line_offset[FRAC_W-1:0];

  // The whole ns of the line offset are taken off as two halves, each for
  // both borrows into it, and the borrows pick the results, because one
  // 34-bit subtract behind the mux of the high half did not fit the clock
  // in the synthesis of the whole top. The low half and both high halves
  // are kept as nets of their own, or synthesis joins them into one chain
  // again.
  localparam LINE_LOW_W = RELATIVE_NS_W / 2;
  localparam LINE_HIGH_W = RELATIVE_NS_W - LINE_LOW_W;
  wire [RELATIVE_NS_W-1:0] line_minuend = relative_value[RELATIVE_W-1:FRAC_W];
  wire [RELATIVE_NS_W-1:0] line_subtrahend = line_offset[RELATIVE_W-1:FRAC_W];
  wire [LINE_LOW_W:0] line_low_plain = {1'b0, line_minuend[LINE_LOW_W-1:0]} -
      {1'b0, line_subtrahend[LINE_LOW_W-1:0]};
  wire [LINE_LOW_W:0] line_low_borrowed = {1'b0, line_minuend[LINE_LOW_W-1:0]} +
      {1'b1, ~line_subtrahend[LINE_LOW_W-1:0]};
  (* keep *) wire [LINE_HIGH_W-1:0] line_high_plain = line_minuend[RELATIVE_NS_W-1:LINE_LOW_W] -
      line_subtrahend[RELATIVE_NS_W-1:LINE_LOW_W];
  (* keep *) wire [LINE_HIGH_W-1:0] line_high_borrowed = line_minuend[RELATIVE_NS_W-1:LINE_LOW_W] +
      ~line_subtrahend[RELATIVE_NS_W-1:LINE_LOW_W];
  (* keep *) wire [LINE_LOW_W:0] line_low = relative_fraction_borrow ? line_low_borrowed : line_low_plain;
  wire [RELATIVE_NS_W-1:0] relative_line_difference = {
    line_low[LINE_LOW_W] ? line_high_borrowed : line_high_plain, line_low[LINE_LOW_W-1:0]
  };
  wire [RELATIVE_NS_W-1:0] relative_line = !relative_fits ? {relative_sign, {(RELATIVE_NS_W - 1) {~relative_sign}}} :
      relative_line_difference;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      relative_line_ns <= {RELATIVE_NS_W{1'b0}};
    end else begin
      relative_line_ns <= relative_line;
    end
  end

  // Frame stage 0: the slot RAM's row is taken into flops, because the RAM
  // output is late in the cycle
  wire [SYNC_COUNT_W-1:0] permanent_members = sync_popcount16(permanent_membership);

  reg [31:0] frame_point_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_valid_s0      <= 1'b0;
      frame_slot_s0       <= {SYNC_SLOT_W{1'b0}};
      frame_kind_s0       <= 2'd0;
      frame_icycle_s0     <= {ICYCLE_W{1'b0}};
      frame_membership_s0 <= 16'd0;
      frame_enough_s0     <= 1'b0;
      frame_point_s0      <= 32'd0;
    end else begin
      frame_valid_s0 <= permanent_valid && cfg_en && !flush;
      if (permanent_valid) begin
        frame_slot_s0 <= permanent_slot;
        frame_kind_s0 <= permanent_type[1:0];
        frame_icycle_s0 <= permanent_icycle;
        frame_membership_s0 <= permanent_membership;
        frame_enough_s0     <= permanent_members != 5'd0 &&
            permanent_members >= {{(SYNC_COUNT_W - SYNC_THRESH_W) {1'b0}}, cfg_int_min};
        frame_point_s0 <= permanent_point[31:0];
      end
    end
  end

  // Frame stage 1 registers; the control side decides the line change
  reg [SYNC_SLOT_W-1:0] frame_slot_s1;
  reg [1:0] frame_kind_s1;
  reg [HALF_W-1:0] frame_change_half_s1;
  reg [31:0] frame_age_s1;
  reg frame_match_s1;
  reg frame_own_line_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_valid_s1       <= 1'b0;
      frame_slot_s1        <= {SYNC_SLOT_W{1'b0}};
      frame_kind_s1        <= 2'd0;
      frame_age_s1         <= 32'd0;
      frame_match_s1       <= 1'b0;
      frame_own_line_s1    <= 1'b0;
      frame_change_s1      <= SYNC_CHANGE_NONE;
      frame_change_half_s1 <= {HALF_W{1'b0}};
    end else begin
      frame_valid_s1 <= stage1_valid && !flush;
      frame_slot_s1 <= frame_slot_s0;
      frame_kind_s1 <= frame_kind_s0;
      // stage 2 sees the relative time of this cycle's cluster time, so the
      // age counts from this cycle's local time
      frame_age_s1 <= tb_local[31:0] - frame_point_s0;
      frame_match_s1 <= stage1_match;
      frame_own_line_s1 <= stage1_own_line;
      frame_change_s1 <= stage1_change;
      // the term that a line change adds is selected here, to keep the mux
      // out of stage 2's sum
      frame_change_half_s1 <= stage1_change == SYNC_CHANGE_CANDIDATE ? half_window_half :
          stage1_change == SYNC_CHANGE_MASTER ? master_shift_relative[15+:HALF_W] : {HALF_W{1'b0}};
    end
  end

  // Frame stage 2: deviation from the line, and the offset of a line set
  // by this frame. A master frame on a following switch is scheduled at D.
  // The age is signed: a frame can arrive in the cycle its point is reached
  // The age plus the borrow of the relative time's low half at bit 32
  wire [RELATIVE_HIGH_W-1:0] age_high = frame_age_s1[31] ? (relative_borrow_r1[2] ? {RELATIVE_HIGH_W{1'b0}} : {RELATIVE_HIGH_W{1'b1}}) :
      {{(RELATIVE_HIGH_W - 1) {1'b0}}, relative_borrow_r1[2]};
  wire [RELATIVE_W-1:0] age_inverted = ~{age_high, frame_age_s1};
  // While waiting for acknowledge the offset holds the own line's point
  // from the cycle start, so an acknowledge needs no operand of its own
  wire [RELATIVE_W-1:0] expected_base = line_offset;
  wire [RELATIVE_W-1:0] expected_shift = frame_kind_s1 == KIND_IN ? {RELATIVE_W{1'b0}} : master_shift_relative;
  wire [RELATIVE_W-1:0] deviation_now = sync_sum4(
      relative_unborrowed, age_inverted, ~expected_base, expected_shift, 2'b11
  );
  wire [RELATIVE_W-1:0] change_term = {
    {(RELATIVE_W - HALF_W - 15) {frame_change_half_s1[HALF_W-1]}}, frame_change_half_s1, 15'd0
  };
  assign proposal = sync_sum4(
      relative_unborrowed, age_inverted, change_term, {RELATIVE_W{1'b0}}, 2'b01
  );
  assign line_change_s2 = frame_valid_s1 && frame_change_s1 != SYNC_CHANGE_NONE;


  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_valid_s2    <= 1'b0;
      frame_slot_s2     <= {SYNC_SLOT_W{1'b0}};
      frame_kind_s2     <= 2'd0;
      deviation_s2      <= {RELATIVE_W{1'b0}};
      frame_match_s2    <= 1'b0;
      frame_own_line_s2 <= 1'b0;
      frame_changed_s2  <= 1'b0;
    end else begin
      frame_valid_s2    <= frame_valid_s1 && !flush;
      frame_slot_s2     <= frame_slot_s1;
      frame_kind_s2     <= frame_kind_s1;
      frame_match_s2    <= frame_match_s1;
      frame_own_line_s2 <= frame_own_line_s1;
      frame_changed_s2  <= line_change_s2;
      // A frame that sets the line lies on it: at the window's start for a
      // new candidate, at the scheduled point otherwise
      if (line_change_s2) begin
        deviation_s2 <= frame_change_s1 == SYNC_CHANGE_CANDIDATE ? half_window_negated : {RELATIVE_W{1'b0}};
      end else if (!relative_fits) begin
        deviation_s2 <= {relative_sign, {(RELATIVE_W - 1) {~relative_sign}}};
      end else begin
        deviation_s2 <= deviation_now;
      end
    end
  end

endmodule
