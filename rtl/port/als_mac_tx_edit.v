// Transmit frame editor shared by the 1G and 10G MACs. It takes the
// header beat off the FIFO, holds the frame until the MAC starts it, and
// hands out the data words with the copy kind and the transparent-clock
// field rewritten, padded with zero words up to the minimum frame. The
// FIFO head serves as a one-word lookahead, so the 64-bit add on a field
// that straddles two words is done in one pass. The next header is taken
// with the last word, so that a 10G frame can start two words after the
// last word of the frame before.
module als_mac_tx_edit #(
    parameter LEVEL_W = 7
) (
    clk,
    rst_n,
    fifo_valid,
    fifo_ready,
    fifo_data,
    fifo_level,
    fifo_flush,
    fifo_mark,
    header_valid,
    header_word,
    start,
    start_time,
    drop,
    word_valid,
    word_data,
    word_bytes,
    word_last,
    word_ready
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_port.vh"

  input wire clk;
  input wire rst_n;
  input wire fifo_valid;
  output wire fifo_ready;
  input wire [TXB_W-1:0] fifo_data;
  input wire [LEVEL_W-1:0] fifo_level;
  input wire fifo_flush;
  input wire fifo_mark;
  output wire header_valid;
  output reg [TXB_DATA_W-1:0] header_word;
  input wire start;
  input wire [TIME_W-1:0] start_time;
  input wire drop;
  output wire word_valid;
  output reg [63:0] word_data;
  output reg [2:0] word_bytes;
  output wire word_last;
  input wire word_ready;

  localparam EDIT_HEADER = 2'd0;
  localparam EDIT_HELD = 2'd1;
  localparam EDIT_STREAM = 2'd2;
  localparam EDIT_DISCARD = 2'd3;

  // Field positions inside the frame words
  localparam TAG_WORD = 1;
  localparam TAG_WORD_VLAN = 2;
  localparam TAG_KIND_POS = 55;
  localparam TAG_KIND_POS_VLAN = 23;
  localparam CLOCK_FIELD_WORD = 3;
  localparam CLOCK_FIELD_WORD_VLAN = 4;

  reg     [                1:0] edit_state;
  reg                           current_valid;
  reg     [               63:0] current_data;
  reg     [                2:0] current_bytes;
  reg                           current_last;
  reg                           current_pad;
  reg     [TX_WORD_INDEX_W-1:0] current_index;
  reg     [         TIME_W-1:0] edit_time;
  reg     [               31:0] clock_field_low;

  wire                          header_tag_set;
  wire                          header_tag_kind;
  wire                          header_clock_add;
  wire                          header_vlan;
  wire                          head_is_header;
  wire                          consume;
  wire                          load;
  wire                          next_header;
  wire                          need_lookahead;
  wire    [               63:0] clock_field_window;
  wire    [               63:0] clock_field_split;
  wire    [               63:0] clock_field_whole;
  wire                          pad_follows;
  wire                          pad_last_short;
  reg     [               63:0] word_edited;
  reg     [                7:0] word_lanes;
  integer                       lane;

  // Eight bytes of a little-endian word read as a big-endian field
  function [63:0] swap_bytes;
    input [63:0] value;
    begin
      swap_bytes = {
        value[7:0],
        value[15:8],
        value[23:16],
        value[31:24],
        value[39:32],
        value[47:40],
        value[55:48],
        value[63:56]
      };
    end
  endfunction

  assign header_tag_set = header_word[TXH_TAG_SET_BIT];
  assign header_tag_kind = header_word[TXH_TAG_KIND_BIT];
  assign header_clock_add = header_word[TXH_TC_ADD_BIT];
  assign header_vlan = header_word[TXH_VLAN_BIT];
  assign head_is_header = fifo_data[TXB_HDR_BIT];

  // Word flow
  assign consume = word_valid & word_ready;
  assign load = fifo_valid & (((edit_state == EDIT_HELD) & ~current_valid) |
                             ((edit_state == EDIT_STREAM) & (~current_valid | consume) & ~current_last));
  assign next_header = (edit_state == EDIT_STREAM) & consume & word_last & fifo_valid & head_is_header;
  assign fifo_ready = (edit_state == EDIT_HEADER) | (edit_state == EDIT_DISCARD) | load | next_header;
  assign need_lookahead = header_clock_add & ~header_vlan & (current_index == CLOCK_FIELD_WORD) & ~current_last;

  // A frame shorter than TX_START_BEATS data beats starts once all of it
  // is in hand
  assign header_valid = (edit_state == EDIT_HELD) & current_valid & ((fifo_level >= TX_START_BEATS - 1) | current_last | fifo_mark);
  assign word_valid = (edit_state == EDIT_STREAM) & current_valid & (~need_lookahead | fifo_valid);

  // Padding: the last stored word before word 7 is followed by zero
  // words, and a last word 7 of fewer than 4 bytes is stretched to 4
  assign pad_follows = current_last & (current_index < TX_PAD_LAST_WORD);
  assign pad_last_short = current_last & (current_index == TX_PAD_LAST_WORD) & (current_bytes != 3'd0) & (current_bytes < TX_PAD_LAST_BYTES);
  assign word_last = current_last & ~pad_follows;

  always @(*) begin
    if (pad_follows) begin
      word_bytes = 3'd0;
    end else if (pad_last_short) begin
      word_bytes = TX_PAD_LAST_BYTES;
    end else begin
      word_bytes = current_bytes;
    end
  end

  // Field edits
  // The field spans the upper half of word 3 and the lower half of the
  // FIFO head, or all of word 4 behind a VLAN tag.
  assign clock_field_window = {fifo_data[31:0], current_data[63:32]};
  assign clock_field_split  = swap_bytes(swap_bytes(clock_field_window) + edit_time);
  assign clock_field_whole  = swap_bytes(swap_bytes(current_data) + edit_time);

  always @(*) begin
    word_edited = current_data;
    if (header_tag_set & ~current_pad) begin
      if (!header_vlan & (current_index == TAG_WORD)) begin
        word_edited[TAG_KIND_POS] = header_tag_kind;
      end
      if (header_vlan & (current_index == TAG_WORD_VLAN)) begin
        word_edited[TAG_KIND_POS_VLAN] = header_tag_kind;
      end
    end
    if (header_clock_add & ~current_pad) begin
      if (!header_vlan & (current_index == CLOCK_FIELD_WORD)) begin
        word_edited[63:32] = clock_field_split[31:0];
      end
      if (!header_vlan & (current_index == CLOCK_FIELD_WORD_VLAN)) begin
        word_edited[31:0] = clock_field_low;
      end
      if (header_vlan & (current_index == CLOCK_FIELD_WORD_VLAN)) begin
        word_edited = clock_field_whole;
      end
    end
  end

  // Bytes past the end of a last word are zero, because padding may
  // follow them
  always @(*) begin
    for (lane = 0; lane < 8; lane = lane + 1) begin
      word_lanes[lane] = ~current_last | (current_bytes == 3'd0) | (lane < current_bytes);
      word_data[lane*8+:8] = word_lanes[lane] ? word_edited[lane*8+:8] : 8'd0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edit_state      <= EDIT_HEADER;
      header_word     <= {TXB_DATA_W{1'b0}};
      current_valid   <= 1'b0;
      current_data    <= 64'd0;
      current_bytes   <= 3'd0;
      current_last    <= 1'b0;
      current_pad     <= 1'b0;
      current_index   <= {TX_WORD_INDEX_W{1'b0}};
      edit_time       <= {TIME_W{1'b0}};
      clock_field_low <= 32'd0;
    end else if (fifo_flush) begin
      edit_state <= EDIT_HEADER;
      current_valid <= 1'b0;
    end else begin
      if (load) begin
        current_valid <= 1'b1;
        current_data  <= fifo_data[63:0];
        current_bytes <= fifo_data[TXB_NB_LSB+:TXB_NB_W];
        current_last  <= fifo_data[TXB_EOF_BIT];
        current_pad   <= 1'b0;
      end else if (consume & pad_follows) begin
        current_data  <= 64'd0;
        current_bytes <= (current_index == TX_PAD_LAST_WORD - 1) ? TX_PAD_LAST_BYTES : 3'd0;
        current_pad   <= 1'b1;
      end else if (consume) begin
        current_valid <= 1'b0;
      end
      if (consume & (current_index != {TX_WORD_INDEX_W{1'b1}})) begin
        current_index <= current_index + 1'b1;
      end
      if (consume & need_lookahead) begin
        clock_field_low <= clock_field_split[63:32];
      end

      case (edit_state)
        EDIT_HEADER: begin
          if (fifo_valid & head_is_header) begin
            header_word <= fifo_data[63:0];
            edit_state <= EDIT_HELD;
            current_index <= {TX_WORD_INDEX_W{1'b0}};
          end
        end
        EDIT_HELD: begin
          if (start) begin
            edit_time  <= start_time;
            edit_state <= EDIT_STREAM;
          end
        end
        EDIT_STREAM: begin
          if (drop) begin
            current_valid <= 1'b0;
            edit_state <= (current_valid & current_last) ? EDIT_HEADER : EDIT_DISCARD;
          end else if (next_header) begin
            header_word   <= fifo_data[63:0];
            edit_state    <= EDIT_HELD;
            current_index <= {TX_WORD_INDEX_W{1'b0}};
          end else if (consume & word_last) begin
            edit_state <= EDIT_HEADER;
          end
        end
        default: begin
          if (fifo_valid & fifo_data[TXB_EOF_BIT]) begin
            edit_state <= EDIT_HEADER;
          end
        end
      endcase
    end
  end

endmodule
