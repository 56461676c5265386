// Both RAM wrappers at one shape, for the RAM unit tests
module tb_ram #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 32,
    parameter ADDR_W = 8
) (
    input  wire              clk,
    input  wire              sp_en,
    input  wire              sp_we,
    input  wire [ADDR_W-1:0] sp_addr,
    input  wire [ WIDTH-1:0] sp_wdata,
    output wire [ WIDTH-1:0] sp_rdata,
    input  wire              tp_rd_en,
    input  wire [ADDR_W-1:0] tp_rd_addr,
    output wire [ WIDTH-1:0] tp_rd_data,
    input  wire              tp_wr_en,
    input  wire [ADDR_W-1:0] tp_wr_addr,
    input  wire [ WIDTH-1:0] tp_wr_data
);

  als_ram_sp #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_sp (
      .clk  (clk),
      .en   (sp_en),
      .we   (sp_we),
      .addr (sp_addr),
      .wdata(sp_wdata),
      .rdata(sp_rdata)
  );

  als_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_tp (
      .clk    (clk),
      .rd_en  (tp_rd_en),
      .rd_addr(tp_rd_addr),
      .rd_data(tp_rd_data),
      .wr_en  (tp_wr_en),
      .wr_addr(tp_wr_addr),
      .wr_data(tp_wr_data)
  );

endmodule
