// Formal harness of the commit stage: commit latency under load
module als_rfilt_formal #(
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

  // Cycles from a commit request taken to reference_valid, from the latency table
  localparam COMMIT_LATENCY = 5;

  // Every port may ask in any cycle, next to events, table accesses and
  // sweep steps
  wire [ALL_PORTS-1:0] commit_request_valid = commit_want[ALL_PORTS-1:0];
  wire schedule_event_valid = event_want;

  `include "als_rfilt_formal_unit.svh"

  // Commits taken in the last cycles with their head cells, newest first
  reg [COMMIT_LATENCY:1] taken;
  reg [CELL_W-1:0] taken_head[1:COMMIT_LATENCY];
  wire taken_now = (commit_request_valid & commit_request_ready) != {ALL_PORTS{1'b0}};
  integer s;

  always @(posedge clk) begin
    if (!rst_n) begin
      taken <= {COMMIT_LATENCY{1'b0}};
    end else begin
      taken <= {taken[COMMIT_LATENCY-1:1], taken_now};
    end
    taken_head[1] <= commit_data[CMQ_HEAD_LSB+:CELL_W];
    for (s = 2; s <= COMMIT_LATENCY; s = s + 1) begin
      taken_head[s] <= taken_head[s-1];
    end
  end

  // Every taken commit writes its own reference count exactly
  // COMMIT_LATENCY cycles later, whatever else the stage does
  always @(posedge clk) begin
    if (rst_n) begin
      assert (reference_valid == taken[COMMIT_LATENCY]);
      if (reference_valid) begin
        assert (reference_data[REF_HEAD_LSB+:CELL_W] == taken_head[COMMIT_LATENCY]);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover (reference_valid && taken[COMMIT_LATENCY-1] && taken[COMMIT_LATENCY-2]);
      cover (reference_valid && launch_request_valid && rel_valid);
      cover (reference_valid && table_done && schedule_event_ready);
    end
  end

endmodule
