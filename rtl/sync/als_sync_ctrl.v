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
    tb_grid_offset,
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
    error_event_valid,
    error_event_data,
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
  localparam [1:0] KIND_CS = 2'd1;
  localparam [1:0] KIND_CA = 2'd2;
  localparam [1:0] KIND_IN = 2'd3;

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
  input wire [TIME_W-1:0] tb_grid_offset;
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
  output wire own_valid;
  input wire own_ready;
  output wire [PCF_TYPE_W-1:0] own_type;
  output wire [ICYCLE_W-1:0] own_icycle;
  output wire [15:0] own_membership;
  output wire [TIME_W-1:0] own_reference_local;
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
  output wire [15:0] status_members;
  output wire [15:0] seen_in;
  output wire [15:0] seen_out;
  output wire [31:0] last_correction;
  output wire diagnostic_valid;
  output wire [SYNC_SLOT_W-1:0] diagnostic_slot;
  output wire [SYNC_DEV_W-1:0] diagnostic_deviation;
  output wire counter_event_valid;
  output wire [CEV_W-1:0] counter_event_data;
  output wire error_event_valid;
  output wire [EEV_W-1:0] error_event_data;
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
      schedule_half     <= cfg_cm ? delay_half : delay_half + delay_half + accept_half + compression_half;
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
  reg [1:0] hold_count;
  reg closing;

  // While the sequencer loads a time line, the line stands still and the
  // frame side releases no frame
  wire loading;
  wire load_next;
  wire line_ready;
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
  wire frame_valid = frame_valid_s0 && cfg_en && !loading && !closing;
  wire frame_own_line = frame_kind == KIND_CA && fsm_state == SYNC_CS_WAIT && !line_active;
  wire frame_match = frame_own_line ? frame_icycle_s0 == SYNC_OWN_ACK_CYCLE : frame_icycle_s0 == line_number;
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

  // PCFs that reach stage 1 during a load or a close, or stage 3 during a
  // load, go back to their slots and are released again afterwards, except
  // the frame that took the line. A close would overwrite their line change
  // with its own move. After a refused load they are looked at in listening.
  wire [SYNC_SLOTS-1:0] one_slot = {{(SYNC_SLOTS - 1) {1'b0}}, 1'b1};
  wire return_early = frame_valid_s0 && (loading || closing);
  wire return_late = frame_valid_s2 && loading && !frame_changed_s2;
  assign return_slots = (return_early ? one_slot << frame_slot_s0 : {SYNC_SLOTS{1'b0}}) |
      (return_late ? one_slot << frame_slot_s2 : {SYNC_SLOTS{1'b0}});

  // Frame stage 3, in als_sync_judge. take_frame is read by the bound
  // checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire take_frame;
  /* verilator lint_on UNUSEDSIGNAL */
  wire bucket_out;
  wire acknowledge_own;
  wire acknowledge_other;
  wire median_valid;
  wire [SYNC_DEV_W-1:0] median_result;
  wire [COUNT_W-1:0] median_count;
  wire [COUNT_W-1:0] count_in;
  wire [COUNT_W-1:0] count_out;
  wire members_sent;
  reg close_take;
  wire close_start;
  wire newer_change = line_change_s1 || (frame_valid_s1 && frame_change_s1 != SYNC_CHANGE_NONE);
  wire line_change_s3 = (acknowledge_own || acknowledge_other) && !newer_change && unit_on;
  wire window_event = bucket_out && !flush;

  als_sync_judge u_judge (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_cm              (cfg_cm),
      .state               (fsm_state),
      .synced              (synced),
      .loading             (loading),
      .candidate_open      (candidate_open),
      .half_window_ns      (half_window_ns[SYNC_ACCEPT_W:0]),
      .half_window_relative(half_window_relative),
      .held_write          (frame_valid && frame_from_cm),
      .frame_membership_s0 (frame_membership_s0),
      .line_change_s1      (line_change_s1),
      .client_integrate    (client_integrate),
      .line_change_s3      (line_change_s3),
      .flush               (flush),
      .frame_valid_s2      (frame_valid_s2),
      .frame_slot_s2       (frame_slot_s2),
      .frame_kind_s2       (frame_kind_s2),
      .deviation_s2        (deviation_s2),
      .frame_match_s2      (frame_match_s2),
      .frame_own_line_s2   (frame_own_line_s2),
      .frame_changed_s2    (frame_changed_s2),
      .close_take          (close_take),
      .close_start         (close_start),
      .sets_clear          ((line_ready && load_next) || line_change_s3 || flush),
      .members_sent        (members_sent),
      .own_membership      (own_membership),
      .take_frame          (take_frame),
      .bucket_out          (bucket_out),
      .acknowledge_own     (acknowledge_own),
      .acknowledge_other   (acknowledge_other),
      .median_valid        (median_valid),
      .median_result       (median_result),
      .median_count        (median_count),
      .count_in            (count_in),
      .count_out           (count_out),
      .status_members      (status_members),
      .seen_in             (seen_in),
      .seen_out            (seen_out),
      .diagnostic_valid    (diagnostic_valid),
      .diagnostic_slot     (diagnostic_slot),
      .diagnostic_deviation(diagnostic_deviation)
  );

  // Close of a window: armed once the line's relative time passes the
  // window end, taken after the margin in a quiet cycle. The line moves
  // on by L in the cycle of the median and by the median in the next.
  wire frames_moving = permanent_valid || frame_valid_s0 || frame_valid_s1 || frame_valid_s2;
  wire point_busy;
  wire operation_start;
  reg close_armed;
  reg [4:0] close_margin;
  reg close_second;
  reg close_integrate;
  // flush depends on a granted acknowledge, so the close and the grants
  // look at its causes (unit_on) instead
  assign close_start = close_armed && close_margin == 5'd0 && !frames_moving && !loading &&
      !point_busy && !operation_start && !closing && !close_second && unit_on;
  wire close_now = closing && median_valid;
  wire integrate_ok = close_now && candidate_open && median_count != 5'd0 &&
      median_count >= {{(COUNT_W - SYNC_THRESH_W) {1'b0}}, cfg_int_min};
  wire check_valid = close_now && synced && !fresh_line;
  wire [RELATIVE_W-1:0] median_relative = {
    {(RELATIVE_W - SYNC_DEV_W - 8) {median_result[SYNC_DEV_W-1]}}, median_result, 8'd0
  };
  wire compress = close_now && cfg_cm && median_count != 5'd0 && (synced || integrate_ok);
  wire step_wanted = close_now && synced && median_count != 5'd0 && !listen_entered;

  // State machine
  wire acknowledge_sent;
  wire load_refused;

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

  // Load, corrections, own frames and dispatch window
  wire [TIME_W-1:0] point_result;
  wire fold_write;
  wire reload_now;
  wire coldstart_granted;
  // Without CORR_EN a time line is taken without a load
  wire take_line = (line_change_s1 && !open_candidate) || (line_change_s3 && !acknowledge_own) ||
      (close_second && close_integrate);

  als_sync_sequencer u_sequencer (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cfg_corr_en           (cfg_corr_en),
      .cfg_rate_en           (cfg_rate_en),
      .cfg_rate_shift        (cfg_rate_shift),
      .cfg_own_id            (cfg_own_id),
      .cfg_icycle_len        (cfg_icycle_len),
      .cfg_tb_rate           (cfg_tb_rate),
      .tb_cluster            (tb_cluster),
      .tb_offset             (tb_offset),
      .tb_grid_offset        (tb_grid_offset),
      .tb_cycle_start        (tb_cycle_start),
      .tb_cycle_num          (tb_cycle_num),
      .tb_cycle_pulse        (tb_cycle_pulse),
      .tb_corr_refused_valid (tb_corr_refused_valid),
      .tb_corr_refused_source(tb_corr_refused_source),
      .state                 (fsm_state),
      .synced                (synced),
      .flush                 (flush),
      .unit_on               (unit_on),
      .coldstart_due         (coldstart_due),
      .restart_clear         (restart_clear),
      .line_reference        (line_reference),
      .line_offset           (line_offset),
      .line_number           (line_number),
      .line_active           (line_active),
      .line_hold             (hold_count != 2'd0),
      .frames_moving         (frames_moving),
      .relative_line_ns      (relative_line_ns),
      .schedule_relative     (schedule_relative),
      .half_window_relative  (half_window_relative),
      .compression_relative  (half_to_relative(compression_half)),
      .cycle_relative        (cycle_relative),
      .window_start_half     (window_start_half),
      .window_end_half       (window_end_half),
      .take_line             (take_line),
      .line_change_s1        (line_change_s1),
      .line_change_s3        (line_change_s3),
      .closing               (closing),
      .close_start           (close_start),
      .close_now             (close_now),
      .close_second          (close_second),
      .close_integrate       (close_integrate),
      .compress              (compress),
      .step_wanted           (step_wanted),
      .median_result         (median_result),
      .median_relative       (median_relative),
      .seen_in               (seen_in),
      .loading               (loading),
      .load_next             (load_next),
      .load_refused          (load_refused),
      .line_ready            (line_ready),
      .point_busy            (point_busy),
      .operation_start       (operation_start),
      .point_result          (point_result),
      .fold_write            (fold_write),
      .reload_now            (reload_now),
      .acknowledge_sent      (acknowledge_sent),
      .coldstart_granted     (coldstart_granted),
      .members_sent          (members_sent),
      .own_valid             (own_valid),
      .own_ready             (own_ready),
      .own_type              (own_type),
      .own_icycle            (own_icycle),
      .own_membership        (own_membership),
      .own_reference_local   (own_reference_local),
      .sync_corr_valid       (sync_corr_valid),
      .sync_corr_offset      (sync_corr_offset),
      .sync_load_valid       (sync_load_valid),
      .sync_load_offset      (sync_load_offset),
      .sync_load_start       (sync_load_start),
      .sync_rate_adj         (sync_rate_adj),
      .last_correction       (last_correction),
      .pcf_win_valid         (pcf_win_valid),
      .pcf_win_start         (pcf_win_start),
      .pcf_win_end           (pcf_win_end)
  );

  assign sync_load_cycle = line_number;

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
      line_reference  <= {TIME_W{1'b0}};
      line_offset     <= {RELATIVE_W{1'b0}};
      line_number     <= {ICYCLE_W{1'b0}};
      line_active     <= 1'b0;
      candidate_open  <= 1'b0;
      fresh_line      <= 1'b0;
      hold_count      <= 2'd0;
      close_armed     <= 1'b0;
      close_margin    <= 5'd0;
      closing         <= 1'b0;
      close_second    <= 1'b0;
      close_integrate <= 1'b0;
      close_take      <= 1'b0;
    end else begin
      close_take   <= 1'b0;
      close_second <= 1'b0;

      if (line_write) begin
        hold_count <= HOLD_START;
      end else if (hold_count != 2'd0) begin
        hold_count <= hold_count - 1'b1;
      end

      // Frame stage 2
      if (line_change_s2) begin
        line_offset <= proposal;
      end

      // Frame stage 1
      if (line_change_s1) begin
        line_number    <= frame_icycle_s0;
        line_active    <= 1'b1;
        candidate_open <= open_candidate;
        fresh_line     <= !open_candidate;
        close_armed    <= 1'b0;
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
      end
      // An integrating candidate keeps its cycle: the load puts the median
      // on that cycle's scheduled point, and the line moves on afterwards
      if (close_now) begin
        closing         <= 1'b0;
        close_second    <= 1'b1;
        close_integrate <= integrate_ok;
        fresh_line      <= 1'b0;
        candidate_open  <= 1'b0;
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
      end
      if (close_second && close_integrate) begin
        line_offset <=
            sync_sum4(line_offset, median_relative, {RELATIVE_W{1'b0}}, {RELATIVE_W{1'b0}}, 2'b00);
      end

      // After a load the line goes on in the load's cycle, whose window is
      // still open when a frame took the line, or in the next one after a
      // candidate's close
      if (line_ready) begin
        line_reference <= tb_cycle_start;
        close_armed    <= 1'b0;
        if (load_next) begin
          line_offset <= sync_sum4(
              schedule_relative, cycle_relative, {RELATIVE_W{1'b0}}, {RELATIVE_W{1'b0}}, 2'b00
          );
          line_number <= line_number + 1'b1;
        end else if (line_active) begin
          line_offset <= schedule_relative;
        end else begin
          line_offset <= {RELATIVE_W{1'b0}};
        end
      end

      // Reference moves
      if (fold_write) begin
        line_reference <= point_result;
        line_offset    <= {RELATIVE_W{1'b0}};
      end
      if (reload_now) begin
        line_reference <= tb_cycle_start;
        line_offset    <= fsm_state == SYNC_CS_WAIT ? schedule_relative : {RELATIVE_W{1'b0}};
      end

      // Frame stage 3's line change comes after the other line writes, so
      // that its late decision drives the last mux of line_offset. Those
      // writes need a quiet pipeline, a load or a line change in stage 1 or
      // 2, which exclude it.
      if (line_change_s3) begin
        line_offset <= acknowledge_own ? schedule_relative : line_offset_deviated;
        line_number <= acknowledge_own ? SYNC_OWN_ACK_CYCLE : line_number;
        line_active <= 1'b1;
        candidate_open <= 1'b0;
        fresh_line <= 1'b1;
        close_armed <= 1'b0;
      end

      // A switch counts good and bad cycles from the cycle after the one in
      // which it took a line from a frame or sent its own acknowledge, as the
      // protocol model does. That first window holds acknowledges or the
      // frame that gave the line, so its close runs no checks.
      if (acknowledge_sent) begin
        fresh_line <= 1'b1;
      end

      // The own coldstart opens its time line at cycle 0
      if (coldstart_granted) begin
        line_number <= {ICYCLE_W{1'b0}};
      end

      // Return to listening, restart or disable
      if (flush) begin
        line_active    <= 1'b0;
        candidate_open <= 1'b0;
        fresh_line     <= 1'b0;
        close_armed    <= 1'b0;
        closing        <= 1'b0;
        close_second   <= 1'b0;
      end
    end
  end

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
      .error_event_valid  (error_event_valid),
      .error_event_data   (error_event_data)
  );

endmodule
