// Small event FIFO in flops with a show-ahead head
module als_regs_event_fifo #(
    parameter DEPTH = 2,
    parameter PTR_W = 1,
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
  localparam [PTR_W-1:0] LAST = LAST_NUM[PTR_W-1:0];
  localparam integer DEPTH_NUM = DEPTH;
  localparam [PTR_W:0] FULL_COUNT = DEPTH_NUM[PTR_W:0];

  reg [WIDTH-1:0] fifo_mem[0:DEPTH-1];
  reg [PTR_W:0] fifo_count;
  reg [PTR_W-1:0] fifo_wr_ptr;
  reg [PTR_W-1:0] fifo_rd_ptr;

  wire fifo_push = push & ~full;
  wire fifo_pop = pop & head_valid;

  assign head_valid = (fifo_count != {(PTR_W + 1) {1'b0}});
  assign head_data = fifo_mem[fifo_rd_ptr];
  assign full = (fifo_count == FULL_COUNT);

  // Pointers and count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_count  <= {(PTR_W + 1) {1'b0}};
      fifo_wr_ptr <= {PTR_W{1'b0}};
      fifo_rd_ptr <= {PTR_W{1'b0}};
    end else begin
      if (fifo_push) begin
        fifo_wr_ptr <= (fifo_wr_ptr == LAST) ? {PTR_W{1'b0}} : fifo_wr_ptr + 1'b1;
      end
      if (fifo_pop) begin
        fifo_rd_ptr <= (fifo_rd_ptr == LAST) ? {PTR_W{1'b0}} : fifo_rd_ptr + 1'b1;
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
      fifo_mem[fifo_wr_ptr] <= push_data;
    end
  end

endmodule
