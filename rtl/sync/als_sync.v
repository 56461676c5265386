// Synchronization unit. Captured PCFs pass the filter, wait in their
// sender's slot until their permanence point and then go to the control
// side, which runs the state machine, the compression and the clock
// correction. Relays and the control side's own frames leave as directed
// PCFs through the host ingress. The unit's registers live here so that
// its flip-flop count includes them.
module als_sync (
    clk,
    rst_n,
    sys_ready,
    pcf_capture_valid,
    pcf_capture_data,
    sync_en,
    pcf_frame_valid,
    pcf_frame_ready,
    pcf_frame_data,
    tb_local,
    tb_cluster,
    tb_offset,
    tb_grid_offset,
    tb_cycle_start,
    tb_cycle_num,
    tb_cycle_pulse,
    cfg_icycle_len,
    cfg_tb_rate,
    cfg_switch_mac,
    cfg_pcf_etype,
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
    pcf_win_ports,
    reg_wr_valid,
    reg_wr_addr,
    reg_wr_data,
    reg_wr_strb,
    reg_wr_error,
    reg_rd_valid,
    reg_rd_addr,
    reg_rd_data,
    reg_rd_error,
    table_req_valid,
    table_req_target,
    table_req_op,
    table_req_addr,
    table_req_wdata,
    table_done,
    table_status,
    table_rdata,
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

  input wire clk;
  input wire rst_n;
  input wire sys_ready;
  input wire pcf_capture_valid;
  input wire [PCFC_W-1:0] pcf_capture_data;
  output wire sync_en;
  output wire pcf_frame_valid;
  input wire pcf_frame_ready;
  output wire [RXB_W-1:0] pcf_frame_data;
  input wire [TIME_W-1:0] tb_local;
  input wire [TIME_W-1:0] tb_cluster;
  input wire [TIME_W-1:0] tb_offset;
  input wire [TIME_W-1:0] tb_grid_offset;
  input wire [TIME_W-1:0] tb_cycle_start;
  input wire [ICYCLE_W-1:0] tb_cycle_num;
  input wire tb_cycle_pulse;
  input wire [31:0] cfg_icycle_len;
  input wire [RATE_W-1:0] cfg_tb_rate;
  input wire [MAC_W-1:0] cfg_switch_mac;
  input wire [ETYPE_W-1:0] cfg_pcf_etype;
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
  output wire [NET_PORTS-1:0] pcf_win_ports;
  input wire reg_wr_valid;
  input wire [7:0] reg_wr_addr;
  input wire [31:0] reg_wr_data;
  input wire [3:0] reg_wr_strb;
  output wire reg_wr_error;
  input wire reg_rd_valid;
  input wire [7:0] reg_rd_addr;
  output wire [31:0] reg_rd_data;
  output wire reg_rd_error;
  input wire table_req_valid;
  input wire [TBL_TARGET_W-1:0] table_req_target;
  input wire [TBL_OP_W-1:0] table_req_op;
  input wire [TBL_ADDR_W-1:0] table_req_addr;
  input wire [TBL_DATA_W-1:0] table_req_wdata;
  output wire table_done;
  output wire [TBL_STATUS_W-1:0] table_status;
  output wire [TBL_DATA_W-1:0] table_rdata;
  output wire [1:0] counter_event_valid;
  output wire [2*CEV_W-1:0] counter_event_data;
  output wire error_event_valid;
  output wire [EEV_W-1:0] error_event_data;
  output wire state_pulse;

  // Configuration
  wire cfg_en;
  wire cfg_cm;
  wire cfg_cs_en;
  wire cfg_corr_en;
  wire cfg_rate_en;
  wire cfg_restart_pulse;
  wire [7:0] cfg_own_id;
  wire [7:0] cfg_domain;
  wire [7:0] cfg_priority;
  wire [7:0] cfg_cm_id;
  wire [NET_PORTS-1:0] cfg_ports;
  wire [SYNC_MASTERS-1:0] cfg_members;
  wire [SYNC_DELAY_W-1:0] cfg_max_delay;
  wire [SYNC_ACCEPT_W-1:0] cfg_accept;
  wire [SYNC_COMP_DELAY_W-1:0] cfg_comp_delay;
  wire [SYNC_THRESH_W-1:0] cfg_int_min;
  wire [SYNC_THRESH_W-1:0] cfg_sync_min;
  wire [SYNC_TIMER_W-1:0] cfg_listen_cycles;
  wire [SYNC_TIMER_W-1:0] cfg_tentative_cycles;
  wire [SYNC_TIMER_W-1:0] cfg_stable_cycles;
  wire [SYNC_RATE_SHIFT_W-1:0] cfg_rate_shift;
  wire [MAC_W-1:0] cfg_dmac;
  wire [NET_PORTS-1:0] cfg_cm_ports;
  wire [SYNC_MASTERS*NET_PORTS-1:0] cfg_sender_ports;

  // Control side status
  wire [SYNC_STATE_W-1:0] control_state;
  wire [7:0] status_good;
  wire [15:0] status_members;
  wire [15:0] seen_in;
  wire [15:0] seen_out;
  wire [31:0] last_correction;

  // Frame side nets
  wire init_done;
  wire accept_valid;
  wire [SYNC_SLOT_W-1:0] accept_slot;
  wire [SYNC_ROW_W-1:0] accept_row;
  wire release_hold;
  wire key_valid;
  wire [SYNC_SLOT_W-1:0] key_slot;
  wire [SYNC_KEY_W-1:0] key_value;
  wire [TIME_W-1:0] relay_point;
  wire relay_push;
  wire relay_full;
  wire event_valid;
  wire event_accept;
  wire [SYNC_REASON_W-1:0] event_reason;
  wire [SYNC_SLOT_W-1:0] event_slot;
  wire [PORT_W-1:0] event_port;
  wire event_relay_full;
  wire [SYNC_SLOTS-1:0] slot_held;
  wire [1:0] return_lost;
  wire [SYNC_SLOTS-1:0] return_slots;
  wire [SYNC_SLOTS-1:0] slot_reached;
  wire [SYNC_SLOTS-1:0] slot_near;
  wire release_valid;
  wire [SYNC_SLOT_W-1:0] release_slot;
  wire [PORT_W-1:0] release_port;
  wire kill_live;
  wire permanent_valid;
  wire [SYNC_SLOT_W-1:0] permanent_slot;
  wire [PCF_TYPE_W-1:0] permanent_type;
  wire [ICYCLE_W-1:0] permanent_icycle;
  wire [SYNC_MASTERS-1:0] permanent_membership;
  wire [TIME_W-1:0] permanent_point;
  wire relay_read_valid;
  wire [SYNC_SLOT_W-1:0] relay_read_slot;
  wire relay_read_grant;
  wire relay_read_late;
  wire [SYNC_SLOT_W-1:0] relay_row_slot;
  wire relay_row_valid;
  wire [SYNC_ROW_W-1:0] relay_row;
  wire relay_ready;
  wire own_valid;
  wire own_ready;
  wire [PCF_TYPE_W-1:0] own_type;
  wire [ICYCLE_W-1:0] own_icycle;
  wire [15:0] own_membership;
  wire [TIME_W-1:0] own_reference_local;
  wire diagnostic_valid;
  wire [SYNC_SLOT_W-1:0] diagnostic_slot;
  wire [SYNC_DEV_W-1:0] diagnostic_deviation;
  wire control_eev_valid;
  wire [EEV_W-1:0] control_eev_data;

  // The slot RAM is cleared before the unit takes PCFs. The enable is
  // registered, because it reaches nearly every flop of the unit.
  reg unit_on;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unit_on <= 1'b0;
    end else begin
      unit_on <= cfg_en && init_done && sys_ready;
    end
  end
  assign sync_en = unit_on;
  assign pcf_win_ports = cfg_ports;

  als_sync_regs u_regs (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .reg_wr_valid          (reg_wr_valid),
      .reg_wr_addr           (reg_wr_addr),
      .reg_wr_data           (reg_wr_data),
      .reg_wr_strb           (reg_wr_strb),
      .reg_wr_error          (reg_wr_error),
      .reg_rd_valid          (reg_rd_valid),
      .reg_rd_addr           (reg_rd_addr),
      .reg_rd_data           (reg_rd_data),
      .reg_rd_error          (reg_rd_error),
      .status_state          (control_state),
      .status_good           (status_good),
      .status_members        (status_members),
      .status_seen_in        (seen_in),
      .status_seen_out       (seen_out),
      .status_last_correction(last_correction),
      .status_rate_adjust    (sync_rate_adj[31:0]),
      .cfg_en                (cfg_en),
      .cfg_cm                (cfg_cm),
      .cfg_cs_en             (cfg_cs_en),
      .cfg_corr_en           (cfg_corr_en),
      .cfg_rate_en           (cfg_rate_en),
      .cfg_restart_pulse     (cfg_restart_pulse),
      .cfg_own_id            (cfg_own_id),
      .cfg_domain            (cfg_domain),
      .cfg_priority          (cfg_priority),
      .cfg_cm_id             (cfg_cm_id),
      .cfg_ports             (cfg_ports),
      .cfg_members           (cfg_members),
      .cfg_max_delay         (cfg_max_delay),
      .cfg_accept            (cfg_accept),
      .cfg_comp_delay        (cfg_comp_delay),
      .cfg_int_min           (cfg_int_min),
      .cfg_sync_min          (cfg_sync_min),
      .cfg_listen_cycles     (cfg_listen_cycles),
      .cfg_tentative_cycles  (cfg_tentative_cycles),
      .cfg_stable_cycles     (cfg_stable_cycles),
      .cfg_rate_shift        (cfg_rate_shift),
      .cfg_dmac              (cfg_dmac),
      .cfg_cm_ports          (cfg_cm_ports),
      .cfg_sender_ports      (cfg_sender_ports)
  );

  als_sync_filter u_filter (
      .clk             (clk),
      .rst_n           (rst_n),
      .capture_valid   (pcf_capture_valid && unit_on),
      .capture_data    (pcf_capture_data),
      .cfg_en          (unit_on),
      .cfg_cm          (cfg_cm),
      .cfg_domain      (cfg_domain),
      .cfg_priority    (cfg_priority),
      .cfg_cm_id       (cfg_cm_id),
      .cfg_ports       (cfg_ports),
      .cfg_members     (cfg_members),
      .cfg_cm_ports    (cfg_cm_ports),
      .cfg_sender_ports(cfg_sender_ports),
      .cfg_max_delay   (cfg_max_delay),
      .state           (control_state),
      .tb_cycle_num    (tb_cycle_num),
      .slot_held       (slot_held),
      .relay_full      (relay_full),
      .accept_valid    (accept_valid),
      .accept_slot     (accept_slot),
      .accept_row      (accept_row),
      .key_valid       (key_valid),
      .key_slot        (key_slot),
      .key_value       (key_value),
      .relay_push      (relay_push),
      .event_valid     (event_valid),
      .event_accept    (event_accept),
      .event_reason    (event_reason),
      .event_slot      (event_slot),
      .event_port      (event_port),
      .event_relay_full(event_relay_full)
  );

  // A deviation within AW/2 (AW >> 1 in whole ns, deviations in units of
  // 2^-8 ns) marks the compression master in schedule for TBL_SYNC
  wire signed [SYNC_DEV_W:0] diagnostic_signed = {
    diagnostic_deviation[SYNC_DEV_W-1], diagnostic_deviation
  };
  wire signed [SYNC_DEV_W:0] half_window = {
    {(SYNC_DEV_W - SYNC_ACCEPT_W - 6) {1'b0}}, cfg_accept[SYNC_ACCEPT_W-1:1], 8'd0
  };
  wire diagnostic_in_window = diagnostic_signed <= half_window && diagnostic_signed >= -half_window;

  als_sync_perm u_perm (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_en              (unit_on),
      .release_hold        (release_hold),
      .now_ns              (tb_local[TIME_W-1:FRAC_W]),
      .accept_valid        (accept_valid),
      .accept_slot         (accept_slot),
      .accept_row          (accept_row),
      .key_valid           (key_valid),
      .key_slot            (key_slot),
      .key_value           (key_value),
      .return_slots        (return_slots),
      .slot_held           (slot_held),
      .return_lost         (return_lost),
      .slot_reached        (slot_reached),
      .slot_near           (slot_near),
      .seen_in             (seen_in),
      .release_valid       (release_valid),
      .release_slot        (release_slot),
      .release_port        (release_port),
      .permanent_valid     (permanent_valid),
      .permanent_slot      (permanent_slot),
      .permanent_type      (permanent_type),
      .permanent_icycle    (permanent_icycle),
      .permanent_membership(permanent_membership),
      .permanent_point     (permanent_point),
      .relay_read_valid    (relay_read_valid),
      .relay_read_slot     (relay_read_slot),
      .relay_read_grant    (relay_read_grant),
      .relay_row_valid     (relay_row_valid),
      .relay_row           (relay_row),
      .relay_point         (relay_point),
      .relay_row_slot      (relay_row_slot),
      .diagnostic_valid    (diagnostic_valid),
      .diagnostic_slot     (diagnostic_slot),
      .diagnostic_deviation(diagnostic_deviation),
      .diagnostic_in_window(diagnostic_in_window),
      .table_req_valid     (table_req_valid),
      .table_req_target    (table_req_target),
      .table_req_op        (table_req_op),
      .table_req_addr      (table_req_addr),
      .table_done          (table_done),
      .table_status        (table_status),
      .table_rdata         (table_rdata),
      .init_done           (init_done)
  );

  als_sync_relay u_relay (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_en      (unit_on),
      .push        (relay_push),
      .push_slot   (accept_slot),
      .full        (relay_full),
      .kill_valid  (release_valid),
      .kill_slot   (release_slot),
      .kill_live   (kill_live),
      .slot_held   (slot_held),
      .slot_reached(slot_reached),
      .slot_near   (slot_near),
      .start_ready (relay_ready),
      .read_valid  (relay_read_valid),
      .read_slot   (relay_read_slot),
      .read_late   (relay_read_late),
      .read_grant  (relay_read_grant)
  );

  als_sync_build u_build (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_ports          (cfg_ports),
      .cfg_dmac           (cfg_dmac),
      .cfg_switch_mac     (cfg_switch_mac),
      .cfg_pcf_etype      (cfg_pcf_etype),
      .cfg_domain         (cfg_domain),
      .cfg_priority       (cfg_priority),
      .cfg_own_id         (cfg_own_id),
      .cfg_cm_id          (cfg_cm_id),
      .cfg_max_delay      (cfg_max_delay),
      .own_valid          (own_valid),
      .own_ready          (own_ready),
      .own_type           (own_type),
      .own_icycle         (own_icycle),
      .own_membership     (own_membership),
      .own_reference_local(own_reference_local),
      .relay_ready        (relay_ready),
      .relay_start        (relay_read_grant && !relay_read_late),
      .relay_slot         (relay_read_slot),
      .relay_row_valid    (relay_row_valid),
      .relay_row          (relay_row),
      .relay_point        (relay_point),
      .pcf_frame_valid    (pcf_frame_valid),
      .pcf_frame_ready    (pcf_frame_ready),
      .pcf_frame_data     (pcf_frame_data)
  );

  als_sync_ctrl u_ctrl (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cfg_en                (unit_on),
      .cfg_cm                (cfg_cm),
      .cfg_cs_en             (cfg_cs_en),
      .cfg_corr_en           (cfg_corr_en),
      .cfg_rate_en           (cfg_rate_en),
      .cfg_restart_pulse     (cfg_restart_pulse),
      .cfg_members           (cfg_members),
      .cfg_max_delay         (cfg_max_delay),
      .cfg_accept            (cfg_accept),
      .cfg_comp_delay        (cfg_comp_delay),
      .cfg_int_min           (cfg_int_min),
      .cfg_sync_min          (cfg_sync_min),
      .cfg_listen_cycles     (cfg_listen_cycles),
      .cfg_tentative_cycles  (cfg_tentative_cycles),
      .cfg_stable_cycles     (cfg_stable_cycles),
      .cfg_rate_shift        (cfg_rate_shift),
      .cfg_own_id            (cfg_own_id),
      .cfg_icycle_len        (cfg_icycle_len),
      .cfg_tb_rate           (cfg_tb_rate),
      .tb_local              (tb_local),
      .tb_cluster            (tb_cluster),
      .tb_offset             (tb_offset),
      .tb_grid_offset        (tb_grid_offset),
      .tb_cycle_start        (tb_cycle_start),
      .tb_cycle_num          (tb_cycle_num),
      .tb_cycle_pulse        (tb_cycle_pulse),
      .permanent_valid       (permanent_valid),
      .permanent_slot        (permanent_slot),
      .permanent_type        (permanent_type),
      .permanent_icycle      (permanent_icycle),
      .permanent_membership  (permanent_membership),
      .permanent_point       (permanent_point),
      .release_hold          (release_hold),
      .return_slots          (return_slots),
      .own_valid             (own_valid),
      .own_ready             (own_ready),
      .own_type              (own_type),
      .own_icycle            (own_icycle),
      .own_membership        (own_membership),
      .own_reference_local   (own_reference_local),
      .state                 (control_state),
      .sync_corr_valid       (sync_corr_valid),
      .sync_corr_offset      (sync_corr_offset),
      .sync_load_valid       (sync_load_valid),
      .sync_load_offset      (sync_load_offset),
      .sync_load_cycle       (sync_load_cycle),
      .sync_load_start       (sync_load_start),
      .tb_corr_refused_valid (tb_corr_refused_valid),
      .tb_corr_refused_source(tb_corr_refused_source),
      .sync_rate_adj         (sync_rate_adj),
      .pcf_win_valid         (pcf_win_valid),
      .pcf_win_start         (pcf_win_start),
      .pcf_win_end           (pcf_win_end),
      .status_good           (status_good),
      .status_members        (status_members),
      .seen_in               (seen_in),
      .seen_out              (seen_out),
      .last_correction       (last_correction),
      .diagnostic_valid      (diagnostic_valid),
      .diagnostic_slot       (diagnostic_slot),
      .diagnostic_deviation  (diagnostic_deviation),
      .counter_event_valid   (counter_event_valid[1]),
      .counter_event_data    (counter_event_data[CEV_W+:CEV_W]),
      .error_event_valid     (control_eev_valid),
      .error_event_data      (control_eev_data),
      .state_pulse           (state_pulse)
  );

  // Relay losses wait here while the filter's own events take the stream
  localparam LOSS_DEPTH = 2;
  localparam LOSS_COUNT_W = 2;
  localparam LOSS_W = 1 + PORT_W + SYNC_SLOT_W;

  reg [LOSS_W-1:0] loss_queue[0:LOSS_DEPTH-1];
  reg [LOSS_COUNT_W-1:0] loss_count;
  // A relay is late when its release kills it, or when the queue reads its
  // row because less than the relay lead was left. The read is granted only
  // in a cycle without a release, so the two never come together, and both
  // take the port from the slot RAM's output.
  reg late_read_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_read_q <= 1'b0;
    end else begin
      late_read_q <= relay_read_grant && relay_read_late && unit_on;
    end
  end

  wire late_push = (release_valid && kill_live) || late_read_q;
  wire loss_pop = !event_valid && loss_count != {LOSS_COUNT_W{1'b0}};
  wire [LOSS_W-1:0] full_entry = {1'b0, event_port, event_slot};
  wire [LOSS_W-1:0] late_entry = {1'b1, release_port, late_read_q ? relay_row_slot : release_slot};
  wire [LOSS_COUNT_W-1:0] loss_base = loss_count - {{(LOSS_COUNT_W - 1) {1'b0}}, loss_pop};
  wire [LOSS_COUNT_W-1:0] loss_room = LOSS_DEPTH[LOSS_COUNT_W-1:0] - loss_base;
  wire take_full = event_relay_full && loss_room != {LOSS_COUNT_W{1'b0}};
  wire take_late = late_push && loss_room > {{(LOSS_COUNT_W - 1) {1'b0}}, take_full};
  wire [LOSS_COUNT_W-1:0] late_place = loss_base + {{(LOSS_COUNT_W - 1) {1'b0}}, take_full};
  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loss_count <= {LOSS_COUNT_W{1'b0}};
    end else if (!unit_on) begin
      loss_count <= {LOSS_COUNT_W{1'b0}};
    end else begin
      loss_count <= loss_base + {{(LOSS_COUNT_W - 1) {1'b0}}, take_full} +
          {{(LOSS_COUNT_W - 1) {1'b0}}, take_late};
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < LOSS_DEPTH; k = k + 1) begin
      if (take_full && loss_base == k[LOSS_COUNT_W-1:0]) begin
        loss_queue[k] <= full_entry;
      end else if (take_late && late_place == k[LOSS_COUNT_W-1:0]) begin
        loss_queue[k] <= late_entry;
      end else if (loss_pop && k < LOSS_DEPTH - 1) begin
        loss_queue[k] <= loss_queue[k+1];
      end
    end
  end

  // Frame side event: the filter's first, else the oldest relay loss
  wire [LOSS_W-1:0] loss_head = loss_queue[0];
  wire frame_reject = event_valid ? !event_accept : loss_pop;
  wire [SYNC_REASON_W-1:0] frame_reason = event_valid ? event_reason :
      (loss_head[LOSS_W-1] ? SYNC_REJ_RELAY_LATE : SYNC_REJ_RELAY_FULL);
  wire [SYNC_SLOT_W-1:0] frame_slot = event_valid ? event_slot : loss_head[SYNC_SLOT_W-1:0];
  wire [PORT_W-1:0] frame_port = event_valid ? event_port : loss_head[SYNC_SLOT_W+:PORT_W];

  // Losses that find the queue full are counted here and added to their
  // counters in a cycle with no other event, and so are PCFs that came back
  // from the control side to a slot taken meanwhile (DUPLICATE). Their log
  // entries are lost, and so is a third log entry in one cycle (see the log
  // merge below): those are counted as LOG_LOST. A count waits only while
  // filter events and queued losses come back to back, which the ports keep
  // far below its limit.
  localparam LOST_W = 5;
  localparam [LOST_W-1:0] LOST_MAX = {LOST_W{1'b1}};

  reg [LOST_W-1:0] lost_full;
  reg [LOST_W-1:0] lost_late;
  reg [LOST_W-1:0] lost_duplicate;
  reg [LOST_W-1:0] lost_log;
  wire drop_full = event_relay_full && !take_full;
  wire drop_late = late_push && !take_late;
  wire lost_slot_free = !event_valid && !loss_pop;
  wire lost_full_pop = lost_slot_free && lost_full != {LOST_W{1'b0}};
  wire lost_late_pop = lost_slot_free && !lost_full_pop && lost_late != {LOST_W{1'b0}};
  wire lost_duplicate_pop = lost_slot_free && !lost_full_pop && !lost_late_pop && lost_duplicate != {LOST_W{1'b0}};
  wire lost_log_pop = lost_slot_free && !lost_full_pop && !lost_late_pop && !lost_duplicate_pop &&
      lost_log != {LOST_W{1'b0}};
  wire [LOST_W-1:0] lost_full_base = lost_full_pop ? {LOST_W{1'b0}} : lost_full;
  wire [LOST_W-1:0] lost_late_base = lost_late_pop ? {LOST_W{1'b0}} : lost_late;
  wire [LOST_W-1:0] lost_duplicate_base = lost_duplicate_pop ? {LOST_W{1'b0}} : lost_duplicate;
  wire [LOST_W-1:0] lost_log_base = lost_log_pop ? {LOST_W{1'b0}} : lost_log;
  wire log_overrun;
  reg log_overrun_q;
  wire [2:0] log_lost_now = {2'd0, drop_full} + {2'd0, drop_late} + {2'd0, log_overrun_q} +
      {1'b0, return_lost};

  // Saturating add of a few losses
  function [LOST_W-1:0] lost_add;
    input [LOST_W-1:0] base;
    input [2:0] more;
    reg [LOST_W:0] sum;
    begin
      sum = {1'b0, base} + {{(LOST_W - 2) {1'b0}}, more};
      lost_add = sum[LOST_W] ? LOST_MAX : sum[LOST_W-1:0];
    end
  endfunction

  // A third log entry is counted a cycle later, because the control side's
  // entry comes late in its cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_overrun_q <= 1'b0;
    end else begin
      log_overrun_q <= log_overrun && unit_on;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_full <= {LOST_W{1'b0}};
      lost_late <= {LOST_W{1'b0}};
      lost_duplicate <= {LOST_W{1'b0}};
      lost_log <= {LOST_W{1'b0}};
    end else if (!unit_on) begin
      lost_full <= {LOST_W{1'b0}};
      lost_late <= {LOST_W{1'b0}};
      lost_duplicate <= {LOST_W{1'b0}};
      lost_log <= {LOST_W{1'b0}};
    end else begin
      lost_full <= lost_add(lost_full_base, {2'd0, drop_full});
      lost_late <= lost_add(lost_late_base, {2'd0, drop_late});
      lost_duplicate <= lost_add(lost_duplicate_base, {1'b0, return_lost});
      lost_log <= lost_add(lost_log_base, log_lost_now);
    end
  end

  // The events come from registers (the filter's second stage, the loss
  // queue and the lost counts), so the streams leave without a register of
  // their own
  wire lost_pop = lost_full_pop || lost_late_pop || lost_duplicate_pop || lost_log_pop;
  wire [SYNC_REASON_W-1:0] lost_reason = lost_full_pop ? SYNC_REJ_RELAY_FULL :
      lost_late_pop ? SYNC_REJ_RELAY_LATE : lost_duplicate_pop ? SYNC_REJ_DUPLICATE : SYNC_REJ_LOG_LOST;
  wire [LOST_W-1:0] lost_count = lost_full_pop ? lost_full : lost_late_pop ? lost_late :
      lost_duplicate_pop ? lost_duplicate : lost_log;

  assign counter_event_valid[0] = event_valid || loss_pop || lost_pop;
  assign counter_event_data[CEV_CODE_LSB+:CEV_CODE_W] = (frame_reject || lost_pop) ? CEV_SYNC_REJECT : CEV_SYNC_ACCEPT;
  assign counter_event_data[CEV_INDEX_LSB+:CEV_INDEX_W] = lost_pop ?
      {{(CEV_INDEX_W - SYNC_REASON_W) {1'b0}}, lost_reason} :
      frame_reject ? {{(CEV_INDEX_W - SYNC_REASON_W) {1'b0}}, frame_reason} :
      {{(CEV_INDEX_W - SYNC_SLOT_W) {1'b0}}, frame_slot};
  assign counter_event_data[CEV_VALUE_LSB+:CEV_VALUE_W] = lost_pop ?
      {{(CEV_VALUE_W - LOST_W) {1'b0}}, lost_count} : {{(CEV_VALUE_W - 1) {1'b0}}, 1'b1};

  // Log merge: a second entry of one cycle waits in the hold register
  wire frame_eev_valid = (event_valid && !event_accept) || loss_pop;
  wire [EEV_W-1:0] frame_eev_data;
  assign frame_eev_data[EEV_CODE_LSB+:EEV_CODE_W] = EEV_PCF_REJECT;
  assign frame_eev_data[EEV_PORT_LSB+:PORT_W] = frame_port;
  assign frame_eev_data[EEV_FLOW_LSB+:FLOW_W] = {
    {(FLOW_W - SYNC_SLOT_W - SYNC_REASON_W) {1'b0}}, frame_slot, frame_reason
  };

  reg hold_valid;
  reg [EEV_W-1:0] hold_data;
  assign log_overrun = hold_valid && frame_eev_valid && control_eev_valid;

  assign error_event_valid = hold_valid || frame_eev_valid || control_eev_valid;
  assign error_event_data = hold_valid ? hold_data : (frame_eev_valid ? frame_eev_data : control_eev_data);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
      hold_data  <= {EEV_W{1'b0}};
    end else begin
      hold_valid <= (hold_valid && (frame_eev_valid || control_eev_valid)) ||
          (frame_eev_valid && control_eev_valid);
      if (hold_valid && frame_eev_valid) begin
        hold_data <= frame_eev_data;
      end else if (control_eev_valid) begin
        hold_data <= control_eev_data;
      end
    end
  end

endmodule
