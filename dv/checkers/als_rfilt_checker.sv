// Assertions on the commit stage: handshakes, room for every taken commit,
// the launch bound behind the end-system race hold, every refused copy
// counted in its own queue or reported lost, and every sequence number at
// most once and in order on each port and copy kind
`include "als_checker_arm.svh"

module als_rfilt_checker (
    input logic clk,
    input logic rst_n,
    input logic [10:0] commit_request_valid,
    input logic [10:0] commit_request_ready,
    input logic reference_valid,
    input logic reference_ready,
    input logic [32:0] reference_data,
    input logic rel_valid,
    input logic rel_ready,
    input logic [14:0] rel_data,
    input logic launch_request_valid,
    input logic launch_request_ready,
    input logic [76:0] launch_request_data,
    input logic schedule_event_valid,
    input logic schedule_event_ready,
    input logic [70:0] schedule_event_data,
    // flow state read
    input logic read_enable,
    input logic [9:0] read_flow,
    input logic [9:0] read_flow_expected,
    input logic [10:0] cfg_port_es,
    input logic [10:0] cfg_port_hold,
    // room of the output queues
    input logic commit_taken,
    input logic pick_valid,
    input logic start_commit,
    input logic ref_push,
    input logic [3:0] ref_count,
    input logic rel_push,
    input logic [3:0] rel_count,
    input logic evq_push,
    input logic [3:0] event_queue_count,
    // launch requests decided, stage 2
    input logic launch_valid,
    input logic [3:0] launch_port,
    // accepted copies, stage 1
    input logic accept_valid,
    input logic accept_resync,
    input logic [9:0] accept_flow,
    input logic [15:0] accept_seq,
    input logic [10:0] accept_head,
    // race copies granted, stage 2
    input logic [10:0] race_grant,
    input logic race_tt,
    input logic [10:0] race_head,
    // refused copies and their counter events
    input logic [10:0] queue_refused,
    input logic [1:0] queue_refused_type,
    input logic queue_full_stream,
    input logic queue_full_event,
    input logic [5:0] queue_full_index,
    input logic [15:0] queue_full_value,
    input logic [3:0] queue_full_lost,
    // commit head in stage 0, operations in stage 1 and events in stage 2
    input logic [10:0] pick_head,
    input logic [15:0] cfg_seq_window,
    input logic [7:0] cfg_seq_resync,
    input logic op_valid,
    input logic [1:0] op_kind,
    input logic op_accept,
    input logic table_write,
    input logic [37:0] table_data,
    input logic [7:0] event_period,
    input logic event_valid,
    input logic event_release,
    input logic [9:0] flow_stage2,
    input logic event_match,
    input logic event_match_slot,
    input logic slot_alloc,
    input logic slot_alloc_index,
    input logic slot_evict,
    input logic slot_evict_index
);

  `ALS_ARM(clk, rst_n)

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !armed_rst_n);

  // handshakes
  a_ref_stable :
  assert property (reference_valid && !reference_ready |=> reference_valid && $stable(reference_data));
  a_rel_stable :
  assert property (rel_valid && !rel_ready |=> rel_valid && $stable(rel_data));
  a_ttq_stable :
  assert property (launch_request_valid && !launch_request_ready |=> launch_request_valid && $stable(launch_request_data));
  a_cmq_ready_valid :
  assert property ((commit_request_ready & ~commit_request_valid) == 11'd0);
  a_cmq_one :
  assert property ($onehot0(commit_request_ready));
  a_sev_ready_valid :
  assert property (schedule_event_ready |-> schedule_event_valid);
  // The flow state read of an event uses the flow of the cycle before
  a_sev_stable :
  assert property (schedule_event_valid && !schedule_event_ready |=> schedule_event_valid && $stable(schedule_event_data));

  // The registered RAM address names the flow of the operation that starts
  a_read_flow :
  assert property (read_enable |-> read_flow == read_flow_expected);

  // A taken commit starts in the next cycle and finds room in every queue
  // it writes, so nothing is dropped or overwritten behind the handshake
  a_commit_starts :
  assert property (commit_taken |=> pick_valid ##1 start_commit);
  a_ref_room :
  assert property (ref_push |-> ref_count < 4'd8);
  a_rel_room :
  assert property (rel_push |-> rel_count < 4'd8);
  a_evq_room :
  assert property (evq_push |-> event_queue_count < 4'd8);

  // Races to an end-system port without hold are held back for 255 cycles
  // after a launch request to it is decided, which assumes that the request
  // is taken by egress within that time. Launch requests leave in the order
  // they were decided.
  localparam int LAUNCH_GUARD = 255;
  longint unsigned cycle_count;
  longint unsigned launch_decided[$];
  bit launch_guarded[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_count = 0;
      launch_decided.delete();
      launch_guarded.delete();
    end else begin
      cycle_count++;
      if (launch_request_valid && launch_request_ready && launch_decided.size() != 0) begin
        if (launch_guarded[0]) begin
          a_launch_within_guard :
          assert (cycle_count - launch_decided[0] <= LAUNCH_GUARD)
          else
            $error(
                "launch request to end-system port %0d taken %0d cycles after its decision",
                launch_request_data[3:0],
                cycle_count - launch_decided[0]
            );
        end
        void'(launch_decided.pop_front());
        void'(launch_guarded.pop_front());
      end
      if (launch_valid) begin
        launch_decided.push_back(cycle_count);
        launch_guarded.push_back(cfg_port_es[launch_port] && !cfg_port_hold[launch_port]);
      end
    end
  end

  // Refusals by queue
  // Each queue's refusals, less the values of the QUEUE_FULL events that
  // named it, are what its count holds, and an event can never take more
  // than that. Losses on counter_event_lost come two cycles after their refusal and
  // name no queue. In a cycle in which the stream is quiet every count is
  // empty, so the refusals owed then must all have been reported lost, and
  // each queue's own total must be zero while nothing has been lost.
  localparam int QUEUES = 44;
  longint queue_owed[QUEUES];
  longint queue_owed_last[QUEUES];
  longint queue_owed_total;
  longint queue_lost;
  bit queue_quiet_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int q = 0; q < QUEUES; q++) begin
        queue_owed[q] = 0;
        queue_owed_last[q] = 0;
      end
      queue_lost = 0;
      queue_quiet_last = 1'b0;
    end else if (armed_rst_n) begin
      queue_lost += queue_full_lost;
      if (queue_quiet_last) begin
        queue_owed_total = 0;
        for (int q = 0; q < QUEUES; q++) queue_owed_total += queue_owed_last[q];
        a_queue_full_accounted :
        assert (queue_owed_total == queue_lost)
        else
          $error(
              "%0d refused copies neither counted QUEUE_FULL nor reported lost",
              queue_owed_total - queue_lost
          );
        if (queue_lost == 0) begin
          for (int q = 0; q < QUEUES; q++) begin
            a_queue_full_own_queue :
            assert (queue_owed_last[q] == 0)
            else $error("queue %0d: %0d refused copies counted in another queue", q, queue_owed_last[q]);
          end
        end
      end
      queue_quiet_last = !queue_full_stream;
      queue_owed_last  = queue_owed;
      if (queue_full_event) begin
        a_queue_full_value :
        assert (queue_full_index < QUEUES && queue_full_value != 0 &&
                queue_full_value <= queue_owed[queue_full_index])
        else
          $error(
              "QUEUE_FULL of queue %0d with value %0d, %0d refusals of it waiting",
              queue_full_index,
              queue_full_value,
              queue_full_index < QUEUES ? queue_owed[queue_full_index] : 0
          );
        if (queue_full_index < QUEUES) queue_owed[queue_full_index] -= queue_full_value;
      end
      for (int p = 0; p < 11; p++) begin
        if (queue_refused[p]) queue_owed[p*4+queue_refused_type]++;
      end
    end
  end

  // sequence numbers per flow, port and kind
  int unsigned frame_flow[int];
  int unsigned frame_seq[int];
  int unsigned frame_epoch[int];
  int unsigned flow_epoch[int];
  int unsigned last_seq[longint];

  function automatic int unsigned epoch_of(int unsigned flow);
    return flow_epoch.exists(flow) ? flow_epoch[flow] : 0;
  endfunction

  function automatic longint key(int unsigned flow, int unsigned port, bit tt_kind);
    bit kind = cfg_port_es[port] ? 1'b0 : tt_kind;
    return {epoch_of(flow), flow[9:0], port[3:0], kind};
  endfunction

  function automatic void deliver(int unsigned head, int unsigned port, bit tt_kind);
    longint k;
    int unsigned diff;
    if (!frame_flow.exists(head)) return;
    if (frame_epoch[head] != epoch_of(frame_flow[head])) return;
    k = key(frame_flow[head], port, tt_kind);
    if (last_seq.exists(k)) begin
      diff = (frame_seq[head] - last_seq[k]) & 16'hFFFF;
      a_seq_order :
      assert (diff != 0 && diff < 32768)
      else
        $error(
            "flow %0d port %0d: sequence %0d after %0d",
            frame_flow[head],
            port,
            frame_seq[head],
            last_seq[k]
        );
    end
    last_seq[k] = frame_seq[head];
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (accept_valid) begin
        if (accept_resync) flow_epoch[accept_flow] = epoch_of(accept_flow) + 1;
        frame_flow[accept_head]  = accept_flow;
        frame_seq[accept_head]   = accept_seq;
        frame_epoch[accept_head] = epoch_of(accept_flow);
      end
      if (race_tt) begin
        for (int p = 0; p < 11; p++) if (race_grant[p]) deliver(race_head, p, 1'b0);
      end
      if (launch_request_valid && launch_request_ready) deliver(launch_request_data[14:4], launch_request_data[3:0], 1'b1);
    end
  end

  // Commit latency under load, as in the formal proof: every taken commit
  // gives reference_valid five cycles later with its own head, when the
  // reference queue was empty at the take and reference_ready stayed high
  logic [9:0] operation_history;
  logic [9:0] commit_history;
  logic [4:0] ref_ready_history;
  logic [4:0] ref_valid_history;
  logic [10:0] pick_head_history[4];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      operation_history <= '0;
      commit_history <= '0;
      ref_ready_history <= '0;
      ref_valid_history <= '0;
    end else begin
      operation_history <= {operation_history[8:0], (|(commit_request_valid & commit_request_ready)) || (schedule_event_valid && schedule_event_ready)};
      commit_history <= {commit_history[8:0], |(commit_request_valid & commit_request_ready)};
      ref_ready_history <= {ref_ready_history[3:0], reference_ready};
      ref_valid_history <= {ref_valid_history[3:0], reference_valid};
    end
  end
  always @(posedge clk) begin
    pick_head_history[0] <= pick_head;
    for (int s = 1; s < 4; s++) pick_head_history[s] <= pick_head_history[s-1];
  end
  wire lone_commit_five_ago = commit_history[4] && operation_history[8:0] == 9'b000010000;
  wire ref_path_clear = !ref_valid_history[4] && ref_ready_history[3:0] == 4'hF;

  a_commit_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      lone_commit_five_ago |-> reference_valid);

  a_commit_reference :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      commit_history[4] && ref_path_clear |-> reference_valid && reference_data[10:0] == pick_head_history[3]);

  // Sequence window as in the formal proof. A reference per flow is moved
  // by every accept, counted idle by sweep visits, resynchronized after
  // SEQ_RESYNC idle visits and overwritten by table writes, all in the
  // order the operations start.
  localparam logic [1:0] OP_TABLE = 2'd2;
  localparam logic [1:0] OP_SWEEP = 2'd3;
  logic [1023:0] window_synced;
  logic [15:0] window_last[1024];
  logic [7:0] window_idle[1024];
  logic [15:0] window_width_before;
  wire [7:0] window_idle_next = (window_idle[accept_flow] == 8'hFF) ? 8'hFF : window_idle[accept_flow] + 8'd1;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_synced <= '0;
      for (int f = 0; f < 1024; f++) window_idle[f] <= 8'd0;
    end else if (op_accept) begin
      window_idle[accept_flow] <= 8'd0;
      if (accept_valid) begin
        window_synced[accept_flow] <= 1'b1;
        window_last[accept_flow] <= accept_seq;
      end
    end else if (op_valid && op_kind == OP_SWEEP) begin
      window_idle[accept_flow] <= window_idle_next;
      if (cfg_seq_resync != 8'd0 && window_idle_next >= cfg_seq_resync) window_synced[accept_flow] <= 1'b0;
    end else if (op_valid && op_kind == OP_TABLE && table_write) begin
      window_last[accept_flow] <= table_data[15:0];
      window_synced[accept_flow] <= table_data[16];
      window_idle[accept_flow] <= table_data[24:17];
    end
  end
  always @(posedge clk) window_width_before <= cfg_seq_window;
  wire [15:0] window_distance = accept_seq - window_last[accept_flow];

  a_accept_resync :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      accept_valid |-> accept_resync == !window_synced[accept_flow]);

  a_accept_ahead :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      accept_valid && window_synced[accept_flow] |->
      window_distance != 16'd0 &&
      (window_distance <= cfg_seq_window || window_distance <= window_width_before));

  // Hold-to-release as in the formal proof: the dispatch of the flow, port
  // and period of a release that launched a held frame, matching the same
  // slot, sends nothing while the slot holds that frame
  logic [7:0] event_period_s2;
  logic [1023:0] served_valid;
  logic [1023:0] served_slot;
  logic [3:0] served_port[1024];
  logic [7:0] served_period[1024];
  always @(posedge clk) event_period_s2 <= event_period;
  wire served_match = served_valid[flow_stage2] && served_port[flow_stage2] == launch_port &&
      served_period[flow_stage2] == event_period_s2 && event_match &&
      served_slot[flow_stage2] == event_match_slot;
  wire served_gone = (slot_alloc && slot_alloc_index == served_slot[flow_stage2]) ||
      (slot_evict && slot_evict_index == served_slot[flow_stage2]);
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      served_valid <= '0;
    end else if (event_valid && event_release && launch_valid) begin
      served_valid[flow_stage2] <= 1'b1;
      served_slot[flow_stage2] <= event_match_slot;
      served_port[flow_stage2] <= launch_port;
      served_period[flow_stage2] <= event_period_s2;
    end else if (served_gone) begin
      served_valid[flow_stage2] <= 1'b0;
    end
  end

  a_release_then_dispatch :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      event_valid && !event_release && served_match |-> !launch_valid);

endmodule

bind als_rfilt als_rfilt_checker u_rfilt_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .commit_request_valid    (commit_request_valid),
    .commit_request_ready    (commit_request_ready),
    .reference_valid    (reference_valid),
    .reference_ready    (reference_ready),
    .reference_data     (reference_data),
    .rel_valid    (rel_valid),
    .rel_ready    (rel_ready),
    .rel_data     (rel_data),
    .launch_request_valid    (launch_request_valid),
    .launch_request_ready    (launch_request_ready),
    .launch_request_data     (launch_request_data),
    .schedule_event_valid    (schedule_event_valid),
    .schedule_event_ready    (schedule_event_ready),
    .schedule_event_data     (schedule_event_data),
    .read_enable  (read_enable_s0),
    .read_flow    (read_flow_s0),
    .read_flow_expected(u_issue.issue_commit ?
        u_issue.pick_request[CMQ_LKR_LSB+LKR_FLOW_LSB+:FLOW_W] :
        u_issue.issue_event ? schedule_event_data[SEV_FLOW_LSB+:FLOW_W] :
        u_issue.issue_table ? u_issue.table_flow : u_issue.sweep_pointer),
    .cfg_port_es  (cfg_port_es),
    .cfg_port_hold(cfg_port_hold),
    .commit_taken (|commit_request_ready),
    .pick_valid   (u_issue.pick_valid),
    .start_commit (commit_s1),
    .ref_push     (ref_push_s3),
    .ref_count    (ref_count),
    .rel_push     (rel_push_s3),
    .rel_count    (rel_count),
    .evq_push     (event_queue_push_s3),
    .event_queue_count    (event_queue_count),
    .launch_valid (u_admit.launch_s2),
    .launch_port  (event_port_s2),
    .accept_valid (commit_s1 & u_judge.accept_s1 & u_judge.u_verdict.request_tag),
    .accept_resync(!u_judge.u_verdict.stored_sync),
    .accept_flow  (flow_s1),
    .accept_seq   (u_judge.u_verdict.request_seq),
    .accept_head  (u_judge.u_verdict.request_head),
    .race_grant   (u_admit.grant_s2),
    .race_tt      (commit_s2 & (queue_type_s2 == 2'd1)),
    .race_head    (entry_s2[10:0]),
    .queue_refused(refused_s3),
    .queue_refused_type(queue_type_s3),
    .queue_full_stream(counter_event_valid[1]),
    .queue_full_event(counter_event_valid[1] && counter_event_data[CEV_W+CEV_CODE_LSB+:CEV_CODE_W] == CEV_QUEUE_FULL),
    .queue_full_index(counter_event_data[CEV_W+CEV_INDEX_LSB+:6]),
    .queue_full_value(counter_event_data[CEV_W+CEV_VALUE_LSB+:CEV_VALUE_W]),
    .queue_full_lost(counter_event_lost),
    .pick_head    (u_issue.pick_request[CMQ_HEAD_LSB+:CELL_W]),
    .cfg_seq_window(cfg_seq_window),
    .cfg_seq_resync(cfg_seq_resync),
    .op_valid     (valid_s1),
    .op_kind      (op_s1),
    .op_accept    (commit_s1 & u_judge.accept_s1),
    .table_write  (table_write_s1),
    .table_data   (table_data_s1),
    .event_period (event_word_s1[SEV_CYCLE_LSB+:TAG_PERIOD_W]),
    .event_valid  (valid_s2 && op_s2 == RF_OP_EVENT),
    .event_release(release_s2),
    .flow_stage2   (flow_s2),
    .event_match  (match_enable_s2),
    .event_match_slot(match_slot_s2),
    .slot_alloc   (commit_s2 && alloc_enable_s2),
    .slot_alloc_index(alloc_slot_s2),
    .slot_evict   (valid_s2 && evict_enable_s2),
    .slot_evict_index(evict_slot_s2)
);
