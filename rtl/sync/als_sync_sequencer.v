// Sequencer of the synchronization control side. A time line that a frame
// or a close has taken is loaded into the time base in three steps: the
// line point in local time, the load from als_sync_corr, and a wait until
// the time base shows it. The other operations of the point unit (own
// frames, dispatch window and reference fold) are granted one at a time,
// in a fixed order, whenever the frame pipeline and the close leave it free.
module als_sync_sequencer (
    clk,
    rst_n,
    cfg_corr_en,
    cfg_rate_en,
    cfg_rate_shift,
    cfg_own_id,
    cfg_icycle_len,
    cfg_tb_rate,
    tb_cluster,
    tb_offset,
    tb_grid_offset,
    tb_cycle_start,
    tb_cycle_num,
    tb_cycle_pulse,
    tb_corr_refused_valid,
    tb_corr_refused_source,
    state,
    synced,
    flush,
    unit_on,
    coldstart_due,
    restart_clear,
    line_reference,
    line_offset,
    line_number,
    line_active,
    line_hold,
    frames_moving,
    relative_line_ns,
    schedule_relative,
    half_window_relative,
    compression_relative,
    cycle_relative,
    window_start_half,
    window_end_half,
    take_line,
    line_change_s1,
    line_change_s3,
    closing,
    close_start,
    close_now,
    close_second,
    close_integrate,
    compress,
    step_wanted,
    median_result,
    median_relative,
    seen_in,
    loading,
    load_next,
    load_refused,
    line_ready,
    point_busy,
    operation_start,
    point_result,
    fold_write,
    reload_now,
    acknowledge_sent,
    coldstart_granted,
    members_sent,
    own_valid,
    own_ready,
    own_type,
    own_icycle,
    own_membership,
    own_reference_local,
    sync_corr_valid,
    sync_corr_offset,
    sync_load_valid,
    sync_load_offset,
    sync_load_start,
    sync_rate_adj,
    last_correction,
    pcf_win_valid,
    pcf_win_start,
    pcf_win_end
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_sync.vh"

  localparam RELATIVE_W = SYNC_RELATIVE_W;
  localparam RELATIVE_NS_W = SYNC_RELATIVE_NS_W;
  localparam HALF_W = SYNC_HALF_W;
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
  input wire cfg_corr_en;
  input wire cfg_rate_en;
  input wire [SYNC_RATE_SHIFT_W-1:0] cfg_rate_shift;
  input wire [7:0] cfg_own_id;
  input wire [31:0] cfg_icycle_len;
  // only TB_RATE >> 12 is used, as the limit of the rate adjustment
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [RATE_W-1:0] cfg_tb_rate;
  /* verilator lint_on UNUSEDSIGNAL */
  // only the low 32 ns bits of cluster time are used, to see the window end pass
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [TIME_W-1:0] tb_cluster;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [TIME_W-1:0] tb_offset;
  input wire [TIME_W-1:0] tb_grid_offset;
  input wire [TIME_W-1:0] tb_cycle_start;
  input wire [ICYCLE_W-1:0] tb_cycle_num;
  input wire tb_cycle_pulse;
  input wire tb_corr_refused_valid;
  input wire tb_corr_refused_source;
  input wire [SYNC_STATE_W-1:0] state;
  input wire synced;
  input wire flush;
  input wire unit_on;
  input wire coldstart_due;
  input wire restart_clear;
  input wire [TIME_W-1:0] line_reference;
  input wire [RELATIVE_W-1:0] line_offset;
  input wire [ICYCLE_W-1:0] line_number;
  input wire line_active;
  input wire line_hold;
  input wire frames_moving;
  input wire [RELATIVE_NS_W-1:0] relative_line_ns;
  input wire [RELATIVE_W-1:0] schedule_relative;
  input wire [RELATIVE_W-1:0] half_window_relative;
  input wire [RELATIVE_W-1:0] compression_relative;
  input wire [RELATIVE_W-1:0] cycle_relative;
  input wire [HALF_W-1:0] window_start_half;
  input wire [HALF_W-1:0] window_end_half;
  input wire take_line;
  input wire line_change_s1;
  input wire line_change_s3;
  input wire closing;
  input wire close_start;
  input wire close_now;
  input wire close_second;
  input wire close_integrate;
  input wire compress;
  input wire step_wanted;
  input wire [SYNC_DEV_W-1:0] median_result;
  input wire [RELATIVE_W-1:0] median_relative;
  input wire [15:0] seen_in;
  output wire loading;
  output reg load_next;
  output wire load_refused;
  output wire line_ready;
  output wire point_busy;
  output reg operation_start;
  output wire [TIME_W-1:0] point_result;
  output wire fold_write;
  output wire reload_now;
  output wire acknowledge_sent;
  output wire coldstart_granted;
  output wire members_sent;
  output reg own_valid;
  input wire own_ready;
  output reg [PCF_TYPE_W-1:0] own_type;
  output reg [ICYCLE_W-1:0] own_icycle;
  output wire [15:0] own_membership;
  output reg [TIME_W-1:0] own_reference_local;
  output wire sync_corr_valid;
  output wire [TIME_W-1:0] sync_corr_offset;
  output wire sync_load_valid;
  output wire [TIME_W-1:0] sync_load_offset;
  output wire [TIME_W-1:0] sync_load_start;
  output wire [RATE_W-1:0] sync_rate_adj;
  output wire [31:0] last_correction;
  output wire pcf_win_valid;
  output wire [TIME_W-1:0] pcf_win_start;
  output wire [TIME_W-1:0] pcf_win_end;

  function [RELATIVE_W-1:0] half_to_relative;
    input [HALF_W-1:0] half;
    begin
      half_to_relative = {{(RELATIVE_W - HALF_W - 15) {half[HALF_W-1]}}, half, 15'd0};
    end
  endfunction

  wire [15:0] own_bit = cfg_own_id < 8'd16 ? (16'd1 << cfg_own_id[3:0]) : 16'd0;

  // Time line load: the point is requested, the load computed and sent,
  // and the unit waits for the time base to be in the line's cycle. The
  // line stands still meanwhile, and the frame side releases no frame.
  reg load_request;
  reg load_computing;
  reg load_wait;
  reg [5:0] load_wait_count;
  assign loading = load_request || load_computing || load_wait;
  wire hold = line_hold || loading;

  // Correction and rate
  wire correction_busy;
  reg regular_this_cycle;
  wire refused = tb_corr_refused_valid && tb_corr_refused_source;
  wire step_request = step_wanted && !correction_busy && !regular_this_cycle && cfg_corr_en;
  wire point_done;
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

  // The load is in once the time base shows its offset, or after a while
  // when a register step has moved the offset as well
  assign load_refused = load_wait && refused;
  wire load_seen = tb_offset == sync_load_offset || load_wait_count == LOAD_WAIT_MAX;
  assign line_ready = load_wait && load_wait_count >= REFUSE_WAIT && !refused && load_seen &&
      tb_cycle_num == line_number;

  // Own frames and time points
  reg dispatch_pending;
  reg [RELATIVE_W-1:0] dispatch_offset;
  reg coldstart_pending;
  reg coldstart_hold;
  reg acknowledge_pending;
  reg fold_pending;
  reg reload_pending;
  reg close_compress;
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
      state == SYNC_ACKED;
  wire grant_coldstart = operation_free && !grant_point && !grant_acknowledge && coldstart_pending && own_free;
  wire grant_dispatch = operation_free && !grant_point && !grant_acknowledge && !grant_coldstart &&
      dispatch_due && !own_valid;
  wire grant_window = operation_free && !grant_point && !grant_acknowledge && !grant_coldstart &&
      !grant_dispatch && window_due;
  wire grant_fold = operation_free && !grant_point && !grant_acknowledge && !grant_coldstart &&
      !grant_dispatch && !grant_window && fold_pending && !loading;
  wire compress_now = compress && own_free && !dispatch_pending;
  assign acknowledge_sent  = grant_acknowledge;
  assign coldstart_granted = grant_coldstart;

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
      .tb_grid_offset  (tb_grid_offset),
      .operation_busy  (point_busy),
      .operation_done  (point_done),
      .operation_result(point_result)
  );

  wire [31:0] window_elapsed = tb_cluster[FRAC_W+31:FRAC_W] - window_end_ns[31:0];
  wire own_point = point_done && (operation_kind == OPERATION_LOCAL || operation_kind == OPERATION_START_LOCAL) &&
      !operation_cancel && !flush;
  assign reload_now = reload_pending && !line_active && !frames_moving && operation_free && !flush && !loading;
  assign fold_write = point_done && operation_kind == OPERATION_FOLD;
  assign members_sent = own_point && own_type[1:0] == KIND_IN;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_request          <= 1'b0;
      load_computing        <= 1'b0;
      load_wait             <= 1'b0;
      load_next             <= 1'b0;
      load_wait_count       <= 6'd0;
      regular_this_cycle    <= 1'b0;
      close_compress        <= 1'b0;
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

      // New line from stage 1
      if (line_change_s1) begin
        dispatch_pending <= 1'b0;
        window_loaded    <= 1'b0;
        window_current   <= 1'b0;
        window_second    <= 1'b0;
      end
      if (take_line && cfg_corr_en) begin
        load_request <= 1'b1;
        load_next    <= close_second;
      end

      // Close: the compressed frame's type and cycle, then its dispatch point
      if (close_now) begin
        close_compress <= compress_now;
        window_current <= 1'b0;
        dispatch_offset <= sync_sum4(
            half_window_relative, compression_relative, ~cycle_relative, {RELATIVE_W{1'b0}}, 2'b01
        );
        if (compress_now) begin
          own_type   <= {{(PCF_TYPE_W - 2) {1'b0}}, KIND_IN};
          own_icycle <= line_number;
        end
      end
      if (close_second) begin
        fold_pending <= line_active;
        if (!close_integrate) begin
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
      // the own coldstart leaves once its load is in
      if (line_ready) begin
        load_wait      <= 1'b0;
        window_loaded  <= 1'b0;
        window_current <= 1'b0;
        window_second  <= 1'b0;
        if (coldstart_hold) begin
          own_valid      <= 1'b1;
          coldstart_hold <= 1'b0;
        end
      end

      // Reference moves
      if (fold_write) begin
        fold_pending <= 1'b0;
      end
      if (tb_cycle_pulse && !line_active) begin
        reload_pending <= 1'b1;
      end
      if (reload_now) begin
        reload_pending <= 1'b0;
      end

      // Own frames: the coldstart and the acknowledge at a cycle start, the
      // compressed frame at its dispatch point
      if (coldstart_due) begin
        coldstart_pending <= 1'b1;
      end
      if (tb_cycle_pulse && !loading && state == SYNC_ACKED) begin
        acknowledge_pending <= 1'b1;
      end
      if (own_valid && own_ready) begin
        own_valid <= 1'b0;
      end

      if (line_change_s3) begin
        window_loaded  <= 1'b0;
        window_current <= 1'b0;
        window_second  <= 1'b0;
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
      if (own_point) begin
        own_reference_local <= point_result;
        own_valid           <= !coldstart_load;
        coldstart_hold      <= coldstart_load;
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

endmodule
