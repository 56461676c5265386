// Receive packer shared by the 1G and 10G MACs. It turns the byte stream
// of a frame into FIFO beats: a header beat with the start-of-frame time,
// full data beats, and an end beat with the byte count and error code.
// The last four bytes are held back until the frame ends, so the FCS
// never leaves the packer. A frame that cannot start, or that the MAC gave
// up before its delimiter, is dropped whole and raises drop_pulse. After
// reset the packer takes no frame for RX_START_DELAY cycles, so that the
// frames it drops there do not depend on when the time copy locks. On
// 10G a frame may start in the cycle in which the one before ends or
// writes its end beat, and its header then goes out one cycle late.
module als_mac_rx_pack #(
    parameter LANES = 8
) (
    clk,
    rst_n,
    sof,
    abandon,
    sof_time,
    time_valid,
    push,
    push_data,
    push_count,
    eof,
    eof_symbol,
    eof_fcs_ok,
    wr_valid,
    wr_ready,
    wr_data,
    wr_flush,
    drop_pulse
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_port.vh"

  // The 10G MAC can give up two starts in one cycle
  localparam ABANDON_W = (LANES > 1) ? 2 : 1;

  input wire clk;
  input wire rst_n;
  input wire sof;
  input wire [ABANDON_W-1:0] abandon;
  input wire [TIME_W-1:0] sof_time;
  input wire time_valid;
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
  output reg drop_pulse;

  localparam HOLD_BUFFER_BYTES = RX_PACK_HOLD_BYTES + LANES - 1;
  localparam HOLD_BUFFER_W = HOLD_BUFFER_BYTES * 8;

  // Only a 10G lane-4 start brings bytes with its delimiter
  localparam LATE_START = (LANES > 1);

  localparam PACK_IDLE = 3'd0;
  localparam PACK_FRAME = 3'd1;
  localparam PACK_END = 3'd2;
  localparam PACK_DROP = 3'd3;
  localparam PACK_HEAD = 3'd4;

  // Up to three frames can be dropped in one cycle on 10G, so drops are
  // owed and raise drop_pulse one a cycle
  localparam DROP_OWED_W = 2;

  reg     [                 2:0] pack_state;
  reg     [   HOLD_BUFFER_W-1:0] pack_hold;
  reg     [ RX_PACK_COUNT_W-1:0] pack_count;
  reg     [ RX_PACK_TOTAL_W-1:0] pack_total;
  reg                            pack_symbol;
  reg                            pack_fcs_ok;
  reg                            end_valid;
  reg     [           RXB_W-1:0] end_data;
  reg     [RX_START_COUNT_W-1:0] pack_open_count;
  reg     [          TIME_W-1:0] head_time;
  reg                            head_short;
  reg     [     DROP_OWED_W-1:0] drop_owed;
  wire                           pack_open;
  wire                           sof_ready;

  reg     [         LANES*8-1:0] push_masked;
  wire    [   HOLD_BUFFER_W-1:0] insert_hold;
  wire    [ RX_PACK_COUNT_W-1:0] insert_count;
  wire    [ RX_PACK_TOTAL_W-1:0] insert_total;
  wire                           insert_giant;
  wire                           insert_pop;
  wire    [                 2:0] tail_count;
  reg     [       RXB_ERR_W-1:0] tail_error;
  wire    [           RXB_W-1:0] tail_beat;
  wire    [           RXB_W-1:0] head_beat;
  wire    [           RXB_W-1:0] late_head_beat;
  wire    [           RXB_W-1:0] pop_beat;
  wire    [           RXB_W-1:0] giant_beat;
  wire    [           RXB_W-1:0] abort_beat;
  wire    [           RXB_W-1:0] cut_beat;
  wire                           sof_short;
  wire                           sof_cut;
  wire                           frame_eof;
  wire                           pack_free;
  reg                            beat_wanted;
  wire                           sof_taken;
  wire                           late_taken;
  wire                           head_lost;
  wire                           head_ends;
  wire                           sof_refused;
  wire    [     DROP_OWED_W-1:0] abandon_count;
  wire    [     DROP_OWED_W-1:0] drop_events;
  wire    [       DROP_OWED_W:0] drop_total;
  integer                        lane;

  // Byte insert and pop
  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      push_masked[lane*8+:8] = (lane < push_count) ? push_data[lane*8+:8] : 8'd0;
    end
  end

  assign insert_hold = pack_hold | ({{HOLD_BUFFER_W - LANES * 8{1'b0}}, push_masked} << {pack_count, 3'b000});
  assign insert_count = pack_count + {1'b0, push_count};
  assign insert_total = pack_total + {{RX_PACK_TOTAL_W - 4{1'b0}}, push_count};
  assign insert_giant = push & (insert_total > MAX_FRAME_WIRE);
  assign insert_pop = push & (insert_count >= RX_PACK_HOLD_BYTES);

  // Beats
  assign tail_count = pack_count[2:0] - 3'd4;

  always @(*) begin
    if (pack_symbol) begin
      tail_error = RXERR_SYMBOL;
    end else if (pack_total < MIN_FRAME_WIRE) begin
      tail_error = RXERR_RUNT;
    end else if (!pack_fcs_ok) begin
      tail_error = RXERR_FCS;
    end else begin
      tail_error = RXERR_NONE;
    end
  end

  assign head_beat = {RXERR_NONE, 1'b0, 1'b1, 3'd0, sof_time};
  assign late_head_beat = {RXERR_NONE, 1'b0, 1'b1, 3'd0, head_time};
  assign pop_beat = {RXERR_NONE, 1'b0, 1'b0, 3'd0, insert_hold[63:0]};
  assign tail_beat = {tail_error, 1'b1, 1'b0, tail_count, pack_hold[63:0]};
  assign giant_beat = {RXERR_GIANT, 1'b1, 1'b0, 3'd0, pack_hold[63:0]};
  assign abort_beat = {RXERR_ABORT, 1'b1, 1'b0, 3'd0, pack_hold[63:0]};
  assign cut_beat = {RXERR_SYMBOL, 1'b1, 1'b0, tail_count, pack_hold[63:0]};

  // Frame boundaries. The 10G MAC marks a start inside a frame by eof
  // and sof without push: the eof then ends the frame before. With push,
  // the eof belongs to a lane-4 frame that ends in its delimiter word.
  assign sof_short = sof & eof & push;
  assign sof_cut = sof & eof & ~push;
  assign frame_eof = eof & ~sof_short;

  // A frame starts only after the start delay, with a stamp, an idle
  // packer and room for its header beat
  assign pack_open = (pack_open_count == RX_START_DELAY);
  assign sof_ready = time_valid & pack_open;
  assign pack_free = (pack_state == PACK_IDLE) | (pack_state == PACK_DROP);
  assign sof_taken = sof & sof_ready & pack_free & ~end_valid & wr_ready;

  // A 10G start in a cycle that writes an end beat (of the frame before,
  // one that it cuts, or a giant or abort beat held back) has its header
  // written in the next cycle. That cycle has no data beat, because the
  // new frame holds 12 bytes at most by then. A start in the late
  // header's own cycle is dropped whole.
  assign late_taken = LATE_START & sof & sof_ready & wr_ready & ((pack_state == PACK_END) |
      ((pack_state == PACK_FRAME) & sof_cut) | (pack_free & end_valid));
  assign head_lost = (pack_state == PACK_HEAD) & ~wr_ready;
  assign head_ends = head_short | frame_eof;

  // Drops
  assign sof_refused = sof & ~sof_taken & ~late_taken;
  generate
    if (ABANDON_W == 1) begin : g_abandon_one
      assign abandon_count = {1'b0, abandon};
    end else begin : g_abandon_two
      assign abandon_count = abandon;
    end
  endgenerate

  assign drop_events = {1'b0, sof_refused} + abandon_count + {1'b0, head_lost};
  assign drop_total  = {1'b0, drop_owed} + {1'b0, drop_events};

  // Write select: a beat goes out only when the FIFO takes it, because
  // the wire cannot wait.
  always @(*) begin
    beat_wanted    = 1'b0;
    wr_data = end_data;
    if (end_valid) begin
      beat_wanted = 1'b1;
    end else begin
      case (pack_state)
        PACK_IDLE, PACK_DROP: begin
          beat_wanted = sof & sof_ready;
          wr_data     = head_beat;
        end
        PACK_FRAME: begin
          if (sof_cut) begin
            beat_wanted = 1'b1;
            wr_data     = cut_beat;
          end else begin
            beat_wanted = insert_pop & ~insert_giant;
            wr_data     = pop_beat;
          end
        end
        PACK_END: begin
          beat_wanted    = 1'b1;
          wr_data = tail_beat;
        end
        PACK_HEAD: begin
          beat_wanted    = 1'b1;
          wr_data = late_head_beat;
        end
        default: begin
          beat_wanted = 1'b0;
        end
      endcase
    end
  end

  assign wr_valid = beat_wanted & wr_ready;

  // Start delay
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_open_count <= {RX_START_COUNT_W{1'b0}};
    end else if (!pack_open) begin
      pack_open_count <= pack_open_count + 1'b1;
    end
  end

  // Frame state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_state  <= PACK_IDLE;
      pack_hold    <= {HOLD_BUFFER_W{1'b0}};
      pack_count  <= {RX_PACK_COUNT_W{1'b0}};
      pack_total  <= {RX_PACK_TOTAL_W{1'b0}};
      pack_symbol <= 1'b0;
      pack_fcs_ok <= 1'b0;
      end_valid   <= 1'b0;
      end_data    <= {RXB_W{1'b0}};
      head_time   <= {TIME_W{1'b0}};
      head_short  <= 1'b0;
      drop_pulse  <= 1'b0;
      drop_owed   <= {DROP_OWED_W{1'b0}};
    end else begin
      drop_pulse <= (drop_total != 0);
      if (drop_total != 0) begin
        drop_owed <= drop_total[DROP_OWED_W-1:0] - 1'b1;
      end
      if (end_valid & (wr_ready | wr_flush)) begin
        end_valid <= 1'b0;
      end

      case (pack_state)
        PACK_IDLE, PACK_DROP: begin
          // a 10G start in lane 4 brings its first bytes with it
          if (sof) begin
            pack_hold <= {
              {HOLD_BUFFER_W - LANES * 8{1'b0}}, push ? push_masked : {LANES * 8{1'b0}}
            };
            pack_count <= push ? {1'b0, push_count} : {RX_PACK_COUNT_W{1'b0}};
            pack_total  <= push ? {{RX_PACK_TOTAL_W - 4{1'b0}}, push_count} : {RX_PACK_TOTAL_W{1'b0}};
            pack_symbol <= eof_symbol;
            pack_fcs_ok <= eof_fcs_ok;
            head_time <= sof_time;
            head_short <= sof_short;
            if (sof_taken) begin
              pack_state <= sof_short ? PACK_END : PACK_FRAME;
            end else if (late_taken) begin
              pack_state <= PACK_HEAD;
            end else begin
              pack_state <= sof_short ? PACK_IDLE : PACK_DROP;
            end
          end else if (eof) begin
            pack_state <= PACK_IDLE;
          end
        end

        PACK_FRAME: begin
          if (wr_flush) begin
            pack_state <= (eof & ~sof) ? PACK_IDLE : PACK_DROP;
          end else if (sof_cut) begin
            if (!wr_ready) begin
              end_valid <= 1'b1;
              end_data  <= cut_beat;
            end
            pack_count <= {RX_PACK_COUNT_W{1'b0}};
            pack_total <= {RX_PACK_TOTAL_W{1'b0}};
            pack_hold  <= {HOLD_BUFFER_W{1'b0}};
            head_time  <= sof_time;
            head_short <= 1'b0;
            pack_state <= late_taken ? PACK_HEAD : PACK_DROP;
          end else if (insert_giant) begin
            end_valid  <= 1'b1;
            end_data   <= giant_beat;
            pack_state <= eof ? PACK_IDLE : PACK_DROP;
          end else if (insert_pop & ~wr_ready) begin
            end_valid  <= 1'b1;
            end_data   <= abort_beat;
            pack_state <= eof ? PACK_IDLE : PACK_DROP;
          end else begin
            if (push) begin
              pack_total <= insert_total;
              if (insert_pop) begin
                pack_hold  <= insert_hold >> 64;
                pack_count <= insert_count - 5'd8;
              end else begin
                pack_hold  <= insert_hold;
                pack_count <= insert_count;
              end
            end
            if (eof) begin
              pack_symbol <= eof_symbol;
              pack_fcs_ok <= eof_fcs_ok;
              pack_state  <= PACK_END;
            end
          end
        end

        PACK_END: begin
          if (!wr_ready & !wr_flush) begin
            end_valid <= 1'b1;
            end_data  <= tail_beat;
          end
          if (late_taken) begin
            pack_hold <= {
              {HOLD_BUFFER_W - LANES * 8{1'b0}}, push ? push_masked : {LANES * 8{1'b0}}
            };
            pack_count <= push ? {1'b0, push_count} : {RX_PACK_COUNT_W{1'b0}};
            pack_total  <= push ? {{RX_PACK_TOTAL_W - 4{1'b0}}, push_count} : {RX_PACK_TOTAL_W{1'b0}};
            pack_symbol <= eof_symbol;
            pack_fcs_ok <= eof_fcs_ok;
            head_time <= sof_time;
            head_short <= sof_short;
            pack_state <= PACK_HEAD;
          end else begin
            pack_state <= (sof & ~sof_short) ? PACK_DROP : PACK_IDLE;
          end
        end

        // A start in this cycle is dropped, and its bytes are not ours
        PACK_HEAD: begin
          if (head_lost) begin
            pack_state <= (head_ends | sof) ? PACK_IDLE : PACK_DROP;
          end else begin
            if (push & ~sof) begin
              pack_hold  <= insert_hold;
              pack_count <= insert_count;
              pack_total <= insert_total;
            end
            if (frame_eof & ~head_short) begin
              pack_symbol <= eof_symbol;
              pack_fcs_ok <= eof_fcs_ok;
            end
            pack_state <= head_ends ? PACK_END : PACK_FRAME;
          end
        end

        default: begin
          pack_state <= PACK_IDLE;
        end
      endcase
    end
  end

endmodule
