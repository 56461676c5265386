// XGMII transmit MAC. Frames start in lane 0 only, with the same launch
// gate as the 1G MAC. The frame stage picks each word from the editor and
// the line stage behind it runs the CRC and builds the wire words, so the
// launch gate looks two port edges ahead. The FCS of the last word may
// spill into one tail word with the terminate character. A frame cut by a
// FIFO flush, an underrun or a reset request ends with a word of error
// characters.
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
    abort_pulse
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

  // The start word reaches the pins two edges after the start decision
  localparam [TIME_W-1:0] START_LEAD = PERIOD_10G << 1;
  localparam GATE_W = LAUNCH_W + FRAC_W;
  localparam [GATE_W-1:0] GATE_LEAD = START_LEAD[GATE_W-1:0];
  localparam [GATE_W-1:0] GATE_HALF = PERIOD_10G[GATE_W-1:0] >> 1;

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

  reg     [            1:0] frame_state;
  reg     [            1:0] frame_gap;
  reg                       abort_pending;
  reg     [            2:0] frame_kind_s1;
  reg     [           63:0] frame_data_s1;
  reg     [            7:0] frame_mask_s1;
  reg     [            3:0] frame_bytes_s1;

  reg     [      CRC_W-1:0] line_crc;
  reg                       line_open;
  reg     [           63:0] line_tail_data;
  reg     [            7:0] line_tail_ctrl;

  wire                      header_valid;
  wire    [ TXB_DATA_W-1:0] header_word;
  wire                      word_valid;
  wire    [           63:0] word_data;
  wire    [            2:0] word_bytes;
  wire                      word_last;
  wire                      word_ready;
  wire                      drop;

  wire    [     GATE_W-1:0] gate_diff;
  wire    [     GATE_W-1:0] gate_early;
  wire    [     GATE_W-1:0] gate_late;
  wire                      gate_fire;
  wire                      gate_is_late;
  wire                      start;
  wire    [            3:0] last_bytes;
  reg     [            7:0] word_mask;
  wire    [            3:0] terminate_lane;
  wire    [            1:0] end_gap;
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

  // Launch gate, as on the 1G MAC
  assign gate_diff    = time_cluster[GATE_W-1:0] + GATE_LEAD - {header_word[TXH_LAUNCH_LSB+:LAUNCH_W], {FRAC_W{1'b0}}};
  assign gate_early = gate_diff + GATE_HALF;
  assign gate_late = gate_diff - GATE_HALF;
  assign gate_fire = ~header_word[TXH_LAUNCH_EN_BIT] | ~gate_early[GATE_W-1];
  assign gate_is_late = header_word[TXH_LAUNCH_EN_BIT] & ~gate_late[GATE_W-1];
  assign start = (frame_state == TX_IDLE) & (frame_gap == 2'd0) & header_valid & gate_fire & ~fifo_flush & time_valid & ~cut_request;

  // Frame stage
  assign last_bytes = word_last ? {word_bytes == 3'd0, word_bytes} : 4'd8;
  assign word_ready = (frame_state == TX_DATA) & word_valid & ~cut_request;
  assign drop = (frame_state == TX_DATA) & ~word_valid & ~fifo_flush & ~cut_request;

  always @(*) begin
    for (lane = 0; lane < 8; lane = lane + 1) begin
      word_mask[lane] = (lane < last_bytes);
    end
  end

  // Idle words after the terminate so that the gap is at least 12 bytes
  assign terminate_lane = last_bytes + FCS_BYTES;
  assign end_gap = (terminate_lane[2:0] <= 3'd4) ? 2'd1 : 2'd2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_state    <= TX_IDLE;
      frame_gap      <= 2'd0;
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

      if (cut_request) begin
        frame_state <= TX_IDLE;
        frame_gap   <= 2'd2;
      end else begin
        case (frame_state)
          TX_IDLE: begin
            if (frame_gap != 2'd0) begin
              frame_gap <= frame_gap - 1'b1;
            end else if (start) begin
              frame_state   <= TX_DATA;
              frame_kind_s1 <= LINE_START;
              late_pulse    <= gate_is_late;
            end
          end

          TX_DATA: begin
            if (!word_valid) begin
              frame_state   <= TX_IDLE;
              frame_gap     <= 2'd2;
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
                frame_gap     <= end_gap;
                frame_state   <= terminate_lane[3] ? TX_TAIL : TX_IDLE;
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

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_crc       <= CRC_INIT;
      line_open      <= 1'b0;
      line_tail_data <= IDLE_WORD;
      line_tail_ctrl <= 8'hFF;
      xgmii_txd      <= IDLE_WORD;
      xgmii_txc      <= 8'hFF;
      abort_pulse    <= 1'b0;
    end else begin
      abort_pulse <= abort_pending & ~fifo_flush;

      if (cut_request) begin
        // frame on the wire: one word of error characters, then the reset
        // idles it
        xgmii_txd   <= line_open ? ERROR_WORD : IDLE_WORD;
        xgmii_txc   <= 8'hFF;
        line_open   <= 1'b0;
        abort_pulse <= line_open | abort_pending;
      end else begin
        case (frame_kind_s1)
          LINE_START: begin
            line_crc  <= CRC_INIT;
            line_open <= 1'b1;
            xgmii_txd <= START_WORD;
            xgmii_txc <= 8'h01;
          end
          LINE_DATA: begin
            line_crc  <= line_crc_next;
            xgmii_txd <= frame_data_s1;
            xgmii_txc <= 8'h00;
          end
          LINE_LAST: begin
            line_open      <= ~end_ctrl[7];
            line_tail_data <= {{16 - END_LANES{XGMII_IDLE}}, end_data[END_LANES*8-1:64]};
            line_tail_ctrl <= {{16 - END_LANES{1'b1}}, end_ctrl[END_LANES-1:8]};
            xgmii_txd      <= end_data[63:0];
            xgmii_txc      <= end_ctrl[7:0];
          end
          LINE_TAIL: begin
            line_open <= 1'b0;
            xgmii_txd <= line_tail_data;
            xgmii_txc <= line_tail_ctrl;
          end
          LINE_ERROR: begin
            line_open <= 1'b0;
            xgmii_txd <= ERROR_WORD;
            xgmii_txc <= 8'hFF;
          end
          default: begin
            xgmii_txd <= IDLE_WORD;
            xgmii_txc <= 8'hFF;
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
      .start_time  (time_local + START_LEAD),
      .drop        (drop),
      .word_valid  (word_valid),
      .word_data   (word_data),
      .word_bytes  (word_bytes),
      .word_last   (word_last),
      .word_ready  (word_ready)
  );

endmodule
