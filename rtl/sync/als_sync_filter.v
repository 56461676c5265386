// PCF filter. A captured PCF is checked against the rules in the order of
// their reject reasons, and an accepted PCF goes to its slot and asks for
// its relay in the same cycle. Its permanence point P = R + D - TC is added
// over two stages: the second writes the slot's key (whole ns) and also
// holds the counter and log event.
module als_sync_filter (
    clk,
    rst_n,
    cap_valid,
    cap_data,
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
    acc_valid,
    acc_slot,
    acc_row,
    key_valid,
    key_slot,
    key_value,
    relay_push,
    ev_valid,
    ev_accept,
    ev_reason,
    ev_slot,
    ev_port,
    ev_relay_full
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_sync.vh"

  input wire clk;
  input wire rst_n;
  input wire cap_valid;
  input wire [PCFC_W-1:0] cap_data;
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
  output wire acc_valid;
  output wire [SYNC_SLOT_W-1:0] acc_slot;
  output wire [SYNC_ROW_W-1:0] acc_row;
  output wire key_valid;
  output wire [SYNC_SLOT_W-1:0] key_slot;
  output wire [SYNC_KEY_W-1:0] key_value;
  output wire relay_push;
  output wire ev_valid;
  output wire ev_accept;
  output wire [SYNC_REASON_W-1:0] ev_reason;
  output wire [SYNC_SLOT_W-1:0] ev_slot;
  output wire [PORT_W-1:0] ev_port;
  output wire ev_relay_full;

  localparam [SYNC_SLOT_W-1:0] NO_SLOT = {SYNC_SLOT_W{1'b1}};

  // Capture fields
  wire [PORT_W-1:0] cap_port = cap_data[PCFC_PORT_LSB+:PORT_W];
  wire [TIME_W-1:0] cap_ts = cap_data[PCFC_TS_LSB+:TIME_W];
  wire [PCF_TYPE_W-1:0] cap_type = cap_data[PCFC_TYPE_LSB+:PCF_TYPE_W];
  wire [PCF_SENDER_W-1:0] cap_sender = cap_data[PCFC_SENDER_LSB+:PCF_SENDER_W];
  wire [ICYCLE_W-1:0] cap_icycle = cap_data[PCFC_ICYCLE_LSB+:ICYCLE_W];
  wire [PCF_MEMBERSHIP_W-1:0] cap_membership = cap_data[PCFC_MEMBERSHIP_LSB+:PCF_MEMBERSHIP_W];
  wire [PCF_PRIORITY_W-1:0] cap_priority = cap_data[PCFC_PRIORITY_LSB+:PCF_PRIORITY_W];
  wire [PCF_DOMAIN_W-1:0] cap_domain = cap_data[PCFC_DOMAIN_LSB+:PCF_DOMAIN_W];
  wire [TIME_W-1:0] cap_tc = cap_data[PCFC_TC_LSB+:TIME_W];
  wire [LEN_W-1:0] cap_len = cap_data[PCFC_LEN_LSB+:LEN_W];
  wire cap_vlan = cap_data[PCFC_VLAN_BIT];

  // Sender slot: SYNC_ID.CM is the compression master on a switch that is
  // not one, whatever its number
  wire is_cm_id = cap_sender == cfg_cm_id;
  wire is_cm_sender = is_cm_id && !cfg_cm;
  wire is_master = cap_sender < SYNC_MASTERS && !is_cm_sender;
  wire [SYNC_SLOT_W-1:0] cap_slot = is_cm_sender ? SYNC_SLOT_CM :
      (is_master ? cap_sender[SYNC_SLOT_W-1:0] : NO_SLOT);
  wire [3:0] master = cap_sender[3:0];

  // Rules
  wire type_in = cap_type == PCF_TYPE_IN;
  wire bad_length = cap_len != PCF_LEN[LEN_W-1:0] || cap_vlan;
  wire bad_type = cap_type != PCF_TYPE_CS && cap_type != PCF_TYPE_CA && !type_in;
  wire bad_domain = cap_domain != cfg_domain;
  wire bad_priority = cap_priority != cfg_priority;
  wire bad_sender = is_cm_id ? cfg_cm : (!is_master || !cfg_members[master]);
  wire [NET_PORTS-1:0] port_set = is_master ? cfg_sender_ports[master*NET_PORTS+:NET_PORTS] :
      cfg_cm_ports;
  wire [(1<<PORT_W)-1:0] port_any = {{((1 << PORT_W) - NET_PORTS) {1'b0}}, port_set};
  wire bad_port = !port_any[cap_port];
  wire [PCF_MEMBERSHIP_W-1:0] own_bit = {{(PCF_MEMBERSHIP_W - 1) {1'b0}}, 1'b1} << master;
  wire bad_membership = is_master ? cap_membership != own_bit :
      (type_in && (cap_membership == {PCF_MEMBERSHIP_W{1'b0}} ||
       (cap_membership & ~{{(PCF_MEMBERSHIP_W - SYNC_MASTERS) {1'b0}}, cfg_members}) != 0));
  // AGE: the whole ns of TC against D in two halves, then the fraction
  localparam HALF_D = SYNC_DELAY_W / 2;
  wire [SYNC_DELAY_W-1:0] tc_ns = cap_tc[FRAC_W+:SYNC_DELAY_W];
  wire tc_high = cap_tc[TIME_W-1:FRAC_W+SYNC_DELAY_W] != {(NS_W - SYNC_DELAY_W) {1'b0}};
  wire tc_frac = cap_tc[FRAC_W-1:0] != {FRAC_W{1'b0}};
  wire age_hi_gt = tc_ns[SYNC_DELAY_W-1:HALF_D] > cfg_max_delay[SYNC_DELAY_W-1:HALF_D];
  wire age_hi_eq = tc_ns[SYNC_DELAY_W-1:HALF_D] == cfg_max_delay[SYNC_DELAY_W-1:HALF_D];
  wire age_lo_gt = tc_ns[HALF_D-1:0] > cfg_max_delay[HALF_D-1:0];
  wire age_lo_eq = tc_ns[HALF_D-1:0] == cfg_max_delay[HALF_D-1:0];
  wire bad_age = tc_high || age_hi_gt || (age_hi_eq && (age_lo_gt || (age_lo_eq && tc_frac)));

  // CYCLE: (n - c) mod 2^32 is 1 to 2^31 exactly when c - n has bit 31 set.
  // The subtract is split at bit 16 and the high half taken for either carry.
  wire [16:0] cycle_lo = {1'b0, cap_icycle[15:0]} + {1'b0, ~tb_cycle_num[15:0]} + 17'd1;
  wire [15:0] cycle_hi0 = cap_icycle[31:16] + ~tb_cycle_num[31:16];
  wire [15:0] cycle_hi1 = cap_icycle[31:16] + ~tb_cycle_num[31:16] + 16'd1;
  wire [15:0] cycle_hi = cycle_lo[16] ? cycle_hi1 : cycle_hi0;
  wire cycle_old = cycle_hi[15];
  wire unused_cycle = &{1'b0, cycle_lo[15:0], cycle_hi[14:0]};
  wire synced = state == SYNC_TENTATIVE || state == SYNC_STABLE;
  wire bad_cycle = synced && type_in && cycle_old;

  // An accepted PCF holds its slot from the next cycle
  wire [(1<<SYNC_SLOT_W)-1:0] held_any = {{((1 << SYNC_SLOT_W) - SYNC_SLOTS) {1'b0}}, slot_held};
  wire held = held_any[cap_slot];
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
  wire [NET_PORTS-1:0] relay_ports = cfg_ports & ~({{(NET_PORTS - 1) {1'b0}}, 1'b1} << cap_port);
  wire relay = (!type_in || !cfg_cm) && relay_ports != {NET_PORTS{1'b0}};

  // Permanence point. The unit keeps only bits 40:0 of the point, and the
  // transparent clock of an accepted PCF lies below 2^40. The fraction of
  // R - TC is taken here and its whole ns apart, and the next stage adds D,
  // which has no fraction, and the fraction's borrow to form the key.
  wire unused_ts = &{1'b0, cap_ts[TIME_W-1:SYNC_POINT_W], cap_tc[TIME_W-1:SYNC_POINT_W]};
  wire [FRAC_W:0] point_frac = {1'b0, cap_ts[FRAC_W-1:0]} - {1'b0, cap_tc[FRAC_W-1:0]};
  wire [SYNC_KEY_W-1:0] residence_ns = cap_ts[FRAC_W+:SYNC_KEY_W] - cap_tc[FRAC_W+:SYNC_KEY_W];

  assign acc_valid = cap_valid && accept && cfg_en;
  assign acc_slot = cap_slot;
  assign acc_row[SYNC_ROW_FRAC_LSB+:FRAC_W] = point_frac[FRAC_W-1:0];
  assign acc_row[SYNC_ROW_ICYCLE_LSB+:ICYCLE_W] = cap_icycle;
  assign acc_row[SYNC_ROW_MEMBERSHIP_LSB+:SYNC_MASTERS] = cap_membership[SYNC_MASTERS-1:0];
  assign acc_row[SYNC_ROW_TYPE_LSB+:SYNC_ROW_TYPE_W] = cap_type[SYNC_ROW_TYPE_W-1:0];
  assign acc_row[SYNC_ROW_PORT_LSB+:PORT_W] = cap_port;
  assign relay_push = acc_valid && relay && !relay_full;

  // Counter and log event, and the key of an accepted PCF, one cycle later
  reg s1_valid;
  reg s1_accept;
  reg s1_relay_full;
  reg [SYNC_REASON_W-1:0] s1_reason;
  reg [SYNC_SLOT_W-1:0] s1_slot;
  reg [PORT_W-1:0] s1_port;
  reg [SYNC_KEY_W-1:0] s1_residence;
  reg s1_borrow;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid      <= 1'b0;
      s1_accept     <= 1'b0;
      s1_relay_full <= 1'b0;
    end else begin
      s1_valid      <= cap_valid && cfg_en;
      s1_accept     <= accept;
      s1_relay_full <= acc_valid && relay && relay_full;
    end
  end

  always @(posedge clk) begin
    if (cap_valid) begin
      s1_slot      <= cap_slot;
      s1_reason    <= reason;
      s1_port      <= cap_port;
      s1_residence <= residence_ns;
      s1_borrow    <= point_frac[FRAC_W];
    end
  end

  assign ev_valid = s1_valid && cfg_en;
  assign ev_accept = s1_accept;
  assign ev_reason = s1_reason;
  assign ev_slot = s1_slot;
  assign ev_port = s1_port;
  assign ev_relay_full = s1_relay_full && cfg_en;
  assign key_valid = s1_valid && s1_accept && cfg_en;
  assign key_slot = s1_slot;
  assign key_value = s1_residence + {{(SYNC_KEY_W - SYNC_DELAY_W) {1'b0}}, cfg_max_delay} -
      {{(SYNC_KEY_W - 1) {1'b0}}, s1_borrow};
endmodule
