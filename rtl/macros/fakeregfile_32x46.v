// Simulation model of the ASAP7 two-port macro fakeregfile_32x46
module fakeregfile_32x46 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 4:0] raddr_in,
    output reg  [45:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 4:0] waddr_in,
    input  wire [45:0] wdata_in,
    input  wire [45:0] wmask_in
);

  reg [45:0] mem[0:31];

  // A mask bit of one writes its data bit
  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // The views define no output for an idle cycle or for a read of the row
  // written at the same edge, so the model drives unknowns there. The
  // collision check assumes that rclk and wclk are one clock.
  always @(posedge rclk) begin
    if (ren_in && !(wen_in && (raddr_in == waddr_in))) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= {46{1'bx}};
    end
  end

endmodule
