// Stage 3 of the control side's frame pipeline. Each frame's deviation
// from the line is checked against the acceptance window, the first frame
// of a sender in schedule goes into the median, and the in and out sets of
// the window are kept until the close copies them to SYNC_SEEN. The
// acknowledge decisions that need the deviation are made here as well.
module als_sync_judge (
    clk,
    rst_n,
    cfg_cm,
    state,
    synced,
    loading,
    candidate_open,
    half_window_ns,
    half_window_relative,
    held_write,
    frame_membership_s0,
    line_change_s1,
    client_integrate,
    line_change_s3,
    flush,
    frame_valid_s2,
    frame_slot_s2,
    frame_kind_s2,
    deviation_s2,
    frame_match_s2,
    frame_own_line_s2,
    frame_changed_s2,
    close_take,
    close_start,
    sets_clear,
    members_sent,
    own_membership,
    take_frame,
    bucket_out,
    acknowledge_own,
    acknowledge_other,
    median_valid,
    median_result,
    median_count,
    count_in,
    count_out,
    status_members,
    seen_in,
    seen_out,
    diagnostic_valid,
    diagnostic_slot,
    diagnostic_deviation
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_sync.vh"

  localparam RELATIVE_W = SYNC_RELATIVE_W;
  localparam RELATIVE_NS_W = SYNC_RELATIVE_NS_W;
  localparam COUNT_W = SYNC_COUNT_W;
  localparam [1:0] KIND_CA = 2'd2;
  localparam [1:0] KIND_IN = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire cfg_cm;
  input wire [SYNC_STATE_W-1:0] state;
  input wire synced;
  input wire loading;
  input wire candidate_open;
  input wire [SYNC_ACCEPT_W:0] half_window_ns;
  input wire [RELATIVE_W-1:0] half_window_relative;
  input wire held_write;
  input wire [15:0] frame_membership_s0;
  input wire line_change_s1;
  input wire client_integrate;
  input wire line_change_s3;
  input wire flush;
  input wire frame_valid_s2;
  input wire [SYNC_SLOT_W-1:0] frame_slot_s2;
  input wire [1:0] frame_kind_s2;
  input wire [RELATIVE_W-1:0] deviation_s2;
  input wire frame_match_s2;
  input wire frame_own_line_s2;
  input wire frame_changed_s2;
  input wire close_take;
  input wire close_start;
  input wire sets_clear;
  input wire members_sent;
  input wire [15:0] own_membership;
  output wire take_frame;
  output wire bucket_out;
  output wire acknowledge_own;
  output wire acknowledge_other;
  output wire median_valid;
  output wire [SYNC_DEV_W-1:0] median_result;
  output wire [COUNT_W-1:0] median_count;
  output wire [COUNT_W-1:0] count_in;
  output wire [COUNT_W-1:0] count_out;
  output reg [15:0] status_members;
  output reg [15:0] seen_in;
  output reg [15:0] seen_out;
  output reg diagnostic_valid;
  output reg [SYNC_SLOT_W-1:0] diagnostic_slot;
  output reg [SYNC_DEV_W-1:0] diagnostic_deviation;

  reg [15:0] in_set;
  reg [15:0] out_set;
  reg cm_out;
  reg cm_out_only;

  // Membership of the last compressed frame; such frames do not come back
  // to back
  reg [15:0] held_membership;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_membership <= 16'd0;
    end else if (held_write) begin
      held_membership <= frame_membership_s0;
    end
  end

  // Window check
  wire frame_master_s2 = !frame_slot_s2[4];
  wire frame_from_cm_s2 = frame_slot_s2 == SYNC_SLOT_CM;
  // The window ends are whole ns below 2^23, so the check needs the
  // deviation's low ns bits, with a fraction only at the upper end. Its
  // lower end, d >= -w, is d > ~w, with no carry chain.
  localparam WINDOW_W = SYNC_ACCEPT_W + 1;
  wire [RELATIVE_NS_W-1:0] deviation_ns = deviation_s2[RELATIVE_W-1:FRAC_W];
  wire [WINDOW_W-1:0] deviation_short = deviation_ns[WINDOW_W-1:0];
  wire [WINDOW_W-1:0] window_ns = half_window_ns;
  wire deviation_near = &deviation_ns[RELATIVE_NS_W-1:WINDOW_W-1] || ~|deviation_ns[RELATIVE_NS_W-1:WINDOW_W-1];
  wire in_window = deviation_near && $signed(
      deviation_short
  ) > $signed(
      ~window_ns
  ) && ($signed(
      deviation_short
  ) < $signed(
      window_ns
  ) || (deviation_short == window_ns && deviation_s2[FRAC_W-1:0] == {FRAC_W{1'b0}}));
  wire on_line = in_window && frame_match_s2;

  // In or out of schedule
  wire bucket_frame = frame_kind_s2 == KIND_IN && (cfg_cm ? frame_master_s2 : frame_from_cm_s2);
  wire first_in = cfg_cm ? !in_set[frame_slot_s2[3:0]] : ~|in_set;
  wire bucket_in = frame_valid_s2 && synced && bucket_frame && on_line && !loading;
  assign bucket_out = frame_valid_s2 && synced && bucket_frame && !on_line && !loading;
  // A candidate takes every frame up to AW after the first one's point.
  // Frames that fell due in one cycle come out in slot order, so one with an
  // earlier point than the first can follow it and still joins.
  wire candidate_window = $signed(deviation_s2) <= $signed(half_window_relative) && frame_match_s2;
  wire candidate_in = frame_valid_s2 && candidate_open && bucket_frame && candidate_window && !loading;
  // Line changes and a return to listening clear the median a cycle later,
  // from flops; the frame in stage 3 after a change of stage 1 is of the
  // old line and stays out
  reg line_changed_s1;
  reg median_flush;
  assign take_frame = (bucket_in || candidate_in) && first_in && !line_changed_s1;
  wire [15:0] frame_bits = cfg_cm ? (16'd1 << frame_slot_s2[3:0]) : held_membership;

  // Acknowledges judged by their deviation
  assign acknowledge_own = frame_valid_s2 && frame_kind_s2 == KIND_CA && frame_own_line_s2 && state == SYNC_CS_WAIT &&
      on_line && !loading;
  assign acknowledge_other = frame_valid_s2 && frame_kind_s2 == KIND_CA && frame_master_s2 && !frame_changed_s2 &&
      state == SYNC_TENTATIVE && !on_line && !loading;

  // Deviation in ns with 8 fraction bits, saturated, for the median and
  // the slot diagnostics of the frames that a window judges
  wire deviation8_fits = &deviation_s2[RELATIVE_W-1:SYNC_DEV_W+7] || ~|deviation_s2[RELATIVE_W-1:SYNC_DEV_W+7];
  wire [SYNC_DEV_W-1:0] deviation8 = deviation8_fits ? deviation_s2[SYNC_DEV_W+7:8] :
      {deviation_s2[RELATIVE_W-1], {(SYNC_DEV_W - 1) {~deviation_s2[RELATIVE_W-1]}}};

  always @(*) begin
    diagnostic_valid     = frame_valid_s2 && bucket_frame && synced && !loading;
    diagnostic_slot      = frame_slot_s2;
    diagnostic_deviation = deviation8;
  end

  // Median of the window. Its frames lie within milliseconds of the line
  // (a candidate's first frame came out at most a few core cycles before
  // its followers), so their deviations need no saturation.
  wire [SYNC_DEV_W-1:0] median_input = deviation_s2[SYNC_DEV_W+7:8];
  wire median_clear_now = close_take || line_changed_s1 || median_flush;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_changed_s1 <= 1'b0;
      median_flush    <= 1'b0;
    end else begin
      line_changed_s1 <= line_change_s1;
      median_flush    <= line_change_s3 || flush;
    end
  end

  als_sync_median #(
      .VALUE_W(SYNC_DEV_W)
  ) u_median (
      .clk          (clk),
      .rst_n        (rst_n),
      .median_clear (median_clear_now),
      .median_insert(take_frame),
      .median_value (median_input),
      .median_take  (close_take),
      .median_valid (median_valid),
      .median_result(median_result),
      .median_count (median_count)
  );

  // A following switch counts the compressed frame's membership in, and
  // the compression master once when it was seen only out of schedule
  assign count_in  = sync_popcount16(seen_in);
  assign count_out = cfg_cm ? sync_popcount16(seen_out) : {{(COUNT_W - 1) {1'b0}}, cm_out_only};

  // Sets of the window. A new line, a load into the next cycle, stage 3's
  // line change and a return to listening clear them.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_set         <= 16'd0;
      out_set        <= 16'd0;
      cm_out         <= 1'b0;
      cm_out_only    <= 1'b0;
      seen_in        <= 16'd0;
      seen_out       <= 16'd0;
      status_members <= 16'd0;
    end else begin
      if (take_frame) begin
        in_set <= in_set | frame_bits;
        if (!cfg_cm) begin
          status_members <= held_membership;
        end
      end
      if (bucket_out) begin
        out_set <= out_set | frame_bits;
        cm_out  <= 1'b1;
      end

      if (line_change_s1) begin
        in_set  <= client_integrate ? frame_membership_s0 : 16'd0;
        out_set <= 16'd0;
        cm_out  <= 1'b0;
        if (client_integrate) begin
          status_members <= frame_membership_s0;
        end
      end

      if (close_start) begin
        seen_in     <= in_set;
        seen_out    <= cfg_cm ? out_set & ~in_set : 16'd0;
        cm_out_only <= cm_out && ~|in_set;
        in_set      <= 16'd0;
        out_set     <= 16'd0;
        cm_out      <= 1'b0;
      end
      if (sets_clear) begin
        in_set  <= 16'd0;
        out_set <= 16'd0;
        cm_out  <= 1'b0;
      end

      if (members_sent) begin
        status_members <= own_membership;
      end
    end
  end

endmodule
