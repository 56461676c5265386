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
    line_ref,
    line_offset,
    master_shift_rel,
    half_window_half,
    half_window_negated,
    perm_valid,
    perm_slot,
    perm_type,
    perm_icycle,
    perm_membership,
    perm_point,
    p0_valid,
    p0_slot,
    p0_kind,
    p0_icycle,
    p0_membership,
    p0_enough,
    stage1_valid,
    stage1_match,
    stage1_own_line,
    stage1_change,
    f1_valid,
    f1_change,
    proposal,
    line_change_f2,
    f2_valid,
    f2_slot,
    f2_kind,
    f2_deviation,
    f2_match,
    f2_own_line,
    f2_changed,
    rel_line_ns
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_sync.vh"

  localparam RW = SYNC_REL_W;
  localparam NSW = SYNC_REL_NS_W;
  localparam HW = SYNC_HALF_W;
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
  input wire [TIME_W-1:0] line_ref;
  input wire [RW-1:0] line_offset;
  input wire [RW-1:0] master_shift_rel;
  // AW/2 in half ns
  input wire [HW-1:0] half_window_half;
  input wire [RW-1:0] half_window_negated;
  input wire perm_valid;
  input wire [SYNC_SLOT_W-1:0] perm_slot;
  // the filter passes types 1 to 3 only, and the age since the permanence
  // point is taken from the low half of local time
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PCF_TYPE_W-1:0] perm_type;
  input wire [TIME_W-1:0] perm_point;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [ICYCLE_W-1:0] perm_icycle;
  input wire [15:0] perm_membership;
  output reg p0_valid;
  output reg [SYNC_SLOT_W-1:0] p0_slot;
  output reg [1:0] p0_kind;
  output reg [ICYCLE_W-1:0] p0_icycle;
  output reg [15:0] p0_membership;
  output reg p0_enough;
  input wire stage1_valid;
  input wire stage1_match;
  input wire stage1_own_line;
  input wire [1:0] stage1_change;
  output reg f1_valid;
  output reg [1:0] f1_change;
  output wire [RW-1:0] proposal;
  output wire line_change_f2;
  output reg f2_valid;
  output reg [SYNC_SLOT_W-1:0] f2_slot;
  output reg [1:0] f2_kind;
  output reg [RW-1:0] f2_deviation;
  output reg f2_match;
  output reg f2_own_line;
  output reg f2_changed;
  output reg [NSW-1:0] rel_line_ns;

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
  localparam REL_HIGH_W = RW - 32;
  localparam TOP_W = 32 - REL_HIGH_W;
  reg [31:0] rel_low_r1;
  reg rel_borrow_r1;
  reg [REL_HIGH_W-1:0] rel_high_plain_r1;
  reg [REL_HIGH_W-1:0] rel_high_borrowed_r1;
  reg [1:0] rel_part_borrow_r1;
  reg rel_top_zero_r1;
  reg rel_top_one_r1;
  reg rel_top_ones_r1;
  reg rel_top_min_r1;
  reg rel_top_sign_r1;
  wire [32:0] rel_low_diff = {1'b0, tb_cluster[31:0]} - {1'b0, line_ref[31:0]};
  wire [REL_HIGH_W:0] rel_part_plain = {1'b0, tb_cluster[32+:REL_HIGH_W]} - {1'b0, line_ref[32+:REL_HIGH_W]};
  wire [REL_HIGH_W:0] rel_part_borrowed = {1'b0, tb_cluster[32+:REL_HIGH_W]} +
      {1'b1, ~line_ref[32+:REL_HIGH_W]};
  wire [TOP_W-1:0] rel_top = tb_cluster[63-:TOP_W] - line_ref[63-:TOP_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_low_r1           <= 32'd0;
      rel_borrow_r1        <= 1'b0;
      rel_high_plain_r1    <= {REL_HIGH_W{1'b0}};
      rel_high_borrowed_r1 <= {REL_HIGH_W{1'b0}};
      rel_part_borrow_r1   <= 2'b00;
      rel_top_zero_r1      <= 1'b0;
      rel_top_one_r1       <= 1'b0;
      rel_top_ones_r1      <= 1'b0;
      rel_top_min_r1       <= 1'b0;
      rel_top_sign_r1      <= 1'b0;
    end else begin
      rel_low_r1           <= rel_low_diff[31:0];
      rel_borrow_r1        <= rel_low_diff[32];
      rel_high_plain_r1    <= rel_part_plain[REL_HIGH_W-1:0];
      rel_high_borrowed_r1 <= rel_part_borrowed[REL_HIGH_W-1:0];
      rel_part_borrow_r1   <= {rel_part_borrowed[REL_HIGH_W], rel_part_plain[REL_HIGH_W]};
      rel_top_zero_r1      <= rel_top == {TOP_W{1'b0}};
      rel_top_one_r1       <= rel_top == {{(TOP_W - 1) {1'b0}}, 1'b1};
      rel_top_ones_r1      <= rel_top == {TOP_W{1'b1}};
      rel_top_min_r1       <= rel_top == {1'b1, {(TOP_W - 1) {1'b0}}};
      rel_top_sign_r1      <= rel_top[TOP_W-1];
    end
  end

  // The high half fits when its bits 31:17 are all equal. Its top bits are
  // the top difference less the borrow of the low part.
  wire rel_part_borrow = rel_part_borrow_r1[rel_borrow_r1];
  wire rel_part_sign = rel_borrow_r1 ? rel_high_borrowed_r1[REL_HIGH_W-1] : rel_high_plain_r1[REL_HIGH_W-1];
  wire rel_top_zero = rel_part_borrow ? rel_top_one_r1 : rel_top_zero_r1;
  wire rel_top_ones = rel_part_borrow ? rel_top_zero_r1 : rel_top_ones_r1;
  wire rel_fits = (rel_top_zero && !rel_part_sign) || (rel_top_ones && rel_part_sign);
  wire rel_sign = rel_part_borrow ? rel_top_sign_r1 ^ (rel_top_zero_r1 || rel_top_min_r1) : rel_top_sign_r1;

  // The frame sums take the high half without the borrow and take the
  // borrow off the age instead, which is formed in the same cycle as the
  // borrow. They take the relative time unsaturated, and their results
  // saturate instead, because it only leaves its range far from every line.
  wire [RW-1:0] rel_unborrowed = {rel_high_plain_r1, rel_low_r1};

  // Time relative to the line point, in ns
  wire [RW-1:0] rel_value = {rel_borrow_r1 ? rel_high_borrowed_r1 : rel_high_plain_r1, rel_low_r1};
  wire rel_frac_borrow = rel_value[FRAC_W-1:0] < line_offset[FRAC_W-1:0];
  wire [NSW-1:0] rel_line_plain = rel_value[RW-1:FRAC_W] - line_offset[RW-1:FRAC_W];
  wire [NSW-1:0] rel_line_borrowed = rel_value[RW-1:FRAC_W] + ~line_offset[RW-1:FRAC_W];
  wire [NSW-1:0] rel_line = !rel_fits ? {rel_sign, {(NSW - 1) {~rel_sign}}} :
      rel_frac_borrow ? rel_line_borrowed : rel_line_plain;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_line_ns <= {NSW{1'b0}};
    end else begin
      rel_line_ns <= rel_line;
    end
  end

  // Frame stage 0: the slot RAM's row is taken into flops, because the RAM
  // output is late in the cycle
  wire [SYNC_COUNT_W-1:0] perm_members = sync_popcount16(perm_membership);

  reg [31:0] p0_point;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p0_valid      <= 1'b0;
      p0_slot       <= {SYNC_SLOT_W{1'b0}};
      p0_kind       <= 2'd0;
      p0_icycle     <= {ICYCLE_W{1'b0}};
      p0_membership <= 16'd0;
      p0_enough     <= 1'b0;
      p0_point      <= 32'd0;
    end else begin
      p0_valid <= perm_valid && cfg_en && !flush;
      if (perm_valid) begin
        p0_slot       <= perm_slot;
        p0_kind       <= perm_type[1:0];
        p0_icycle     <= perm_icycle;
        p0_membership <= perm_membership;
        p0_enough     <= perm_members != 5'd0 &&
            perm_members >= {{(SYNC_COUNT_W - SYNC_THRESH_W) {1'b0}}, cfg_int_min};
        p0_point      <= perm_point[31:0];
      end
    end
  end

  // Frame stage 1 registers; the control side decides the line change
  reg [SYNC_SLOT_W-1:0] f1_slot;
  reg [1:0] f1_kind;
  reg [HW-1:0] f1_change_half;
  reg [31:0] f1_age;
  reg f1_match;
  reg f1_own_line;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f1_valid        <= 1'b0;
      f1_slot         <= {SYNC_SLOT_W{1'b0}};
      f1_kind         <= 2'd0;
      f1_age          <= 32'd0;
      f1_match        <= 1'b0;
      f1_own_line     <= 1'b0;
      f1_change       <= SYNC_CHANGE_NONE;
      f1_change_half  <= {HW{1'b0}};
    end else begin
      f1_valid    <= stage1_valid && !flush;
      f1_slot     <= p0_slot;
      f1_kind     <= p0_kind;
      // stage 2 sees the relative time of this cycle's cluster time, so the
      // age counts from this cycle's local time
      f1_age      <= tb_local[31:0] - p0_point;
      f1_match    <= stage1_match;
      f1_own_line <= stage1_own_line;
      f1_change   <= stage1_change;
      // the term that a line change adds is selected here, to keep the mux
      // out of stage 2's sum
      f1_change_half <= stage1_change == SYNC_CHANGE_CANDIDATE ? half_window_half :
          stage1_change == SYNC_CHANGE_MASTER ? master_shift_rel[15+:HW] : {HW{1'b0}};
    end
  end

  // Frame stage 2: deviation from the line, and the offset of a line set
  // by this frame. A master frame on a following switch is scheduled at D.
  // The age is signed: a frame can arrive in the cycle its point is reached
  // The age plus the borrow of the relative time's low half at bit 32
  wire [REL_HIGH_W-1:0] age_high = f1_age[31] ? (rel_borrow_r1 ? {REL_HIGH_W{1'b0}} : {REL_HIGH_W{1'b1}}) :
      {{(REL_HIGH_W - 1) {1'b0}}, rel_borrow_r1};
  wire [RW-1:0] age_inverted = ~{age_high, f1_age};
  // While waiting for acknowledge the offset holds the own line's point
  // from the cycle start, so an acknowledge needs no operand of its own
  wire [RW-1:0] expected_base = line_offset;
  wire [RW-1:0] expected_shift = f1_kind == KIND_IN ? {RW{1'b0}} : master_shift_rel;
  wire [RW-1:0] deviation_now = sync_sum4(rel_unborrowed, age_inverted, ~expected_base, expected_shift, 2'b11);
  wire [RW-1:0] change_term = {{(RW - HW - 15) {f1_change_half[HW-1]}}, f1_change_half, 15'd0};
  assign proposal = sync_sum4(rel_unborrowed, age_inverted, change_term, {RW{1'b0}}, 2'b01);
  assign line_change_f2 = f1_valid && f1_change != SYNC_CHANGE_NONE;


  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f2_valid     <= 1'b0;
      f2_slot      <= {SYNC_SLOT_W{1'b0}};
      f2_kind      <= 2'd0;
      f2_deviation <= {RW{1'b0}};
      f2_match     <= 1'b0;
      f2_own_line  <= 1'b0;
      f2_changed   <= 1'b0;
    end else begin
      f2_valid    <= f1_valid && !flush;
      f2_slot     <= f1_slot;
      f2_kind     <= f1_kind;
      f2_match    <= f1_match;
      f2_own_line <= f1_own_line;
      f2_changed  <= line_change_f2;
      // A frame that sets the line lies on it: at the window's start for a
      // new candidate, at the scheduled point otherwise
      if (line_change_f2) begin
        f2_deviation <= f1_change == SYNC_CHANGE_CANDIDATE ? half_window_negated : {RW{1'b0}};
      end else if (!rel_fits) begin
        f2_deviation <= {rel_sign, {(RW - 1) {~rel_sign}}};
      end else begin
        f2_deviation <= deviation_now;
      end
    end
  end

endmodule
