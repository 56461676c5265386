// One 10G network port: XGMII receive and transmit MACs, a port time copy
// in each port clock domain, and the two FIFOs that cross into the core.
// The domain crossings are those of als_port_core; only the MACs and pins
// are the block's own.
module als_port_10g #(
    parameter PORT = 0
) (
    clk,
    rst_n,
    xgmii_rx_clk,
    xgmii_rx_rst_n,
    xgmii_rxd,
    xgmii_rxc,
    xgmii_tx_clk,
    xgmii_tx_rst_n,
    xgmii_txd,
    xgmii_txc,
    rx_queue_valid,
    rx_queue_ready,
    rx_queue_data,
    rx_queue_flush,
    tx_queue_valid,
    tx_queue_ready,
    tx_queue_data,
    tx_queue_flush,
    tx_queue_lost_valid,
    tx_queue_lost_count,
    tb_sample_toggle,
    tb_sample_local,
    tb_sample_offset,
    tb_sample_offset_next,
    tb_sample_offset_eff,
    tb_sample_rate,
    tx_late_pulse,
    tx_abort_pulse,
    rx_drop_pulse
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_port.vh"

  input wire clk;
  input wire rst_n;
  input wire xgmii_rx_clk;
  input wire xgmii_rx_rst_n;
  input wire [63:0] xgmii_rxd;
  input wire [7:0] xgmii_rxc;
  input wire xgmii_tx_clk;
  input wire xgmii_tx_rst_n;
  output wire [63:0] xgmii_txd;
  output wire [7:0] xgmii_txc;
  output wire rx_queue_valid;
  input wire rx_queue_ready;
  output wire [RXB_W-1:0] rx_queue_data;
  output wire rx_queue_flush;
  input wire tx_queue_valid;
  output wire tx_queue_ready;
  input wire [TXB_W-1:0] tx_queue_data;
  output wire tx_queue_flush;
  output wire tx_queue_lost_valid;
  output wire [TX_LOST_W-1:0] tx_queue_lost_count;
  input wire tb_sample_toggle;
  input wire [TIME_W-1:0] tb_sample_local;
  input wire [TIME_W-1:0] tb_sample_offset;
  input wire [TIME_W-1:0] tb_sample_offset_next;
  input wire [TIME_W-1:0] tb_sample_offset_eff;
  input wire [RATE_W-1:0] tb_sample_rate;
  output wire tx_late_pulse;
  output wire tx_abort_pulse;
  output wire rx_drop_pulse;

  localparam TX_LEVEL_W = TX_FIFO_ADDR_W_10G + 2;

  wire                  rx_rst_n;
  wire [    TIME_W-1:0] rx_time_local;
  wire                  rx_time_valid;
  wire                  rx_write_valid;
  wire                  rx_write_ready;
  wire [     RXB_W-1:0] rx_write_data;
  wire                  rx_write_flush;
  wire                  rx_drop_port;

  wire                  tx_mac_rst_n;
  wire                  tx_cut_request;
  wire [    TIME_W-1:0] tx_time_local;
  wire [    TIME_W-1:0] tx_time_cluster;
  wire                  tx_time_valid;
  wire                  tx_read_valid;
  wire                  tx_read_ready;
  wire [     TXB_W-1:0] tx_read_data;
  wire                  tx_read_flush;
  wire [TX_LEVEL_W-1:0] tx_read_level;
  wire                  tx_read_mark;
  wire                  tx_late_port;
  wire                  tx_abort_port;
  wire                  tx_start_port;

  // The copies follow rate changes through their own frequency loop, so
  // the broadcast rate is not used.
  wire                  unused_ok = &{1'b0, tb_sample_rate};

  als_port_core #(
      .PERIOD        (PERIOD_10G),
      .RX_FIFO_ADDR_W(RX_FIFO_ADDR_W_10G),
      .TX_FIFO_ADDR_W(TX_FIFO_ADDR_W_10G)
  ) u_core (
      .clk                  (clk),
      .rst_n                (rst_n),
      .rx_clk               (xgmii_rx_clk),
      .rx_rst_n_in          (xgmii_rx_rst_n),
      .tx_clk               (xgmii_tx_clk),
      .tx_rst_n_in          (xgmii_tx_rst_n),
      .rx_queue_valid       (rx_queue_valid),
      .rx_queue_ready       (rx_queue_ready),
      .rx_queue_data        (rx_queue_data),
      .rx_queue_flush       (rx_queue_flush),
      .tx_queue_valid       (tx_queue_valid),
      .tx_queue_ready       (tx_queue_ready),
      .tx_queue_data        (tx_queue_data),
      .tx_queue_flush       (tx_queue_flush),
      .tx_queue_lost_valid  (tx_queue_lost_valid),
      .tx_queue_lost_count  (tx_queue_lost_count),
      .tb_sample_toggle     (tb_sample_toggle),
      .tb_sample_local      (tb_sample_local),
      .tb_sample_offset     (tb_sample_offset),
      .tb_sample_offset_next(tb_sample_offset_next),
      .tb_sample_offset_eff (tb_sample_offset_eff),
      .tx_late_pulse        (tx_late_pulse),
      .tx_abort_pulse       (tx_abort_pulse),
      .rx_drop_pulse        (rx_drop_pulse),
      .rx_rst_n             (rx_rst_n),
      .rx_time_local        (rx_time_local),
      .rx_time_valid        (rx_time_valid),
      .rx_write_valid       (rx_write_valid),
      .rx_write_ready       (rx_write_ready),
      .rx_write_data        (rx_write_data),
      .rx_write_flush       (rx_write_flush),
      .rx_drop_port         (rx_drop_port),
      .tx_mac_rst_n         (tx_mac_rst_n),
      .tx_cut_request       (tx_cut_request),
      .tx_time_local        (tx_time_local),
      .tx_time_cluster      (tx_time_cluster),
      .tx_time_valid        (tx_time_valid),
      .tx_read_valid        (tx_read_valid),
      .tx_read_ready        (tx_read_ready),
      .tx_read_data         (tx_read_data),
      .tx_read_flush        (tx_read_flush),
      .tx_read_level        (tx_read_level),
      .tx_read_mark         (tx_read_mark),
      .tx_late_port         (tx_late_port),
      .tx_abort_port        (tx_abort_port),
      .tx_start_port        (tx_start_port)
  );

  // Receive
  als_mac_rx_10g u_rx_mac (
      .clk       (xgmii_rx_clk),
      .rst_n     (rx_rst_n),
      .xgmii_rxd (xgmii_rxd),
      .xgmii_rxc (xgmii_rxc),
      .time_local(rx_time_local),
      .time_valid(rx_time_valid),
      .wr_valid  (rx_write_valid),
      .wr_ready  (rx_write_ready),
      .wr_data   (rx_write_data),
      .wr_flush  (rx_write_flush),
      .drop_pulse(rx_drop_port)
  );

  // Transmit
  als_mac_tx_10g #(
      .LEVEL_W(TX_LEVEL_W)
  ) u_tx_mac (
      .clk         (xgmii_tx_clk),
      .rst_n       (tx_mac_rst_n),
      .fifo_valid  (tx_read_valid),
      .fifo_ready  (tx_read_ready),
      .fifo_data   (tx_read_data),
      .fifo_level  (tx_read_level),
      .fifo_flush  (tx_read_flush),
      .fifo_mark   (tx_read_mark),
      .cut_request (tx_cut_request),
      .time_local  (tx_time_local),
      .time_valid  (tx_time_valid),
      .time_cluster(tx_time_cluster),
      .xgmii_txd   (xgmii_txd),
      .xgmii_txc   (xgmii_txc),
      .late_pulse  (tx_late_port),
      .abort_pulse (tx_abort_port),
      .start_pulse (tx_start_port)
  );

endmodule
