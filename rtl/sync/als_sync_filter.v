// PCF filter. A captured PCF is checked against the rules in the order of
// their reject reasons, and an accepted PCF goes to its slot and asks for
// its relay in the same cycle. Its permanence point P = R + D - TC is added
// over two stages: the second writes the slot's key (whole ns) and also
// holds the counter and log event.
module als_sync_filter (
    clk,
    rst_n,
    capture_valid,
    capture_data,
    cfg_en,
    cfg_cm,
    cfg_domain,
    cfg_priority,
    cfg_cm_id,
    cfg_ports,
    cfg_members,
    cfg_cm_ports,
    cfg_sender_ports,
    cfg_max_delay,
    state,
    tb_cycle_num,
    slot_held,
    relay_full,
    accept_valid,
    accept_slot,
    accept_row,
    key_valid,
    key_slot,
    key_value,
    relay_push,
    event_valid,
    event_accept,
    event_reason,
    event_slot,
    event_port,
    event_relay_full
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_sync.vh"

  input wire clk;
  input wire rst_n;
  input wire capture_valid;
  input wire [PCFC_W-1:0] capture_data;
  input wire cfg_en;
  input wire cfg_cm;
  input wire [7:0] cfg_domain;
  input wire [7:0] cfg_priority;
  input wire [7:0] cfg_cm_id;
  input wire [NET_PORTS-1:0] cfg_ports;
  input wire [SYNC_MASTERS-1:0] cfg_members;
  input wire [NET_PORTS-1:0] cfg_cm_ports;
  input wire [SYNC_MASTERS*NET_PORTS-1:0] cfg_sender_ports;
  input wire [SYNC_DELAY_W-1:0] cfg_max_delay;
  input wire [SYNC_STATE_W-1:0] state;
  input wire [ICYCLE_W-1:0] tb_cycle_num;
  input wire [SYNC_SLOTS-1:0] slot_held;
  input wire relay_full;
  output wire accept_valid;
  output wire [SYNC_SLOT_W-1:0] accept_slot;
  output wire [SYNC_ROW_W-1:0] accept_row;
  output wire key_valid;
  output wire [SYNC_SLOT_W-1:0] key_slot;
  output wire [SYNC_KEY_W-1:0] key_value;
  output wire relay_push;
  output wire event_valid;
  output wire event_accept;
  output wire [SYNC_REASON_W-1:0] event_reason;
  output wire [SYNC_SLOT_W-1:0] event_slot;
  output wire [PORT_W-1:0] event_port;
  output wire event_relay_full;

  localparam [SYNC_SLOT_W-1:0] NO_SLOT = {SYNC_SLOT_W{1'b1}};

  // Capture fields
  wire [PORT_W-1:0] capture_port = capture_data[PCFC_PORT_LSB+:PORT_W];
  wire [TIME_W-1:0] capture_ts = capture_data[PCFC_TS_LSB+:TIME_W];
  wire [PCF_TYPE_W-1:0] capture_type = capture_data[PCFC_TYPE_LSB+:PCF_TYPE_W];
  wire [PCF_SENDER_W-1:0] capture_sender = capture_data[PCFC_SENDER_LSB+:PCF_SENDER_W];
  wire [ICYCLE_W-1:0] capture_icycle = capture_data[PCFC_ICYCLE_LSB+:ICYCLE_W];
  wire [PCF_MEMBERSHIP_W-1:0] capture_membership = capture_data[PCFC_MEMBERSHIP_LSB+:PCF_MEMBERSHIP_W];
  wire [PCF_PRIORITY_W-1:0] capture_priority = capture_data[PCFC_PRIORITY_LSB+:PCF_PRIORITY_W];
  wire [PCF_DOMAIN_W-1:0] capture_domain = capture_data[PCFC_DOMAIN_LSB+:PCF_DOMAIN_W];
  wire [TIME_W-1:0] capture_tc = capture_data[PCFC_TC_LSB+:TIME_W];
  wire [LEN_W-1:0] capture_length = capture_data[PCFC_LEN_LSB+:LEN_W];
  wire capture_vlan = capture_data[PCFC_VLAN_BIT];

  // Sender slot: SYNC_ID.CM is the compression master on a switch that is
  // not one, whatever its number
  wire is_cm_id = capture_sender == cfg_cm_id;
  wire is_cm_sender = is_cm_id && !cfg_cm;
  wire is_master = capture_sender < SYNC_MASTERS && !is_cm_sender;
  wire [SYNC_SLOT_W-1:0] capture_slot = is_cm_sender ? SYNC_SLOT_CM :
      (is_master ? capture_sender[SYNC_SLOT_W-1:0] : NO_SLOT);
  wire [3:0] master = capture_sender[3:0];

  // Rules
  wire type_in = capture_type == PCF_TYPE_IN;
  wire bad_length = capture_length != PCF_LEN[LEN_W-1:0] || capture_vlan;
  wire bad_type = capture_type != PCF_TYPE_CS && capture_type != PCF_TYPE_CA && !type_in;
  wire bad_domain = capture_domain != cfg_domain;
  wire bad_priority = capture_priority != cfg_priority;
  wire bad_sender = is_cm_id ? cfg_cm : (!is_master || !cfg_members[master]);
  wire [NET_PORTS-1:0] port_set = is_master ? cfg_sender_ports[master*NET_PORTS+:NET_PORTS] :
      cfg_cm_ports;
  wire [(1<<PORT_W)-1:0] port_any = {{((1 << PORT_W) - NET_PORTS) {1'b0}}, port_set};
  wire bad_port = !port_any[capture_port];
  wire [PCF_MEMBERSHIP_W-1:0] own_bit = {{(PCF_MEMBERSHIP_W - 1) {1'b0}}, 1'b1} << master;
  wire bad_membership = is_master ? capture_membership != own_bit :
      (type_in && (capture_membership == {PCF_MEMBERSHIP_W{1'b0}} ||
       (capture_membership & ~{{(PCF_MEMBERSHIP_W - SYNC_MASTERS) {1'b0}}, cfg_members}) != 0));
  // AGE: the whole ns of TC against D in two halves, then the fraction
  localparam HALF_D = SYNC_DELAY_W / 2;
  wire [SYNC_DELAY_W-1:0] tc_ns = capture_tc[FRAC_W+:SYNC_DELAY_W];
  wire tc_high = capture_tc[TIME_W-1:FRAC_W+SYNC_DELAY_W] != {(NS_W - SYNC_DELAY_W) {1'b0}};
  wire tc_fraction = capture_tc[FRAC_W-1:0] != {FRAC_W{1'b0}};
  wire age_high_greater = tc_ns[SYNC_DELAY_W-1:HALF_D] > cfg_max_delay[SYNC_DELAY_W-1:HALF_D];
  wire age_high_equal = tc_ns[SYNC_DELAY_W-1:HALF_D] == cfg_max_delay[SYNC_DELAY_W-1:HALF_D];
  wire age_low_greater = tc_ns[HALF_D-1:0] > cfg_max_delay[HALF_D-1:0];
  wire age_low_equal = tc_ns[HALF_D-1:0] == cfg_max_delay[HALF_D-1:0];
  wire bad_age = tc_high || age_high_greater || (age_high_equal && (age_low_greater || (age_low_equal && tc_fraction)));

  // CYCLE: (n - c) mod 2^32 is 1 to 2^31 exactly when c - n has bit 31 set.
  // The subtract is split at bit 16 and the high half taken for either carry.
  wire [16:0] cycle_low = {1'b0, capture_icycle[15:0]} + {1'b0, ~tb_cycle_num[15:0]} + 17'd1;
  wire [15:0] cycle_high_plain = capture_icycle[31:16] + ~tb_cycle_num[31:16];
  wire [15:0] cycle_high_carried = capture_icycle[31:16] + ~tb_cycle_num[31:16] + 16'd1;
  wire [15:0] cycle_high = cycle_low[16] ? cycle_high_carried : cycle_high_plain;
  wire cycle_old = cycle_high[15];
  wire unused_cycle = &{1'b0, cycle_low[15:0], cycle_high[14:0]};
  wire synced = state == SYNC_TENTATIVE || state == SYNC_STABLE;
  wire bad_cycle = synced && type_in && cycle_old;

  // An accepted PCF holds its slot from the next cycle
  wire [(1<<SYNC_SLOT_W)-1:0] held_any = {{((1 << SYNC_SLOT_W) - SYNC_SLOTS) {1'b0}}, slot_held};
  wire held = held_any[capture_slot];
  reg [SYNC_REASON_W-1:0] reason;
  always @(*) begin
    if (bad_length) reason = SYNC_REJ_LENGTH;
    else if (bad_type) reason = SYNC_REJ_TYPE;
    else if (bad_domain) reason = SYNC_REJ_DOMAIN;
    else if (bad_priority) reason = SYNC_REJ_PRIORITY;
    else if (bad_sender) reason = SYNC_REJ_SENDER;
    else if (bad_port) reason = SYNC_REJ_PORT;
    else if (bad_membership) reason = SYNC_REJ_MEMBERSHIP;
    else if (bad_age) reason = SYNC_REJ_AGE;
    else if (bad_cycle) reason = SYNC_REJ_CYCLE;
    else if (held) reason = SYNC_REJ_DUPLICATE;
    else reason = SYNC_REASONS[SYNC_REASON_W-1:0];
  end
  wire accept = reason == SYNC_REASONS[SYNC_REASON_W-1:0];

  // Relay: coldstarts and acknowledges always, integration frames on a
  // switch that is not the compression master
  wire [NET_PORTS-1:0] relay_ports = cfg_ports & ~({{(NET_PORTS - 1) {1'b0}}, 1'b1} << capture_port);
  wire relay = (!type_in || !cfg_cm) && relay_ports != {NET_PORTS{1'b0}};

  // Permanence point. The unit keeps only bits 40:0 of the point, and the
  // transparent clock of an accepted PCF lies below 2^40. The fraction of
  // R - TC is taken here and its whole ns apart, and the next stage adds D,
  // which has no fraction, and the fraction's borrow to form the key.
  wire unused_ts = &{1'b0, capture_ts[TIME_W-1:SYNC_POINT_W], capture_tc[TIME_W-1:SYNC_POINT_W]};
  wire [FRAC_W:0] point_fraction = {1'b0, capture_ts[FRAC_W-1:0]} - {1'b0, capture_tc[FRAC_W-1:0]};
  wire [SYNC_KEY_W-1:0] residence_ns = capture_ts[FRAC_W+:SYNC_KEY_W] - capture_tc[FRAC_W+:SYNC_KEY_W];

  assign accept_valid = capture_valid && accept && cfg_en;
  assign accept_slot = capture_slot;
  assign accept_row[SYNC_ROW_FRAC_LSB+:FRAC_W] = point_fraction[FRAC_W-1:0];
  assign accept_row[SYNC_ROW_ICYCLE_LSB+:ICYCLE_W] = capture_icycle;
  assign accept_row[SYNC_ROW_MEMBERSHIP_LSB+:SYNC_MASTERS] = capture_membership[SYNC_MASTERS-1:0];
  assign accept_row[SYNC_ROW_TYPE_LSB+:SYNC_ROW_TYPE_W] = capture_type[SYNC_ROW_TYPE_W-1:0];
  assign accept_row[SYNC_ROW_PORT_LSB+:PORT_W] = capture_port;
  assign relay_push = accept_valid && relay && !relay_full;

  // Counter and log event, and the key of an accepted PCF, one cycle later
  reg valid_s1;
  reg accept_s1;
  reg relay_full_s1;
  reg [SYNC_REASON_W-1:0] reason_s1;
  reg [SYNC_SLOT_W-1:0] slot_s1;
  reg [PORT_W-1:0] port_s1;
  reg [SYNC_KEY_W-1:0] residence_s1;
  reg borrow_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1      <= 1'b0;
      accept_s1     <= 1'b0;
      relay_full_s1 <= 1'b0;
    end else begin
      valid_s1      <= capture_valid && cfg_en;
      accept_s1     <= accept;
      relay_full_s1 <= accept_valid && relay && relay_full;
    end
  end

  always @(posedge clk) begin
    if (capture_valid) begin
      slot_s1      <= capture_slot;
      reason_s1    <= reason;
      port_s1      <= capture_port;
      residence_s1 <= residence_ns;
      borrow_s1    <= point_fraction[FRAC_W];
    end
  end

  assign event_valid = valid_s1 && cfg_en;
  assign event_accept = accept_s1;
  assign event_reason = reason_s1;
  assign event_slot = slot_s1;
  assign event_port = port_s1;
  assign event_relay_full = relay_full_s1 && cfg_en;
  assign key_valid = valid_s1 && accept_s1 && cfg_en;
  assign key_slot = slot_s1;
  assign key_value = residence_s1 + {{(SYNC_KEY_W - SYNC_DELAY_W) {1'b0}}, cfg_max_delay} -
      {{(SYNC_KEY_W - 1) {1'b0}}, borrow_s1};
endmodule
