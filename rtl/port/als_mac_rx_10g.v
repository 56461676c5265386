// XGMII receive MAC. A frame may start in lane 0 or lane 4 and end in any
// lane. Bytes are moved down to lane 0 before the packer, the CRC runs
// over up to eight lanes a cycle, and any control character other than
// terminate inside a frame ends it with a symbol error. A start inside a
// frame ends that frame and begins the next one.
module als_mac_rx_10g (
    clk,
    rst_n,
    xgmii_rxd,
    xgmii_rxc,
    time_local,
    time_valid,
    wr_valid,
    wr_ready,
    wr_data,
    wr_flush,
    drop_pulse
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_port.vh"

  input wire clk;
  input wire rst_n;
  input wire [63:0] xgmii_rxd;
  input wire [7:0] xgmii_rxc;
  input wire [TIME_W-1:0] time_local;
  input wire time_valid;
  output wire wr_valid;
  input wire wr_ready;
  output wire [RXB_W-1:0] wr_data;
  input wire wr_flush;
  output wire drop_pulse;

  // The stamp names the edge at which the start character reached the
  // pins, one edge before it is sampled, plus a lane-4 start's offset
  localparam [TIME_W-1:0] LANE0_ADJUST = PERIOD_10G;
  localparam [TIME_W-1:0] LANE4_ADJUST = 64'd4 * BYTE_TIME_10G - PERIOD_10G;

  localparam RX_IDLE = 2'd0;
  localparam RX_PREAMBLE_LANE4 = 2'd1;
  localparam RX_DATA = 2'd2;
  localparam RX_SKIP = 2'd3;

  reg     [      63:0] rxd_s1;
  reg     [       7:0] rxc_s1;
  reg     [       7:0] mask_word;
  reg     [       3:0] mask_upper;
  reg     [       7:0] mask_word_s1;
  reg     [       3:0] mask_upper_s1;

  reg     [       1:0] rx_state;
  reg     [ CRC_W-1:0] rx_crc;
  reg     [TIME_W-1:0] rx_lane4_time;

  wire                 start_lane0;
  wire                 start_lane4;
  wire                 sfd_lane0_ok;
  wire                 sfd_lane4_ok;
  wire    [       7:0] lane_end;
  wire                 any_end_character;
  wire                 frame_lane0;
  wire                 start_cut;
  wire                 sof_lane4;
  wire                 in_data;
  wire    [      63:0] view_data;
  wire    [       7:0] view_control;
  wire    [       3:0] view_bytes;
  reg     [       3:0] first_control_lane;
  reg                  first_control_found;
  reg                  first_control_terminate;
  wire    [       3:0] push_count;
  wire    [ CRC_W-1:0] crc_word;
  wire    [ CRC_W-1:0] crc_upper;
  wire    [ CRC_W-1:0] crc_next;
  wire                 fcs_ok;

  wire                 start_missed;
  reg     [       7:0] lane_terminate;
  wire                 end_missed;
  wire                 sof;
  wire    [       1:0] abandon;
  wire    [TIME_W-1:0] sof_time;
  wire                 push;
  wire                 eof;
  wire                 eof_symbol;

  integer              lane;

  // CRC lane masks
  // Each mask holds the lanes ahead of the first control character, of the
  // whole word or of its upper half. We decode them at the pins and
  // register them beside the word, because a decode after the view select
  // put the control search in series with the eight masked CRC steps.
  always @(*) begin
    mask_word[0]  = ~xgmii_rxc[0];
    mask_upper[0] = ~xgmii_rxc[4];
    for (lane = 1; lane < 8; lane = lane + 1) begin
      mask_word[lane] = mask_word[lane-1] & ~xgmii_rxc[lane];
    end
    for (lane = 1; lane < 4; lane = lane + 1) begin
      mask_upper[lane] = mask_upper[lane-1] & ~xgmii_rxc[lane+4];
    end
  end

  // Input registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxd_s1        <= {8{XGMII_IDLE}};
      rxc_s1        <= 8'hFF;
      mask_word_s1  <= 8'h00;
      mask_upper_s1 <= 4'h0;
    end else begin
      rxd_s1        <= xgmii_rxd;
      rxc_s1        <= xgmii_rxc;
      mask_word_s1  <= mask_word;
      mask_upper_s1 <= mask_upper;
    end
  end

  // Starts
  assign start_lane0 = rxc_s1[0] & (rxd_s1[7:0] == XGMII_START);
  assign start_lane4 = rxc_s1[4] & (rxd_s1[39:32] == XGMII_START);
  assign sfd_lane0_ok = (rxc_s1[7:1] == 7'd0) & (rxd_s1[63:56] == ETH_SFD);
  assign sfd_lane4_ok = (rxc_s1[3:0] == 4'd0) & (rxd_s1[31:24] == ETH_SFD);

  // Data view: the whole word in a frame, its upper half in the
  // delimiter word of a lane-4 start
  assign in_data = (rx_state == RX_DATA) | ((rx_state == RX_PREAMBLE_LANE4) & sfd_lane4_ok);
  assign view_data = (rx_state == RX_PREAMBLE_LANE4) ? {32'd0, rxd_s1[63:32]} : rxd_s1;
  assign view_control = (rx_state == RX_PREAMBLE_LANE4) ? {4'd0, rxc_s1[7:4]} : rxc_s1;
  assign view_bytes = (rx_state == RX_PREAMBLE_LANE4) ? 4'd4 : 4'd8;

  always @(*) begin
    first_control_lane    = 4'd0;
    first_control_found   = 1'b0;
    first_control_terminate = 1'b0;
    for (lane = 7; lane >= 0; lane = lane - 1) begin
      if (view_control[lane]) begin
        first_control_lane    = lane[3:0];
        first_control_found   = 1'b1;
        first_control_terminate = (view_data[lane*8+:8] == XGMII_TERMINATE);
      end
    end
  end

  assign push_count = first_control_found ? first_control_lane : view_bytes;

  assign lane_end = rxc_s1 & {
    rxd_s1[63:56] == XGMII_TERMINATE || rxd_s1[63:56] == XGMII_IDLE,
    rxd_s1[55:48] == XGMII_TERMINATE || rxd_s1[55:48] == XGMII_IDLE,
    rxd_s1[47:40] == XGMII_TERMINATE || rxd_s1[47:40] == XGMII_IDLE,
    rxd_s1[39:32] == XGMII_TERMINATE || rxd_s1[39:32] == XGMII_IDLE,
    rxd_s1[31:24] == XGMII_TERMINATE || rxd_s1[31:24] == XGMII_IDLE,
    rxd_s1[23:16] == XGMII_TERMINATE || rxd_s1[23:16] == XGMII_IDLE,
    rxd_s1[15:8] == XGMII_TERMINATE || rxd_s1[15:8] == XGMII_IDLE,
    rxd_s1[7:0] == XGMII_TERMINATE || rxd_s1[7:0] == XGMII_IDLE
  };
  assign any_end_character = |lane_end;

  // A word of eight data bytes outside a frame belongs to a frame whose
  // start was not seen, for example one that started while the MAC was
  // in reset
  assign start_missed = (rxc_s1 == 8'h00);

  // A terminate outside a frame ends a frame of which nothing else was
  // seen. In a word that also starts a frame in lane 4, only a terminate
  // in lanes 0 to 3 belongs to the earlier frame.
  always @(*) begin
    for (lane = 0; lane < 8; lane = lane + 1) begin
      lane_terminate[lane] = rxc_s1[lane] & (rxd_s1[lane*8+:8] == XGMII_TERMINATE);
    end
  end

  assign end_missed = start_lane4 ? |lane_terminate[3:0] : |lane_terminate;

  // Frame events. A lane-0 start inside a frame ends that frame in the
  // same cycle. It reaches the packer as eof and sof without push, which
  // tells it from a lane-4 frame that ends in its delimiter word.
  assign sof_lane4 = (rx_state == RX_PREAMBLE_LANE4) & sfd_lane4_ok;
  assign start_cut = (rx_state == RX_DATA) & start_lane0;
  assign frame_lane0 = start_lane0 & sfd_lane0_ok;
  assign sof = sof_lane4 | frame_lane0;
  assign sof_time = sof_lane4 ? rx_lane4_time : time_local - LANE0_ADJUST;
  assign push = in_data & ~start_cut;
  assign eof = in_data & first_control_found;
  assign eof_symbol = ~first_control_terminate;

  // Frames given up before their delimiter are counted as drops. The
  // word after a lane-4 start can give up two: that start and a lane-0
  // start in it.
  assign abandon = {1'b0, (rx_state == RX_PREAMBLE_LANE4) & ~sfd_lane4_ok} +
      {1'b0, start_lane0 & ~sfd_lane0_ok} +
      {1'b0, (rx_state == RX_IDLE) & ~start_lane0 & (start_missed | end_missed)};

  // CRC of the whole word, and of a lane-4 delimiter word's upper half
  als_mac_crc #(
      .LANES(8)
  ) u_crc_word (
      .crc_in (rx_crc),
      .data   (rxd_s1),
      .mask   (mask_word_s1),
      .crc_out(crc_word)
  );

  als_mac_crc #(
      .LANES(4)
  ) u_crc_upper (
      .crc_in (CRC_INIT),
      .data   (rxd_s1[63:32]),
      .mask   (mask_upper_s1),
      .crc_out(crc_upper)
  );

  assign crc_next = (rx_state == RX_PREAMBLE_LANE4) ? crc_upper : crc_word;
  assign fcs_ok = (rx_state == RX_PREAMBLE_LANE4) ? (crc_upper == CRC_RESIDUE) : (crc_word == CRC_RESIDUE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_state      <= RX_IDLE;
      rx_crc        <= CRC_INIT;
      rx_lane4_time <= {TIME_W{1'b0}};
    end else begin
      case (rx_state)
        RX_IDLE: begin
          rx_crc <= CRC_INIT;
          if (frame_lane0) begin
            rx_state <= RX_DATA;
          end else if (start_lane4) begin
            rx_state      <= RX_PREAMBLE_LANE4;
            rx_lane4_time <= time_local + LANE4_ADJUST;
          end else if (start_lane0 | start_missed) begin
            rx_state <= RX_SKIP;
          end
        end
        RX_PREAMBLE_LANE4: begin
          rx_crc <= CRC_INIT;
          if (start_lane4) begin
            rx_lane4_time <= time_local + LANE4_ADJUST;
          end else if (!sfd_lane4_ok) begin
            if (frame_lane0) begin
              rx_state <= RX_DATA;
            end else begin
              rx_state <= any_end_character ? RX_IDLE : RX_SKIP;
            end
          end else if (first_control_found) begin
            rx_state <= first_control_terminate ? RX_IDLE : RX_SKIP;
          end else begin
            rx_crc   <= crc_next;
            rx_state <= RX_DATA;
          end
        end
        RX_DATA: begin
          rx_crc <= crc_next;
          if (frame_lane0) begin
            rx_crc <= CRC_INIT;
          end else if (start_lane4) begin
            rx_state      <= RX_PREAMBLE_LANE4;
            rx_lane4_time <= time_local + LANE4_ADJUST;
          end else if (first_control_found) begin
            rx_state <= first_control_terminate ? RX_IDLE : RX_SKIP;
          end
        end
        default: begin
          rx_crc <= CRC_INIT;
          if (frame_lane0) begin
            rx_state <= RX_DATA;
          end else if (start_lane4) begin
            rx_state      <= RX_PREAMBLE_LANE4;
            rx_lane4_time <= time_local + LANE4_ADJUST;
          end else if (any_end_character & ~start_lane0) begin
            rx_state <= RX_IDLE;
          end
        end
      endcase
    end
  end

  als_mac_rx_pack #(
      .LANES(8)
  ) u_pack (
      .clk       (clk),
      .rst_n     (rst_n),
      .sof       (sof),
      .abandon   (abandon),
      .sof_time  (sof_time),
      .time_valid(time_valid),
      .push      (push),
      .push_data (view_data),
      .push_count(push_count),
      .eof       (eof),
      .eof_symbol(eof_symbol),
      .eof_fcs_ok(fcs_ok),
      .wr_valid  (wr_valid),
      .wr_ready  (wr_ready),
      .wr_data   (wr_data),
      .wr_flush  (wr_flush),
      .drop_pulse(drop_pulse)
  );

endmodule
