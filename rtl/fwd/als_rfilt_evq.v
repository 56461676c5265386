// Finished schedule events on their way out. An entry with a launch
// request waits until every reference count written before it has been
// taken by the buffer manager, so egress never returns a reference of a
// frame whose count is not yet in the frame table.
module als_rfilt_evq (
    clk,
    rst_n,
    push,
    push_launch,
    push_ttq,
    refs_ahead,
    ref_taken,
    ttq_valid,
    ttq_ready,
    ttq_data,
    ev_done_valid,
    ev_done_port,
    count
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_fwd_tables.vh"

  input wire clk;
  input wire rst_n;
  input wire push;
  input wire push_launch;
  input wire [TTQ_W-1:0] push_ttq;
  input wire [RF_FIFO_CNT_W-1:0] refs_ahead;
  input wire ref_taken;
  output wire ttq_valid;
  input wire ttq_ready;
  output wire [TTQ_W-1:0] ttq_data;
  output wire ev_done_valid;
  output wire [PORT_W-1:0] ev_done_port;
  output reg [RF_FIFO_CNT_W-1:0] count;

  localparam PTR_W = RF_FIFO_CNT_W - 1;

  reg [TTQ_W-1:0] evq_ttq[0:RF_EVQ_DEPTH-1];
  reg [RF_EVQ_DEPTH-1:0] evq_launch;
  reg [RF_FIFO_CNT_W-1:0] evq_ahead[0:RF_EVQ_DEPTH-1];
  reg [PTR_W-1:0] evq_rd;
  reg [PTR_W-1:0] evq_wr;
  integer i;

  wire head_valid = count != {RF_FIFO_CNT_W{1'b0}};
  wire head_launch = evq_launch[evq_rd];
  wire head_clear = evq_ahead[evq_rd] == {RF_FIFO_CNT_W{1'b0}};

  assign ttq_valid = head_valid & head_launch & head_clear;
  assign ttq_data = evq_ttq[evq_rd];
  assign ev_done_valid = head_valid & (!head_launch | (head_clear & ttq_ready));
  assign ev_done_port = evq_ttq[evq_rd][TTQ_PORT_LSB+:PORT_W];

  always @(posedge clk) begin
    if (push) begin
      evq_ttq[evq_wr] <= push_ttq;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evq_rd <= {PTR_W{1'b0}};
      evq_wr <= {PTR_W{1'b0}};
      count <= {RF_FIFO_CNT_W{1'b0}};
      evq_launch <= {RF_EVQ_DEPTH{1'b0}};
      for (i = 0; i < RF_EVQ_DEPTH; i = i + 1) begin
        evq_ahead[i] <= {RF_FIFO_CNT_W{1'b0}};
      end
    end else begin
      for (i = 0; i < RF_EVQ_DEPTH; i = i + 1) begin
        if (push && evq_wr == i[PTR_W-1:0]) begin
          evq_launch[i] <= push_launch;
          evq_ahead[i]  <= refs_ahead;
        end else if (ref_taken && evq_ahead[i] != {RF_FIFO_CNT_W{1'b0}}) begin
          evq_ahead[i] <= evq_ahead[i] - 1'b1;
        end
      end
      if (push) begin
        evq_wr <= evq_wr + 1'b1;
      end
      if (ev_done_valid) begin
        evq_rd <= evq_rd + 1'b1;
      end
      count <= count + {{(RF_FIFO_CNT_W - 1) {1'b0}}, push} -
          {{(RF_FIFO_CNT_W - 1) {1'b0}}, ev_done_valid};
    end
  end

endmodule
