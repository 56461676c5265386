// Finished schedule events on their way out. An entry with a launch
// request waits until every reference count written before it has been
// taken by the buffer manager, so egress never returns a reference of a
// frame whose count is not yet in the frame table.
module als_rfilt_event_queue (
    clk,
    rst_n,
    push,
    push_launch,
    push_request,
    refs_ahead,
    ref_taken,
    launch_request_valid,
    launch_request_ready,
    launch_request_data,
    event_done_valid,
    event_done_port,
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
  input wire [TTQ_W-1:0] push_request;
  input wire [RF_FIFO_COUNT_W-1:0] refs_ahead;
  input wire ref_taken;
  output wire launch_request_valid;
  input wire launch_request_ready;
  output wire [TTQ_W-1:0] launch_request_data;
  output wire event_done_valid;
  output wire [PORT_W-1:0] event_done_port;
  output reg [RF_FIFO_COUNT_W-1:0] count;

  localparam POINTER_W = RF_FIFO_COUNT_W - 1;

  reg [TTQ_W-1:0] queue_request[0:RF_EVENT_QUEUE_DEPTH-1];
  reg [RF_EVENT_QUEUE_DEPTH-1:0] queue_launch;
  reg [RF_FIFO_COUNT_W-1:0] queue_refs_ahead[0:RF_EVENT_QUEUE_DEPTH-1];
  reg [POINTER_W-1:0] read_pointer;
  reg [POINTER_W-1:0] write_pointer;
  integer i;

  wire head_valid = count != {RF_FIFO_COUNT_W{1'b0}};
  wire head_launch = queue_launch[read_pointer];
  wire head_clear = queue_refs_ahead[read_pointer] == {RF_FIFO_COUNT_W{1'b0}};

  assign launch_request_valid = head_valid & head_launch & head_clear;
  assign launch_request_data = queue_request[read_pointer];
  assign event_done_valid = head_valid & (!head_launch | (head_clear & launch_request_ready));
  assign event_done_port = queue_request[read_pointer][TTQ_PORT_LSB+:PORT_W];

  always @(posedge clk) begin
    if (push) begin
      queue_request[write_pointer] <= push_request;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pointer <= {POINTER_W{1'b0}};
      write_pointer <= {POINTER_W{1'b0}};
      count <= {RF_FIFO_COUNT_W{1'b0}};
      queue_launch <= {RF_EVENT_QUEUE_DEPTH{1'b0}};
      for (i = 0; i < RF_EVENT_QUEUE_DEPTH; i = i + 1) begin
        queue_refs_ahead[i] <= {RF_FIFO_COUNT_W{1'b0}};
      end
    end else begin
      for (i = 0; i < RF_EVENT_QUEUE_DEPTH; i = i + 1) begin
        if (push && write_pointer == i[POINTER_W-1:0]) begin
          queue_launch[i] <= push_launch;
          queue_refs_ahead[i] <= refs_ahead;
        end else if (ref_taken && queue_refs_ahead[i] != {RF_FIFO_COUNT_W{1'b0}}) begin
          queue_refs_ahead[i] <= queue_refs_ahead[i] - 1'b1;
        end
      end
      if (push) begin
        write_pointer <= write_pointer + 1'b1;
      end
      if (event_done_valid) begin
        read_pointer <= read_pointer + 1'b1;
      end
      count <= count + {{(RF_FIFO_COUNT_W - 1) {1'b0}}, push} -
          {{(RF_FIFO_COUNT_W - 1) {1'b0}}, event_done_valid};
    end
  end

endmodule
