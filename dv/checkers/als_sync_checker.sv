// Assertions of the synchronization unit's frame side: the builder and own
// frame handshakes, the shape of the frames it sends, the permanence
// release and the relay queue.
module als_sync_checker (
    clk,
    rst_n,
    unit_on,
    cfg_restart_pulse,
    pcf_frame_valid,
    pcf_frame_ready,
    pcf_frame_data,
    own_valid,
    own_ready,
    own_type,
    own_icycle,
    own_membership,
    own_reference_local,
    tb_local,
    slot_held,
    accept_valid,
    accept_slot,
    permanent_valid,
    permanent_slot,
    permanent_point,
    relay_read_grant,
    relay_read_late,
    relay_point
);

  // Properties hold once a reset has been seen, because some simulators
  // start registers at random values before the first reset
  logic armed_rst_n = 1'b0;
  always @(posedge clk) if (!rst_n) armed_rst_n <= 1'b1;

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_sync.vh"

  input logic clk;
  input logic rst_n;
  input logic unit_on;
  input logic cfg_restart_pulse;
  input logic pcf_frame_valid;
  input logic pcf_frame_ready;
  input logic [RXB_W-1:0] pcf_frame_data;
  input logic own_valid;
  input logic own_ready;
  input logic [PCF_TYPE_W-1:0] own_type;
  input logic [ICYCLE_W-1:0] own_icycle;
  input logic [SYNC_MASTERS-1:0] own_membership;
  input logic [TIME_W-1:0] own_reference_local;
  input logic [TIME_W-1:0] tb_local;
  input logic [SYNC_SLOTS-1:0] slot_held;
  input logic accept_valid;
  input logic [SYNC_SLOT_W-1:0] accept_slot;
  input logic permanent_valid;
  input logic [SYNC_SLOT_W-1:0] permanent_slot;
  input logic [TIME_W-1:0] permanent_point;
  input logic relay_read_grant;
  input logic relay_read_late;
  input logic [TIME_W-1:0] relay_point;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !armed_rst_n);

  // Handshakes: valid stays up with stable data until taken. The control
  // side withdraws an own frame that has not started when the unit is
  // disabled or restarted.
  a_pcfb_held :
  assert property (pcf_frame_valid && !pcf_frame_ready |=> pcf_frame_valid && $stable(pcf_frame_data));
  a_own_held :
  assert property (own_valid && !own_ready && unit_on && !cfg_restart_pulse && !$past(
      cfg_restart_pulse
  ) |=> own_valid && $stable(
      {own_type, own_icycle, own_membership, own_reference_local}
  ));
  a_own_ready_with_valid :
  assert property (own_ready |-> own_valid);

  // Frames: a header beat, eight data beats, the end on the last
  logic [3:0] beat_count;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count <= 4'd0;
    end else if (pcf_frame_valid && pcf_frame_ready) begin
      beat_count <= pcf_frame_data[RXB_EOF_BIT] ? 4'd0 : beat_count + 4'd1;
    end
  end
  a_header_first :
  assert property (pcf_frame_valid |-> pcf_frame_data[RXB_HDR_BIT] == (beat_count == 4'd0));
  a_end_last :
  assert property (pcf_frame_valid |-> pcf_frame_data[RXB_EOF_BIT] == (beat_count == SYNC_FRAME_BEATS - 1));
  a_header_directed :
  assert property (pcf_frame_valid && pcf_frame_data[RXB_HDR_BIT] |->
      pcf_frame_data[HRX_DIRECTED_BIT] && pcf_frame_data[HRX_TC_READY_BIT]);

  // Permanence: a slot is taken only when free and released only when held,
  // at most one per cycle, and never before its point
  a_accept_free :
  assert property (accept_valid |-> !slot_held[accept_slot]);
  a_release_held :
  assert property (permanent_valid |-> (($past(
      slot_held
  ) >> permanent_slot) & 1'b1) && !slot_held[permanent_slot]);
  a_one_release :
  assert property (unit_on && $past(unit_on) |-> $onehot0($past(slot_held) & ~slot_held));
  a_release_after_point :
  assert property (permanent_valid |-> tb_local >= permanent_point);

  // Relay lead: the builder starts a relay only while at least the lead is
  // left before its point. The near flags are a cycle old and whole ns, so
  // 4 ns of the lead are allowed for.
  localparam logic [TIME_W-1:0] LEAD_CHECKED = (SYNC_RELAY_LEAD_NS - 4) << FRAC_W;
  a_relay_lead :
  assert property (relay_read_grant && !relay_read_late |=>
      relay_point >= $past(tb_local) + LEAD_CHECKED);

endmodule

// Relay queue: never over its depth, no push when full, and a slot gets a
// new relay only when its last one has gone
module als_sync_relay_checker (
    clk,
    rst_n,
    push,
    push_slot,
    full,
    count,
    relay_live
);

  logic armed_rst_n = 1'b0;
  always @(posedge clk) if (!rst_n) armed_rst_n <= 1'b1;

  `include "als_params.vh"
  `include "als_sync.vh"

  input logic clk;
  input logic rst_n;
  input logic push;
  input logic [SYNC_SLOT_W-1:0] push_slot;
  input logic full;
  input logic [SYNC_RELAY_POINTER_W:0] count;
  input logic [SYNC_SLOTS-1:0] relay_live;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !armed_rst_n); a_depth :
  assert property (count <= SYNC_RELAY_DEPTH);
  a_no_push_full :
  assert property (push |-> !full);
  a_one_live_relay :
  assert property (push |-> !relay_live[push_slot]);
  a_live_counted :
  assert property ($countones(relay_live) <= count);

endmodule

bind als_sync als_sync_checker u_sync_checker (.*);
bind als_sync_relay als_sync_relay_checker u_relay_checker (.*);
