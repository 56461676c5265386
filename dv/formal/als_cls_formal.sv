// Formal harness of the lookup engine: fixed answer and the 10G wait
module als_cls_formal (
    clk,
    lookup_request_valid,
    lookup_request_data,
    cfg_port_en,
    cfg_port_es,
    cfg_flood_mask,
    cfg_switch_mac,
    cfg_pcf_etype,
    cfg_pcf_to_host,
    tb_grid_length,
    tb_grid_offset,
    tb_cycle_start,
    tb_cycle_num,
    tb_local,
    schedule_bank_active,
    schedule_bank_switch_cycle,
    table_req_valid,
    table_req_target,
    table_req_op,
    table_req_addr,
    table_req_wdata
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_events.vh"
  `include "als_cls_tables.vh"

  input wire clk;
  input wire [10:0] lookup_request_valid;
  input wire [11*LKQ_W-1:0] lookup_request_data;
  input wire [10:0] cfg_port_en;
  input wire [10:0] cfg_port_es;
  input wire [11*11-1:0] cfg_flood_mask;
  input wire [47:0] cfg_switch_mac;
  input wire [15:0] cfg_pcf_etype;
  input wire cfg_pcf_to_host;
  input wire [31:0] tb_grid_length;
  input wire [TIME_W-1:0] tb_grid_offset;
  input wire [TIME_W-1:0] tb_cycle_start;
  input wire [ICYCLE_W-1:0] tb_cycle_num;
  input wire [TIME_W-1:0] tb_local;
  input wire schedule_bank_active;
  input wire [ICYCLE_W-1:0] schedule_bank_switch_cycle;
  input wire table_req_valid;
  input wire [2:0] table_req_target;
  input wire [2:0] table_req_op;
  input wire [15:0] table_req_addr;
  input wire [TBL_DATA_W-1:0] table_req_wdata;

  // Longest wait of a 10G request from its first cycle to its grant
  localparam FAST_WAIT = 8;

  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  wire rst_n = started;

  wire [10:0] lookup_request_ready;
  wire lookup_result_valid;
  wire [LKR_W-1:0] lookup_result_data;
  wire table_done;
  wire [1:0] table_status;
  wire [TBL_DATA_W-1:0] table_rdata;
  wire counter_event_valid;
  wire [CEV_W-1:0] counter_event_data;
  wire error_event_valid;
  wire [EEV_W-1:0] error_event_data;
  wire init_done;

  als_cls u_cls (
      .clk                 (clk),
      .rst_n               (rst_n),
      .lookup_request_valid           (lookup_request_valid),
      .lookup_request_ready           (lookup_request_ready),
      .lookup_request_data            (lookup_request_data),
      .lookup_result_valid           (lookup_result_valid),
      .lookup_result_data            (lookup_result_data),
      .cfg_port_en         (cfg_port_en),
      .cfg_port_es         (cfg_port_es),
      .cfg_flood_mask      (cfg_flood_mask),
      .cfg_switch_mac      (cfg_switch_mac),
      .cfg_pcf_etype       (cfg_pcf_etype),
      .cfg_pcf_to_host     (cfg_pcf_to_host),
      .tb_grid_length      (tb_grid_length),
      .tb_grid_offset      (tb_grid_offset),
      .tb_cycle_start      (tb_cycle_start),
      .tb_cycle_num        (tb_cycle_num),
      .tb_local            (tb_local),
      .schedule_bank_active      (schedule_bank_active),
      .schedule_bank_switch_cycle(schedule_bank_switch_cycle),
      .table_req_valid     (table_req_valid),
      .table_req_target    (table_req_target),
      .table_req_op        (table_req_op),
      .table_req_addr      (table_req_addr),
      .table_req_wdata     (table_req_wdata),
      .table_done          (table_done),
      .table_status        (table_status),
      .table_rdata         (table_rdata),
      .counter_event_valid (counter_event_valid),
      .counter_event_data  (counter_event_data),
      .error_event_valid           (error_event_valid),
      .error_event_data            (error_event_data),
      .init_done           (init_done)
  );

  // Requester rules: a request holds until its grant, and the port asks
  // again no sooner than CLS_REQUEST_GAP cycles after the grant
  reg [10:0] valid_before;
  reg [10:0] ready_before;
  reg [3:0] since_grant[0:10];
  integer p;

  always @(posedge clk) begin
    valid_before <= lookup_request_valid;
    ready_before <= lookup_request_ready;
    for (p = 0; p < 11; p = p + 1) begin
      if (!rst_n || lookup_request_ready[p]) begin
        since_grant[p] <= !rst_n ? CLS_REQUEST_GAP[3:0] : 4'd1;
      end else if (since_grant[p] != CLS_REQUEST_GAP[3:0]) begin
        since_grant[p] <= since_grant[p] + 4'd1;
      end
    end
  end

  wire [10:0] request_allowed;
  genvar r;
  generate
    for (r = 0; r < 11; r = r + 1) begin : g_gap
      assign request_allowed[r] = since_grant[r] == CLS_REQUEST_GAP[3:0];
    end
  endgenerate

  always @(*) begin
    if (rst_n) begin
      assume ((valid_before & ~ready_before & ~lookup_request_valid) == 11'd0);
      assume ((lookup_request_valid & ~request_allowed) == 11'd0);
    end
  end

  // Grants of the last CLS_LATENCY cycles with their ports, newest first
  reg [CLS_LATENCY:1] taken;
  reg [PORT_W-1:0] taken_port[1:CLS_LATENCY];
  integer s;
  integer g;

  always @(posedge clk) begin
    if (!rst_n) begin
      taken <= {CLS_LATENCY{1'b0}};
    end else begin
      taken <= {taken[CLS_LATENCY-1:1], lookup_request_ready != 11'd0};
    end
    for (g = 0; g < 11; g = g + 1) begin
      if (lookup_request_ready[g]) begin
        taken_port[1] <= g;
      end
    end
    for (s = 2; s <= CLS_LATENCY; s = s + 1) begin
      taken_port[s] <= taken_port[s-1];
    end
  end

  // Cycles a 10G request has waited, counted only for requests made
  // after init_done
  reg [3:0] fast_wait[8:9];
  reg [9:8] fast_counted;
  integer f;
  integer w;

  always @(posedge clk) begin
    for (f = 8; f <= 9; f = f + 1) begin
      if (!rst_n || !lookup_request_valid[f] || lookup_request_ready[f]) begin
        fast_wait[f] <= 4'd0;
        fast_counted[f] <= 1'b0;
      end else begin
        if (fast_wait[f] != 4'hF) begin
          fast_wait[f] <= fast_wait[f] + 4'd1;
        end
        if (fast_wait[f] == 4'd0) begin
          fast_counted[f] <= init_done;
        end
      end
    end
  end

  // Every grant is answered exactly CLS_LATENCY cycles later for its own
  // port, and a 10G request is granted within FAST_WAIT cycles
  always @(posedge clk) begin
    if (rst_n) begin
      assert (lookup_result_valid == taken[CLS_LATENCY]);
      if (lookup_result_valid) begin
        assert (lookup_result_data[LKR_PORT_LSB+:PORT_W] == taken_port[CLS_LATENCY]);
      end
      for (w = 8; w <= 9; w = w + 1) begin
        if (lookup_request_valid[w] && (fast_wait[w] == 4'd0 ? init_done : fast_counted[w])) begin
          assert (fast_wait[w] <= FAST_WAIT);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover (lookup_request_ready[8] && fast_wait[8] == FAST_WAIT && fast_counted[8]);
      cover (lookup_result_valid && lookup_result_data[LKR_PORT_LSB+:PORT_W] == 4'd9);
    end
  end

endmodule
