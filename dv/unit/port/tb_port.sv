// Port block testbench: one 1G port and one 10G port on their own clocks
module tb_port;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  logic g_rx_clk = 1'b0;
  logic g_rx_rst_n = 1'b1;
  logic g_tx_clk = 1'b0;
  logic g_tx_rst_n = 1'b1;
  logic [7:0] gmii_rxd = 8'd0;
  logic gmii_rx_dv = 1'b0;
  logic gmii_rx_er = 1'b0;
  wire [7:0] gmii_txd;
  wire gmii_tx_en;
  wire gmii_tx_er;

  logic x_rx_clk = 1'b0;
  logic x_rx_rst_n = 1'b1;
  logic x_tx_clk = 1'b0;
  logic x_tx_rst_n = 1'b1;
  logic [63:0] xgmii_rxd = {8{8'h07}};
  logic [7:0] xgmii_rxc = 8'hFF;
  wire [63:0] xgmii_txd;
  wire [7:0] xgmii_txc;

  wire g_rxq_valid;
  logic g_rxq_ready = 1'b1;
  wire [71:0] g_rxq_data;
  wire g_rxq_flush;
  logic g_txq_valid = 1'b0;
  wire g_txq_ready;
  logic [68:0] g_txq_data = '0;
  wire g_txq_flush;
  wire g_tx_lost_valid;
  wire [5:0] g_tx_lost_count;
  wire g_tx_late_pulse;
  wire g_tx_abort_pulse;
  wire g_rx_drop_pulse;

  wire x_rxq_valid;
  logic x_rxq_ready = 1'b1;
  wire [71:0] x_rxq_data;
  wire x_rxq_flush;
  logic x_txq_valid = 1'b0;
  wire x_txq_ready;
  logic [68:0] x_txq_data = '0;
  wire x_txq_flush;
  wire x_tx_lost_valid;
  wire [5:0] x_tx_lost_count;
  wire x_tx_late_pulse;
  wire x_tx_abort_pulse;
  wire x_rx_drop_pulse;

  logic tb_sample_toggle = 1'b0;
  logic [63:0] tb_sample_local = '0;
  logic [63:0] tb_sample_offset = '0;
  logic [63:0] tb_sample_offset_next = '0;
  logic [63:0] tb_sample_offset_eff = '0;
  logic [39:0] tb_sample_rate = '0;

  // Receive beats and flush starts, captured for the test
  logic [73:0] g_rx_cap = '0;
  logic [31:0] g_rx_seq = '0;
  logic g_rx_flush_d = 1'b0;
  logic [73:0] x_rx_cap = '0;
  logic [31:0] x_rx_seq = '0;
  logic x_rx_flush_d = 1'b0;
  logic [31:0] g_late_count = '0;
  logic [31:0] g_abort_count = '0;
  logic [31:0] x_late_count = '0;
  logic [31:0] x_abort_count = '0;
  logic [31:0] g_drop_count = '0;
  logic [31:0] g_lost_count = '0;
  logic [31:0] x_lost_count = '0;
  logic [31:0] x_drop_count = '0;
  wire          x_rx_start = (xgmii_rxc[0] && xgmii_rxd[7:0] == 8'hFB) || (xgmii_rxc[4] && xgmii_rxd[39:32] == 8'hFB);
  wire x_tx_start = xgmii_txc[0] && xgmii_txd[7:0] == 8'hFB;

  always @(posedge clk) begin
    g_rx_flush_d <= g_rxq_flush;
    x_rx_flush_d <= x_rxq_flush;
    if ((g_rxq_valid && g_rxq_ready) || (g_rxq_flush && !g_rx_flush_d)) begin
      g_rx_cap <= {
        g_rxq_valid && g_rxq_ready,
        g_rxq_flush && !g_rx_flush_d,
        g_rxq_valid && g_rxq_ready ? g_rxq_data : 72'd0
      };
      g_rx_seq <= g_rx_seq + 1;
    end
    if ((x_rxq_valid && x_rxq_ready) || (x_rxq_flush && !x_rx_flush_d)) begin
      x_rx_cap <= {
        x_rxq_valid && x_rxq_ready,
        x_rxq_flush && !x_rx_flush_d,
        x_rxq_valid && x_rxq_ready ? x_rxq_data : 72'd0
      };
      x_rx_seq <= x_rx_seq + 1;
    end
    if (g_tx_late_pulse) g_late_count <= g_late_count + 1;
    if (g_tx_abort_pulse) g_abort_count <= g_abort_count + 1;
    if (x_tx_late_pulse) x_late_count <= x_late_count + 1;
    if (x_tx_abort_pulse) x_abort_count <= x_abort_count + 1;
    if (g_rx_drop_pulse) g_drop_count <= g_drop_count + 1;
    if (g_tx_lost_valid) g_lost_count <= g_lost_count + g_tx_lost_count;
    if (x_tx_lost_valid) x_lost_count <= x_lost_count + x_tx_lost_count;
    if (x_rx_drop_pulse) x_drop_count <= x_drop_count + 1;
  end

  als_port_1g #(
      .PORT(0)
  ) u_p1g (
      .clk               (clk),
      .rst_n             (rst_n),
      .gmii_rx_clk       (g_rx_clk),
      .gmii_rx_rst_n     (g_rx_rst_n),
      .gmii_rxd          (gmii_rxd),
      .gmii_rx_dv        (gmii_rx_dv),
      .gmii_rx_er        (gmii_rx_er),
      .gmii_tx_clk       (g_tx_clk),
      .gmii_tx_rst_n     (g_tx_rst_n),
      .gmii_txd          (gmii_txd),
      .gmii_tx_en        (gmii_tx_en),
      .gmii_tx_er        (gmii_tx_er),
      .rx_queue_valid         (g_rxq_valid),
      .rx_queue_ready         (g_rxq_ready),
      .rx_queue_data          (g_rxq_data),
      .rx_queue_flush         (g_rxq_flush),
      .tx_queue_valid         (g_txq_valid),
      .tx_queue_ready         (g_txq_ready),
      .tx_queue_data          (g_txq_data),
      .tx_queue_flush         (g_txq_flush),
      .tx_queue_lost_valid    (g_tx_lost_valid),
      .tx_queue_lost_count    (g_tx_lost_count),
      .tb_sample_toggle     (tb_sample_toggle),
      .tb_sample_local      (tb_sample_local),
      .tb_sample_offset     (tb_sample_offset),
      .tb_sample_offset_next(tb_sample_offset_next),
      .tb_sample_offset_eff (tb_sample_offset_eff),
      .tb_sample_rate       (tb_sample_rate),
      .tx_late_pulse     (g_tx_late_pulse),
      .tx_abort_pulse    (g_tx_abort_pulse),
      .rx_drop_pulse     (g_rx_drop_pulse)
  );

  als_port_10g #(
      .PORT(8)
  ) u_p10g (
      .clk               (clk),
      .rst_n             (rst_n),
      .xgmii_rx_clk      (x_rx_clk),
      .xgmii_rx_rst_n    (x_rx_rst_n),
      .xgmii_rxd         (xgmii_rxd),
      .xgmii_rxc         (xgmii_rxc),
      .xgmii_tx_clk      (x_tx_clk),
      .xgmii_tx_rst_n    (x_tx_rst_n),
      .xgmii_txd         (xgmii_txd),
      .xgmii_txc         (xgmii_txc),
      .rx_queue_valid         (x_rxq_valid),
      .rx_queue_ready         (x_rxq_ready),
      .rx_queue_data          (x_rxq_data),
      .rx_queue_flush         (x_rxq_flush),
      .tx_queue_valid         (x_txq_valid),
      .tx_queue_ready         (x_txq_ready),
      .tx_queue_data          (x_txq_data),
      .tx_queue_flush         (x_txq_flush),
      .tx_queue_lost_valid    (x_tx_lost_valid),
      .tx_queue_lost_count    (x_tx_lost_count),
      .tb_sample_toggle     (tb_sample_toggle),
      .tb_sample_local      (tb_sample_local),
      .tb_sample_offset     (tb_sample_offset),
      .tb_sample_offset_next(tb_sample_offset_next),
      .tb_sample_offset_eff (tb_sample_offset_eff),
      .tb_sample_rate       (tb_sample_rate),
      .tx_late_pulse     (x_tx_late_pulse),
      .tx_abort_pulse    (x_tx_abort_pulse),
      .rx_drop_pulse     (x_rx_drop_pulse)
  );

endmodule
