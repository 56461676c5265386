// Small event FIFO in flops with a show-ahead head
module als_regs_event_fifo #(
    parameter DEPTH = 2,
    parameter POINTER_W = 1,
    parameter WIDTH = 8
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             push,
    input  wire [WIDTH-1:0] push_data,
    input  wire             pop,
    output wire             head_valid,
    output wire [WIDTH-1:0] head_data,
    output wire             full
);

  localparam integer LAST_NUM = DEPTH - 1;
  localparam [POINTER_W-1:0] LAST = LAST_NUM[POINTER_W-1:0];
  localparam integer DEPTH_NUM = DEPTH;
  localparam [POINTER_W:0] FULL_COUNT = DEPTH_NUM[POINTER_W:0];

  reg [WIDTH-1:0] fifo_storage[0:DEPTH-1];
  reg [POINTER_W:0] fifo_count;
  reg [POINTER_W-1:0] fifo_write_pointer;
  reg [POINTER_W-1:0] fifo_read_pointer;

  wire fifo_push = push & ~full;
  wire fifo_pop = pop & head_valid;

  assign head_valid = (fifo_count != {(POINTER_W + 1) {1'b0}});
  assign head_data = fifo_storage[fifo_read_pointer];
  assign full = (fifo_count == FULL_COUNT);

  // Pointers and count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_count <= {(POINTER_W + 1) {1'b0}};
      fifo_write_pointer <= {POINTER_W{1'b0}};
      fifo_read_pointer <= {POINTER_W{1'b0}};
    end else begin
      if (fifo_push) begin
        fifo_write_pointer <= (fifo_write_pointer == LAST) ? {POINTER_W{1'b0}} : fifo_write_pointer + 1'b1;
      end
      if (fifo_pop) begin
        fifo_read_pointer <= (fifo_read_pointer == LAST) ? {POINTER_W{1'b0}} : fifo_read_pointer + 1'b1;
      end
      if (fifo_push && !fifo_pop) begin
        fifo_count <= fifo_count + 1'b1;
      end else if (fifo_pop && !fifo_push) begin
        fifo_count <= fifo_count - 1'b1;
      end
    end
  end

  // Storage
  always @(posedge clk) begin
    if (fifo_push) begin
      fifo_storage[fifo_write_pointer] <= push_data;
    end
  end

endmodule
