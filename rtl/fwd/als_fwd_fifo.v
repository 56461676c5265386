// Small synchronous FIFO in flops with an occupancy count. The head is
// valid whenever the count is not zero; a pop of an empty FIFO is ignored.
module als_fwd_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 8,
    parameter CNT_W = 4
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             push,
    input  wire [WIDTH-1:0] push_data,
    input  wire             pop,
    output wire             head_valid,
    output wire [WIDTH-1:0] head_data,
    output reg  [CNT_W-1:0] count
);

  localparam PTR_W = CNT_W - 1;

  reg [WIDTH-1:0] fifo_mem[0:DEPTH-1];
  reg [PTR_W-1:0] fifo_rd_ptr;
  reg [PTR_W-1:0] fifo_wr_ptr;

  wire fifo_pop = pop & head_valid;

  assign head_valid = (count != {CNT_W{1'b0}});
  assign head_data  = fifo_mem[fifo_rd_ptr];

  always @(posedge clk) begin
    if (push) begin
      fifo_mem[fifo_wr_ptr] <= push_data;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_rd_ptr <= {PTR_W{1'b0}};
      fifo_wr_ptr <= {PTR_W{1'b0}};
      count       <= {CNT_W{1'b0}};
    end else begin
      if (push) begin
        fifo_wr_ptr <= fifo_wr_ptr + 1'b1;
      end
      if (fifo_pop) begin
        fifo_rd_ptr <= fifo_rd_ptr + 1'b1;
      end
      count <= count + {{(CNT_W - 1) {1'b0}}, push} - {{(CNT_W - 1) {1'b0}}, fifo_pop};
    end
  end

endmodule
