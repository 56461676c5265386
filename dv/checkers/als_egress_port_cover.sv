// Cover points of one egress port: a class held at the guard by another,
// a PCF that becomes ready while a long frame is on the wire, and a frame
// or launch request dropped for a port in transmit reset
`include "als_checker_arm.svh"

module als_egress_port_cover #(
    parameter PORT = 0
) (
    clk,
    rst_n,
    now,
    cfg_shuffle,
    queue_nonempty,
    guard_valid_s4,
    guard_pass_s4,
    guard_queue_type_s4,
    guard_protected_valid_s3,
    guard_protected_end_diff_s3,
    guard_window_ok_s3,
    picked,
    pick_length,
    projected_free,
    counter_event_valid,
    counter_event_data
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_events.vh"

  // 1,522 bytes on the wire, FCS included
  localparam [LEN_W-1:0] LONG_FRAME = 1518;

  input logic clk;
  input logic rst_n;
  input logic [LAUNCH_W-1:0] now;
  input logic cfg_shuffle;
  input logic [QTYPES-1:0] queue_nonempty;
  input logic guard_valid_s4;
  input logic guard_pass_s4;
  input logic [QTYPE_W-1:0] guard_queue_type_s4;
  input logic guard_protected_valid_s3;
  input logic [LAUNCH_W-1:0] guard_protected_end_diff_s3;
  input logic guard_window_ok_s3;
  input logic picked;
  input logic [LEN_W-1:0] pick_length;
  input logic [LAUNCH_W-1:0] projected_free;
  input logic counter_event_valid;
  input logic [CEV_W-1:0] counter_event_data;

  `ALS_ARM(clk, rst_n)

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !armed_rst_n);

  // What held the frame in the guard's last stage: a protected TT launch,
  // or the PCF dispatch window in timely-block mode
  logic launch_block_s4;
  logic window_block_s4;
  always @(posedge clk) begin
    launch_block_s4 <= guard_protected_valid_s3 && guard_protected_end_diff_s3[LAUNCH_W-1];
    window_block_s4 <= !guard_window_ok_s3;
  end
  wire held = guard_valid_s4 && !guard_pass_s4;

  cover_guard_pcf_meets_tt : cover property (held && launch_block_s4 && guard_queue_type_s4 == QTYPE_PCF);
  cover_guard_race_meets_tt : cover property (held && launch_block_s4 && guard_queue_type_s4 == QTYPE_RACE);
  cover_guard_rc_meets_tt : cover property (held && launch_block_s4 && guard_queue_type_s4 == QTYPE_RC);
  cover_guard_be_meets_tt : cover property (held && launch_block_s4 && guard_queue_type_s4 == QTYPE_BE);
  cover_guard_race_meets_pcf_window :
  cover property (held && window_block_s4 && guard_queue_type_s4 == QTYPE_RACE);
  cover_guard_rc_meets_pcf_window : cover property (held && window_block_s4 && guard_queue_type_s4 == QTYPE_RC);
  cover_guard_be_meets_pcf_window : cover property (held && window_block_s4 && guard_queue_type_s4 == QTYPE_BE);

  // Length of the frame last picked, and whether the wire is still busy
  // with it by the port's own projection
  logic [LEN_W-1:0] last_length;
  always @(posedge clk) if (picked) last_length <= pick_length;
  wire [LAUNCH_W-1:0] wire_left = projected_free - now;
  wire long_on_wire = !wire_left[LAUNCH_W-1] && wire_left != 0 && last_length >= LONG_FRAME;
  logic pcf_waiting_before;
  always @(posedge clk) pcf_waiting_before <= queue_nonempty[QTYPE_PCF];
  wire pcf_ready = queue_nonempty[QTYPE_PCF] && !pcf_waiting_before;

  cover_error_tx_abort_in_egress :
  cover property (counter_event_valid && counter_event_data[CEV_CODE_LSB+:CEV_CODE_W] == CEV_TX_ABORT);

  generate
    if (PORT < HOST_PORT) begin : g_network
      cover_corner_pcf_during_long_frame_timely_block :
      cover property (pcf_ready && long_on_wire && !cfg_shuffle);
      cover_corner_pcf_during_long_frame_shuffling :
      cover property (pcf_ready && long_on_wire && cfg_shuffle);
    end
  endgenerate

endmodule

bind als_egress_port als_egress_port_cover #(.PORT(PORT)) u_als_egress_port_cover (.*);
