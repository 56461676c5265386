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
    perm_valid,
    perm_slot,
    perm_type,
    perm_icycle,
    perm_membership,
    perm_point,
    release_hold,
    return_slots,
    own_valid,
    own_ready,
    own_type,
    own_icycle,
    own_membership,
    own_ref_local,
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
    last_corr,
    diag_valid,
    diag_slot,
    diag_deviation,
    cev_valid,
    cev_data,
    eev_valid,
    eev_data,
    state_pulse
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_events.vh"
  `include "als_sync.vh"

  localparam RW = SYNC_REL_W;
  localparam NSW = SYNC_REL_NS_W;
  localparam HW = SYNC_HALF_W;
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
  localparam [2:0] OP_FOLD = 3'd0;
  localparam [2:0] OP_POINT = 3'd2;
  localparam [2:0] OP_LOCAL = 3'd3;
  localparam [2:0] OP_CLUSTER = 3'd4;
  localparam [2:0] OP_START_LOCAL = 3'd5;

  // Terms of an operation
  localparam [1:0] TERM_DISPATCH = 2'd0;
  localparam [1:0] TERM_WIN_START = 2'd2;
  localparam [1:0] TERM_WIN_END = 2'd3;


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
  input wire perm_valid;
  input wire [SYNC_SLOT_W-1:0] perm_slot;
  input wire [ICYCLE_W-1:0] perm_icycle;
  input wire [15:0] perm_membership;
  // the filter passes types 1 to 3 only, and the age since the permanence
  // point is taken from the low half of local time
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PCF_TYPE_W-1:0] perm_type;
  input wire [TIME_W-1:0] perm_point;
  output wire release_hold;
  output wire [SYNC_SLOTS-1:0] return_slots;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg own_valid;
  input wire own_ready;
  output reg [PCF_TYPE_W-1:0] own_type;
  output reg [ICYCLE_W-1:0] own_icycle;
  output wire [15:0] own_membership;
  output reg [TIME_W-1:0] own_ref_local;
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
  output wire [31:0] last_corr;
  output reg diag_valid;
  output reg [SYNC_SLOT_W-1:0] diag_slot;
  output reg [SYNC_DEV_W-1:0] diag_deviation;
  output wire cev_valid;
  output wire [CEV_W-1:0] cev_data;
  output wire eev_valid;
  output wire [EEV_W-1:0] eev_data;
  output wire state_pulse;

  function [RW-1:0] half_to_rel;
    input [HW-1:0] half;
    begin
      half_to_rel = {{(RW - HW - 15) {half[HW-1]}}, half, 15'd0};
    end
  endfunction

  // Configured times in half ns. Those used in frame arithmetic are
  // registered, because they are static while the unit is enabled.
  wire [HW-1:0] delay_half = {{(HW - SYNC_DELAY_W - 1) {1'b0}}, cfg_max_delay, 1'b0};
  // AW/2 is AW >> 1 in whole ns
  wire [HW-1:0] accept_half = {{(HW - SYNC_ACCEPT_W) {1'b0}}, cfg_accept[SYNC_ACCEPT_W-1:1], 1'b0};
  wire [HW-1:0] accept_full_half = {{(HW - SYNC_ACCEPT_W - 1) {1'b0}}, cfg_accept, 1'b0};
  wire [HW-1:0] comp_half = {{(HW - SYNC_COMP_DELAY_W - 1) {1'b0}}, cfg_comp_delay, 1'b0};
  reg [HW-1:0] sched_half;  // D, or 2D + AW/2 + CD for a switch that follows
  reg [HW-1:0] master_shift_half;  // scheduled point minus D

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_half        <= {HW{1'b0}};
      master_shift_half <= {HW{1'b0}};
    end else begin
      sched_half        <= cfg_cm ? delay_half : delay_half + delay_half + accept_half + comp_half;
      master_shift_half <= cfg_cm ? {HW{1'b0}} : delay_half + accept_half + comp_half;
    end
  end

  wire [RW-1:0] sched_rel = half_to_rel(sched_half);
  wire [RW-1:0] half_window_rel = half_to_rel(accept_half);
  wire [RW-1:0] half_window_negated = half_to_rel(-accept_half);
  wire [RW-1:0] master_shift_rel = half_to_rel(master_shift_half);
  wire [RW-1:0] cycle_rel = {{(RW - 48) {1'b0}}, cfg_icycle_len, 16'd0};
  wire [NSW-1:0] half_window_ns = {{(NSW - SYNC_ACCEPT_W + 1) {1'b0}}, cfg_accept[SYNC_ACCEPT_W-1:1]};
  wire [15:0] own_bit = cfg_own_id < 8'd16 ? (16'd1 << cfg_own_id[3:0]) : 16'd0;

  // Window ends from the line point: -(S + AW/2) and 2D + AW + CD - S
  wire [HW-1:0] win_start_half = -(sched_half + accept_half);
  wire [HW-1:0] win_end_half = delay_half + delay_half + accept_full_half + comp_half - sched_half;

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

  reg [TIME_W-1:0] line_ref;
  reg [RW-1:0] line_offset;
  reg [ICYCLE_W-1:0] line_num;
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
  wire p0_valid;
  wire [SYNC_SLOT_W-1:0] p0_slot;
  wire [1:0] p0_kind;
  wire [ICYCLE_W-1:0] p0_icycle;
  wire [15:0] p0_membership;
  wire p0_enough;
  wire f1_valid;
  wire [1:0] f1_change;
  wire [RW-1:0] proposal;
  wire line_change_f2;
  wire f2_valid;
  wire [SYNC_SLOT_W-1:0] f2_slot;
  wire [1:0] f2_kind;
  wire [RW-1:0] f2_deviation;
  wire f2_match;
  wire f2_own_line;
  wire f2_changed;
  wire [NSW-1:0] rel_line_ns;

  // Frame stage 1: the line changes that type and state decide and the
  // cycle number check
  wire p_master = !p0_slot[4];
  wire p_from_cm = p0_slot == SYNC_SLOT_CM;
  wire [1:0] p_kind = p0_kind;
  wire p_valid = p0_valid && cfg_en && !loading;
  wire p_own_line = p_kind == KIND_CA && fsm_state == SYNC_CS_WAIT && !line_active;
  wire p_match = p_own_line ? p0_icycle == tb_cycle_num : p0_icycle == line_num;
  // integration frames are taken as in listening while a coldstart waits
  wire listen_like = fsm_state == SYNC_LISTEN || fsm_state == SYNC_CS_SENT || fsm_state == SYNC_CS_WAIT;
  wire take_coldstart = p_valid && p_kind == KIND_CS && cfg_cs_en && p_master &&
      (fsm_state == SYNC_LISTEN || fsm_state == SYNC_CS_SENT || fsm_state == SYNC_CS_WAIT ||
       fsm_state == SYNC_TENTATIVE);
  // An acknowledge of another cycle number than the line's is on another
  // time line for a tentative switch; one of the same number is judged by
  // its deviation in stage 3
  wire take_acknowledge = p_valid && p_kind == KIND_CA && p_master &&
      (fsm_state == SYNC_LISTEN || (fsm_state == SYNC_TENTATIVE && !p_match));
  wire client_integrate = p_valid && p_kind == KIND_IN && !cfg_cm && p_from_cm &&
      listen_like && p0_enough;
  wire open_candidate = p_valid && p_kind == KIND_IN && cfg_cm && p_master && listen_like && !line_active;
  wire line_change_f1 = take_coldstart || take_acknowledge || client_integrate || open_candidate;
  wire [1:0] change_kind = open_candidate ? SYNC_CHANGE_CANDIDATE :
      client_integrate ? SYNC_CHANGE_COMPRESSED : SYNC_CHANGE_MASTER;

  // Membership of the last compressed frame, for stage 3; such frames do
  // not come back to back
  reg [15:0] held_membership;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_membership <= 16'd0;
    end else if (p_valid && p_from_cm) begin
      held_membership <= p0_membership;
    end
  end

  als_sync_deviation u_deviation (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_en             (cfg_en),
      .cfg_int_min        (cfg_int_min),
      .flush              (flush),
      .tb_local           (tb_local),
      .tb_cluster         (tb_cluster),
      .line_ref           (line_ref),
      .line_offset        (line_offset),
      .master_shift_rel   (master_shift_rel),
      .half_window_half   (accept_half),
      .half_window_negated(half_window_negated),
      .perm_valid         (perm_valid),
      .perm_slot          (perm_slot),
      .perm_type          (perm_type),
      .perm_icycle        (perm_icycle),
      .perm_membership    (perm_membership),
      .perm_point         (perm_point),
      .p0_valid           (p0_valid),
      .p0_slot            (p0_slot),
      .p0_kind            (p0_kind),
      .p0_icycle          (p0_icycle),
      .p0_membership      (p0_membership),
      .p0_enough          (p0_enough),
      .stage1_valid       (p_valid),
      .stage1_match       (p_match || line_change_f1),
      .stage1_own_line    (p_own_line),
      .stage1_change      (line_change_f1 ? change_kind : SYNC_CHANGE_NONE),
      .f1_valid           (f1_valid),
      .f1_change          (f1_change),
      .proposal           (proposal),
      .line_change_f2     (line_change_f2),
      .f2_valid           (f2_valid),
      .f2_slot            (f2_slot),
      .f2_kind            (f2_kind),
      .f2_deviation       (f2_deviation),
      .f2_match           (f2_match),
      .f2_own_line        (f2_own_line),
      .f2_changed         (f2_changed),
      .rel_line_ns        (rel_line_ns)
  );


  // PCFs that reach stage 1 or stage 3 while a load runs go back to their
  // slots and are released again once it is through. The frame that took
  // the line is not among them.
  wire [SYNC_SLOTS-1:0] one_slot = {{(SYNC_SLOTS - 1) {1'b0}}, 1'b1};
  wire return_early = p0_valid && loading && !flush;
  wire return_late = f2_valid && loading && !f2_changed && !flush;
  assign return_slots = (return_early ? one_slot << p0_slot : {SYNC_SLOTS{1'b0}}) |
      (return_late ? one_slot << f2_slot : {SYNC_SLOTS{1'b0}});

  // Frame stage 3: in or out of schedule, median, sets and events
  wire f2_master = !f2_slot[4];
  wire f2_from_cm = f2_slot == SYNC_SLOT_CM;
  // d >= -w is d > ~w, with no carry chain
  // The window ends are whole ns below 2^23, so the check needs the
  // deviation's low ns bits, with a fraction only at the upper end. Its
  // lower end, d >= -w, is d > ~w, with no carry chain.
  localparam WINDOW_W = SYNC_ACCEPT_W + 1;
  wire [NSW-1:0] deviation_ns = f2_deviation[RW-1:FRAC_W];
  wire [WINDOW_W-1:0] deviation_short = deviation_ns[WINDOW_W-1:0];
  wire [WINDOW_W-1:0] window_ns = half_window_ns[WINDOW_W-1:0];
  wire deviation_near = &deviation_ns[NSW-1:WINDOW_W-1] || ~|deviation_ns[NSW-1:WINDOW_W-1];
  wire in_window = deviation_near && $signed(deviation_short) > $signed(~window_ns) &&
      ($signed(deviation_short) < $signed(window_ns) ||
       (deviation_short == window_ns && f2_deviation[FRAC_W-1:0] == {FRAC_W{1'b0}}));
  wire on_line = in_window && f2_match;
  wire bucket_frame = f2_kind == KIND_IN && (cfg_cm ? f2_master : f2_from_cm);
  wire first_in = cfg_cm ? !in_set[f2_slot[3:0]] : ~|in_set;
  wire bucket_in = f2_valid && synced && bucket_frame && on_line && !loading;
  wire bucket_out = f2_valid && synced && bucket_frame && !on_line && !loading;
  // A candidate takes every frame up to AW after the first one's point.
  // Frames that fell due in one cycle come out in slot order, so one with an
  // earlier point than the first can follow it and still joins.
  wire candidate_window = $signed(f2_deviation) <= $signed(half_window_rel) && f2_match;
  wire candidate_in = f2_valid && candidate_open && bucket_frame && candidate_window && !loading;
  wire newer_change = line_change_f1 || (f1_valid && f1_change != SYNC_CHANGE_NONE);
  // Line changes and a return to listening clear the median a cycle later,
  // from flops; the frame in stage 3 after a change of stage 1 is of the
  // old line and stays out
  reg line_changed_f1;
  reg median_flush;
  wire take_frame = (bucket_in || candidate_in) && first_in && !line_changed_f1;
  wire [15:0] frame_bits = cfg_cm ? (16'd1 << f2_slot[3:0]) : held_membership;
  wire acknowledge_own = f2_valid && f2_kind == KIND_CA && f2_own_line && fsm_state == SYNC_CS_WAIT &&
      on_line && !loading;
  wire acknowledge_other = f2_valid && f2_kind == KIND_CA && f2_master && !f2_changed &&
      fsm_state == SYNC_TENTATIVE && !on_line && !loading;
  wire line_change_f3 = (acknowledge_own || acknowledge_other) && !newer_change && unit_on;
  wire window_event = bucket_out && !flush;

  // Deviation in ns with 8 fraction bits, saturated, for the median and
  // the slot diagnostics of the frames that a window judges
  wire deviation8_fits = &f2_deviation[RW-1:SYNC_DEV_W+7] || ~|f2_deviation[RW-1:SYNC_DEV_W+7];
  wire [SYNC_DEV_W-1:0] deviation8 = deviation8_fits ? f2_deviation[SYNC_DEV_W+7:8] :
      {f2_deviation[RW-1], {(SYNC_DEV_W - 1) {~f2_deviation[RW-1]}}};

  always @(*) begin
    diag_valid     = f2_valid && bucket_frame && synced && !loading;
    diag_slot      = f2_slot;
    diag_deviation = deviation8;
  end

  // Median of the window. Its frames lie within milliseconds of the line
  // (a candidate's first frame came out at most a few core cycles before
  // its followers), so their deviations need no saturation.
  wire [SYNC_DEV_W-1:0] median_input = f2_deviation[SYNC_DEV_W+7:8];
  wire median_valid;
  wire [SYNC_DEV_W-1:0] median_result;
  wire [COUNT_W-1:0] median_count;
  reg close_take;
  wire median_clear_now = close_take || line_changed_f1 || median_flush;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_changed_f1 <= 1'b0;
      median_flush    <= 1'b0;
    end else begin
      line_changed_f1 <= line_change_f1;
      median_flush    <= line_change_f3 || flush;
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
  wire frames_moving = perm_valid || p0_valid || f1_valid || f2_valid;
  wire point_busy;
  reg op_start;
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
      !point_busy && !op_start && !closing && !close_second && unit_on;
  wire close_now = closing && median_valid;
  wire integrate_ok = close_now && candidate_open && median_count != 5'd0 &&
      median_count >= {{(COUNT_W - SYNC_THRESH_W) {1'b0}}, cfg_int_min};
  // A following switch counts the compressed frame's membership in, and
  // the compression master once when it was seen only out of schedule
  wire [COUNT_W-1:0] count_in = sync_popcount16(seen_in);
  wire [COUNT_W-1:0] count_out = cfg_cm ? sync_popcount16(seen_out) : {{(COUNT_W - 1) {1'b0}}, cm_out_only};
  wire check_valid = close_now && synced && !fresh_line;
  wire [RW-1:0] median_rel = {{(RW - SYNC_DEV_W - 8) {median_result[SYNC_DEV_W-1]}}, median_result, 8'd0};
  wire compress = close_now && cfg_cm && median_count != 5'd0 && (synced || integrate_ok);

  // Correction and rate
  wire corr_busy;
  reg regular_this_cycle;
  wire refused = tb_corr_refused_valid && tb_corr_refused_source;
  wire step_request = close_now && synced && median_count != 5'd0 && !corr_busy &&
      !regular_this_cycle && cfg_corr_en && !listen_entered;
  wire point_done;
  wire [TIME_W-1:0] point_result;
  reg [2:0] op_kind;
  reg coldstart_load;
  wire coldstart_point = point_done && op_kind == OP_START_LOCAL && coldstart_load;
  wire op_point_done = (point_done && op_kind == OP_POINT) || coldstart_point;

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
      .line_valid      (op_point_done),
      .line_num        (line_num),
      .line_point      (point_result),
      .line_sched      (coldstart_point ? {RW{1'b0}} : sched_rel),
      .corr_busy       (corr_busy),
      .sync_corr_valid (sync_corr_valid),
      .sync_corr_offset(sync_corr_offset),
      .sync_load_valid (sync_load_valid),
      .sync_load_offset(sync_load_offset),
      .sync_load_start (sync_load_start),
      .sync_rate_adj   (sync_rate_adj),
      .last_corr       (last_corr)
  );

  assign sync_load_cycle = line_num;

  // State machine
  wire acknowledge_sent;
  wire load_refused = load_wait && refused;
  // The load is in once the time base shows its offset, or after a while
  // when a register step has moved the offset as well
  wire load_seen = tb_offset == sync_load_offset || load_wait_count == LOAD_WAIT_MAX;
  wire line_ready = load_wait && load_wait_count >= REFUSE_WAIT && !refused && load_seen &&
      tb_cycle_num == line_num;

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
      .event_acknowledge     (take_acknowledge || line_change_f3),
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
  reg [RW-1:0] dispatch_offset;
  reg coldstart_pending;
  reg coldstart_hold;
  reg acknowledge_pending;
  reg fold_pending;
  reg reload_pending;
  reg win_loaded;
  reg win_current;
  reg win_second;
  reg win_passed;
  reg win_updating;
  reg [NS_W-1:0] win_start_ns;
  reg [NS_W-1:0] win_end_ns;
  reg [1:0] op_term_select;
  // an own frame whose operation was running at a restart is not sent
  reg op_cancel;
  wire own_free = !own_valid && !op_start && !(point_busy && (op_kind == OP_LOCAL || op_kind == OP_START_LOCAL));
  wire dispatch_due = dispatch_pending && !hold && $signed(rel_line_ns) >= $signed(dispatch_offset[RW-1:FRAC_W]);
  wire win_due = synced && line_active && !loading && !win_current && (!win_loaded || win_passed);
  wire op_free = !point_busy && !op_start && !closing && !close_second && !close_start && unit_on;
  wire grant_point = op_free && load_request && !corr_busy && !frames_moving;
  wire grant_acknowledge = op_free && !grant_point && acknowledge_pending && own_free &&
      fsm_state == SYNC_ACKED;
  wire grant_coldstart = op_free && !grant_point && !grant_acknowledge && coldstart_pending && own_free;
  wire grant_dispatch = op_free && !grant_point && !grant_acknowledge && !grant_coldstart &&
      dispatch_due && !own_valid;
  wire grant_win = op_free && !grant_point && !grant_acknowledge && !grant_coldstart &&
      !grant_dispatch && win_due;
  wire grant_fold = op_free && !grant_point && !grant_acknowledge && !grant_coldstart &&
      !grant_dispatch && !grant_win && fold_pending && !loading;
  assign acknowledge_sent = grant_acknowledge;

  // The window ends are taken from the configuration when the operation
  // starts, so its adds stay out of the point unit's slices
  reg [HW-1:0] win_term_half;
  wire [RW-1:0] op_term = op_term_select == TERM_DISPATCH ? dispatch_offset : half_to_rel(win_term_half);

  als_sync_point u_point (
      .clk           (clk),
      .rst_n         (rst_n),
      .op_start      (op_start),
      .op_kind       (op_kind),
      .op_term       (op_term),
      .quiet         (!frames_moving),
      .line_ref      (line_ref),
      .line_offset   (line_offset),
      .tb_cycle_start(tb_cycle_start),
      .tb_offset     (tb_offset),
      .op_busy       (point_busy),
      .op_done       (point_done),
      .op_result     (point_result)
  );

  wire [31:0] win_elapsed = tb_cluster[FRAC_W+31:FRAC_W] - win_end_ns[31:0];
  wire reload_now = reload_pending && !line_active && !frames_moving && op_free && !flush && !loading;
  wire fold_write = point_done && op_kind == OP_FOLD;
  // Without CORR_EN a time line is taken without a load
  wire take_line = (line_change_f1 && !open_candidate) || (line_change_f3 && !acknowledge_own) ||
      (close_second && close_integrate);
  wire line_write = line_change_f2 || line_change_f3 || close_now || close_second || fold_write ||
      reload_now || line_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_ref            <= {TIME_W{1'b0}};
      line_offset         <= {RW{1'b0}};
      line_num            <= {ICYCLE_W{1'b0}};
      line_active         <= 1'b0;
      candidate_open      <= 1'b0;
      fresh_line          <= 1'b0;
      in_set              <= 16'd0;
      out_set             <= 16'd0;
      cm_out              <= 1'b0;
      hold_count          <= 2'd0;
      load_request        <= 1'b0;
      load_computing      <= 1'b0;
      load_wait           <= 1'b0;
      load_next           <= 1'b0;
      load_wait_count     <= 6'd0;
      close_armed         <= 1'b0;
      close_margin        <= 5'd0;
      closing             <= 1'b0;
      close_second        <= 1'b0;
      close_integrate     <= 1'b0;
      close_compress      <= 1'b0;
      cm_out_only         <= 1'b0;
      close_take          <= 1'b0;
      seen_in             <= 16'd0;
      seen_out            <= 16'd0;
      status_members      <= 16'd0;
      regular_this_cycle  <= 1'b0;
      dispatch_pending    <= 1'b0;
      dispatch_offset     <= {RW{1'b0}};
      coldstart_pending   <= 1'b0;
      coldstart_load      <= 1'b0;
      coldstart_hold      <= 1'b0;
      acknowledge_pending <= 1'b0;
      fold_pending        <= 1'b0;
      reload_pending      <= 1'b0;
      win_loaded          <= 1'b0;
      win_current         <= 1'b0;
      win_second          <= 1'b0;
      win_passed          <= 1'b0;
      win_updating        <= 1'b0;
      win_start_ns        <= {NS_W{1'b0}};
      win_end_ns          <= {NS_W{1'b0}};
      win_term_half       <= {HW{1'b0}};
      op_term_select      <= TERM_DISPATCH;
      op_kind             <= OP_FOLD;
      op_start            <= 1'b0;
      op_cancel           <= 1'b0;
      own_valid           <= 1'b0;
      own_type            <= {PCF_TYPE_W{1'b0}};
      own_icycle          <= {ICYCLE_W{1'b0}};
      own_ref_local       <= {TIME_W{1'b0}};
    end else begin
      op_start     <= 1'b0;
      close_take   <= 1'b0;
      close_second <= 1'b0;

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
      if (line_change_f2) begin
        line_offset <= proposal;
      end

      // Frame stage 1
      if (line_change_f1) begin
        line_num         <= p0_icycle;
        line_active      <= 1'b1;
        candidate_open   <= open_candidate;
        fresh_line       <= !open_candidate && !cfg_corr_en;
        in_set           <= client_integrate ? p0_membership : 16'd0;
        out_set          <= 16'd0;
        cm_out           <= 1'b0;
        close_armed      <= 1'b0;
        dispatch_pending <= 1'b0;
        win_loaded       <= 1'b0;
        win_current      <= 1'b0;
        win_second       <= 1'b0;
        if (client_integrate) begin
          status_members <= p0_membership;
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
      if (line_active && !close_armed && !closing && !close_second && !hold && !line_change_f1 &&
          !line_change_f2 && !line_change_f3 && $signed(rel_line_ns) > $signed(half_window_ns)) begin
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
        closing         <= 1'b0;
        close_second    <= 1'b1;
        close_integrate <= integrate_ok;
        close_compress  <= compress && own_free && !dispatch_pending;
        fresh_line      <= 1'b0;
        candidate_open  <= 1'b0;
        win_current     <= 1'b0;
        dispatch_offset <= sync_sum4(half_window_rel, half_to_rel(comp_half), ~cycle_rel, {RW{1'b0}}, 2'b01);
        if (!integrate_ok || !cfg_corr_en) begin
          line_offset <= sync_sum4(line_offset, cycle_rel, {RW{1'b0}}, {RW{1'b0}}, 2'b00);
          line_num    <= line_num + 1'b1;
        end
        // A dropped candidate gives the line back; waiting for acknowledge
        // keeps the own line's point from the cycle start there
        if (candidate_open && !integrate_ok) begin
          line_active <= 1'b0;
          line_offset <= fsm_state == SYNC_CS_WAIT ? sched_rel : {RW{1'b0}};
        end
        if (compress && own_free && !dispatch_pending) begin
          own_type       <= {{(PCF_TYPE_W - 2) {1'b0}}, KIND_IN};
          own_icycle     <= line_num;
        end
      end
      if (close_second) begin
        fold_pending <= line_active;
        if (close_integrate) begin
          line_offset <= sync_sum4(line_offset, median_rel, {RW{1'b0}}, {RW{1'b0}}, 2'b00);
        end else begin
          dispatch_offset <= sync_sum4(dispatch_offset, median_rel, {RW{1'b0}}, {RW{1'b0}}, 2'b00);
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
      if (op_point_done) begin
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
        line_ref    <= tb_cycle_start;
        close_armed <= 1'b0;
        win_loaded  <= 1'b0;
        win_current <= 1'b0;
        win_second  <= 1'b0;
        if (load_next) begin
          line_offset <= sync_sum4(sched_rel, cycle_rel, {RW{1'b0}}, {RW{1'b0}}, 2'b00);
          line_num    <= line_num + 1'b1;
          in_set      <= 16'd0;
          out_set     <= 16'd0;
          cm_out      <= 1'b0;
        end else if (line_active) begin
          line_offset <= sched_rel;
        end else begin
          line_offset <= {RW{1'b0}};
        end
        if (coldstart_hold) begin
          own_valid      <= 1'b1;
          coldstart_hold <= 1'b0;
        end
      end

      // Reference moves
      if (fold_write) begin
        line_ref     <= point_result;
        line_offset  <= {RW{1'b0}};
        fold_pending <= 1'b0;
      end
      if (tb_cycle_pulse && !line_active) begin
        reload_pending <= 1'b1;
      end
      if (reload_now) begin
        line_ref       <= tb_cycle_start;
        line_offset    <= fsm_state == SYNC_CS_WAIT ? sched_rel : {RW{1'b0}};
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
      if (line_change_f3) begin
        line_offset    <= acknowledge_own ? sched_rel : sync_sum4(line_offset, f2_deviation, {RW{1'b0}}, {RW{1'b0}}, 2'b00);
        line_num       <= acknowledge_own ? tb_cycle_num : line_num;
        line_active    <= 1'b1;
        candidate_open <= 1'b0;
        fresh_line     <= !cfg_corr_en;
        in_set         <= 16'd0;
        out_set        <= 16'd0;
        cm_out         <= 1'b0;
        close_armed    <= 1'b0;
        win_loaded     <= 1'b0;
        win_current    <= 1'b0;
        win_second     <= 1'b0;
      end

      // Operation arbiter
      if (grant_point) begin
        op_kind  <= OP_POINT;
        op_start <= 1'b1;
      end
      if (grant_acknowledge) begin
        op_kind             <= OP_START_LOCAL;
        op_start            <= 1'b1;
        acknowledge_pending <= 1'b0;
        own_type            <= {{(PCF_TYPE_W - 2) {1'b0}}, KIND_CA};
        own_icycle          <= tb_cycle_num;
      end
      // The coldstart opens the own time line at cycle 0: the cycle start
      // is loaded as cluster time 0, and the frame waits for the load
      if (grant_coldstart) begin
        op_kind           <= OP_START_LOCAL;
        op_start          <= 1'b1;
        coldstart_pending <= 1'b0;
        coldstart_load    <= cfg_corr_en;
        line_num          <= {ICYCLE_W{1'b0}};
        own_type          <= {{(PCF_TYPE_W - 2) {1'b0}}, KIND_CS};
        own_icycle        <= {ICYCLE_W{1'b0}};
      end
      if (grant_dispatch) begin
        op_kind          <= OP_LOCAL;
        op_term_select   <= TERM_DISPATCH;
        op_start         <= 1'b1;
        dispatch_pending <= 1'b0;
      end
      if (grant_win) begin
        op_kind        <= OP_CLUSTER;
        op_term_select <= win_second ? TERM_WIN_END : TERM_WIN_START;
        win_term_half  <= win_second ? win_end_half : win_start_half;
        op_start       <= 1'b1;
      end
      if (grant_fold) begin
        op_kind  <= OP_FOLD;
        op_start <= 1'b1;
      end

      // Results
      if (point_done) begin
        op_cancel <= 1'b0;
      end
      if (point_done && (op_kind == OP_LOCAL || op_kind == OP_START_LOCAL) && !op_cancel && !flush) begin
        own_ref_local <= point_result;
        own_valid     <= !coldstart_load;
        coldstart_hold <= coldstart_load;
        if (own_type[1:0] == KIND_IN) begin
          status_members <= own_membership;
        end
      end
      // The window is withdrawn while its two ends are replaced
      if (point_done && op_kind == OP_CLUSTER) begin
        if (win_second) begin
          win_end_ns   <= point_result[TIME_W-1:FRAC_W];
          win_second   <= 1'b0;
          win_loaded   <= 1'b1;
          win_current  <= 1'b1;
          win_updating <= 1'b0;
        end else begin
          win_start_ns <= point_result[TIME_W-1:FRAC_W];
          win_second   <= 1'b1;
          win_updating <= 1'b1;
        end
      end
      win_passed <= win_elapsed < 32'h8000_0000;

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
        win_loaded          <= 1'b0;
        win_current         <= 1'b0;
        win_second          <= 1'b0;
        win_updating        <= 1'b0;
        op_cancel           <= point_busy && !point_done;
      end
    end
  end

  // The compressed frame carries the senders in schedule of its window,
  // which stay in SYNC_SEEN until the next close
  assign own_membership = own_type[1:0] == KIND_IN ? seen_in | own_bit : own_bit;

  assign pcf_win_valid = synced && win_loaded && !win_updating;
  assign pcf_win_start = {win_start_ns, {FRAC_W{1'b0}}};
  assign pcf_win_end   = {win_end_ns, {FRAC_W{1'b0}}};

  // Counter and log events
  als_sync_events u_events (
      .clk          (clk),
      .rst_n        (rst_n),
      .window_event (window_event),
      .window_slot  (f2_slot),
      .state_changed(state_changed),
      .state        (fsm_state),
      .clique_valid (clique_valid),
      .clique_kind  (clique_kind),
      .cev_valid    (cev_valid),
      .cev_data     (cev_data),
      .eev_valid    (eev_valid),
      .eev_data     (eev_data)
  );

endmodule
