// XGMII receive MAC. A frame may start in lane 0 or lane 4 and end in any
// lane. Bytes are moved down to lane 0 before the packer, the CRC runs
// over up to eight lanes a cycle, and any control character other than
// terminate inside a frame ends it with a symbol error.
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
    wr_flush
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

  localparam [TIME_W-1:0] LANE4_ADJUST = 64'd4 * BYTE_TIME_10G;

  localparam XR_IDLE = 2'd0;
  localparam XR_PRE4 = 2'd1;
  localparam XR_DATA = 2'd2;
  localparam XR_SKIP = 2'd3;

  reg     [      63:0] rxd_s1;
  reg     [       7:0] rxc_s1;

  reg     [       1:0] rx_state;
  reg     [ CRC_W-1:0] rx_crc;
  reg     [TIME_W-1:0] rx_lane4_time;

  wire                 start_lane0;
  wire                 start_lane4;
  wire                 sfd_lane0_ok;
  wire                 sfd_lane4_ok;
  wire                 any_end_char;
  wire                 in_data;
  wire    [      63:0] view_data;
  wire    [       7:0] view_ctrl;
  wire    [       3:0] view_len;
  reg     [       3:0] first_ctrl;
  reg                  first_found;
  reg                  first_is_term;
  wire    [       3:0] push_count;
  reg     [       7:0] push_mask;
  wire    [ CRC_W-1:0] crc_base;
  wire    [ CRC_W-1:0] crc_next;

  wire                 sof;
  wire    [TIME_W-1:0] sof_time;
  wire                 push;
  wire                 eof;
  wire                 eof_symbol;

  integer              lane;

  // Input registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxd_s1 <= {8{XGC_IDLE}};
      rxc_s1 <= 8'hFF;
    end else begin
      rxd_s1 <= xgmii_rxd;
      rxc_s1 <= xgmii_rxc;
    end
  end

  // Starts
  assign start_lane0 = rxc_s1[0] & (rxd_s1[7:0] == XGC_START);
  assign start_lane4 = rxc_s1[4] & (rxd_s1[39:32] == XGC_START);
  assign sfd_lane0_ok = (rxc_s1[7:1] == 7'd0) & (rxd_s1[63:56] == ETH_SFD);
  assign sfd_lane4_ok = (rxc_s1[3:0] == 4'd0) & (rxd_s1[31:24] == ETH_SFD);

  // Data view: the whole word in a frame, its upper half in the
  // delimiter word of a lane-4 start
  assign in_data = (rx_state == XR_DATA) | ((rx_state == XR_PRE4) & sfd_lane4_ok);
  assign view_data = (rx_state == XR_PRE4) ? {32'd0, rxd_s1[63:32]} : rxd_s1;
  assign view_ctrl = (rx_state == XR_PRE4) ? {4'd0, rxc_s1[7:4]} : rxc_s1;
  assign view_len = (rx_state == XR_PRE4) ? 4'd4 : 4'd8;

  always @(*) begin
    first_ctrl    = 4'd0;
    first_found   = 1'b0;
    first_is_term = 1'b0;
    for (lane = 7; lane >= 0; lane = lane - 1) begin
      if (view_ctrl[lane]) begin
        first_ctrl    = lane[3:0];
        first_found   = 1'b1;
        first_is_term = (view_data[lane*8+:8] == XGC_TERM);
      end
    end
  end

  assign push_count = first_found ? first_ctrl : view_len;

  always @(*) begin
    for (lane = 0; lane < 8; lane = lane + 1) begin
      push_mask[lane] = (lane < push_count);
    end
  end

  assign any_end_char = |(rxc_s1 & {
    rxd_s1[63:56] == XGC_TERM || rxd_s1[63:56] == XGC_IDLE,
    rxd_s1[55:48] == XGC_TERM || rxd_s1[55:48] == XGC_IDLE,
    rxd_s1[47:40] == XGC_TERM || rxd_s1[47:40] == XGC_IDLE,
    rxd_s1[39:32] == XGC_TERM || rxd_s1[39:32] == XGC_IDLE,
    rxd_s1[31:24] == XGC_TERM || rxd_s1[31:24] == XGC_IDLE,
    rxd_s1[23:16] == XGC_TERM || rxd_s1[23:16] == XGC_IDLE,
    rxd_s1[15:8] == XGC_TERM || rxd_s1[15:8] == XGC_IDLE,
    rxd_s1[7:0] == XGC_TERM || rxd_s1[7:0] == XGC_IDLE
  });

  // Frame events
  assign sof = ((rx_state == XR_IDLE) & start_lane0 & sfd_lane0_ok) | ((rx_state == XR_PRE4) & sfd_lane4_ok);
  assign sof_time = (rx_state == XR_PRE4) ? rx_lane4_time : time_local;
  assign push = in_data;
  assign eof = in_data & first_found;
  assign eof_symbol = ~first_is_term;

  assign crc_base = (rx_state == XR_PRE4) ? CRC_INIT : rx_crc;

  als_mac_crc #(
      .LANES(8)
  ) u_crc (
      .crc_in (crc_base),
      .data   (view_data),
      .mask   (push_mask),
      .crc_out(crc_next)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_state      <= XR_IDLE;
      rx_crc        <= CRC_INIT;
      rx_lane4_time <= {TIME_W{1'b0}};
    end else begin
      case (rx_state)
        XR_IDLE: begin
          rx_crc <= CRC_INIT;
          if (start_lane0) begin
            rx_state <= sfd_lane0_ok ? XR_DATA : XR_SKIP;
          end else if (start_lane4) begin
            rx_state      <= XR_PRE4;
            rx_lane4_time <= time_local + LANE4_ADJUST;
          end
        end
        XR_PRE4: begin
          if (!sfd_lane4_ok) begin
            rx_state <= any_end_char ? XR_IDLE : XR_SKIP;
          end else if (first_found) begin
            rx_state <= first_is_term ? XR_IDLE : XR_SKIP;
          end else begin
            rx_crc   <= crc_next;
            rx_state <= XR_DATA;
          end
        end
        XR_DATA: begin
          rx_crc <= crc_next;
          if (first_found) begin
            rx_state <= first_is_term ? XR_IDLE : XR_SKIP;
          end
        end
        default: begin
          if (any_end_char) begin
            rx_state <= XR_IDLE;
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
      .sof       (sof & time_valid),
      .sof_time  (sof_time),
      .push      (push),
      .push_data (view_data),
      .push_count(push_count),
      .eof       (eof),
      .eof_symbol(eof_symbol),
      .eof_fcs_ok(crc_next == CRC_RESIDUE),
      .wr_valid  (wr_valid),
      .wr_ready  (wr_ready),
      .wr_data   (wr_data),
      .wr_flush  (wr_flush)
  );

endmodule
