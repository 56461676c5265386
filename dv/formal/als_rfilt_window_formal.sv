// Formal harness of the redundancy filter: the sequence window
module als_rfilt_window_formal #(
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

  // Operations as they start in stage 1, in the order they take effect
  wire op_valid = u_rfilt.valid_s1;
  wire [RF_OP_W-1:0] op_kind = u_rfilt.op_s1;
  wire [FLOW_W_P-1:0] op_flow = u_rfilt.flow_s1;
  wire op_accept = u_rfilt.commit_s1 & u_rfilt.u_judge.accept_s1;
  wire op_sweep = op_valid && op_kind == RF_OP_SWEEP;
  wire op_table_write = op_valid && op_kind == RF_OP_TABLE && u_rfilt.table_write_s1;
  wire [FS_SEQ_PART_W-1:0] op_table_data = u_rfilt.table_data_s1;

  wire accept_valid = op_accept & u_rfilt.u_judge.u_verdict.request_tag;
  wire accept_resync = !u_rfilt.u_judge.u_verdict.stored_sync;
  wire [SEQ_W-1:0] accept_seq = u_rfilt.u_judge.u_verdict.request_seq;

  // Reference of the window per flow, kept by the specification's rules:
  // moved by every accepted copy, counted idle by the sweep and
  // resynchronized after cfg_seq_resync idle visits or by a table write
  reg [TRACKED_FLOWS-1:0] ghost_sync;
  reg [SEQ_W-1:0] ghost_seq[0:TRACKED_FLOWS-1];
  reg [FS_IDLE_W-1:0] ghost_idle[0:TRACKED_FLOWS-1];
  wire [FS_IDLE_W-1:0] idle_next = (ghost_idle[op_flow] == {FS_IDLE_W{1'b1}}) ?
      ghost_idle[op_flow] : ghost_idle[op_flow] + 1'b1;
  wire [SEQ_W-1:0] distance = accept_seq - ghost_seq[op_flow];
  integer g;

  always @(posedge clk) begin
    if (!rst_n) begin
      ghost_sync <= {TRACKED_FLOWS{1'b0}};
      for (g = 0; g < TRACKED_FLOWS; g = g + 1) begin
        ghost_seq[g]  <= {SEQ_W{1'b0}};
        ghost_idle[g] <= {FS_IDLE_W{1'b0}};
      end
    end else if (op_accept) begin
      ghost_idle[op_flow] <= {FS_IDLE_W{1'b0}};
      if (accept_valid) begin
        ghost_sync[op_flow] <= 1'b1;
        ghost_seq[op_flow]  <= accept_seq;
      end
    end else if (op_sweep) begin
      ghost_idle[op_flow] <= idle_next;
      if (cfg_seq_resync != 8'd0 && idle_next >= cfg_seq_resync) begin
        ghost_sync[op_flow] <= 1'b0;
      end
    end else if (op_table_write) begin
      ghost_seq[op_flow]  <= op_table_data[FS_SEQ_LSB+:SEQ_W];
      ghost_sync[op_flow] <= op_table_data[FS_SYNC_BIT];
      ghost_idle[op_flow] <= op_table_data[FS_IDLE_LSB+:FS_IDLE_W];
    end
  end

  // An accepted copy resynchronizes exactly when the reference says so, and
  // otherwise lies 1 to W ahead of the last accepted one, across the wrap
  always @(posedge clk) begin
    if (rst_n && accept_valid) begin
      assert (accept_resync == !ghost_sync[op_flow]);
      if (ghost_sync[op_flow]) begin
        assert (distance != {SEQ_W{1'b0}} && distance <= cfg_seq_window);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover (accept_valid && ghost_sync[op_flow] && accept_seq < ghost_seq[op_flow]);
      cover (accept_valid && ghost_sync[op_flow] && distance == cfg_seq_window &&
             cfg_seq_window > 16'd1);
      cover (accept_valid && accept_resync && cfg_seq_resync != 8'd0 &&
             ghost_idle[op_flow] >= cfg_seq_resync);
      cover (u_rfilt.commit_s1 && u_rfilt.u_judge.u_verdict.request_tag && ghost_sync[op_flow] &&
             ghost_seq[op_flow] - accept_seq == 16'd1 && !op_accept);
    end
  end

endmodule
