// Receive packer shared by the 1G and 10G MACs. It turns the byte stream
// of a frame into FIFO beats: a header beat with the start-of-frame time,
// full data beats, and an end beat with the byte count and error code.
// The last four bytes are held back until the frame ends, so the FCS
// never leaves the packer.
module als_mac_rx_pack #(
    parameter LANES = 8
) (
    clk,
    rst_n,
    sof,
    sof_time,
    push,
    push_data,
    push_count,
    eof,
    eof_symbol,
    eof_fcs_ok,
    wr_valid,
    wr_ready,
    wr_data,
    wr_flush
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_port.vh"

  input wire clk;
  input wire rst_n;
  input wire sof;
  input wire [TIME_W-1:0] sof_time;
  input wire push;
  input wire [LANES*8-1:0] push_data;
  input wire [3:0] push_count;
  input wire eof;
  input wire eof_symbol;
  input wire eof_fcs_ok;
  output wire wr_valid;
  input wire wr_ready;
  output reg [RXB_W-1:0] wr_data;
  input wire wr_flush;

  localparam BUF_BYTES = RXP_HOLD_BYTES + LANES - 1;
  localparam BUF_W = BUF_BYTES * 8;

  localparam PK_IDLE = 2'd0;
  localparam PK_FRAME = 2'd1;
  localparam PK_END = 2'd2;
  localparam PK_DROP = 2'd3;

  reg     [            1:0] pack_state;
  reg     [      BUF_W-1:0] pack_buf;
  reg     [RXP_COUNT_W-1:0] pack_count;
  reg     [RXP_TOTAL_W-1:0] pack_total;
  reg                       pack_symbol;
  reg                       pack_fcs_ok;
  reg                       end_valid;
  reg     [      RXB_W-1:0] end_data;

  reg     [    LANES*8-1:0] push_masked;
  wire    [      BUF_W-1:0] ins_buf;
  wire    [RXP_COUNT_W-1:0] ins_count;
  wire    [RXP_TOTAL_W-1:0] ins_total;
  wire                      ins_giant;
  wire                      ins_pop;
  wire    [            2:0] tail_count;
  reg     [  RXB_ERR_W-1:0] tail_err;
  wire    [      RXB_W-1:0] tail_beat;
  wire    [      RXB_W-1:0] head_beat;
  wire    [      RXB_W-1:0] pop_beat;
  wire    [      RXB_W-1:0] giant_beat;
  wire    [      RXB_W-1:0] abort_beat;
  reg                       want;
  integer                   lane;

  // Byte insert and pop
  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      push_masked[lane*8+:8] = (lane < push_count) ? push_data[lane*8+:8] : 8'd0;
    end
  end

  assign ins_buf = pack_buf | ({{BUF_W - LANES * 8{1'b0}}, push_masked} << {pack_count, 3'b000});
  assign ins_count = pack_count + {1'b0, push_count};
  assign ins_total = pack_total + {{RXP_TOTAL_W - 4{1'b0}}, push_count};
  assign ins_giant = push & (ins_total > MAX_FRAME_WIRE);
  assign ins_pop = push & (ins_count >= RXP_HOLD_BYTES);

  // Beats
  assign tail_count = pack_count[2:0] - 3'd4;

  always @(*) begin
    if (pack_symbol) begin
      tail_err = RXERR_SYMBOL;
    end else if (pack_total < MIN_FRAME_WIRE) begin
      tail_err = RXERR_RUNT;
    end else if (!pack_fcs_ok) begin
      tail_err = RXERR_FCS;
    end else begin
      tail_err = RXERR_NONE;
    end
  end

  assign head_beat  = {RXERR_NONE, 1'b0, 1'b1, 3'd0, sof_time};
  assign pop_beat   = {RXERR_NONE, 1'b0, 1'b0, 3'd0, ins_buf[63:0]};
  assign tail_beat  = {tail_err, 1'b1, 1'b0, tail_count, pack_buf[63:0]};
  assign giant_beat = {RXERR_GIANT, 1'b1, 1'b0, 3'd0, pack_buf[63:0]};
  assign abort_beat = {RXERR_ABORT, 1'b1, 1'b0, 3'd0, pack_buf[63:0]};

  // Write select: a beat goes out only when the FIFO takes it, because
  // the wire cannot wait.
  always @(*) begin
    want    = 1'b0;
    wr_data = end_data;
    if (end_valid) begin
      want = 1'b1;
    end else begin
      case (pack_state)
        PK_IDLE: begin
          want    = sof;
          wr_data = head_beat;
        end
        PK_FRAME: begin
          want    = ins_pop & ~ins_giant;
          wr_data = pop_beat;
        end
        PK_END: begin
          want    = 1'b1;
          wr_data = tail_beat;
        end
        default: begin
          want = 1'b0;
        end
      endcase
    end
  end

  assign wr_valid = want & wr_ready;

  // Frame state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_state  <= PK_IDLE;
      pack_buf    <= {BUF_W{1'b0}};
      pack_count  <= {RXP_COUNT_W{1'b0}};
      pack_total  <= {RXP_TOTAL_W{1'b0}};
      pack_symbol <= 1'b0;
      pack_fcs_ok <= 1'b0;
      end_valid   <= 1'b0;
      end_data    <= {RXB_W{1'b0}};
    end else begin
      if (end_valid & (wr_ready | wr_flush)) begin
        end_valid <= 1'b0;
      end

      case (pack_state)
        PK_IDLE: begin
          // a 10G start in lane 4 brings its first bytes with it
          if (sof) begin
            pack_buf    <= {{BUF_W - LANES * 8{1'b0}}, push ? push_masked : {LANES * 8{1'b0}}};
            pack_count  <= push ? {1'b0, push_count} : {RXP_COUNT_W{1'b0}};
            pack_total  <= push ? {{RXP_TOTAL_W - 4{1'b0}}, push_count} : {RXP_TOTAL_W{1'b0}};
            pack_symbol <= eof_symbol;
            pack_fcs_ok <= eof_fcs_ok;
            if (!end_valid & wr_ready) begin
              pack_state <= eof ? PK_END : PK_FRAME;
            end else begin
              pack_state <= eof ? PK_IDLE : PK_DROP;
            end
          end
        end

        PK_FRAME: begin
          if (wr_flush) begin
            pack_state <= eof ? PK_IDLE : PK_DROP;
          end else if (ins_giant) begin
            end_valid  <= 1'b1;
            end_data   <= giant_beat;
            pack_state <= eof ? PK_IDLE : PK_DROP;
          end else if (ins_pop & ~wr_ready) begin
            end_valid  <= 1'b1;
            end_data   <= abort_beat;
            pack_state <= eof ? PK_IDLE : PK_DROP;
          end else begin
            if (push) begin
              pack_total <= ins_total;
              if (ins_pop) begin
                pack_buf   <= ins_buf >> 64;
                pack_count <= ins_count - 5'd8;
              end else begin
                pack_buf   <= ins_buf;
                pack_count <= ins_count;
              end
            end
            if (eof) begin
              pack_symbol <= eof_symbol;
              pack_fcs_ok <= eof_fcs_ok;
              pack_state  <= PK_END;
            end
          end
        end

        PK_END: begin
          if (!wr_ready & !wr_flush) begin
            end_valid <= 1'b1;
            end_data  <= tail_beat;
          end
          pack_state <= PK_IDLE;
        end

        default: begin
          if (eof) begin
            pack_state <= PK_IDLE;
          end
        end
      endcase
    end
  end

endmodule
