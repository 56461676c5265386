// Transmit frame editor shared by the 1G and 10G MACs. It takes the
// header beat off the FIFO, holds the frame until the MAC starts it, and
// hands out the data words with the copy kind and the transparent-clock
// field rewritten. The FIFO head serves as a one-word lookahead, so the
// 64-bit add on a field that straddles two words is done in one pass.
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
    hdr_valid,
    hdr_word,
    start,
    start_time,
    drop,
    word_valid,
    word_data,
    word_nb,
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
  output wire hdr_valid;
  output reg [TXB_DATA_W-1:0] hdr_word;
  input wire start;
  input wire [TIME_W-1:0] start_time;
  input wire drop;
  output wire word_valid;
  output reg [63:0] word_data;
  output wire [2:0] word_nb;
  output wire word_last;
  input wire word_ready;

  localparam ED_HDR = 2'd0;
  localparam ED_HELD = 2'd1;
  localparam ED_STREAM = 2'd2;
  localparam ED_DISCARD = 2'd3;

  // Field positions inside the frame words
  localparam TAG_WORD = 1;
  localparam TAG_WORD_VLAN = 2;
  localparam TAG_KIND_POS = 55;
  localparam TAG_KIND_POS_VLAN = 23;
  localparam TC_WORD = 3;
  localparam TC_WORD_VLAN = 4;

  reg  [          1:0] edit_state;
  reg                  cur_valid;
  reg  [         63:0] cur_data;
  reg  [          2:0] cur_nb;
  reg                  cur_last;
  reg  [TXE_IDX_W-1:0] cur_index;
  reg  [   TIME_W-1:0] edit_time;
  reg  [         31:0] tc_low;

  wire                 hdr_tag_set;
  wire                 hdr_tag_kind;
  wire                 hdr_tc_add;
  wire                 hdr_vlan;
  wire                 head_is_hdr;
  wire                 consume;
  wire                 load;
  wire                 need_ahead;
  wire [         63:0] tc_split_window;
  wire [         63:0] tc_split_new;
  wire [         63:0] tc_whole_new;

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

  assign hdr_tag_set = hdr_word[TXH_TAG_SET_BIT];
  assign hdr_tag_kind = hdr_word[TXH_TAG_KIND_BIT];
  assign hdr_tc_add = hdr_word[TXH_TC_ADD_BIT];
  assign hdr_vlan = hdr_word[TXH_VLAN_BIT];
  assign head_is_hdr = fifo_data[TXB_HDR_BIT];

  // Word flow
  assign consume = word_valid & word_ready;
  assign load = fifo_valid & (((edit_state == ED_HELD) & ~cur_valid) |
                             ((edit_state == ED_STREAM) & (~cur_valid | consume) & ~cur_last));
  assign fifo_ready = (edit_state == ED_HDR) | (edit_state == ED_DISCARD) | load;
  assign need_ahead = hdr_tc_add & ~hdr_vlan & (cur_index == TC_WORD) & ~cur_last;

  assign hdr_valid = (edit_state == ED_HELD) & cur_valid & (fifo_level >= TX_START_BEATS - 1);
  assign word_valid = (edit_state == ED_STREAM) & cur_valid & (~need_ahead | fifo_valid);
  assign word_nb = cur_nb;
  assign word_last = cur_last;

  // Field edits
  // The field spans the upper half of word 3 and the lower half of the
  // FIFO head, or all of word 4 behind a VLAN tag.
  assign tc_split_window = {fifo_data[31:0], cur_data[63:32]};
  assign tc_split_new = swap_bytes(swap_bytes(tc_split_window) + edit_time);
  assign tc_whole_new = swap_bytes(swap_bytes(cur_data) + edit_time);

  always @(*) begin
    word_data = cur_data;
    if (hdr_tag_set) begin
      if (!hdr_vlan & (cur_index == TAG_WORD)) begin
        word_data[TAG_KIND_POS] = hdr_tag_kind;
      end
      if (hdr_vlan & (cur_index == TAG_WORD_VLAN)) begin
        word_data[TAG_KIND_POS_VLAN] = hdr_tag_kind;
      end
    end
    if (hdr_tc_add) begin
      if (!hdr_vlan & (cur_index == TC_WORD)) begin
        word_data[63:32] = tc_split_new[31:0];
      end
      if (!hdr_vlan & (cur_index == TC_WORD_VLAN)) begin
        word_data[31:0] = tc_low;
      end
      if (hdr_vlan & (cur_index == TC_WORD_VLAN)) begin
        word_data = tc_whole_new;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edit_state <= ED_HDR;
      hdr_word   <= {TXB_DATA_W{1'b0}};
      cur_valid  <= 1'b0;
      cur_data   <= 64'd0;
      cur_nb     <= 3'd0;
      cur_last   <= 1'b0;
      cur_index  <= {TXE_IDX_W{1'b0}};
      edit_time  <= {TIME_W{1'b0}};
      tc_low     <= 32'd0;
    end else if (fifo_flush) begin
      edit_state <= ED_HDR;
      cur_valid  <= 1'b0;
    end else begin
      if (load) begin
        cur_valid <= 1'b1;
        cur_data  <= fifo_data[63:0];
        cur_nb    <= fifo_data[TXB_NB_LSB+:TXB_NB_W];
        cur_last  <= fifo_data[TXB_EOF_BIT];
      end else if (consume) begin
        cur_valid <= 1'b0;
      end
      if (consume & (cur_index != {TXE_IDX_W{1'b1}})) begin
        cur_index <= cur_index + 1'b1;
      end
      if (consume & need_ahead) begin
        tc_low <= tc_split_new[63:32];
      end

      case (edit_state)
        ED_HDR: begin
          if (fifo_valid & head_is_hdr) begin
            hdr_word   <= fifo_data[63:0];
            edit_state <= ED_HELD;
            cur_index  <= {TXE_IDX_W{1'b0}};
          end
        end
        ED_HELD: begin
          if (start) begin
            edit_time  <= start_time;
            edit_state <= ED_STREAM;
          end
        end
        ED_STREAM: begin
          if (drop) begin
            cur_valid  <= 1'b0;
            edit_state <= (cur_valid & cur_last) ? ED_HDR : ED_DISCARD;
          end else if (consume & cur_last) begin
            edit_state <= ED_HDR;
          end
        end
        default: begin
          if (fifo_valid & fifo_data[TXB_EOF_BIT]) begin
            edit_state <= ED_HDR;
          end
        end
      endcase
    end
  end

endmodule
