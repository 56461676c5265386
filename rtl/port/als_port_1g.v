// One 1G network port: GMII receive and transmit MACs, a port time copy
// in each port clock domain, and the two FIFOs that cross into the core.
// The domain crossings are those of als_port_core; only the MACs and pins
// are the block's own.
module als_port_1g #(
    parameter PORT = 0
) (
    clk,
    rst_n,
    gmii_rx_clk,
    gmii_rx_rst_n,
    gmii_rxd,
    gmii_rx_dv,
    gmii_rx_er,
    gmii_tx_clk,
    gmii_tx_rst_n,
    gmii_txd,
    gmii_tx_en,
    gmii_tx_er,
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
  input wire gmii_rx_clk;
  input wire gmii_rx_rst_n;
  input wire [7:0] gmii_rxd;
  input wire gmii_rx_dv;
  input wire gmii_rx_er;
  input wire gmii_tx_clk;
  input wire gmii_tx_rst_n;
  output wire [7:0] gmii_txd;
  output wire gmii_tx_en;
  output wire gmii_tx_er;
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

  localparam TX_LEVEL_W = TX_FIFO_ADDR_W_1G + 2;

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
      .PERIOD        (PERIOD_1G),
      .RX_FIFO_ADDR_W(RX_FIFO_ADDR_W_1G),
      .TX_FIFO_ADDR_W(TX_FIFO_ADDR_W_1G)
  ) u_core (
      .clk                  (clk),
      .rst_n                (rst_n),
      .rx_clk               (gmii_rx_clk),
      .rx_rst_n_in          (gmii_rx_rst_n),
      .tx_clk               (gmii_tx_clk),
      .tx_rst_n_in          (gmii_tx_rst_n),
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
  als_mac_rx_1g u_rx_mac (
      .clk       (gmii_rx_clk),
      .rst_n     (rx_rst_n),
      .gmii_rxd  (gmii_rxd),
      .gmii_rx_dv(gmii_rx_dv),
      .gmii_rx_er(gmii_rx_er),
      .time_local(rx_time_local),
      .time_valid(rx_time_valid),
      .wr_valid  (rx_write_valid),
      .wr_ready  (rx_write_ready),
      .wr_data   (rx_write_data),
      .wr_flush  (rx_write_flush),
      .drop_pulse(rx_drop_port)
  );

  // Transmit
  als_mac_tx_1g #(
      .LEVEL_W(TX_LEVEL_W)
  ) u_tx_mac (
      .clk         (gmii_tx_clk),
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
      .gmii_txd    (gmii_txd),
      .gmii_tx_en  (gmii_tx_en),
      .gmii_tx_er  (gmii_tx_er),
      .late_pulse  (tx_late_port),
      .abort_pulse (tx_abort_port),
      .start_pulse (tx_start_port)
  );

endmodule
