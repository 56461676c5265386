// Stage 0 of the commit stage: chooses the one operation that starts in
// each cycle (commit, schedule event, table access or sweep step), drives
// the flow state RAM read and registers the operation into stage 1. A
// commit request is taken into the pick register only when it is sure to
// start in the next cycle, so nothing behind the handshake can stall it.
module als_rfilt_issue (
    clk,
    rst_n,
    commit_request_valid,
    commit_request_ready,
    commit_request_data,
    schedule_event_valid,
    schedule_event_ready,
    schedule_event_data,
    table_req_valid,
    table_req_target,
    table_req_op,
    table_req_addr,
    table_req_wdata,
    table_done,
    table_error_done,
    cfg_port_es,
    cfg_port_hold,
    tb_cycle_num,
    tb_cycle_pulse,
    init_busy,
    init_pointer,
    read_enable_s0,
    read_flow_s0,
    valid_s2,
    valid_s3,
    commit_s2,
    commit_s3,
    event_s2,
    event_s3,
    flow_state_s2,
    flow_s2,
    ref_count,
    ref_taken,
    rel_count,
    rel_push_s3,
    rel_taken,
    event_queue_count,
    event_queue_push_s3,
    event_done_valid,
    admission_room,
    valid_s1,
    op_s1,
    commit_s1,
    flow_state_s1,
    flow_s1,
    port_s1,
    request_s1,
    event_word_s1,
    table_write_s1,
    table_data_s1,
    cycle_s1,
    hit_s2_s1,
    hit_s3_s1,
    due_passed_s1,
    due_s1,
    hold_s1,
    end_system_race_s1,
    race_s1,
    too_long_s1,
    cfg_seq_window,
    window_low_s1
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_fwd_tables.vh"

  parameter FLOW_W_P = FLOW_W;

  input wire clk;
  input wire rst_n;
  input wire [ALL_PORTS-1:0] commit_request_valid;
  output wire [ALL_PORTS-1:0] commit_request_ready;
  input wire [ALL_PORTS*CMQ_W-1:0] commit_request_data;
  input wire schedule_event_valid;
  output wire schedule_event_ready;
  input wire [SEV_W-1:0] schedule_event_data;
  input wire table_req_valid;
  input wire [TBL_TARGET_W-1:0] table_req_target;
  input wire [TBL_OP_W-1:0] table_req_op;
  input wire [TBL_ADDR_W-1:0] table_req_addr;
  input wire [TBL_DATA_W-1:0] table_req_wdata;
  input wire table_done;
  output reg table_error_done;
  input wire [PORT_MASK_W-1:0] cfg_port_es;
  input wire [PORT_MASK_W-1:0] cfg_port_hold;
  input wire [ICYCLE_W-1:0] tb_cycle_num;
  input wire tb_cycle_pulse;
  output reg init_busy;
  output reg [FLOW_W_P-1:0] init_pointer;
  output wire read_enable_s0;
  output reg [FLOW_W_P-1:0] read_flow_s0;
  input wire valid_s2;
  input wire valid_s3;
  input wire commit_s2;
  input wire commit_s3;
  input wire event_s2;
  input wire event_s3;
  input wire flow_state_s2;
  input wire [FLOW_W_P-1:0] flow_s2;
  input wire [RF_FIFO_COUNT_W-1:0] ref_count;
  input wire ref_taken;
  input wire [RF_FIFO_COUNT_W-1:0] rel_count;
  input wire rel_push_s3;
  input wire rel_taken;
  input wire [RF_FIFO_COUNT_W-1:0] event_queue_count;
  input wire event_queue_push_s3;
  input wire event_done_valid;
  input wire [QM_COMMAND_COUNT_W-1:0] admission_room;
  output reg valid_s1;
  output reg [RF_OP_W-1:0] op_s1;
  output wire commit_s1;
  output reg flow_state_s1;
  output reg [FLOW_W_P-1:0] flow_s1;
  output reg [PORT_W-1:0] port_s1;
  output reg [CMQ_W-1:0] request_s1;
  output reg [SEV_W-1:0] event_word_s1;
  output reg table_write_s1;
  output reg [FS_SEQ_PART_W-1:0] table_data_s1;
  output reg [PERIOD_W-1:0] cycle_s1;
  output reg hit_s2_s1;
  output reg hit_s3_s1;
  output reg due_passed_s1;
  output reg [PERIOD_W-1:0] due_s1;
  output reg [PORT_MASK_W-1:0] hold_s1;
  output reg [PORT_MASK_W-1:0] end_system_race_s1;
  output reg [PORT_MASK_W-1:0] race_s1;
  output reg too_long_s1;
  input wire [15:0] cfg_seq_window;
  output reg [SEQ_W:0] window_low_s1;

  // Periods are kept modulo 2^PERIOD_W, and a table write replaces only the
  // sequence part of a flow word, so the remaining input bits are not read
  wire unused_ok = &{
    1'b0, tb_cycle_num[ICYCLE_W-1:PERIOD_W], table_req_wdata[TBL_DATA_W-1:FS_SEQ_PART_W]
  };

  // Post-reset clear of the flow state RAM
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy    <= 1'b1;
      init_pointer <= {FLOW_W_P{1'b0}};
    end else if (init_busy) begin
      init_pointer <= init_pointer + 1'b1;
      if (&init_pointer) begin
        init_busy <= 1'b0;
      end
    end
  end

  wire init_done = !init_busy;

  // Operations in flight
  assign commit_s1 = valid_s1 & (op_s1 == RF_OP_COMMIT);
  wire event_s1 = valid_s1 & (op_s1 == RF_OP_EVENT);

  wire [2:0] inflight_all = {2'd0, valid_s1} + {2'd0, valid_s2} + {2'd0, valid_s3};
  wire [2:0] inflight_commit = {2'd0, commit_s1} + {2'd0, commit_s2} + {2'd0, commit_s3};
  wire [2:0] inflight_admission = {2'd0, commit_s1} + {2'd0, commit_s2};
  wire [2:0] inflight_event = {2'd0, event_s1} + {2'd0, event_s2} + {2'd0, event_s3};

  // room of the release and event queues, found a cycle ahead
  reg room_release;
  reg room_event;

  // Table requests
  reg table_busy;
  reg table_wait;
  reg table_write;
  reg [FLOW_W_P-1:0] table_flow;
  reg [FS_SEQ_PART_W-1:0] table_data;

  wire table_take = table_req_valid & (table_req_target == TBL_SEQ) & !table_busy & init_done;
  wire table_op_ok = ((table_req_op == TBL_OP_READ) | (table_req_op == TBL_OP_WRITE)) &
      (table_req_addr[TBL_ADDR_W-1:FLOW_W_P] == {(TBL_ADDR_W - FLOW_W_P) {1'b0}});

  // Sweep passes, one started by each integration cycle
  reg sweep_active;
  reg sweep_again;
  reg [FLOW_W_P-1:0] sweep_pointer;

  // Commit requests of the high group
  reg [2:0] event_wait;
  wire [ALL_PORTS-1:0] arbiter_grant;
  wire [PORT_W-1:0] arbiter_port;
  reg [ALL_PORTS-1:0] request_high;
  integer p;

  always @(*) begin
    for (p = 0; p < ALL_PORTS; p = p + 1) begin
      request_high[p] = (commit_request_data[p*CMQ_W+CMQ_LKR_LSB+LKR_CLASS_LSB+:CLASS_W] == CLASS_PCF) |
          (commit_request_data[p*CMQ_W+CMQ_LKR_LSB+LKR_CLASS_LSB+:CLASS_W] == CLASS_TT);
    end
  end

  // The granted request is registered before it reads the flow state RAM,
  // because the arbiter and the RAM address do not fit in one cycle.
  reg pick_valid;
  reg [CMQ_W-1:0] pick_request;
  reg [PORT_W-1:0] pick_port;

  wire can_start = init_done & room_release;
  wire issue_commit = pick_valid;

  // An event starts from its second cycle of valid on, so a commit request
  // offered with it is taken first and starts ahead of it, and the start
  // needs no valid from the port, because a valid stays high until taken.
  // A waiting commit is held back once the event is due to become urgent.
  wire event_ok = can_start & room_event & (event_wait != 3'd0);
  wire issue_event = event_ok & !pick_valid;

  // room in the next cycle, counting any operation started now
  wire [RF_FIFO_COUNT_W:0] release_fill_next = {1'b0, rel_count} + {2'd0, inflight_all} -
      {{RF_FIFO_COUNT_W{1'b0}}, rel_taken};
  wire [RF_FIFO_COUNT_W:0] ref_fill_next = {1'b0, ref_count} + {2'd0, inflight_commit} +
      {{RF_FIFO_COUNT_W{1'b0}}, pick_valid} - {{RF_FIFO_COUNT_W{1'b0}}, ref_taken};
  wire [RF_FIFO_COUNT_W:0] event_fill_next = {1'b0, event_queue_count} + {2'd0, inflight_event} -
      {{RF_FIFO_COUNT_W{1'b0}}, event_done_valid};
  wire [RF_FIFO_COUNT_W:0] admission_need_next = {2'd0, inflight_admission} +
      {{RF_FIFO_COUNT_W{1'b0}}, pick_valid};
  wire room_release_next = release_fill_next < (RF_REL_DEPTH - 1);
  wire room_ref_next = ref_fill_next < RF_REF_DEPTH;
  wire room_admission_next = {1'b0, admission_room} > admission_need_next;
  wire urgent_next = schedule_event_valid & !issue_event & (event_wait >= RF_EVENT_WAIT_MAX - 1) &
      (event_fill_next < RF_EVENT_QUEUE_DEPTH);
  wire take_ok = init_done & room_release_next & room_ref_next & room_admission_next & !urgent_next;
  wire commit_take = take_ok & (|commit_request_valid);

  wire issue_table = can_start & table_wait & !pick_valid & !event_ok;
  wire issue_sweep = can_start & sweep_active & !pick_valid & !event_ok & !table_wait;

  als_rfilt_arbiter u_arbiter (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (commit_request_valid),
      .request_high(request_high),
      .enable      (take_ok),
      .grant       (arbiter_grant),
      .grant_port  (arbiter_port)
  );

  assign commit_request_ready = arbiter_grant;
  assign schedule_event_ready = issue_event;

  reg [CMQ_W-1:0] request_selected;
  always @(*) begin
    request_selected = {CMQ_W{1'b0}};
    for (p = 0; p < ALL_PORTS; p = p + 1) begin
      request_selected = request_selected | (commit_request_data[p*CMQ_W+:CMQ_W] & {CMQ_W{arbiter_grant[p]}});
    end
  end

  // pick register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid <= 1'b0;
    end else begin
      pick_valid <= commit_take;
    end
  end

  always @(posedge clk) begin
    if (commit_take) begin
      pick_request <= request_selected;
      pick_port    <= arbiter_port;
    end
  end

  wire [CLASS_W-1:0] pick_class = pick_request[CMQ_LKR_LSB+LKR_CLASS_LSB+:CLASS_W];
  wire pick_flow_state = (pick_class == CLASS_TT) & pick_request[CMQ_LKR_LSB+LKR_FLOW_VALID_BIT];

  // operation select
  wire issue_any = issue_commit | issue_event | issue_table | issue_sweep;
  reg [RF_OP_W-1:0] op_s0;
  always @(*) begin
    if (issue_commit) begin
      op_s0 = RF_OP_COMMIT;
    end else if (issue_event) begin
      op_s0 = RF_OP_EVENT;
    end else if (issue_table) begin
      op_s0 = RF_OP_TABLE;
    end else begin
      op_s0 = RF_OP_SWEEP;
    end
  end

  assign read_enable_s0 = issue_any;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_wait <= 3'd0;
    end else if (!schedule_event_valid | issue_event) begin
      event_wait <= 3'd0;
    end else if (event_wait != 3'd7) begin
      event_wait <= event_wait + 1'b1;
    end
  end

  wire [FLOW_W_P-1:0] sweep_pointer_next = issue_sweep ? sweep_pointer + 1'b1 : sweep_pointer;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active  <= 1'b0;
      sweep_again   <= 1'b0;
      sweep_pointer <= {FLOW_W_P{1'b0}};
    end else begin
      sweep_pointer <= sweep_pointer_next;
      if (issue_sweep & (&sweep_pointer)) begin
        sweep_active <= sweep_again | tb_cycle_pulse;
        sweep_again  <= 1'b0;
      end else if (tb_cycle_pulse & init_done) begin
        if (sweep_active) begin
          sweep_again <= 1'b1;
        end else begin
          sweep_active <= 1'b1;
        end
      end
    end
  end

  wire table_wait_next = table_take ? table_op_ok : (table_wait & !issue_table);
  wire [FLOW_W_P-1:0] table_flow_next = table_take ? table_req_addr[FLOW_W_P-1:0] : table_flow;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_busy       <= 1'b0;
      table_wait       <= 1'b0;
      table_write      <= 1'b0;
      table_flow       <= {FLOW_W_P{1'b0}};
      table_data       <= {FS_SEQ_PART_W{1'b0}};
      table_error_done <= 1'b0;
    end else begin
      table_error_done <= table_take & !table_op_ok;
      table_wait       <= table_wait_next;
      table_flow       <= table_flow_next;
      if (table_take) begin
        table_busy  <= 1'b1;
        table_write <= (table_req_op == TBL_OP_WRITE);
        table_data  <= table_req_wdata[FS_SEQ_PART_W-1:0];
      end else begin
        if (table_done) begin
          table_busy <= 1'b0;
        end
      end
    end
  end

  // commit request alone
  wire due_passed_s0;
  wire [PERIOD_W-1:0] due_s0;
  wire [PORT_MASK_W-1:0] hold_s0;
  wire [PORT_MASK_W-1:0] end_system_race_s0;
  wire [PORT_MASK_W-1:0] race_s0;
  wire too_long_s0;

  als_rfilt_request u_request (
      .request        (pick_request),
      .cycle          (tb_cycle_num[PERIOD_W-1:0]),
      .cfg_port_es    (cfg_port_es),
      .cfg_port_hold  (cfg_port_hold),
      .due_passed     (due_passed_s0),
      .due            (due_s0),
      .hold           (hold_s0),
      .end_system_race(end_system_race_s0),
      .race           (race_s0),
      .too_long       (too_long_s0)
  );

  // Same-flow matches against the operations ahead, found a stage early:
  // the operation now in stage 1 will be in stage 2 and the one in stage 2
  // in stage 3 when this one reaches stage 1.
  wire flow_state_s0 = !issue_commit | pick_flow_state;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_s2_s1 <= 1'b0;
      hit_s3_s1 <= 1'b0;
    end else begin
      hit_s2_s1 <= issue_any & valid_s1 & flow_state_s1 & flow_state_s0 & (flow_s1 == read_flow_s0);
      hit_s3_s1 <= issue_any & valid_s2 & flow_state_s2 & flow_state_s0 & (flow_s2 == read_flow_s0);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1      <= 1'b0;
      op_s1         <= RF_OP_COMMIT;
      flow_state_s1 <= 1'b0;
    end else begin
      valid_s1      <= issue_any;
      op_s1         <= op_s0;
      flow_state_s1 <= flow_state_s0;
    end
  end

  always @(posedge clk) begin
    if (issue_any) begin
      flow_s1            <= read_flow_s0;
      port_s1            <= issue_event ? schedule_event_data[SEV_PORT_LSB+:PORT_W] : pick_port;
      request_s1         <= pick_request;
      event_word_s1      <= schedule_event_data;
      table_write_s1     <= table_write;
      table_data_s1      <= table_data;
      cycle_s1           <= tb_cycle_num[PERIOD_W-1:0];
      due_passed_s1      <= due_passed_s0;
      due_s1             <= due_s0;
      hold_s1            <= hold_s0;
      end_system_race_s1 <= end_system_race_s0;
      race_s1            <= race_s0;
      too_long_s1        <= too_long_s0;
      window_low_s1      <= {1'b0, pick_request[CMQ_SEQ_LSB+:SEQ_W]} - {1'b0, cfg_seq_window};
    end
  end

  // Queue room of the next cycle, counting the operations in flight then.
  // It is registered to keep the counts off the path to the RAM address.
  wire [RF_FIFO_COUNT_W:0] release_fill_later = {1'b0, rel_count} +
      {{RF_FIFO_COUNT_W{1'b0}}, rel_push_s3} - {{RF_FIFO_COUNT_W{1'b0}}, rel_taken} +
      {{RF_FIFO_COUNT_W{1'b0}}, issue_any} + {{RF_FIFO_COUNT_W{1'b0}}, valid_s1} +
      {{RF_FIFO_COUNT_W{1'b0}}, valid_s2};
  wire [RF_FIFO_COUNT_W:0] event_fill_later = {1'b0, event_queue_count} +
      {{RF_FIFO_COUNT_W{1'b0}}, event_queue_push_s3} - {{RF_FIFO_COUNT_W{1'b0}}, event_done_valid} +
      {{RF_FIFO_COUNT_W{1'b0}}, issue_event} + {{RF_FIFO_COUNT_W{1'b0}}, event_s1} +
      {{RF_FIFO_COUNT_W{1'b0}}, event_s2};

  wire room_event_next = event_fill_later < RF_EVENT_QUEUE_DEPTH;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_release <= 1'b1;
      room_event   <= 1'b1;
    end else begin
      room_release <= release_fill_later < RF_REL_DEPTH;
      room_event   <= room_event_next;
    end
  end

  // Flow state RAM address
  // The address goes to every macro of the RAM and to its bypass compare,
  // so it comes straight from a flop. The flop takes the flow of the
  // operation that the next cycle's registers will pick. The address counts
  // only when an operation starts, so the start conditions are left out of
  // the choice. An event starts from its second cycle of valid, and its data
  // stays the same until it is taken, so its flow is taken a cycle early.
  wire event_first_next = room_event_next & schedule_event_valid & !issue_event;

  always @(posedge clk) begin
    if (commit_take) begin
      read_flow_s0 <= request_selected[CMQ_LKR_LSB+LKR_FLOW_LSB+:FLOW_W_P];
    end else if (event_first_next) begin
      read_flow_s0 <= schedule_event_data[SEV_FLOW_LSB+:FLOW_W_P];
    end else if (table_wait_next) begin
      read_flow_s0 <= table_flow_next;
    end else begin
      read_flow_s0 <= sweep_pointer_next;
    end
  end

endmodule
