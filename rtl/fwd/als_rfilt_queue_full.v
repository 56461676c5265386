// Queue-full counts waiting for the counter stream. Each queue keeps a
// saturating count of refused copies, and in each cycle the stream can
// take one event, which carries the whole count of the next queue with
// refusals in round-robin order. A refusal that finds its queue's count
// full is not held, and lost_count gives the number of those two cycles
// later for CNT_LOST.
module als_rfilt_queue_full (
    clk,
    rst_n,
    add_mask,
    add_qtype,
    take,
    event_valid,
    event_data,
    lost_count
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
  output reg [CEV_LOST_W-1:0] lost_count;

  localparam COUNT_MAX = (1 << RF_QUEUE_FULL_COUNT_W) - 1;

  `include "als_popcount.vh"

  reg [RF_QUEUE_FULL_COUNT_W-1:0] refused_count[0:QUEUES-1];
  reg [QUEUES-1:0] refused_any;
  wire [QUEUES-1:0] refused_lost;
  integer q;

  always @(*) begin
    for (q = 0; q < QUEUES; q = q + 1) begin
      refused_any[q] = refused_count[q] != {RF_QUEUE_FULL_COUNT_W{1'b0}};
    end
  end

  // Round robin
  // after_last marks the queues above the one served last, so the search
  // starts there and wraps to the lowest queue when none of them waits.
  reg [QUEUES-1:0] after_last;
  wire [QUEUES-1:0] refused_after = refused_any & after_last;
  wire wrap = refused_after == {QUEUES{1'b0}};
  wire [QUEUES-1:0] search = wrap ? refused_any : refused_after;
  reg [QUEUE_W-1:0] refused_pick;
  reg [QUEUES-1:0] above_pick;

  always @(*) begin
    refused_pick = {QUEUE_W{1'b0}};
    for (q = QUEUES - 1; q >= 0; q = q - 1) begin
      if (search[q]) begin
        refused_pick = q[QUEUE_W-1:0];
      end
    end
    for (q = 0; q < QUEUES; q = q + 1) begin
      above_pick[q] = q > refused_pick;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      after_last <= {QUEUES{1'b0}};
    end else if (event_valid) begin
      after_last <= above_pick;
    end
  end

  // The event takes the whole count
  wire [QUEUES-1:0] pick_one_hot = search & (~search + 1'b1);
  reg [RF_QUEUE_FULL_COUNT_W-1:0] pick_count;

  always @(*) begin
    pick_count = {RF_QUEUE_FULL_COUNT_W{1'b0}};
    for (q = 0; q < QUEUES; q = q + 1) begin
      pick_count = pick_count | ({RF_QUEUE_FULL_COUNT_W{pick_one_hot[q]}} & refused_count[q]);
    end
  end

  assign event_valid = take & (|refused_any);
  assign event_data[CEV_CODE_LSB+:CEV_CODE_W] = CEV_QUEUE_FULL;
  assign event_data[CEV_INDEX_LSB+:CEV_INDEX_W] = {{(CEV_INDEX_W - QUEUE_W) {1'b0}}, refused_pick};
  assign event_data[CEV_VALUE_LSB+:CEV_VALUE_W] = {
    {(CEV_VALUE_W - RF_QUEUE_FULL_COUNT_W) {1'b0}}, pick_count
  };

  genvar gq;
  generate
    for (gq = 0; gq < QUEUES; gq = gq + 1) begin : g_count
      localparam [QUEUE_W-1:0] QUEUE_INDEX = gq;
      wire count_add = add_mask[QUEUE_INDEX[QUEUE_W-1:QTYPE_W]] & (add_qtype == QUEUE_INDEX[QTYPE_W-1:0]);
      wire count_take = event_valid & (refused_pick == QUEUE_INDEX);
      wire count_full = refused_count[gq] == COUNT_MAX[RF_QUEUE_FULL_COUNT_W-1:0];
      assign refused_lost[gq] = count_add & !count_take & count_full;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          refused_count[gq] <= {RF_QUEUE_FULL_COUNT_W{1'b0}};
        end else if (count_take) begin
          refused_count[gq] <= {{(RF_QUEUE_FULL_COUNT_W - 1) {1'b0}}, count_add};
        end else if (count_add & !count_full) begin
          refused_count[gq] <= refused_count[gq] + 1'b1;
        end
      end
    end
  endgenerate

  // Lost refusals, counted by port
  // A cycle refuses only one queue type, so a port loses at most one.
  reg [PORT_MASK_W-1:0] lost_ports;
  reg [PORT_MASK_W-1:0] lost_ports_next;
  integer p;

  always @(*) begin
    for (p = 0; p < PORT_MASK_W; p = p + 1) begin
      lost_ports_next[p] = |refused_lost[p*QTYPES+:QTYPES];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_ports <= {PORT_MASK_W{1'b0}};
      lost_count <= {CEV_LOST_W{1'b0}};
    end else begin
      lost_ports <= lost_ports_next;
      lost_count <= popcount11(lost_ports);
    end
  end

endmodule
