// Formal harness of the commit stage: latency of a lone commit
module als_rfilt_formal #(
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

  // Cycles from a commit request taken to ref_valid, from the latency table
  localparam COMMIT_LATENCY = 5;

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

  // Commits taken in the last cycles, newest in bit 0
  reg [COMMIT_LATENCY:1] taken;
  wire taken_now = (cmq_valid & cmq_ready) != {ALL_PORTS{1'b0}};
  always @(posedge clk) begin
    if (!rst_n) begin
      taken <= {COMMIT_LATENCY{1'b0}};
    end else begin
      taken <= {taken[COMMIT_LATENCY-1:1], taken_now};
    end
  end

  // No other traffic: a commit asks only after init and when none is in
  // the pipeline, the command FIFOs have room
  always @(*) begin
    if (rst_n) begin
      assume (!commit_want || (init_done && commit_port < ALL_PORTS && taken == {COMMIT_LATENCY{1'b0}}));
      assume (admission_room >= 4'd4);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assert (ref_valid == taken[COMMIT_LATENCY]);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover (ref_valid);
    end
  end

endmodule
