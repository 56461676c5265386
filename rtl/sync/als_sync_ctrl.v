// Control side of the synchronization unit. Every permanent PCF is placed
// against the current time line, kept as a 64-bit cluster-time reference
// plus a short offset: the frame pipeline works out each frame's deviation
// from the line's scheduled receive point, the frames in schedule go into
// the median, and at the window's close the state machine runs its checks,
// the step is requested and the compressed frame scheduled.
module als_sync_ctrl (
    clk,
    rst_n,
    cfg_en,
    cfg_cm,
    cfg_cs_en,
    cfg_corr_en,
    cfg_rate_en,
    cfg_restart_pulse,
    cfg_members,
    cfg_max_delay,
    cfg_accept,
    cfg_comp_delay,
    cfg_int_min,
    cfg_sync_min,
    cfg_listen_cycles,
    cfg_tentative_cycles,
    cfg_stable_cycles,
    cfg_rate_shift,
    cfg_own_id,
    cfg_icycle_len,
    cfg_tb_rate,
    tb_local,
    tb_cluster,
    tb_offset,
    tb_cycle_start,
    tb_cycle_num,
    tb_cycle_pulse,
    permanent_valid,
    permanent_slot,
    permanent_type,
    permanent_icycle,
    permanent_membership,
    permanent_point,
    release_hold,
    return_slots,
    own_valid,
    own_ready,
    own_type,
    own_icycle,
    own_membership,
    own_reference_local,
    state,
    sync_corr_valid,
    sync_corr_offset,
    sync_load_valid,
    sync_load_offset,
    sync_load_cycle,
    sync_load_start,
    tb_corr_refused_valid,
    tb_corr_refused_source,
    sync_rate_adj,
    pcf_win_valid,
    pcf_win_start,
    pcf_win_end,
    status_good,
    status_members,
    seen_in,
    seen_out,
    last_correction,
    diagnostic_valid,
    diagnostic_slot,
    diagnostic_deviation,
    counter_event_valid,
    counter_event_data,
    eev_valid,
    eev_data,
    state_pulse
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_events.vh"
  `include "als_sync.vh"

  localparam RELATIVE_W = SYNC_RELATIVE_W;
  localparam RELATIVE_NS_W = SYNC_RELATIVE_NS_W;
  localparam HALF_W = SYNC_HALF_W;
  localparam COUNT_W = SYNC_COUNT_W;
  localparam [1:0] HOLD_START = SYNC_HOLD_CYCLES;
  localparam [4:0] MARGIN_START = SYNC_CLOSE_MARGIN;
  // the time base refuses a request two or three cycles after it, and
  // takes a load within a few cycles
  localparam [5:0] REFUSE_WAIT = 6'd4;
  localparam [5:0] LOAD_WAIT_MAX = 6'd63;
  localparam [1:0] KIND_CS = 2'd1;
  localparam [1:0] KIND_CA = 2'd2;
  localparam [1:0] KIND_IN = 2'd3;

  // Operations of als_sync_point
  localparam [2:0] OPERATION_FOLD = 3'd0;
  localparam [2:0] OPERATION_POINT = 3'd2;
  localparam [2:0] OPERATION_LOCAL = 3'd3;
  localparam [2:0] OPERATION_CLUSTER = 3'd4;
  localparam [2:0] OPERATION_START_LOCAL = 3'd5;

  // Terms of an operation
  localparam [1:0] TERM_DISPATCH = 2'd0;
  localparam [1:0] TERM_WINDOW_START = 2'd2;
  localparam [1:0] TERM_WINDOW_END = 2'd3;


  input wire clk;
  input wire rst_n;
  input wire cfg_en;
  input wire cfg_cm;
  input wire cfg_cs_en;
  input wire cfg_corr_en;
  input wire cfg_rate_en;
  input wire cfg_restart_pulse;
  input wire [SYNC_DELAY_W-1:0] cfg_max_delay;
  input wire [SYNC_ACCEPT_W-1:0] cfg_accept;
  input wire [SYNC_COMP_DELAY_W-1:0] cfg_comp_delay;
  input wire [SYNC_THRESH_W-1:0] cfg_int_min;
  input wire [SYNC_THRESH_W-1:0] cfg_sync_min;
  input wire [SYNC_TIMER_W-1:0] cfg_listen_cycles;
  input wire [SYNC_TIMER_W-1:0] cfg_tentative_cycles;
  input wire [SYNC_TIMER_W-1:0] cfg_stable_cycles;
  input wire [SYNC_RATE_SHIFT_W-1:0] cfg_rate_shift;
  input wire [7:0] cfg_own_id;
  input wire [31:0] cfg_icycle_len;
  // only TB_RATE >> 12 is used, as the limit of the rate adjustment
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [RATE_W-1:0] cfg_tb_rate;
  // only the low half of local time is used, for the age of a frame
  input wire [TIME_W-1:0] tb_local;
  // the filter has already checked the membership against SYNC_MEMBERS
  input wire [15:0] cfg_members;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [ICYCLE_W-1:0] tb_cycle_num;
  input wire [TIME_W-1:0] tb_cluster;
  input wire [TIME_W-1:0] tb_offset;
  input wire [TIME_W-1:0] tb_cycle_start;
  input wire tb_cycle_pulse;
  input wire permanent_valid;
  input wire [SYNC_SLOT_W-1:0] permanent_slot;
  input wire [ICYCLE_W-1:0] permanent_icycle;
  input wire [15:0] permanent_membership;
  // the filter passes types 1 to 3 only, and the age since the permanence
  // point is taken from the low half of local time
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PCF_TYPE_W-1:0] permanent_type;
  input wire [TIME_W-1:0] permanent_point;
  output wire release_hold;
  output wire [SYNC_SLOTS-1:0] return_slots;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg own_valid;
  input wire own_ready;
  output reg [PCF_TYPE_W-1:0] own_type;
  output reg [ICYCLE_W-1:0] own_icycle;
  output wire [15:0] own_membership;
  output reg [TIME_W-1:0] own_reference_local;
  output wire [SYNC_STATE_W-1:0] state;
  output wire sync_corr_valid;
  output wire [TIME_W-1:0] sync_corr_offset;
  output wire sync_load_valid;
  output wire [TIME_W-1:0] sync_load_offset;
  output wire [ICYCLE_W-1:0] sync_load_cycle;
  output wire [TIME_W-1:0] sync_load_start;
  input wire tb_corr_refused_valid;
  input wire tb_corr_refused_source;
  output wire [RATE_W-1:0] sync_rate_adj;
  output wire pcf_win_valid;
  output wire [TIME_W-1:0] pcf_win_start;
  output wire [TIME_W-1:0] pcf_win_end;
  output wire [7:0] status_good;
  output reg [15:0] status_members;
  output reg [15:0] seen_in;
  output reg [15:0] seen_out;
  output wire [31:0] last_correction;
  output reg diagnostic_valid;
  output reg [SYNC_SLOT_W-1:0] diagnostic_slot;
  output reg [SYNC_DEV_W-1:0] diagnostic_deviation;
  output wire counter_event_valid;
  output wire [CEV_W-1:0] counter_event_data;
  output wire eev_valid;
  output wire [EEV_W-1:0] eev_data;
  output wire state_pulse;

  function [RELATIVE_W-1:0] half_to_relative;
    input [HALF_W-1:0] half;
    begin
      half_to_relative = {{(RELATIVE_W - HALF_W - 15) {half[HALF_W-1]}}, half, 15'd0};
    end
  endfunction

  // Configured times in half ns. Those used in frame arithmetic are
  // registered, because they are static while the unit is enabled.
  wire [HALF_W-1:0] delay_half = {{(HALF_W - SYNC_DELAY_W - 1) {1'b0}}, cfg_max_delay, 1'b0};
  // AW/2 is AW >> 1 in whole ns
  wire [HALF_W-1:0] accept_half = {
    {(HALF_W - SYNC_ACCEPT_W) {1'b0}}, cfg_accept[SYNC_ACCEPT_W-1:1], 1'b0
  };
  wire [HALF_W-1:0] accept_full_half = {{(HALF_W - SYNC_ACCEPT_W - 1) {1'b0}}, cfg_accept, 1'b0};
  wire [HALF_W-1:0] compression_half = {
    {(HALF_W - SYNC_COMP_DELAY_W - 1) {1'b0}}, cfg_comp_delay, 1'b0
  };
  reg [HALF_W-1:0] schedule_half;  // D, or 2D + AW/2 + CD for a switch that follows
  reg [HALF_W-1:0] master_shift_half;  // scheduled point minus D

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      schedule_half     <= {HALF_W{1'b0}};
      master_shift_half <= {HALF_W{1'b0}};
    end else begin
      schedule_half        <= cfg_cm ? delay_half : delay_half + delay_half + accept_half + compression_half;
      master_shift_half <= cfg_cm ? {HALF_W{1'b0}} : delay_half + accept_half + compression_half;
    end
  end

  wire [RELATIVE_W-1:0] schedule_relative = half_to_relative(schedule_half);
  wire [RELATIVE_W-1:0] half_window_relative = half_to_relative(accept_half);
  wire [RELATIVE_W-1:0] half_window_negated = half_to_relative(-accept_half);
  wire [RELATIVE_W-1:0] master_shift_relative = half_to_relative(master_shift_half);
  wire [RELATIVE_W-1:0] cycle_relative = {{(RELATIVE_W - 48) {1'b0}}, cfg_icycle_len, 16'd0};
  wire [RELATIVE_NS_W-1:0] half_window_ns = {
    {(RELATIVE_NS_W - SYNC_ACCEPT_W + 1) {1'b0}}, cfg_accept[SYNC_ACCEPT_W-1:1]
  };
  wire [15:0] own_bit = cfg_own_id < 8'd16 ? (16'd1 << cfg_own_id[3:0]) : 16'd0;

  // Window ends from the line point: -(S + AW/2) and 2D + AW + CD - S.
  // Both are kept as nets above their constant bit 0, so that the select
  // of the window end is not moved ahead of one shared sum.
  wire [HALF_W-1:0] window_start_sum = -(schedule_half + accept_half);
  wire [HALF_W-1:0] window_end_sum = delay_half + delay_half + accept_full_half + compression_half - schedule_half;
  (* keep *) wire [HALF_W-1:1] window_start_kept = window_start_sum[HALF_W-1:1];
  (* keep *) wire [HALF_W-1:1] window_end_kept = window_end_sum[HALF_W-1:1];
  wire [HALF_W-1:0] window_start_half = {window_start_kept, window_start_sum[0]};
  wire [HALF_W-1:0] window_end_half = {window_end_kept, window_end_sum[0]};

  // State machine and line state
  wire [SYNC_STATE_W-1:0] fsm_state;
  wire coldstart_due;
  wire listen_entered;
  wire restart_clear;
  wire state_changed;
  wire clique_valid;
  wire clique_kind;
  assign state = fsm_state;
  assign state_pulse = state_changed;

  wire synced = fsm_state == SYNC_TENTATIVE || fsm_state == SYNC_STABLE;
  wire flush = listen_entered || fsm_state == SYNC_DISABLED || !cfg_en;
  wire unit_on = cfg_en && fsm_state != SYNC_DISABLED && !cfg_restart_pulse;

  reg [TIME_W-1:0] line_reference;
  reg [RELATIVE_W-1:0] line_offset;
  reg [ICYCLE_W-1:0] line_number;
  reg line_active;
  reg candidate_open;
  reg fresh_line;
  reg [15:0] in_set;
  reg [15:0] out_set;
  reg cm_out;
  reg [1:0] hold_count;

  // Time line load: the point is requested, the load computed and sent,
  // and the unit waits for the time base to be in the line's cycle. The
  // line stands still meanwhile, and the frame side releases no frame.
  reg load_request;
  reg load_computing;
  reg load_wait;
  reg load_next;
  reg [5:0] load_wait_count;
  wire loading = load_request || load_computing || load_wait;
  // Frames that fall due meanwhile wait in their slots
  assign release_hold = loading;
  wire hold = hold_count != 2'd0 || loading;

  // Frame stages 0 to 2 and the relative time, in als_sync_deviation
  wire frame_valid_s0;
  wire [SYNC_SLOT_W-1:0] frame_slot_s0;
  wire [1:0] frame_kind_s0;
  wire [ICYCLE_W-1:0] frame_icycle_s0;
  wire [15:0] frame_membership_s0;
  wire frame_enough_s0;
  wire frame_valid_s1;
  wire [1:0] frame_change_s1;
  wire [RELATIVE_W-1:0] proposal;
  wire line_change_s2;
  wire frame_valid_s2;
  wire [SYNC_SLOT_W-1:0] frame_slot_s2;
  wire [1:0] frame_kind_s2;
  wire [RELATIVE_W-1:0] deviation_s2;
  wire frame_match_s2;
  wire frame_own_line_s2;
  wire frame_changed_s2;
  wire [RELATIVE_NS_W-1:0] relative_line_ns;

  // Frame stage 1: the line changes that type and state decide and the
  // cycle number check
  wire frame_master = !frame_slot_s0[4];
  wire frame_from_cm = frame_slot_s0 == SYNC_SLOT_CM;
  wire [1:0] frame_kind = frame_kind_s0;
  wire frame_valid = frame_valid_s0 && cfg_en && !loading;
  wire frame_own_line = frame_kind == KIND_CA && fsm_state == SYNC_CS_WAIT && !line_active;
  wire frame_match = frame_own_line ? frame_icycle_s0 == tb_cycle_num : frame_icycle_s0 == line_number;
  // integration frames are taken as in listening while a coldstart waits
  wire listen_like = fsm_state == SYNC_LISTEN || fsm_state == SYNC_CS_SENT || fsm_state == SYNC_CS_WAIT;
  wire take_coldstart = frame_valid && frame_kind == KIND_CS && cfg_cs_en && frame_master &&
      (fsm_state == SYNC_LISTEN || fsm_state == SYNC_CS_SENT || fsm_state == SYNC_CS_WAIT ||
       fsm_state == SYNC_TENTATIVE);
  // An acknowledge of another cycle number than the line's is on another
  // time line for a tentative switch; one of the same number is judged by
  // its deviation in stage 3
  wire take_acknowledge = frame_valid && frame_kind == KIND_CA && frame_master &&
      (fsm_state == SYNC_LISTEN || (fsm_state == SYNC_TENTATIVE && !frame_match));
  wire client_integrate = frame_valid && frame_kind == KIND_IN && !cfg_cm && frame_from_cm &&
      listen_like && frame_enough_s0;
  wire open_candidate = frame_valid && frame_kind == KIND_IN && cfg_cm && frame_master && listen_like && !line_active;
  wire line_change_s1 = take_coldstart || take_acknowledge || client_integrate || open_candidate;
  wire [1:0] change_kind = open_candidate ? SYNC_CHANGE_CANDIDATE :
      client_integrate ? SYNC_CHANGE_COMPRESSED : SYNC_CHANGE_MASTER;

  // Membership of the last compressed frame, for stage 3; such frames do
  // not come back to back
  reg [15:0] held_membership;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_membership <= 16'd0;
    end else if (frame_valid && frame_from_cm) begin
      held_membership <= frame_membership_s0;
    end
  end

  als_sync_deviation u_deviation (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg_en               (cfg_en),
      .cfg_int_min          (cfg_int_min),
      .flush                (flush),
      .tb_local             (tb_local),
      .tb_cluster           (tb_cluster),
      .line_reference       (line_reference),
      .line_offset          (line_offset),
      .master_shift_relative(master_shift_relative),
      .half_window_half     (accept_half),
      .half_window_negated  (half_window_negated),
      .permanent_valid      (permanent_valid),
      .permanent_slot       (permanent_slot),
      .permanent_type       (permanent_type),
      .permanent_icycle     (permanent_icycle),
      .permanent_membership (permanent_membership),
      .permanent_point      (permanent_point),
      .frame_valid_s0       (frame_valid_s0),
      .frame_slot_s0        (frame_slot_s0),
      .frame_kind_s0        (frame_kind_s0),
      .frame_icycle_s0      (frame_icycle_s0),
      .frame_membership_s0  (frame_membership_s0),
      .frame_enough_s0      (frame_enough_s0),
      .stage1_valid         (frame_valid),
      .stage1_match         (frame_match || line_change_s1),
      .stage1_own_line      (frame_own_line),
      .stage1_change        (line_change_s1 ? change_kind : SYNC_CHANGE_NONE),
      .frame_valid_s1       (frame_valid_s1),
      .frame_change_s1      (frame_change_s1),
      .proposal             (proposal),
      .line_change_s2       (line_change_s2),
      .frame_valid_s2       (frame_valid_s2),
      .frame_slot_s2        (frame_slot_s2),
      .frame_kind_s2        (frame_kind_s2),
      .deviation_s2         (deviation_s2),
      .frame_match_s2       (frame_match_s2),
      .frame_own_line_s2    (frame_own_line_s2),
      .frame_changed_s2     (frame_changed_s2),
      .relative_line_ns     (relative_line_ns)
  );


  // PCFs that reach stage 1 or stage 3 while a load runs go back to their
  // slots and are released again once it is through. The frame that took
  // the line is not among them. A refused load returns them as well, and
  // they are then looked at in listening.
  wire [SYNC_SLOTS-1:0] one_slot = {{(SYNC_SLOTS - 1) {1'b0}}, 1'b1};
  wire return_early = frame_valid_s0 && loading;
  wire return_late = frame_valid_s2 && loading && !frame_changed_s2;
  assign return_slots = (return_early ? one_slot << frame_slot_s0 : {SYNC_SLOTS{1'b0}}) |
      (return_late ? one_slot << frame_slot_s2 : {SYNC_SLOTS{1'b0}});

  // Frame stage 3: in or out of schedule, median, sets and events
  wire frame_master_s2 = !frame_slot_s2[4];
  wire frame_from_cm_s2 = frame_slot_s2 == SYNC_SLOT_CM;
  // d >= -w is d > ~w, with no carry chain
  // The window ends are whole ns below 2^23, so the check needs the
  // deviation's low ns bits, with a fraction only at the upper end. Its
  // lower end, d >= -w, is d > ~w, with no carry chain.
  localparam WINDOW_W = SYNC_ACCEPT_W + 1;
  wire [RELATIVE_NS_W-1:0] deviation_ns = deviation_s2[RELATIVE_W-1:FRAC_W];
  wire [WINDOW_W-1:0] deviation_short = deviation_ns[WINDOW_W-1:0];
  wire [WINDOW_W-1:0] window_ns = half_window_ns[WINDOW_W-1:0];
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
  wire bucket_frame = frame_kind_s2 == KIND_IN && (cfg_cm ? frame_master_s2 : frame_from_cm_s2);
  wire first_in = cfg_cm ? !in_set[frame_slot_s2[3:0]] : ~|in_set;
  wire bucket_in = frame_valid_s2 && synced && bucket_frame && on_line && !loading;
  wire bucket_out = frame_valid_s2 && synced && bucket_frame && !on_line && !loading;
  // A candidate takes every frame up to AW after the first one's point.
  // Frames that fell due in one cycle come out in slot order, so one with an
  // earlier point than the first can follow it and still joins.
  wire candidate_window = $signed(deviation_s2) <= $signed(half_window_relative) && frame_match_s2;
  wire candidate_in = frame_valid_s2 && candidate_open && bucket_frame && candidate_window && !loading;
  wire newer_change = line_change_s1 || (frame_valid_s1 && frame_change_s1 != SYNC_CHANGE_NONE);
  // Line changes and a return to listening clear the median a cycle later,
  // from flops; the frame in stage 3 after a change of stage 1 is of the
  // old line and stays out
  reg line_changed_s1;
  reg median_flush;
  wire take_frame = (bucket_in || candidate_in) && first_in && !line_changed_s1;
  wire [15:0] frame_bits = cfg_cm ? (16'd1 << frame_slot_s2[3:0]) : held_membership;
  wire acknowledge_own = frame_valid_s2 && frame_kind_s2 == KIND_CA && frame_own_line_s2 && fsm_state == SYNC_CS_WAIT &&
      on_line && !loading;
  wire acknowledge_other = frame_valid_s2 && frame_kind_s2 == KIND_CA && frame_master_s2 && !frame_changed_s2 &&
      fsm_state == SYNC_TENTATIVE && !on_line && !loading;
  wire line_change_s3 = (acknowledge_own || acknowledge_other) && !newer_change && unit_on;
  wire window_event = bucket_out && !flush;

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
  wire median_valid;
  wire [SYNC_DEV_W-1:0] median_result;
  wire [COUNT_W-1:0] median_count;
  reg close_take;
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

  // Close of a window: armed once the line's relative time passes the
  // window end, taken after the margin in a quiet cycle. The line moves
  // on by L in the cycle of the median and by the median in the next.
  wire frames_moving = permanent_valid || frame_valid_s0 || frame_valid_s1 || frame_valid_s2;
  wire point_busy;
  reg operation_start;
  reg close_armed;
  reg [4:0] close_margin;
  reg closing;
  reg close_second;
  reg close_integrate;
  reg close_compress;
  reg cm_out_only;
  // flush depends on a granted acknowledge, so the close and the grants
  // look at its causes (unit_on) instead
  wire close_start = close_armed && close_margin == 5'd0 && !frames_moving && !loading &&
      !point_busy && !operation_start && !closing && !close_second && unit_on;
  wire close_now = closing && median_valid;
  wire integrate_ok = close_now && candidate_open && median_count != 5'd0 &&
      median_count >= {{(COUNT_W - SYNC_THRESH_W) {1'b0}}, cfg_int_min};
  // A following switch counts the compressed frame's membership in, and
  // the compression master once when it was seen only out of schedule
  wire [COUNT_W-1:0] count_in = sync_popcount16(seen_in);
  wire [COUNT_W-1:0] count_out = cfg_cm ? sync_popcount16(
      seen_out
  ) : {{(COUNT_W - 1) {1'b0}}, cm_out_only};
  wire check_valid = close_now && synced && !fresh_line;
  wire [RELATIVE_W-1:0] median_relative = {
    {(RELATIVE_W - SYNC_DEV_W - 8) {median_result[SYNC_DEV_W-1]}}, median_result, 8'd0
  };
  wire compress = close_now && cfg_cm && median_count != 5'd0 && (synced || integrate_ok);

  // Correction and rate
  wire correction_busy;
  reg regular_this_cycle;
  wire refused = tb_corr_refused_valid && tb_corr_refused_source;
  wire step_request = close_now && synced && median_count != 5'd0 && !correction_busy &&
      !regular_this_cycle && cfg_corr_en && !listen_entered;
  wire point_done;
  wire [TIME_W-1:0] point_result;
  reg [2:0] operation_kind;
  reg coldstart_load;
  wire coldstart_point = point_done && operation_kind == OPERATION_START_LOCAL && coldstart_load;
  wire operation_point_done = (point_done && operation_kind == OPERATION_POINT) || coldstart_point;

  als_sync_corr u_corr (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_corr_en     (cfg_corr_en),
      .cfg_rate_en     (cfg_rate_en),
      .cfg_rate_shift  (cfg_rate_shift),
      .cfg_icycle_len  (cfg_icycle_len),
      .rate_limit      (cfg_tb_rate[RATE_W-1:SYNC_RATE_LIMIT_SHIFT]),
      .rate_clear      (restart_clear),
      .refused         (refused),
      .step_valid      (step_request),
      .step_median     (median_result),
      .line_valid      (operation_point_done),
      .line_number     (line_number),
      .line_point      (point_result),
      .line_sched      (coldstart_point ? {RELATIVE_W{1'b0}} : schedule_relative),
      .correction_busy (correction_busy),
      .sync_corr_valid (sync_corr_valid),
      .sync_corr_offset(sync_corr_offset),
      .sync_load_valid (sync_load_valid),
      .sync_load_offset(sync_load_offset),
      .sync_load_start (sync_load_start),
      .sync_rate_adj   (sync_rate_adj),
      .last_correction (last_correction)
  );

  assign sync_load_cycle = line_number;

  // State machine
  wire acknowledge_sent;
  wire load_refused = load_wait && refused;
  // The load is in once the time base shows its offset, or after a while
  // when a register step has moved the offset as well
  wire load_seen = tb_offset == sync_load_offset || load_wait_count == LOAD_WAIT_MAX;
  wire line_ready = load_wait && load_wait_count >= REFUSE_WAIT && !refused && load_seen &&
      tb_cycle_num == line_number;

  als_sync_fsm u_fsm (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cfg_en                (cfg_en),
      .cfg_cs_en             (cfg_cs_en),
      .cfg_restart_pulse     (cfg_restart_pulse),
      .cfg_sync_min          (cfg_sync_min),
      .cfg_listen_cycles     (cfg_listen_cycles),
      .cfg_tentative_cycles  (cfg_tentative_cycles),
      .cfg_stable_cycles     (cfg_stable_cycles),
      .tb_cycle_pulse        (tb_cycle_pulse && !loading),
      .event_coldstart       (take_coldstart),
      .event_acknowledge     (take_acknowledge || line_change_s3),
      .event_integrate       (client_integrate || integrate_ok),
      .event_acknowledge_sent(acknowledge_sent),
      .event_load_refused    (load_refused),
      .check_valid           (check_valid),
      .check_in              (count_in),
      .check_out             (count_out),
      .state                 (fsm_state),
      .status_good           (status_good),
      .coldstart_due         (coldstart_due),
      .listen_entered        (listen_entered),
      .restart_clear         (restart_clear),
      .state_changed         (state_changed),
      .clique_valid          (clique_valid),
      .clique_kind           (clique_kind)
  );

  // Own frames and time points
  reg dispatch_pending;
  reg [RELATIVE_W-1:0] dispatch_offset;
  reg coldstart_pending;
  reg coldstart_hold;
  reg acknowledge_pending;
  reg fold_pending;
  reg reload_pending;
  reg window_loaded;
  reg window_current;
  reg window_second;
  reg window_passed;
  reg window_updating;
  reg [NS_W-1:0] window_start_ns;
  reg [NS_W-1:0] window_end_ns;
  reg [1:0] operation_term_select;
  // an own frame whose operation was running at a restart is not sent
  reg operation_cancel;
  wire own_free = !own_valid && !operation_start && !(point_busy && (operation_kind == OPERATION_LOCAL || operation_kind == OPERATION_START_LOCAL));
  wire dispatch_due = dispatch_pending && !hold && $signed(
      relative_line_ns
  ) >= $signed(
      dispatch_offset[RELATIVE_W-1:FRAC_W]
  );
  wire window_due = synced && line_active && !loading && !window_current && (!window_loaded || window_passed);
  wire operation_free = !point_busy && !operation_start && !closing && !close_second && !close_start && unit_on;
  wire grant_point = operation_free && load_request && !correction_busy && !frames_moving;
  wire grant_acknowledge = operation_free && !grant_point && acknowledge_pending && own_free &&
      fsm_state == SYNC_ACKED;
  wire grant_coldstart = operation_free && !grant_point && !grant_acknowledge && coldstart_pending && own_free;
  wire grant_dispatch = operation_free && !grant_point && !grant_acknowledge && !grant_coldstart &&
      dispatch_due && !own_valid;
  wire grant_window = operation_free && !grant_point && !grant_acknowledge && !grant_coldstart &&
      !grant_dispatch && window_due;
  wire grant_fold = operation_free && !grant_point && !grant_acknowledge && !grant_coldstart &&
      !grant_dispatch && !grant_window && fold_pending && !loading;
  assign acknowledge_sent = grant_acknowledge;

  // The window ends are taken from the configuration when the operation
  // starts, so its adds stay out of the point unit's slices
  reg [HALF_W-1:0] window_term_half;
  wire [RELATIVE_W-1:0] operation_term = operation_term_select == TERM_DISPATCH ? dispatch_offset : half_to_relative(
      window_term_half
  );

  als_sync_point u_point (
      .clk             (clk),
      .rst_n           (rst_n),
      .operation_start (operation_start),
      .operation_kind  (operation_kind),
      .operation_term  (operation_term),
      .quiet           (!frames_moving),
      .line_reference  (line_reference),
      .line_offset     (line_offset),
      .tb_cycle_start  (tb_cycle_start),
      .tb_offset       (tb_offset),
      .operation_busy  (point_busy),
      .operation_done  (point_done),
      .operation_result(point_result)
  );

  wire [31:0] window_elapsed = tb_cluster[FRAC_W+31:FRAC_W] - window_end_ns[31:0];
  wire reload_now = reload_pending && !line_active && !frames_moving && operation_free && !flush && !loading;
  wire fold_write = point_done && operation_kind == OPERATION_FOLD;
  // Without CORR_EN a time line is taken without a load
  wire take_line = (line_change_s1 && !open_candidate) || (line_change_s3 && !acknowledge_own) ||
      (close_second && close_integrate);
  wire line_write = line_change_s2 || line_change_s3 || close_now || close_second || fold_write ||
      reload_now || line_ready;

  // Stage 3's sum is a net of its own, because whole-top synthesis moved
  // the late line decision ahead of a sum shared by the line writes
  (* keep *)
  wire [RELATIVE_W-1:0] line_offset_deviated = sync_sum4(
      line_offset, deviation_s2, {RELATIVE_W{1'b0}}, {RELATIVE_W{1'b0}}, 2'b00
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_reference        <= {TIME_W{1'b0}};
      line_offset           <= {RELATIVE_W{1'b0}};
      line_number           <= {ICYCLE_W{1'b0}};
      line_active           <= 1'b0;
      candidate_open        <= 1'b0;
      fresh_line            <= 1'b0;
      in_set                <= 16'd0;
      out_set               <= 16'd0;
      cm_out                <= 1'b0;
      hold_count            <= 2'd0;
      load_request          <= 1'b0;
      load_computing        <= 1'b0;
      load_wait             <= 1'b0;
      load_next             <= 1'b0;
      load_wait_count       <= 6'd0;
      close_armed           <= 1'b0;
      close_margin          <= 5'd0;
      closing               <= 1'b0;
      close_second          <= 1'b0;
      close_integrate       <= 1'b0;
      close_compress        <= 1'b0;
      cm_out_only           <= 1'b0;
      close_take            <= 1'b0;
      seen_in               <= 16'd0;
      seen_out              <= 16'd0;
      status_members        <= 16'd0;
      regular_this_cycle    <= 1'b0;
      dispatch_pending      <= 1'b0;
      dispatch_offset       <= {RELATIVE_W{1'b0}};
      coldstart_pending     <= 1'b0;
      coldstart_load        <= 1'b0;
      coldstart_hold        <= 1'b0;
      acknowledge_pending   <= 1'b0;
      fold_pending          <= 1'b0;
      reload_pending        <= 1'b0;
      window_loaded         <= 1'b0;
      window_current        <= 1'b0;
      window_second         <= 1'b0;
      window_passed         <= 1'b0;
      window_updating       <= 1'b0;
      window_start_ns       <= {NS_W{1'b0}};
      window_end_ns         <= {NS_W{1'b0}};
      window_term_half      <= {HALF_W{1'b0}};
      operation_term_select <= TERM_DISPATCH;
      operation_kind        <= OPERATION_FOLD;
      operation_start       <= 1'b0;
      operation_cancel      <= 1'b0;
      own_valid             <= 1'b0;
      own_type              <= {PCF_TYPE_W{1'b0}};
      own_icycle            <= {ICYCLE_W{1'b0}};
      own_reference_local   <= {TIME_W{1'b0}};
    end else begin
      operation_start <= 1'b0;
      close_take      <= 1'b0;
      close_second    <= 1'b0;

      if (line_write) begin
        hold_count <= HOLD_START;
      end else if (hold_count != 2'd0) begin
        hold_count <= hold_count - 1'b1;
      end

      // Frame stage 3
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

      // Frame stage 2
      if (line_change_s2) begin
        line_offset <= proposal;
      end

      // Frame stage 1
      if (line_change_s1) begin
        line_number      <= frame_icycle_s0;
        line_active      <= 1'b1;
        candidate_open   <= open_candidate;
        fresh_line       <= !open_candidate && !cfg_corr_en;
        in_set           <= client_integrate ? frame_membership_s0 : 16'd0;
        out_set          <= 16'd0;
        cm_out           <= 1'b0;
        close_armed      <= 1'b0;
        dispatch_pending <= 1'b0;
        window_loaded    <= 1'b0;
        window_current   <= 1'b0;
        window_second    <= 1'b0;
        if (client_integrate) begin
          status_members <= frame_membership_s0;
        end
      end
      if (take_line && cfg_corr_en) begin
        load_request <= 1'b1;
        load_next    <= close_second;
      end

      // Close: arm, margin, take the median, then act on it
      if (close_armed && close_margin != 5'd0) begin
        close_margin <= close_margin - 1'b1;
      end
      if (line_active && !close_armed && !closing && !close_second && !hold && !line_change_s1 &&
          !line_change_s2 && !line_change_s3 && $signed(
              relative_line_ns
          ) > $signed(
              half_window_ns
          )) begin
        close_armed  <= 1'b1;
        close_margin <= MARGIN_START;
      end
      if (close_start) begin
        close_take  <= 1'b1;
        closing     <= 1'b1;
        close_armed <= 1'b0;
        seen_in     <= in_set;
        seen_out    <= cfg_cm ? out_set & ~in_set : 16'd0;
        cm_out_only <= cm_out && ~|in_set;
        in_set      <= 16'd0;
        out_set     <= 16'd0;
        cm_out      <= 1'b0;
      end
      // An integrating candidate keeps its cycle: the load puts the median
      // on that cycle's scheduled point, and the line moves on afterwards
      if (close_now) begin
        closing <= 1'b0;
        close_second <= 1'b1;
        close_integrate <= integrate_ok;
        close_compress <= compress && own_free && !dispatch_pending;
        fresh_line <= 1'b0;
        candidate_open <= 1'b0;
        window_current <= 1'b0;
        dispatch_offset <= sync_sum4(
            half_window_relative,
            half_to_relative(
                compression_half
            ),
            ~cycle_relative,
            {RELATIVE_W{1'b0}},
            2'b01
        );
        if (!integrate_ok || !cfg_corr_en) begin
          line_offset <= sync_sum4(
              line_offset, cycle_relative, {RELATIVE_W{1'b0}}, {RELATIVE_W{1'b0}}, 2'b00
          );
          line_number <= line_number + 1'b1;
        end
        // A dropped candidate gives the line back; waiting for acknowledge
        // keeps the own line's point from the cycle start there
        if (candidate_open && !integrate_ok) begin
          line_active <= 1'b0;
          line_offset <= fsm_state == SYNC_CS_WAIT ? schedule_relative : {RELATIVE_W{1'b0}};
        end
        if (compress && own_free && !dispatch_pending) begin
          own_type   <= {{(PCF_TYPE_W - 2) {1'b0}}, KIND_IN};
          own_icycle <= line_number;
        end
      end
      if (close_second) begin
        fold_pending <= line_active;
        if (close_integrate) begin
          line_offset <= sync_sum4(line_offset, median_relative, {RELATIVE_W{1'b0}},
                                   {RELATIVE_W{1'b0}}, 2'b00);
        end else begin
          dispatch_offset <= sync_sum4(dispatch_offset, median_relative, {RELATIVE_W{1'b0}},
                                       {RELATIVE_W{1'b0}}, 2'b00);
        end
        if (close_compress) begin
          dispatch_pending <= 1'b1;
        end
      end

      // Regular steps: one per integration cycle of the time base
      if (tb_cycle_pulse) begin
        regular_this_cycle <= 1'b0;
      end
      if (step_request) begin
        regular_this_cycle <= 1'b1;
      end

      // Load: point, then the load from als_sync_corr, then the wait
      if (operation_point_done) begin
        load_request   <= 1'b0;
        load_computing <= 1'b1;
      end
      if (coldstart_point) begin
        coldstart_load <= 1'b0;
      end
      if (sync_load_valid) begin
        load_computing  <= 1'b0;
        load_wait       <= 1'b1;
        load_wait_count <= 6'd0;
      end
      if (load_wait && load_wait_count != LOAD_WAIT_MAX) begin
        load_wait_count <= load_wait_count + 1'b1;
      end
      // After a load the line goes on in the load's cycle, whose window is
      // still open when a frame took the line, or in the next one after a
      // candidate's close; the own coldstart leaves now
      if (line_ready) begin
        load_wait   <= 1'b0;
        line_reference    <= tb_cycle_start;
        close_armed <= 1'b0;
        window_loaded  <= 1'b0;
        window_current <= 1'b0;
        window_second  <= 1'b0;
        if (load_next) begin
          line_offset <= sync_sum4(
              schedule_relative, cycle_relative, {RELATIVE_W{1'b0}}, {RELATIVE_W{1'b0}}, 2'b00
          );
          line_number <= line_number + 1'b1;
          in_set <= 16'd0;
          out_set <= 16'd0;
          cm_out <= 1'b0;
        end else if (line_active) begin
          line_offset <= schedule_relative;
        end else begin
          line_offset <= {RELATIVE_W{1'b0}};
        end
        if (coldstart_hold) begin
          own_valid      <= 1'b1;
          coldstart_hold <= 1'b0;
        end
      end

      // Reference moves
      if (fold_write) begin
        line_reference <= point_result;
        line_offset    <= {RELATIVE_W{1'b0}};
        fold_pending   <= 1'b0;
      end
      if (tb_cycle_pulse && !line_active) begin
        reload_pending <= 1'b1;
      end
      if (reload_now) begin
        line_reference <= tb_cycle_start;
        line_offset    <= fsm_state == SYNC_CS_WAIT ? schedule_relative : {RELATIVE_W{1'b0}};
        reload_pending <= 1'b0;
      end

      // Own frames: the coldstart and the acknowledge at a cycle start, the
      // compressed frame at its dispatch point
      if (coldstart_due) begin
        coldstart_pending <= 1'b1;
      end
      if (tb_cycle_pulse && !loading && fsm_state == SYNC_ACKED) begin
        acknowledge_pending <= 1'b1;
      end
      if (own_valid && own_ready) begin
        own_valid <= 1'b0;
      end

      // Frame stage 3's line change comes after the other line writes, so
      // that its late decision drives the last mux of line_offset. Those
      // writes need a quiet pipeline, a load or a line change in stage 1 or
      // 2, which exclude it.
      if (line_change_s3) begin
        line_offset <= acknowledge_own ? schedule_relative : line_offset_deviated;
        line_number <= acknowledge_own ? tb_cycle_num : line_number;
        line_active <= 1'b1;
        candidate_open <= 1'b0;
        fresh_line <= !cfg_corr_en;
        in_set <= 16'd0;
        out_set <= 16'd0;
        cm_out <= 1'b0;
        close_armed <= 1'b0;
        window_loaded <= 1'b0;
        window_current <= 1'b0;
        window_second <= 1'b0;
      end

      // Operation arbiter
      if (grant_point) begin
        operation_kind  <= OPERATION_POINT;
        operation_start <= 1'b1;
      end
      if (grant_acknowledge) begin
        operation_kind      <= OPERATION_START_LOCAL;
        operation_start     <= 1'b1;
        acknowledge_pending <= 1'b0;
        own_type            <= {{(PCF_TYPE_W - 2) {1'b0}}, KIND_CA};
        own_icycle          <= tb_cycle_num;
      end
      // The coldstart opens the own time line at cycle 0: the cycle start
      // is loaded as cluster time 0, and the frame waits for the load
      if (grant_coldstart) begin
        operation_kind    <= OPERATION_START_LOCAL;
        operation_start   <= 1'b1;
        coldstart_pending <= 1'b0;
        coldstart_load    <= cfg_corr_en;
        line_number       <= {ICYCLE_W{1'b0}};
        own_type          <= {{(PCF_TYPE_W - 2) {1'b0}}, KIND_CS};
        own_icycle        <= {ICYCLE_W{1'b0}};
      end
      if (grant_dispatch) begin
        operation_kind        <= OPERATION_LOCAL;
        operation_term_select <= TERM_DISPATCH;
        operation_start       <= 1'b1;
        dispatch_pending      <= 1'b0;
      end
      if (grant_window) begin
        operation_kind        <= OPERATION_CLUSTER;
        operation_term_select <= window_second ? TERM_WINDOW_END : TERM_WINDOW_START;
        window_term_half      <= window_second ? window_end_half : window_start_half;
        operation_start       <= 1'b1;
      end
      if (grant_fold) begin
        operation_kind  <= OPERATION_FOLD;
        operation_start <= 1'b1;
      end

      // Results
      if (point_done) begin
        operation_cancel <= 1'b0;
      end
      if (point_done && (operation_kind == OPERATION_LOCAL || operation_kind == OPERATION_START_LOCAL) && !operation_cancel && !flush) begin
        own_reference_local <= point_result;
        own_valid           <= !coldstart_load;
        coldstart_hold      <= coldstart_load;
        if (own_type[1:0] == KIND_IN) begin
          status_members <= own_membership;
        end
      end
      // The window is withdrawn while its two ends are replaced
      if (point_done && operation_kind == OPERATION_CLUSTER) begin
        if (window_second) begin
          window_end_ns   <= point_result[TIME_W-1:FRAC_W];
          window_second   <= 1'b0;
          window_loaded   <= 1'b1;
          window_current  <= 1'b1;
          window_updating <= 1'b0;
        end else begin
          window_start_ns <= point_result[TIME_W-1:FRAC_W];
          window_second   <= 1'b1;
          window_updating <= 1'b1;
        end
      end
      window_passed <= window_elapsed < 32'h8000_0000;

      // Return to listening, restart or disable
      if (flush) begin
        line_active         <= 1'b0;
        candidate_open      <= 1'b0;
        fresh_line          <= 1'b0;
        in_set              <= 16'd0;
        out_set             <= 16'd0;
        cm_out              <= 1'b0;
        close_armed         <= 1'b0;
        closing             <= 1'b0;
        close_second        <= 1'b0;
        load_request        <= 1'b0;
        load_computing      <= 1'b0;
        load_wait           <= 1'b0;
        dispatch_pending    <= 1'b0;
        coldstart_pending   <= 1'b0;
        coldstart_load      <= 1'b0;
        coldstart_hold      <= 1'b0;
        acknowledge_pending <= 1'b0;
        fold_pending        <= 1'b0;
        reload_pending      <= 1'b1;
        window_loaded       <= 1'b0;
        window_current      <= 1'b0;
        window_second       <= 1'b0;
        window_updating     <= 1'b0;
        operation_cancel    <= point_busy && !point_done;
      end
    end
  end

  // The compressed frame carries the senders in schedule of its window,
  // which stay in SYNC_SEEN until the next close
  assign own_membership = own_type[1:0] == KIND_IN ? seen_in | own_bit : own_bit;

  assign pcf_win_valid = synced && window_loaded && !window_updating;
  assign pcf_win_start = {window_start_ns, {FRAC_W{1'b0}}};
  assign pcf_win_end = {window_end_ns, {FRAC_W{1'b0}}};

  // Counter and log events
  als_sync_events u_events (
      .clk                (clk),
      .rst_n              (rst_n),
      .window_event       (window_event),
      .window_slot        (frame_slot_s2),
      .state_changed      (state_changed),
      .state              (fsm_state),
      .clique_valid       (clique_valid),
      .clique_kind        (clique_kind),
      .counter_event_valid(counter_event_valid),
      .counter_event_data (counter_event_data),
      .eev_valid          (eev_valid),
      .eev_data           (eev_data)
  );

endmodule
