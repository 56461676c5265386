// Formal harness of the redundancy filter: the sequence window
module als_rfilt_window_formal #(
    parameter FLOW_W_P = 1
) (
    input wire clk,
    input wire [3:0] commit_port,
    input wire commit_want,
    input wire [767:0] commit_fields,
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


  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  wire rst_n = started;

  // One port asks at a time; the flow number keeps its unused bits zero
  wire [CMQ_W-1:0] commit_data = commit_fields[CMQ_W-1:0] &
      ~({{(CMQ_W - FLOW_W + FLOW_W_P) {1'b0}}, {(FLOW_W - FLOW_W_P) {1'b1}}, {FLOW_W_P{1'b0}}} <<
        (CMQ_LKR_LSB + LKR_FLOW_LSB));
  wire [ALL_PORTS-1:0] cmq_valid = commit_want ? ({{(ALL_PORTS - 1) {1'b0}}, 1'b1} << commit_port) :
      {ALL_PORTS{1'b0}};
  wire [ALL_PORTS*CMQ_W-1:0] cmq_data = {ALL_PORTS{commit_data}};
  wire [ALL_PORTS-1:0] cmq_ready;

  wire ref_valid;
  wire [REF_W-1:0] ref_data;
  wire rel_valid;
  wire [REL_W-1:0] rel_data;
  wire sev_ready;
  wire event_done_valid;
  wire [PORT_W-1:0] event_done_port;
  wire ttq_valid;
  wire [TTQ_W-1:0] ttq_data;
  wire admission_valid;
  wire [ADMISSION_W-1:0] admission_data;
  wire [QTYPES-1:0] admission_qtype_onehot;
  wire [FRAME_CELLS_W-1:0] admission_cells;
  wire [FRAME_CELLS_W:0] admission_cells_pair;
  wire enqueue_go_valid;
  wire enqueue_go_high;
  wire table_done;
  wire [TBL_STATUS_W-1:0] table_status;
  wire [TBL_DATA_W-1:0] table_rdata;
  wire [1:0] counter_event_valid;
  wire [2*CEV_W-1:0] counter_event_data;
  wire [CEV_LOST_W-1:0] counter_event_lost;
  wire eev_valid;
  wire [EEV_W-1:0] eev_data;
  wire init_done;
  wire pcf_capture_valid;
  wire [PCFC_W-1:0] pcf_capture_data;
  wire host_pcf_push_valid;
  wire [TIME_W-1:0] host_pcf_push_time;

  // The queue manager grants only wanted ports
  wire [PORT_MASK_W-1:0] admission_grant = admission_grant_free &
      admission_data[ADMISSION_MASK_LSB+:PORT_MASK_W] & {PORT_MASK_W{admission_valid}};

  als_rfilt #(
      .FLOW_W_P(FLOW_W_P)
  ) u_rfilt (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cmq_valid             (cmq_valid),
      .cmq_ready             (cmq_ready),
      .cmq_data              (cmq_data),
      .ref_valid             (ref_valid),
      .ref_ready             (1'b1),
      .ref_data              (ref_data),
      .rel_valid             (rel_valid),
      .rel_ready             (1'b1),
      .rel_data              (rel_data),
      .sev_valid             (1'b0),
      .sev_ready             (sev_ready),
      .sev_data              ({SEV_W{1'b0}}),
      .event_done_valid         (event_done_valid),
      .event_done_port          (event_done_port),
      .ttq_valid             (ttq_valid),
      .ttq_ready             (1'b1),
      .ttq_data              (ttq_data),
      .admission_valid       (admission_valid),
      .admission_data        (admission_data),
      .admission_qtype_onehot(admission_qtype_onehot),
      .admission_cells       (admission_cells),
      .admission_cells_pair  (admission_cells_pair),
      .admission_grant       (admission_grant),
      .admission_room        (admission_room),
      .enqueue_go_valid      (enqueue_go_valid),
      .enqueue_go_high       (enqueue_go_high),
      .race_empty            (race_empty),
      .cfg_port_es           (cfg_port_es),
      .cfg_port_hold         (cfg_port_hold),
      .cfg_seq_window        (cfg_seq_window),
      .cfg_seq_resync        (cfg_seq_resync),
      .tb_cycle_num          (tb_cycle_num),
      .tb_cycle_pulse        (tb_cycle_pulse),
      .table_req_valid         (1'b0),
      .table_req_target        ({TBL_TARGET_W{1'b0}}),
      .table_req_op            ({TBL_OP_W{1'b0}}),
      .table_req_addr          ({TBL_ADDR_W{1'b0}}),
      .table_req_wdata         ({TBL_DATA_W{1'b0}}),
      .table_done              (table_done),
      .table_status            (table_status),
      .table_rdata             (table_rdata),
      .counter_event_valid             (counter_event_valid),
      .counter_event_data              (counter_event_data),
      .counter_event_lost              (counter_event_lost),
      .eev_valid             (eev_valid),
      .eev_data              (eev_data),
      .init_done             (init_done),
      .cfg_sync_en           (cfg_sync_en),
      .pcf_capture_valid         (pcf_capture_valid),
      .pcf_capture_data          (pcf_capture_data),
      .host_pcf_push_valid       (host_pcf_push_valid),
      .host_pcf_push_time        (host_pcf_push_time),
      .host_pcf_room             (host_pcf_room)
  );

  // Any port asks with any fields; no sweep and no table write, so a flow
  // is resynchronized only by its first copy after reset
  always @(*) begin
    if (rst_n) begin
      assume (!commit_want || (init_done && commit_port < ALL_PORTS));
      assume (admission_room >= 4'd4);
      assume (!tb_cycle_pulse);
      assume (cfg_seq_window < 16'h8000);
    end
  end

  // Configuration holds still, as its registers do while frames flow
  reg [15:0] window_before;
  reg [7:0] resync_before;
  reg [10:0] es_before;
  reg [10:0] hold_before;
  reg sync_en_before;
  always @(posedge clk) begin
    window_before <= cfg_seq_window;
    resync_before <= cfg_seq_resync;
    es_before <= cfg_port_es;
    hold_before <= cfg_port_hold;
    sync_en_before <= cfg_sync_en;
  end
  always @(*) begin
    if (rst_n) begin
      assume (cfg_seq_window == window_before && cfg_seq_resync == resync_before &&
              cfg_port_es == es_before && cfg_port_hold == hold_before &&
              cfg_sync_en == sync_en_before);
    end
  end

  // Reference of the specification's window per flow, moved by every
  // accepted copy in commit order
  reg [(1 << FLOW_W_P)-1:0] ghost_sync;
  reg [SEQ_W-1:0] ghost_seq[0:(1 << FLOW_W_P)-1];
  wire accept_valid = u_rfilt.commit_s1 & u_rfilt.u_judge.accept_s1 &
      u_rfilt.u_judge.u_verdict.request_tag;
  wire accept_resync = !u_rfilt.u_judge.u_verdict.stored_sync;
  wire [FLOW_W_P-1:0] accept_flow = u_rfilt.flow_s1[FLOW_W_P-1:0];
  wire [SEQ_W-1:0] accept_seq = u_rfilt.u_judge.u_verdict.request_seq;
  wire [SEQ_W-1:0] distance = accept_seq - ghost_seq[accept_flow];
  integer g;

  always @(posedge clk) begin
    if (!rst_n) begin
      ghost_sync <= {(1 << FLOW_W_P) {1'b0}};
      for (g = 0; g < (1 << FLOW_W_P); g = g + 1) begin
        ghost_seq[g] <= {SEQ_W{1'b0}};
      end
    end else if (accept_valid) begin
      ghost_sync[accept_flow] <= 1'b1;
      ghost_seq[accept_flow] <= accept_seq;
    end
  end

  // An accepted copy is the first after reset or lies 1 to W ahead of the
  // last accepted one, so no number is delivered twice, across the wrap
  always @(posedge clk) begin
    if (rst_n && accept_valid) begin
      assert (accept_resync == !ghost_sync[accept_flow]);
      if (ghost_sync[accept_flow]) begin
        assert (distance != {SEQ_W{1'b0}} && distance <= cfg_seq_window);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover (accept_valid && ghost_sync[accept_flow] && accept_seq < ghost_seq[accept_flow]);
      cover (accept_valid && ghost_sync[accept_flow] && distance == cfg_seq_window &&
             cfg_seq_window > 16'd1);
    end
  end

endmodule
