// XGMII transmit MAC. A frame starts in lane 0 or lane 4, and the gap after
// it follows the deficit idle count, so gaps of 9 to 15 bytes average 12. The
// frame stage takes words from the editor and decides starts, ends and gaps,
// and the line stage one cycle later runs the CRC and builds every word as
// for a lane-0 start; a frame that starts in lane 4 leaves through a
// four-byte delay. A cut frame ends with a word of error characters.
// start_pulse follows the start word into the line stage, so a frame whose
// start decision a reset request overtakes counts as never started.
module als_mac_tx_10g #(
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
    cut_request,
    time_local,
    time_valid,
    time_cluster,
    xgmii_txd,
    xgmii_txc,
    late_pulse,
    abort_pulse,
    start_pulse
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
  input wire cut_request;
  input wire [TIME_W-1:0] time_local;
  input wire time_valid;
  input wire [TIME_W-1:0] time_cluster;
  output reg [63:0] xgmii_txd;
  output reg [7:0] xgmii_txc;
  output reg late_pulse;
  output reg abort_pulse;
  output reg start_pulse;

  // The start word reaches the pins two edges after the start decision, and
  // a start character in lane 4 four byte times later
  localparam [TIME_W-1:0] START_LEAD = PERIOD_10G << 1;
  localparam [TIME_W-1:0] LANE4_DELAY = 64'd4 * BYTE_TIME_10G;
  localparam [TIME_W-1:0] START_LEAD_LANE4 = START_LEAD + LANE4_DELAY;
  localparam GATE_W = LAUNCH_W + FRAC_W;
  localparam [GATE_W-1:0] GATE_LEAD = START_LEAD[GATE_W-1:0];
  localparam [GATE_W-1:0] GATE_HALF = PERIOD_10G[GATE_W-1:0] >> 1;
  localparam [GATE_W-1:0] GATE_QUARTER = PERIOD_10G[GATE_W-1:0] >> 2;
  localparam [GATE_W-1:0] GATE_LANE4 = LANE4_DELAY[GATE_W-1:0];

  localparam [63:0] IDLE_WORD = {8{XGMII_IDLE}};
  localparam [63:0] ERROR_WORD = {8{XGMII_ERROR}};
  localparam [63:0] START_WORD = {ETH_SFD, {6{ETH_PREAMBLE}}, XGMII_START};

  localparam TX_IDLE = 2'd0;
  localparam TX_DATA = 2'd1;
  localparam TX_TAIL = 2'd2;

  // The last word and its tail reach at most the terminate after eight
  // data bytes and the FCS; the lanes above are idle
  localparam END_LANES = 8 + FCS_BYTES + 1;

  // Words handed from the frame stage to the line stage
  localparam LINE_IDLE = 3'd0;
  localparam LINE_START = 3'd1;
  localparam LINE_DATA = 3'd2;
  localparam LINE_LAST = 3'd3;
  localparam LINE_TAIL = 3'd4;
  localparam LINE_ERROR = 3'd5;

  // Deficit idle count, 0 to 3 bytes, and the idle words after a cut frame
  localparam DIC_W = 2;
  localparam [1:0] CUT_WAIT = 2'd2;

  reg     [            1:0] frame_state;
  reg     [            1:0] frame_wait;
  reg                       frame_lane4;
  reg     [      DIC_W-1:0] frame_dic;
  reg                       gap_first;
  reg                       gap_lane4;
  reg                       abort_pending;
  reg     [            2:0] frame_kind_s1;
  reg     [           63:0] frame_data_s1;
  reg     [            7:0] frame_mask_s1;
  reg     [            3:0] frame_bytes_s1;

  reg     [      CRC_W-1:0] line_crc;
  reg                       line_open;
  reg     [            1:0] line_end_count;
  reg     [           63:0] line_tail_data;
  reg     [            7:0] line_tail_ctrl;
  reg     [           31:0] line_high_data;
  reg     [            3:0] line_high_ctrl;
  reg     [           63:0] line_word;
  reg     [            7:0] line_ctrl;

  wire                      header_valid;
  wire    [ TXB_DATA_W-1:0] header_word;
  wire                      word_valid;
  wire    [           63:0] word_data;
  wire    [            2:0] word_bytes;
  wire                      word_last;
  wire                      word_ready;
  wire                      drop;

  wire                      launch_enable;
  wire    [     GATE_W-1:0] gate_diff;
  wire    [     GATE_W-1:0] gate_early_lane0;
  wire    [     GATE_W-1:0] gate_early_lane4;
  wire    [     GATE_W-1:0] gate_late_lane0;
  wire    [     GATE_W-1:0] gate_late_lane4;
  wire                      gate_fire_lane0;
  wire                      gate_fire_lane4;
  wire                      start_ready;
  wire                      start_lane0;
  wire                      start_lane4;
  wire                      start;
  wire                      start_on_time;
  wire    [     TIME_W-1:0] start_time_lane0;
  wire    [     TIME_W-1:0] start_time_lane4;
  wire    [     TIME_W-1:0] start_time;
  wire    [            3:0] last_bytes;
  reg     [            7:0] word_mask;
  wire                      terminate_in_tail;
  wire    [        DIC_W:0] dic_sum;
  wire    [            1:0] end_slot;
  wire    [            1:0] line_close;
  wire    [      CRC_W-1:0] line_crc_next;
  wire    [      CRC_W-1:0] line_fcs;
  reg     [END_LANES*8-1:0] end_data;
  reg     [  END_LANES-1:0] end_ctrl;
  integer                   lane;
  integer                   last_count;
  reg     [            1:0] fcs_byte;

  // Launch times hold the low 40 bits of nanoseconds, so the gate leaves
  // the upper bits of cluster time unused.
  wire                      unused_ok = &{1'b0, time_cluster[TIME_W-1:GATE_W]};

  // Launch gate
  // The start lanes are half a period apart, so a lane fires once it is no
  // earlier than a quarter period before the launch time, which makes it
  // the lane nearest to that time. A start more than half a period after
  // the launch time is late.
  assign launch_enable = header_word[TXH_LAUNCH_EN_BIT];
  assign gate_diff        = time_cluster[GATE_W-1:0] + GATE_LEAD - {header_word[TXH_LAUNCH_LSB+:LAUNCH_W], {FRAC_W{1'b0}}};
  assign gate_early_lane0 = gate_diff + GATE_QUARTER;
  assign gate_early_lane4 = gate_diff + GATE_LANE4 + GATE_QUARTER;
  assign gate_late_lane0 = gate_diff - GATE_HALF;
  assign gate_late_lane4 = gate_diff + GATE_LANE4 - GATE_HALF;
  assign gate_fire_lane0 = ~launch_enable | ~gate_early_lane0[GATE_W-1];
  assign gate_fire_lane4 = ~launch_enable | ~gate_early_lane4[GATE_W-1];

  // Start decision
  // Lane 0 of the first word after the gap is closed when the gap ends in
  // lane 4 of that word.
  assign start_ready = (frame_state == TX_IDLE) & (frame_wait == 2'd0) & header_valid & ~fifo_flush & time_valid & ~cut_request;
  assign start_lane0 = start_ready & ~gap_lane4 & gate_fire_lane0;
  assign start_lane4 = start_ready & ~start_lane0 & gate_fire_lane4;
  assign start = start_lane0 | start_lane4;
  assign start_on_time = gap_first & (start_lane4 == gap_lane4);

  // Start time of either lane, summed ahead of the lane choice, which
  // comes late out of the launch gate's compare
  assign start_time_lane0 = time_local + START_LEAD;
  assign start_time_lane4 = time_local + START_LEAD_LANE4;
  assign start_time = start_lane4 ? start_time_lane4 : start_time_lane0;

  // Frame stage
  assign last_bytes = word_last ? {word_bytes == 3'd0, word_bytes} : 4'd8;
  assign word_ready = (frame_state == TX_DATA) & word_valid & ~cut_request;
  assign drop = (frame_state == TX_DATA) & ~word_valid & ~fifo_flush & ~cut_request;

  always @(*) begin
    for (lane = 0; lane < 8; lane = lane + 1) begin
      word_mask[lane] = (lane < last_bytes);
    end
  end

  // Gap after the frame
  // The padded length modulo 4 equals the last word's byte count modulo 4.
  // The deficit count plus that remainder gives the new count in its low
  // bits, and its carry stretches the gap to the next start lane. The next
  // start then lies 4 + end_slot lanes of four bytes after the first lane
  // of the last word: two words on with end_slot 0 or 1, three with 2 or 3,
  // in lane 4 when end_slot is odd.
  assign terminate_in_tail = last_bytes >= 4'd4;
  assign dic_sum = {1'b0, frame_dic} + {1'b0, last_bytes[1:0]};
  assign end_slot = last_bytes[3:2] + {1'b0, frame_lane4} + {1'b0, dic_sum[DIC_W]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_state    <= TX_IDLE;
      frame_wait     <= 2'd0;
      frame_lane4    <= 1'b0;
      frame_dic      <= {DIC_W{1'b0}};
      gap_first      <= 1'b0;
      gap_lane4      <= 1'b0;
      frame_kind_s1  <= LINE_IDLE;
      frame_data_s1  <= 64'd0;
      frame_mask_s1  <= 8'd0;
      frame_bytes_s1 <= 4'd0;
      late_pulse     <= 1'b0;
      abort_pending  <= 1'b0;
    end else begin
      late_pulse    <= 1'b0;
      frame_kind_s1 <= LINE_IDLE;

      // A cut frame is reported once the FIFO runs again, so that a cut
      // by a core reset still reaches the core's counters. The line stage
      // reports it at a reset request.
      if (abort_pending & (~fifo_flush | cut_request)) begin
        abort_pending <= 1'b0;
      end

      if (frame_wait != 2'd0) begin
        frame_wait <= frame_wait - 1'b1;
      end

      if (cut_request) begin
        frame_state <= TX_IDLE;
        frame_wait  <= CUT_WAIT;
        gap_first   <= 1'b0;
        gap_lane4   <= 1'b0;
      end else begin
        case (frame_state)
          TX_IDLE: begin
            if (frame_wait == 2'd0) begin
              gap_first <= 1'b0;
              gap_lane4 <= 1'b0;
              if (start) begin
                frame_state <= TX_DATA;
                frame_kind_s1 <= LINE_START;
                frame_lane4 <= start_lane4;
                late_pulse    <= launch_enable & ~(start_lane4 ? gate_late_lane4[GATE_W-1] : gate_late_lane0[GATE_W-1]);
                if (!start_on_time) begin
                  frame_dic <= {DIC_W{1'b0}};
                end
              end
            end
          end

          TX_DATA: begin
            if (!word_valid) begin
              frame_state   <= TX_IDLE;
              frame_wait    <= CUT_WAIT;
              gap_first     <= 1'b0;
              gap_lane4     <= 1'b0;
              frame_kind_s1 <= LINE_ERROR;
              abort_pending <= 1'b1;
            end else begin
              frame_data_s1  <= word_data;
              frame_mask_s1  <= word_mask;
              frame_bytes_s1 <= last_bytes;
              if (!word_last) begin
                frame_kind_s1 <= LINE_DATA;
              end else begin
                frame_kind_s1 <= LINE_LAST;
                frame_wait    <= 2'd1 + {1'b0, end_slot[1]};
                gap_first     <= 1'b1;
                gap_lane4     <= end_slot[0];
                frame_dic     <= dic_sum[DIC_W-1:0];
                frame_state   <= terminate_in_tail ? TX_TAIL : TX_IDLE;
              end
            end
          end

          default: begin
            frame_kind_s1 <= LINE_TAIL;
            frame_state   <= TX_IDLE;
          end
        endcase
      end
    end
  end

  // Line stage: CRC and wire words
  als_mac_crc #(
      .LANES(8)
  ) u_crc (
      .crc_in (line_crc),
      .data   (frame_data_s1),
      .mask   (frame_mask_s1),
      .crc_out(line_crc_next)
  );

  assign line_fcs = ~line_crc_next;

  // Last word and tail: data, FCS, terminate, then idles
  always @(*) begin
    last_count = {28'd0, frame_bytes_s1};
    fcs_byte   = 2'd0;
    for (lane = 0; lane < END_LANES; lane = lane + 1) begin
      if (lane < last_count) begin
        end_data[lane*8+:8] = frame_data_s1[(lane%8)*8+:8];
        end_ctrl[lane]      = 1'b0;
      end else if (lane < last_count + FCS_BYTES) begin
        // the two low bits of the difference are the FCS byte, 0 to 3
        fcs_byte            = lane[1:0] - last_count[1:0];
        end_data[lane*8+:8] = line_fcs[fcs_byte*8+:8];
        end_ctrl[lane]      = 1'b0;
      end else if (lane == last_count + FCS_BYTES) begin
        end_data[lane*8+:8] = XGMII_TERMINATE;
        end_ctrl[lane]      = 1'b1;
      end else begin
        end_data[lane*8+:8] = XGMII_IDLE;
        end_ctrl[lane]      = 1'b1;
      end
    end
  end

  // Word as for a lane-0 start
  always @(*) begin
    case (frame_kind_s1)
      LINE_START: begin
        line_word = START_WORD;
        line_ctrl = 8'h01;
      end
      LINE_DATA: begin
        line_word = frame_data_s1;
        line_ctrl = 8'h00;
      end
      LINE_LAST: begin
        line_word = end_data[63:0];
        line_ctrl = end_ctrl[7:0];
      end
      LINE_TAIL: begin
        line_word = line_tail_data;
        line_ctrl = line_tail_ctrl;
      end
      default: begin
        line_word = IDLE_WORD;
        line_ctrl = 8'hFF;
      end
    endcase
  end

  // Words on the pins after the last one up to the terminate. It is in the
  // tail word from four data bytes in the last word on, and a lane-4 frame
  // moves it one word further when the last word is full.
  assign line_close = frame_lane4 ? {frame_bytes_s1[3], ~frame_bytes_s1[3]} : {1'b0, |frame_bytes_s1[3:2]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_crc       <= CRC_INIT;
      line_open      <= 1'b0;
      line_end_count <= 2'd0;
      line_tail_data <= IDLE_WORD;
      line_tail_ctrl <= 8'hFF;
      line_high_data <= IDLE_WORD[31:0];
      line_high_ctrl <= 4'hF;
      xgmii_txd      <= IDLE_WORD;
      xgmii_txc      <= 8'hFF;
      abort_pulse    <= 1'b0;
      start_pulse    <= 1'b0;
    end else begin
      abort_pulse    <= abort_pending & ~fifo_flush;
      start_pulse    <= 1'b0;
      line_high_data <= line_word[63:32];
      line_high_ctrl <= line_ctrl[7:4];

      if (line_end_count != 2'd0) begin
        line_end_count <= line_end_count - 1'b1;
        if (line_end_count == 2'd1) begin
          line_open <= 1'b0;
        end
      end

      // A lane-4 frame takes the upper half of the word before
      if (frame_lane4) begin
        xgmii_txd <= {line_word[31:0], line_high_data};
        xgmii_txc <= {line_ctrl[3:0], line_high_ctrl};
      end else begin
        xgmii_txd <= line_word;
        xgmii_txc <= line_ctrl;
      end

      if (cut_request) begin
        // frame on the wire: one word of error characters, then the reset
        // idles it
        xgmii_txd      <= line_open ? ERROR_WORD : IDLE_WORD;
        xgmii_txc      <= 8'hFF;
        line_high_data <= IDLE_WORD[31:0];
        line_high_ctrl <= 4'hF;
        line_open      <= 1'b0;
        line_end_count <= 2'd0;
        abort_pulse    <= line_open | abort_pending;
      end else begin
        case (frame_kind_s1)
          LINE_START: begin
            line_crc       <= CRC_INIT;
            line_open      <= 1'b1;
            line_end_count <= 2'd0;
            start_pulse    <= 1'b1;
          end
          LINE_DATA: begin
            line_crc <= line_crc_next;
          end
          LINE_LAST: begin
            line_open      <= line_close != 2'd0;
            line_end_count <= line_close;
            line_tail_data <= {{16 - END_LANES{XGMII_IDLE}}, end_data[END_LANES*8-1:64]};
            line_tail_ctrl <= {{16 - END_LANES{1'b1}}, end_ctrl[END_LANES-1:8]};
          end
          LINE_ERROR: begin
            // the error word replaces the delayed half as well
            line_open      <= 1'b0;
            line_end_count <= 2'd0;
            line_high_data <= IDLE_WORD[31:0];
            line_high_ctrl <= 4'hF;
            xgmii_txd      <= ERROR_WORD;
            xgmii_txc      <= 8'hFF;
          end
          default: begin
          end
        endcase
      end
    end
  end

  als_mac_tx_edit #(
      .LEVEL_W(LEVEL_W)
  ) u_edit (
      .clk         (clk),
      .rst_n       (rst_n),
      .fifo_valid  (fifo_valid),
      .fifo_ready  (fifo_ready),
      .fifo_data   (fifo_data),
      .fifo_level  (fifo_level),
      .fifo_flush  (fifo_flush),
      .fifo_mark   (fifo_mark),
      .header_valid(header_valid),
      .header_word (header_word),
      .start       (start),
      .start_time  (start_time),
      .drop        (drop),
      .word_valid  (word_valid),
      .word_data   (word_data),
      .word_bytes  (word_bytes),
      .word_last   (word_last),
      .word_ready  (word_ready)
  );

endmodule
