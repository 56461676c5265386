// Single-port RAM wrapper: one read or one write per cycle, read data
// one cycle after the address, held until the next read.
//
// With ALS_ASAP7_MACROS defined, an array of more than 4,096 bits is built
// from ASAP7 single-port macros. Banks of macros cover the depth and the
// macros of a bank sit side by side across the width. The read side keeps
// the bank of the last read and a copy of the last read data, because the
// macro output is not defined after a write or an idle cycle. Smaller
// arrays, and every array in the default build, are flops.
module als_ram_sp #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 32,
    parameter ADDR_W = 8
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output reg  [ WIDTH-1:0] rdata
);

  // Macro shapes
  // Kinds: 0 fakeram7_256x256, 1 fakeram_256x128, 2 fakeram_256x64,
  // 3 fakeram7_256x32, 4 fakeram7_2048x39. The cost is the LEF footprint
  // with the 2 um placement halo on every side, in square micrometres.
  localparam KINDS = 5;

  function integer kind_depth;
    input integer kind;
    begin
      case (kind)
        4: kind_depth = 2048;
        default: kind_depth = 256;
      endcase
    end
  endfunction

  function integer kind_width;
    input integer kind;
    begin
      case (kind)
        0: kind_width = 256;
        1: kind_width = 128;
        2: kind_width = 64;
        3: kind_width = 32;
        default: kind_width = 39;
      endcase
    end
  endfunction

  function integer kind_area;
    input integer kind;
    begin
      case (kind)
        0: kind_area = 3278;
        1: kind_area = 1823;
        2: kind_area = 953;
        3: kind_area = 569;
        default: kind_area = 4151;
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
        if (en) begin
          if (we) begin
            mem[addr] <= wdata;
          end else begin
            rdata <= mem[addr];
          end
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

      // Address split
      // The bank field keeps every bit above the row, so an address past
      // the last bank enables no macro.
      wire [ADDR_W+ROW_W:0] addr_full = {{(ROW_W + 1) {1'b0}}, addr};
      wire [ROW_W-1:0] row = addr_full[ROW_W-1:0];
      wire [ADDR_W:0] bank = addr_full[ADDR_W+ROW_W:ROW_W];
      wire read = en && !we;

      // Padded write data
      wire [LINE_W-1:0] line_wdata;
      if (PAD_W > 0) begin : g_pad
        assign line_wdata = {{PAD_W{1'b0}}, wdata};
      end else begin : g_nopad
        assign line_wdata = wdata;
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
        wire bank_en = en && (bank == BANK_ID);
        wire [LINE_W-1:0] line_rdata;

        for (col_i = 0; col_i < COLS; col_i = col_i + 1) begin : g_col
          wire [TILE_WIDTH-1:0] tile_wdata = line_wdata[col_i*TILE_WIDTH+:TILE_WIDTH];
          wire [TILE_WIDTH-1:0] tile_rdata;
          assign line_rdata[col_i*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

          case (KIND)
            0: begin : g_tile
              fakeram7_256x256 u_macro (
                  .clk    (clk),
                  .ce_in  (bank_en),
                  .we_in  (we),
                  .addr_in(row),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            1: begin : g_tile
              fakeram_256x128 u_macro (
                  .clk    (clk),
                  .ce_in  (bank_en),
                  .we_in  (we),
                  .addr_in(row),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            2: begin : g_tile
              fakeram_256x64 u_macro (
                  .clk    (clk),
                  .ce_in  (bank_en),
                  .we_in  (we),
                  .addr_in(row),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            3: begin : g_tile
              fakeram7_256x32 u_macro (
                  .clk    (clk),
                  .ce_in  (bank_en),
                  .we_in  (we),
                  .addr_in(row),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            default:
            begin : g_tile
              fakeram7_2048x39 u_macro (
                  .clk    (clk),
                  .ce_in  (bank_en),
                  .we_in  (we),
                  .addr_in(row),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
          endcase
        end

        assign bank_rdata[bank_i] = line_rdata;
      end

      // Read side
      // These flops have no reset, so read data is unknown until the first
      // read, as in the flop build.
      reg read_q;
      reg [BANK_W-1:0] bank_q;
      reg [WIDTH-1:0] hold_q;
      /* verilator lint_off UNUSEDSIGNAL */
      wire [LINE_W-1:0] read_line = bank_rdata[bank_q];
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        read_q <= read;
        if (read) begin
          bank_q <= bank[BANK_W-1:0];
        end
        if (read_q && !read) begin
          hold_q <= read_line[WIDTH-1:0];
        end
      end

      always @(*) begin
        rdata = read_q ? read_line[WIDTH-1:0] : hold_q;
      end

    end
  endgenerate

endmodule
