// Queue-full counts waiting for the counter stream. Each queue keeps a
// small saturating count of refused copies, and one event per cycle
// leaves for the lowest queue with a count.
module als_rfilt_qfull (
    clk,
    rst_n,
    add_mask,
    add_qtype,
    take,
    event_valid,
    event_data
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_events.vh"
  `include "als_fwd_tables.vh"

  input wire clk;
  input wire rst_n;
  input wire [PORT_MASK_W-1:0] add_mask;
  input wire [QTYPE_W-1:0] add_qtype;
  input wire take;
  output wire event_valid;
  output wire [CEV_W-1:0] event_data;

  localparam CNT_MAX = (1 << RF_QFULL_CNT_W) - 1;

  reg [RF_QFULL_CNT_W-1:0] qfull_count[0:QUEUES-1];
  reg [QUEUES-1:0] qfull_any;
  reg [QUEUE_W-1:0] qfull_pick;
  integer q;

  always @(*) begin
    qfull_pick = {QUEUE_W{1'b0}};
    for (q = QUEUES - 1; q >= 0; q = q - 1) begin
      qfull_any[q] = qfull_count[q] != {RF_QFULL_CNT_W{1'b0}};
      if (qfull_any[q]) begin
        qfull_pick = q[QUEUE_W-1:0];
      end
    end
  end

  assign event_valid = take & (|qfull_any);
  assign event_data[CEV_CODE_LSB+:CEV_CODE_W] = CEV_QUEUE_FULL;
  assign event_data[CEV_INDEX_LSB+:CEV_INDEX_W] = {{(CEV_INDEX_W - QUEUE_W) {1'b0}}, qfull_pick};
  assign event_data[CEV_VALUE_LSB+:CEV_VALUE_W] = {{(CEV_VALUE_W - 1) {1'b0}}, 1'b1};

  genvar gq;
  generate
    for (gq = 0; gq < QUEUES; gq = gq + 1) begin : g_count
      localparam [QUEUE_W-1:0] QI = gq;
      wire count_add = add_mask[QI[QUEUE_W-1:QTYPE_W]] & (add_qtype == QI[QTYPE_W-1:0]);
      wire count_take = event_valid & (qfull_pick == QI);
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          qfull_count[gq] <= {RF_QFULL_CNT_W{1'b0}};
        end else if (count_add & !count_take) begin
          if (qfull_count[gq] != CNT_MAX[RF_QFULL_CNT_W-1:0]) begin
            qfull_count[gq] <= qfull_count[gq] + 1'b1;
          end
        end else if (count_take & !count_add) begin
          qfull_count[gq] <= qfull_count[gq] - 1'b1;
        end
      end
    end
  endgenerate

endmodule
