// Command FIFO of the queue manager, kept as a shift register so that the
// head command is always entry 0 and is read without a select. A command
// is written in its admission cycle whether or not a copy was granted, and
// only a push keeps it. The fill takes in a push one cycle after it.
module als_qm_command_fifo #(
    parameter WIDTH    = 45,
    parameter DEPTH    = 8,
    parameter COUNT_W  = 4,
    parameter MASK_LSB = 34,
    parameter MASK_W   = 11
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               write,
    input  wire [  WIDTH-1:0] write_data,
    input  wire               push,
    input  wire               pop,
    input  wire               head_update,
    input  wire [ MASK_W-1:0] head_mask,
    output wire [  WIDTH-1:0] head,
    output wire [COUNT_W-1:0] fill
);

  reg [WIDTH-1:0] storage[0:DEPTH-1];
  reg [COUNT_W-1:0] count;
  reg pushed;

  assign fill = count + {{(COUNT_W - 1) {1'b0}}, pushed};
  assign head = storage[0];

  genvar g;
  generate
    for (g = 0; g < DEPTH; g = g + 1) begin : g_entry
      localparam [COUNT_W-1:0] INDEX = g;
      localparam [COUNT_W-1:0] INDEX_NEXT = g + 1;

      // A write lands behind the entries left after this cycle's pop
      wire write_here = write & (pop ? (fill == INDEX_NEXT) : (fill == INDEX));
      wire [WIDTH-1:0] shifted;
      if (g < DEPTH - 1) begin : g_shift
        assign shifted = storage[g+1];
      end else begin : g_last
        assign shifted = storage[g];
      end

      always @(posedge clk) begin
        if (write_here) begin
          storage[g] <= write_data;
        end else if (pop) begin
          storage[g] <= shifted;
        end else if (head_update && g == 0) begin
          storage[g][MASK_LSB+:MASK_W] <= head_mask;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count  <= {COUNT_W{1'b0}};
      pushed <= 1'b0;
    end else begin
      count  <= fill - {{(COUNT_W - 1) {1'b0}}, pop};
      pushed <= push;
    end
  end

endmodule
