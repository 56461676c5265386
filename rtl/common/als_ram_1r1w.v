// Two-port RAM wrapper with one read and one write port on one clock.
// Read data follows the address by one cycle. A read of the address
// written in the same cycle returns the old contents, so callers that
// need the new value keep their own bypass.
module als_ram_1r1w #(
    parameter DEPTH = 256,
    parameter WIDTH = 32,
    parameter ADDR_W = 8
) (
    input  wire              clk,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output reg  [ WIDTH-1:0] rd_data,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (rd_en) begin
      rd_data <= mem[rd_addr];
    end
    if (wr_en) begin
      mem[wr_addr] <= wr_data;
    end
  end

endmodule
