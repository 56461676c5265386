// Two-port RAM wrapper with one read and one write port on one clock.
// Read data follows the address by one cycle and is held until the next
// read. A read of the address written in the same cycle returns the old
// contents, so callers that need the new value keep their own bypass.
//
// With ALS_ASAP7_MACROS defined, an array of more than 4,096 bits is built
// from ASAP7 fakeregfile macros, the only two-port macros of the platform.
// Banks cover the depth and the macros of a bank sit side by side across
// the width. Writes reach the macros one cycle late, and a read of the
// address in that delayed write takes the data from the write register,
// so no macro is ever asked for a row that it writes in the same cycle.
module als_ram_1r1w #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 32,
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

  // Macro shapes
  // Kinds: 0 fakeregfile_128x64, 1 fakeregfile_64x64, 2 fakeregfile_32x46.
  // The cost is the LEF footprint with the 2 um placement halo on every
  // side, in square micrometres.
  localparam KINDS = 3;

  function integer kind_depth;
    input integer kind;
    begin
      case (kind)
        0: kind_depth = 128;
        1: kind_depth = 64;
        default: kind_depth = 32;
      endcase
    end
  endfunction

  function integer kind_width;
    input integer kind;
    begin
      case (kind)
        2: kind_width = 46;
        default: kind_width = 64;
      endcase
    end
  endfunction

  function integer kind_area;
    input integer kind;
    begin
      case (kind)
        0: kind_area = 465;
        1: kind_area = 396;
        default: kind_area = 210;
      endcase
    end
  endfunction

  `include "als_ram_tiling.vh"

`ifdef ALS_ASAP7_MACROS
  localparam USE_MACROS = (DEPTH * WIDTH > 4096);
`else
  localparam USE_MACROS = 0;
`endif

  generate
    if (!USE_MACROS) begin : g_flops

      reg [WIDTH-1:0] mem[0:DEPTH-1];

      always @(posedge clk) begin
        if (rd_en) begin
          rd_data <= mem[rd_addr];
        end
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
      end

    end else begin : g_macros

      localparam KIND = best_kind(DEPTH, WIDTH);
      localparam TILE_DEPTH = kind_depth(KIND);
      localparam TILE_WIDTH = kind_width(KIND);
      localparam ROW_W = $clog2(TILE_DEPTH);
      localparam BANKS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
      localparam COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
      localparam BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
      localparam LINE_W = COLS * TILE_WIDTH;
      localparam PAD_W = LINE_W - WIDTH;
      localparam [LINE_W-1:0] LINE_MASK = {LINE_W{1'b1}} >> PAD_W;

      // Delayed write
      // These flops have no reset. A write that they hold at power-up lands
      // at the first clock edge, ahead of every real write.
      reg write_q;
      reg [ADDR_W-1:0] write_addr_q;
      reg [WIDTH-1:0] write_data_q;

      always @(posedge clk) begin
        write_q <= wr_en;
        if (wr_en) begin
          write_addr_q <= wr_addr;
          write_data_q <= wr_data;
        end
      end

      // Address split
      // The bank field keeps every bit above the row, so an address past
      // the last bank enables no macro.
      wire [ADDR_W+ROW_W:0] rd_full = {{(ROW_W + 1) {1'b0}}, rd_addr};
      wire [ADDR_W+ROW_W:0] wr_full = {{(ROW_W + 1) {1'b0}}, write_addr_q};
      wire [ROW_W-1:0] rd_row = rd_full[ROW_W-1:0];
      wire [ROW_W-1:0] wr_row = wr_full[ROW_W-1:0];
      wire [ADDR_W:0] rd_bank = rd_full[ADDR_W+ROW_W:ROW_W];
      wire [ADDR_W:0] wr_bank = wr_full[ADDR_W+ROW_W:ROW_W];

      // Padded write data
      wire [LINE_W-1:0] line_wdata;
      if (PAD_W > 0) begin : g_pad
        assign line_wdata = {{PAD_W{1'b0}}, write_data_q};
      end else begin : g_nopad
        assign line_wdata = write_data_q;
      end

      // Macro array
      // The read mux has a power-of-two number of inputs, and the spare
      // ones repeat bank 0, so that no index of bank_q reads past the end.
      wire [LINE_W-1:0] bank_rdata[0:(1<<BANK_W)-1];
      genvar bank_i;
      genvar col_i;
      for (bank_i = BANKS; bank_i < (1 << BANK_W); bank_i = bank_i + 1) begin : g_spare
        assign bank_rdata[bank_i] = bank_rdata[0];
      end

      for (bank_i = 0; bank_i < BANKS; bank_i = bank_i + 1) begin : g_bank
        localparam [ADDR_W:0] BANK_ID = bank_i;
        wire bank_ren = rd_en && (rd_bank == BANK_ID);
        wire bank_wen = write_q && (wr_bank == BANK_ID);
        wire [LINE_W-1:0] line_rdata;

        for (col_i = 0; col_i < COLS; col_i = col_i + 1) begin : g_col
          wire [TILE_WIDTH-1:0] tile_wdata = line_wdata[col_i*TILE_WIDTH+:TILE_WIDTH];
          wire [TILE_WIDTH-1:0] tile_wmask = LINE_MASK[col_i*TILE_WIDTH+:TILE_WIDTH];
          wire [TILE_WIDTH-1:0] tile_rdata;
          assign line_rdata[col_i*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

          case (KIND)
            0: begin : g_tile
              fakeregfile_128x64 u_macro (
                  .rclk     (clk),
                  .ren_in   (bank_ren),
                  .raddr_in (rd_row),
                  .rdata_out(tile_rdata),
                  .wclk     (clk),
                  .wen_in   (bank_wen),
                  .waddr_in (wr_row),
                  .wdata_in (tile_wdata),
                  .wmask_in (tile_wmask)
              );
            end
            1: begin : g_tile
              fakeregfile_64x64 u_macro (
                  .rclk     (clk),
                  .ren_in   (bank_ren),
                  .raddr_in (rd_row),
                  .rdata_out(tile_rdata),
                  .wclk     (clk),
                  .wen_in   (bank_wen),
                  .waddr_in (wr_row),
                  .wdata_in (tile_wdata),
                  .wmask_in (tile_wmask)
              );
            end
            default:
            begin : g_tile
              fakeregfile_32x46 u_macro (
                  .rclk     (clk),
                  .ren_in   (bank_ren),
                  .raddr_in (rd_row),
                  .rdata_out(tile_rdata),
                  .wclk     (clk),
                  .wen_in   (bank_wen),
                  .waddr_in (wr_row),
                  .wdata_in (tile_wdata),
                  .wmask_in (tile_wmask)
              );
            end
          endcase
        end

        assign bank_rdata[bank_i] = line_rdata;
      end

      // Read side
      // The side register holds either the bypassed write data or the last
      // read data once the macro output is no longer valid.
      wire bypass = write_q && (rd_addr == write_addr_q);
      reg side_sel_q;
      reg [WIDTH-1:0] side_q;
      reg [BANK_W-1:0] bank_q;
      /* verilator lint_off UNUSEDSIGNAL */
      wire [LINE_W-1:0] read_line = bank_rdata[bank_q];
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        if (rd_en) begin
          side_sel_q <= bypass;
          bank_q <= rd_bank[BANK_W-1:0];
          if (bypass) begin
            side_q <= write_data_q;
          end
        end else if (!side_sel_q) begin
          side_sel_q <= 1'b1;
          side_q <= read_line[WIDTH-1:0];
        end
      end

      always @(*) begin
        rd_data = side_sel_q ? side_q : read_line[WIDTH-1:0];
      end

    end
  endgenerate

endmodule
