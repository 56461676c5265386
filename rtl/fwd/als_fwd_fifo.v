// Small synchronous FIFO in flops with an occupancy count. The head is
// valid whenever the count is not zero; a pop of an empty FIFO is ignored.
module als_fwd_fifo #(
    parameter WIDTH   = 8,
    parameter DEPTH   = 8,
    parameter COUNT_W = 4
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               push,
    input  wire [  WIDTH-1:0] push_data,
    input  wire               pop,
    output wire               head_valid,
    output wire [  WIDTH-1:0] head_data,
    output reg  [COUNT_W-1:0] count
);

  localparam POINTER_W = COUNT_W - 1;

  reg [WIDTH-1:0] storage[0:DEPTH-1];
  reg [POINTER_W-1:0] read_pointer;
  reg [POINTER_W-1:0] write_pointer;

  wire pop_taken = pop & head_valid;

  assign head_valid = (count != {COUNT_W{1'b0}});
  assign head_data  = storage[read_pointer];

  always @(posedge clk) begin
    if (push) begin
      storage[write_pointer] <= push_data;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pointer  <= {POINTER_W{1'b0}};
      write_pointer <= {POINTER_W{1'b0}};
      count         <= {COUNT_W{1'b0}};
    end else begin
      if (push) begin
        write_pointer <= write_pointer + 1'b1;
      end
      if (pop_taken) begin
        read_pointer <= read_pointer + 1'b1;
      end
      count <= count + {{(COUNT_W - 1) {1'b0}}, push} - {{(COUNT_W - 1) {1'b0}}, pop_taken};
    end
  end

endmodule
