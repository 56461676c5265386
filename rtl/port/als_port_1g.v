// One 1G network port: GMII receive and transmit MACs, a port time copy
// in each port clock domain, and the two FIFOs that cross into the core.
// Each domain's reset passes through its own reset synchronizer, and each
// FIFO flushes as a whole when either of its sides is reset.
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
    rxq_valid,
    rxq_ready,
    rxq_data,
    rxq_flush,
    txq_valid,
    txq_ready,
    txq_data,
    txq_flush,
    tb_smp_toggle,
    tb_smp_local,
    tb_smp_offset,
    tb_smp_offset_next,
    tb_smp_offset_eff,
    tb_smp_rate,
    tx_late_pulse,
    tx_abort_pulse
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
  output wire rxq_valid;
  input wire rxq_ready;
  output wire [RXB_W-1:0] rxq_data;
  output wire rxq_flush;
  input wire txq_valid;
  output wire txq_ready;
  input wire [TXB_W-1:0] txq_data;
  output wire txq_flush;
  input wire tb_smp_toggle;
  input wire [TIME_W-1:0] tb_smp_local;
  input wire [TIME_W-1:0] tb_smp_offset;
  input wire [TIME_W-1:0] tb_smp_offset_next;
  input wire [TIME_W-1:0] tb_smp_offset_eff;
  input wire [RATE_W-1:0] tb_smp_rate;
  output wire tx_late_pulse;
  output wire tx_abort_pulse;

  localparam TX_LEVEL_W = TX_FIFO_ADDR_W + 2;

  wire                  core_rst_n;
  wire                  rx_rst_n;
  wire                  tx_rst_n;

  wire [    TIME_W-1:0] rx_time_local;
  wire [    TIME_W-1:0] rx_time_cluster;
  wire                  rx_time_valid;
  wire [    TIME_W-1:0] tx_time_local;
  wire [    TIME_W-1:0] tx_time_cluster;
  wire                  tx_time_valid;

  wire                  rx_wr_valid;
  wire                  rx_wr_ready;
  wire [     RXB_W-1:0] rx_wr_data;
  wire                  rx_wr_flush;

  wire                  tx_rd_valid;
  wire                  tx_rd_ready;
  wire [     TXB_W-1:0] tx_rd_data;
  wire                  tx_rd_flush;
  wire [TX_LEVEL_W-1:0] tx_rd_level;

  wire                  tx_late_port;
  wire                  tx_abort_port;
  wire                  event_pair_rst_n;
  wire                  event_tx_rst_n;
  wire                  event_core_rst_n;

  // The copies follow rate changes through their own frequency loop, so
  // the broadcast rate is not used, and receive stamps use local time only.
  wire                  unused_ok = &{1'b0, tb_smp_rate, rx_time_cluster};

  // Resets
  als_rst_sync u_core_rst (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(core_rst_n)
  );

  als_rst_sync u_rx_rst (
      .clk      (gmii_rx_clk),
      .rst_n_in (gmii_rx_rst_n),
      .rst_n_out(rx_rst_n)
  );

  als_rst_sync u_tx_rst (
      .clk      (gmii_tx_clk),
      .rst_n_in (gmii_tx_rst_n),
      .rst_n_out(tx_rst_n)
  );

  // Receive
  als_port_time #(
      .PERIOD(PERIOD_1G)
  ) u_rx_time (
      .clk            (gmii_rx_clk),
      .rst_n          (rx_rst_n),
      .smp_toggle     (tb_smp_toggle),
      .smp_local      (tb_smp_local),
      .smp_offset     (tb_smp_offset),
      .smp_offset_next(tb_smp_offset_next),
      .smp_offset_eff (tb_smp_offset_eff),
      .time_local     (rx_time_local),
      .time_cluster   (rx_time_cluster),
      .time_valid     (rx_time_valid)
  );

  als_mac_rx_1g u_rx_mac (
      .clk       (gmii_rx_clk),
      .rst_n     (rx_rst_n),
      .gmii_rxd  (gmii_rxd),
      .gmii_rx_dv(gmii_rx_dv),
      .gmii_rx_er(gmii_rx_er),
      .time_local(rx_time_local),
      .time_valid(rx_time_valid),
      .wr_valid  (rx_wr_valid),
      .wr_ready  (rx_wr_ready),
      .wr_data   (rx_wr_data),
      .wr_flush  (rx_wr_flush)
  );

  als_afifo #(
      .WIDTH (RXB_W),
      .ADDR_W(RX_FIFO_ADDR_W)
  ) u_rx_fifo (
      .wr_clk  (gmii_rx_clk),
      .wr_rst_n(rx_rst_n),
      .wr_valid(rx_wr_valid),
      .wr_ready(rx_wr_ready),
      .wr_data (rx_wr_data),
      .wr_flush(rx_wr_flush),
      .rd_clk  (clk),
      .rd_rst_n(core_rst_n),
      .rd_valid(rxq_valid),
      .rd_ready(rxq_ready),
      .rd_data (rxq_data),
      .rd_flush(rxq_flush),
      // the receive side does not need the fill level
      .rd_level()
  );

  // Transmit
  als_afifo #(
      .WIDTH (TXB_W),
      .ADDR_W(TX_FIFO_ADDR_W)
  ) u_tx_fifo (
      .wr_clk  (clk),
      .wr_rst_n(core_rst_n),
      .wr_valid(txq_valid),
      .wr_ready(txq_ready),
      .wr_data (txq_data),
      .wr_flush(txq_flush),
      .rd_clk  (gmii_tx_clk),
      .rd_rst_n(tx_rst_n),
      .rd_valid(tx_rd_valid),
      .rd_ready(tx_rd_ready),
      .rd_data (tx_rd_data),
      .rd_flush(tx_rd_flush),
      .rd_level(tx_rd_level)
  );

  als_port_time #(
      .PERIOD(PERIOD_1G)
  ) u_tx_time (
      .clk            (gmii_tx_clk),
      .rst_n          (tx_rst_n),
      .smp_toggle     (tb_smp_toggle),
      .smp_local      (tb_smp_local),
      .smp_offset     (tb_smp_offset),
      .smp_offset_next(tb_smp_offset_next),
      .smp_offset_eff (tb_smp_offset_eff),
      .time_local     (tx_time_local),
      .time_cluster   (tx_time_cluster),
      .time_valid     (tx_time_valid)
  );

  als_mac_tx_1g #(
      .LEVEL_W(TX_LEVEL_W)
  ) u_tx_mac (
      .clk         (gmii_tx_clk),
      .rst_n       (tx_rst_n),
      .fifo_valid  (tx_rd_valid),
      .fifo_ready  (tx_rd_ready),
      .fifo_data   (tx_rd_data),
      .fifo_level  (tx_rd_level),
      .fifo_flush  (tx_rd_flush),
      .time_local  (tx_time_local),
      .time_valid  (tx_time_valid),
      .time_cluster(tx_time_cluster),
      .gmii_txd    (gmii_txd),
      .gmii_tx_en  (gmii_tx_en),
      .gmii_tx_er  (gmii_tx_er),
      .late_pulse  (tx_late_port),
      .abort_pulse (tx_abort_port)
  );

  // Event pulses into the core. Their toggles are reset only when both
  // domains are, because a toggle cleared by one side alone would look
  // like an event to the other.
  assign event_pair_rst_n = rst_n | gmii_tx_rst_n;

  als_rst_sync u_event_tx_rst (
      .clk      (gmii_tx_clk),
      .rst_n_in (event_pair_rst_n),
      .rst_n_out(event_tx_rst_n)
  );

  als_rst_sync u_event_core_rst (
      .clk      (clk),
      .rst_n_in (event_pair_rst_n),
      .rst_n_out(event_core_rst_n)
  );

  als_sync_pulse u_late_sync (
      .src_clk  (gmii_tx_clk),
      .src_rst_n(event_tx_rst_n),
      .src_pulse(tx_late_port),
      .dst_clk  (clk),
      .dst_rst_n(event_core_rst_n),
      .dst_pulse(tx_late_pulse)
  );

  als_sync_pulse u_abort_sync (
      .src_clk  (gmii_tx_clk),
      .src_rst_n(event_tx_rst_n),
      .src_pulse(tx_abort_port),
      .dst_clk  (clk),
      .dst_rst_n(event_core_rst_n),
      .dst_pulse(tx_abort_pulse)
  );

endmodule
