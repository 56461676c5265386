// Formal harness of the redundancy filter: hold and release
module als_rfilt_release_formal #(
    parameter FLOW_W_P = 1
) (
    input wire clk,
    input wire [10:0] commit_want,
    input wire [767:0] commit_fields,
    input wire event_want,
    input wire [127:0] event_fields,
    input wire launch_request_ready,
    input wire table_req_valid,
    input wire [2:0] table_req_target,
    input wire [2:0] table_req_op,
    input wire [15:0] table_req_addr,
    input wire [127:0] table_req_wdata,
    input wire [10:0] admission_grant_free,
    input wire [3:0] admission_room,
    input wire [10:0] race_empty,
    input wire [10:0] cfg_port_es,
    input wire [10:0] cfg_port_hold,
    input wire [15:0] cfg_seq_window,
    input wire [7:0] cfg_seq_resync,
    input wire [31:0] tb_cycle_num,
    input wire tb_cycle_pulse,
    input wire cfg_sync_en,
    input wire host_pcf_room
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_events.vh"
  `include "als_regmap.vh"
  `include "als_fwd_tables.vh"

  localparam TRACKED_FLOWS = 1 << FLOW_W_P;

  // Any ports commit any fields next to events, table accesses and sweeps.
  // Copies that ask in one cycle carry one frame, an original and its
  // clones.
  wire [ALL_PORTS-1:0] commit_request_valid = commit_want[ALL_PORTS-1:0];
  wire schedule_event_valid = event_want;

  `include "als_rfilt_formal_unit.svh"

  // Events as they leave stage 2, with the period they named
  reg [TAG_PERIOD_W-1:0] event_period_s2;
  always @(posedge clk) begin
    event_period_s2 <= u_rfilt.event_word_s1[SEV_CYCLE_LSB+:TAG_PERIOD_W];
  end

  wire event_s2 = u_rfilt.valid_s2 && u_rfilt.op_s2 == RF_OP_EVENT;
  wire launch_s2 = u_rfilt.u_admit.launch_s2;
  wire release_s2 = u_rfilt.release_s2;
  wire [FLOW_W_P-1:0] flow_s2 = u_rfilt.flow_s2;
  wire [PORT_W-1:0] port_s2 = u_rfilt.event_port_s2;
  wire match_s2 = u_rfilt.match_enable_s2;
  wire match_slot_s2 = u_rfilt.match_slot_s2;
  wire alloc_s2 = u_rfilt.commit_s2 && u_rfilt.alloc_enable_s2;
  wire alloc_slot_s2 = u_rfilt.alloc_slot_s2;
  wire evict_s2 = u_rfilt.valid_s2 && u_rfilt.evict_enable_s2;
  wire evict_slot_s2 = u_rfilt.evict_slot_s2;

  // Slot, port and period of the last release launched per flow. The slot
  // holds the same frame until it is given up or taken by a new frame.
  reg [TRACKED_FLOWS-1:0] served_valid;
  reg [TRACKED_FLOWS-1:0] served_slot;
  reg [PORT_W-1:0] served_port[0:TRACKED_FLOWS-1];
  reg [TAG_PERIOD_W-1:0] served_period[0:TRACKED_FLOWS-1];
  wire served_match = served_valid[flow_s2] && served_port[flow_s2] == port_s2 &&
      served_period[flow_s2] == event_period_s2 && match_s2 &&
      served_slot[flow_s2] == match_slot_s2;
  wire served_gone = (alloc_s2 && alloc_slot_s2 == served_slot[flow_s2]) ||
      (evict_s2 && evict_slot_s2 == served_slot[flow_s2]);

  always @(posedge clk) begin
    if (!rst_n) begin
      served_valid <= {TRACKED_FLOWS{1'b0}};
    end else if (event_s2 && release_s2 && launch_s2) begin
      served_valid[flow_s2]  <= 1'b1;
      served_slot[flow_s2]   <= match_slot_s2;
      served_port[flow_s2]   <= port_s2;
      served_period[flow_s2] <= event_period_s2;
    end else if (served_gone) begin
      served_valid[flow_s2] <= 1'b0;
    end
  end

  // The dispatch of the released frame and port sends nothing
  always @(posedge clk) begin
    if (rst_n && event_s2 && !release_s2 && served_match) begin
      assert (!launch_s2);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover (event_s2 && !release_s2 && served_match);
    end
  end

endmodule
