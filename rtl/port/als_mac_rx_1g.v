// GMII receive MAC. It finds the preamble and start-of-frame delimiter,
// stamps the frame with the port copy of local time, checks the FCS over
// the whole frame and hands the bytes to the packer, which strips the FCS
// and writes 64-bit beats into the receive FIFO.
module als_mac_rx_1g (
    clk,
    rst_n,
    gmii_rxd,
    gmii_rx_dv,
    gmii_rx_er,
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
  input wire [7:0] gmii_rxd;
  input wire gmii_rx_dv;
  input wire gmii_rx_er;
  input wire [TIME_W-1:0] time_local;
  input wire time_valid;
  output wire wr_valid;
  input wire wr_ready;
  output wire [RXB_W-1:0] wr_data;
  input wire wr_flush;
  output wire drop_pulse;

  // The stamp names the edge at which the first preamble byte reached the
  // pins: the delimiter follows seven byte times later, and it is sampled
  // one edge after the PHY drove it.
  localparam [TIME_W-1:0] SOF_ADJUST = 64'd8 * PERIOD_1G;

  localparam RX_IDLE = 2'd0;
  localparam RX_PREAMBLE = 2'd1;
  localparam RX_DATA = 2'd2;
  localparam RX_SKIP = 2'd3;

  reg  [      7:0] rxd_s1;
  reg              rx_dv_s1;
  reg              rx_er_s1;

  reg  [      1:0] rx_state;
  reg  [CRC_W-1:0] rx_crc;
  reg              rx_symbol_error;
  wire [CRC_W-1:0] rx_crc_next;

  wire             sof;
  wire             abandon;
  wire             push;
  wire             eof;

  // Input registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxd_s1   <= 8'd0;
      rx_dv_s1 <= 1'b0;
      rx_er_s1 <= 1'b0;
    end else begin
      rxd_s1   <= gmii_rxd;
      rx_dv_s1 <= gmii_rx_dv;
      rx_er_s1 <= gmii_rx_er;
    end
  end

  // Framing
  assign sof  = rx_dv_s1 & ~rx_er_s1 & (rxd_s1 == ETH_SFD) & ((rx_state == RX_IDLE) | (rx_state == RX_PREAMBLE));
  assign push = rx_dv_s1 & (rx_state == RX_DATA);
  assign eof = ~rx_dv_s1 & (rx_state == RX_DATA);

  // A burst that turns bad or ends before its delimiter is a frame lost
  // whole, and is counted like one
  assign abandon = ((rx_state == RX_IDLE) | (rx_state == RX_PREAMBLE)) & ~sof &
      (rx_dv_s1 ? (rx_er_s1 | (rxd_s1 != ETH_PREAMBLE)) : (rx_state == RX_PREAMBLE));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_state  <= RX_IDLE;
      rx_crc    <= CRC_INIT;
      rx_symbol_error <= 1'b0;
    end else begin
      case (rx_state)
        RX_IDLE, RX_PREAMBLE: begin
          rx_crc    <= CRC_INIT;
          rx_symbol_error <= 1'b0;
          if (!rx_dv_s1) begin
            rx_state <= RX_IDLE;
          end else if (sof) begin
            rx_state <= RX_DATA;
          end else if ((rxd_s1 == ETH_PREAMBLE) & ~rx_er_s1) begin
            rx_state <= RX_PREAMBLE;
          end else begin
            rx_state <= RX_SKIP;
          end
        end
        RX_DATA: begin
          if (rx_dv_s1) begin
            rx_crc    <= rx_crc_next;
            rx_symbol_error <= rx_symbol_error | rx_er_s1;
          end else begin
            rx_state <= RX_IDLE;
          end
        end
        default: begin
          if (!rx_dv_s1) begin
            rx_state <= RX_IDLE;
          end
        end
      endcase
    end
  end

  als_mac_crc #(
      .LANES(1)
  ) u_crc (
      .crc_in (rx_crc),
      .data   (rxd_s1),
      .mask   (1'b1),
      .crc_out(rx_crc_next)
  );

  als_mac_rx_pack #(
      .LANES(1)
  ) u_pack (
      .clk       (clk),
      .rst_n     (rst_n),
      .sof       (sof),
      .abandon   (abandon),
      .sof_time  (time_local - SOF_ADJUST),
      .time_valid(time_valid),
      .push      (push),
      .push_data (rxd_s1),
      .push_count(4'd1),
      .eof       (eof),
      .eof_symbol(rx_symbol_error),
      .eof_fcs_ok(rx_crc == CRC_RESIDUE),
      .wr_valid  (wr_valid),
      .wr_ready  (wr_ready),
      .wr_data   (wr_data),
      .wr_flush  (wr_flush),
      .drop_pulse(drop_pulse)
  );

endmodule
