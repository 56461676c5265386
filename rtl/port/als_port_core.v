// Clock-domain side of a network port, shared by the 1G and 10G blocks:
// reset synchronizers, a port time copy in each port domain, the two FIFOs
// into the core and the event pulse synchronizers. The MACs sit outside
// and differ only in their pins. The transmit MAC is reset two cycles
// after it sees a transmit reset request, so that it can end a frame on
// the wire with an error first. The core side counts the headers pushed
// and the frames that the MAC started, and at the end of a transmit reset
// reports the frames that were pushed but never started as lost.
module als_port_core #(
    parameter [63:0] PERIOD = 64'd524288,
    parameter RX_FIFO_ADDR_W = 4,
    parameter TX_FIFO_ADDR_W = 5
) (
    clk,
    rst_n,
    rx_clk,
    rx_rst_n_in,
    tx_clk,
    tx_rst_n_in,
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
    tx_late_pulse,
    tx_abort_pulse,
    rx_drop_pulse,
    rx_rst_n,
    rx_time_local,
    rx_time_valid,
    rx_write_valid,
    rx_write_ready,
    rx_write_data,
    rx_write_flush,
    rx_drop_port,
    tx_mac_rst_n,
    tx_cut_request,
    tx_time_local,
    tx_time_cluster,
    tx_time_valid,
    tx_read_valid,
    tx_read_ready,
    tx_read_data,
    tx_read_flush,
    tx_read_level,
    tx_read_mark,
    tx_late_port,
    tx_abort_port,
    tx_start_port
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_port.vh"

  localparam TX_LEVEL_W = TX_FIFO_ADDR_W + 2;

  input wire clk;
  input wire rst_n;
  input wire rx_clk;
  input wire rx_rst_n_in;
  input wire tx_clk;
  input wire tx_rst_n_in;
  output wire rx_queue_valid;
  input wire rx_queue_ready;
  output wire [RXB_W-1:0] rx_queue_data;
  output wire rx_queue_flush;
  input wire tx_queue_valid;
  output wire tx_queue_ready;
  input wire [TXB_W-1:0] tx_queue_data;
  output wire tx_queue_flush;
  output reg tx_queue_lost_valid;
  output reg [TX_LOST_W-1:0] tx_queue_lost_count;
  input wire tb_sample_toggle;
  input wire [TIME_W-1:0] tb_sample_local;
  input wire [TIME_W-1:0] tb_sample_offset;
  input wire [TIME_W-1:0] tb_sample_offset_next;
  input wire [TIME_W-1:0] tb_sample_offset_eff;
  output wire tx_late_pulse;
  output wire tx_abort_pulse;
  output wire rx_drop_pulse;
  output wire rx_rst_n;
  output wire [TIME_W-1:0] rx_time_local;
  output wire rx_time_valid;
  input wire rx_write_valid;
  output wire rx_write_ready;
  input wire [RXB_W-1:0] rx_write_data;
  output wire rx_write_flush;
  input wire rx_drop_port;
  output wire tx_mac_rst_n;
  output wire tx_cut_request;
  output wire [TIME_W-1:0] tx_time_local;
  output wire [TIME_W-1:0] tx_time_cluster;
  output wire tx_time_valid;
  output wire tx_read_valid;
  input wire tx_read_ready;
  output wire [TXB_W-1:0] tx_read_data;
  output wire tx_read_flush;
  output wire [TX_LEVEL_W-1:0] tx_read_level;
  output wire tx_read_mark;
  input wire tx_late_port;
  input wire tx_abort_port;
  input wire tx_start_port;

  wire                    core_rst_n;
  wire                    tx_rst_n;
  reg                     tx_run_delay;
  reg                     tx_mac_run;
  wire    [   TIME_W-1:0] rx_time_cluster;
  wire                    rx_read_mark;

  wire                    tx_pair_rst_n_in;
  wire                    tx_event_rst_n;
  wire                    core_tx_event_rst_n;
  wire                    rx_pair_rst_n_in;
  wire                    rx_event_rst_n;
  wire                    core_rx_event_rst_n;

  reg     [TX_LOST_W-1:0] tx_start_count;
  reg     [TX_LOST_W-1:0] tx_start_gray;
  wire    [TX_LOST_W-1:0] tx_start_count_next;
  wire    [TX_LOST_W-1:0] core_start_gray;
  reg     [TX_LOST_W-1:0] core_start_count;
  reg     [TX_LOST_W-1:0] core_header_count;
  wire    [TX_LOST_W-1:0] core_lost_count;
  wire                    core_header_push;
  wire                    core_flush_end;
  reg                     core_flush_previous;
  wire                    core_reset_request;
  reg                     core_reset_in_flush;
  integer                 bit_index;

  // Receive stamps use local time only
  wire                    unused_ok = &{1'b0, rx_time_cluster, rx_read_mark};

  // Resets
  als_rst_sync u_core_rst (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(core_rst_n)
  );

  als_rst_sync u_rx_rst (
      .clk      (rx_clk),
      .rst_n_in (rx_rst_n_in),
      .rst_n_out(rx_rst_n)
  );

  als_rst_sync u_tx_rst (
      .clk      (tx_clk),
      .rst_n_in (tx_rst_n_in),
      .rst_n_out(tx_rst_n)
  );

  // Event pulses and the transmit reset delay use resets that assert only
  // when both domains are in reset, because a toggle cleared by one side
  // alone would look like an event to the other.
  assign tx_pair_rst_n_in = rst_n | tx_rst_n_in;
  assign rx_pair_rst_n_in = rst_n | rx_rst_n_in;

  als_rst_sync u_tx_event_rst (
      .clk      (tx_clk),
      .rst_n_in (tx_pair_rst_n_in),
      .rst_n_out(tx_event_rst_n)
  );

  als_rst_sync u_core_tx_event_rst (
      .clk      (clk),
      .rst_n_in (tx_pair_rst_n_in),
      .rst_n_out(core_tx_event_rst_n)
  );

  als_rst_sync u_rx_event_rst (
      .clk      (rx_clk),
      .rst_n_in (rx_pair_rst_n_in),
      .rst_n_out(rx_event_rst_n)
  );

  als_rst_sync u_core_rx_event_rst (
      .clk      (clk),
      .rst_n_in (rx_pair_rst_n_in),
      .rst_n_out(core_rx_event_rst_n)
  );

  // Transmit reset request, then the MAC reset two cycles later
  als_sync_bit #(
      .RESET_VALUE(1'b1)
  ) u_tx_cut_sync (
      .clk  (tx_clk),
      .rst_n(tx_event_rst_n),
      .d    (~tx_rst_n),
      .q    (tx_cut_request)
  );

  always @(posedge tx_clk or negedge tx_event_rst_n) begin
    if (!tx_event_rst_n) begin
      tx_run_delay <= 1'b0;
      tx_mac_run   <= 1'b0;
    end else begin
      tx_run_delay <= ~tx_cut_request;
      tx_mac_run   <= tx_run_delay;
    end
  end

  assign tx_mac_rst_n = tx_mac_run;

  // Receive
  als_port_time #(
      .PERIOD(PERIOD)
  ) u_rx_time (
      .clk                    (rx_clk),
      .rst_n                  (rx_rst_n),
      .sample_toggle          (tb_sample_toggle),
      .sample_local           (tb_sample_local),
      .sample_offset          (tb_sample_offset),
      .sample_offset_next     (tb_sample_offset_next),
      .sample_offset_effective(tb_sample_offset_eff),
      .time_local             (rx_time_local),
      .time_cluster           (rx_time_cluster),
      .time_valid             (rx_time_valid)
  );

  als_afifo #(
      .WIDTH (RXB_W),
      .ADDR_W(RX_FIFO_ADDR_W)
  ) u_rx_fifo (
      .wr_clk  (rx_clk),
      .wr_rst_n(rx_rst_n),
      .wr_valid(rx_write_valid),
      .wr_ready(rx_write_ready),
      .wr_data (rx_write_data),
      .wr_flush(rx_write_flush),
      .rd_clk  (clk),
      .rd_rst_n(core_rst_n),
      .rd_valid(rx_queue_valid),
      .rd_ready(rx_queue_ready),
      .rd_data (rx_queue_data),
      .rd_flush(rx_queue_flush),
      // the receive side needs neither the fill level nor the end mark
      .rd_level(),
      .rd_mark (rx_read_mark)
  );

  // Transmit
  als_afifo #(
      .WIDTH   (TXB_W),
      .ADDR_W  (TX_FIFO_ADDR_W),
      .MARK_BIT(TXB_EOF_BIT)
  ) u_tx_fifo (
      .wr_clk  (clk),
      .wr_rst_n(core_rst_n),
      .wr_valid(tx_queue_valid),
      .wr_ready(tx_queue_ready),
      .wr_data (tx_queue_data),
      .wr_flush(tx_queue_flush),
      .rd_clk  (tx_clk),
      .rd_rst_n(tx_rst_n),
      .rd_valid(tx_read_valid),
      .rd_ready(tx_read_ready),
      .rd_data (tx_read_data),
      .rd_flush(tx_read_flush),
      .rd_level(tx_read_level),
      .rd_mark (tx_read_mark)
  );

  als_port_time #(
      .PERIOD(PERIOD)
  ) u_tx_time (
      .clk                    (tx_clk),
      .rst_n                  (tx_rst_n),
      .sample_toggle          (tb_sample_toggle),
      .sample_local           (tb_sample_local),
      .sample_offset          (tb_sample_offset),
      .sample_offset_next     (tb_sample_offset_next),
      .sample_offset_effective(tb_sample_offset_eff),
      .time_local             (tx_time_local),
      .time_cluster           (tx_time_cluster),
      .time_valid             (tx_time_valid)
  );

  // Event pulses into the core
  als_sync_pulse u_late_sync (
      .src_clk  (tx_clk),
      .src_rst_n(tx_event_rst_n),
      .src_pulse(tx_late_port),
      .dst_clk  (clk),
      .dst_rst_n(core_tx_event_rst_n),
      .dst_pulse(tx_late_pulse)
  );

  als_sync_pulse u_abort_sync (
      .src_clk  (tx_clk),
      .src_rst_n(tx_event_rst_n),
      .src_pulse(tx_abort_port),
      .dst_clk  (clk),
      .dst_rst_n(core_tx_event_rst_n),
      .dst_pulse(tx_abort_pulse)
  );

  // Lost frames
  // Both counts are cleared only by the pair reset, so they stay in step
  // through a reset of either side alone. A frame counts as started once
  // the MAC has its start on the wire, and from then on the MAC either ends
  // it or reports it with tx_abort_pulse. Starts stop while the FIFO is
  // flushed, and a new frame can start only after the core has pushed it,
  // so the synchronized start count is settled when the core side's flush
  // ends.
  assign tx_start_count_next = tx_start_count + 1'b1;

  always @(posedge tx_clk or negedge tx_event_rst_n) begin
    if (!tx_event_rst_n) begin
      tx_start_count <= {TX_LOST_W{1'b0}};
      tx_start_gray  <= {TX_LOST_W{1'b0}};
    end else if (tx_start_port) begin
      tx_start_count <= tx_start_count_next;
      tx_start_gray  <= tx_start_count_next ^ (tx_start_count_next >> 1);
    end
  end

  als_sync_bit #(
      .WIDTH(TX_LOST_W)
  ) u_start_sync (
      .clk  (clk),
      .rst_n(core_tx_event_rst_n),
      .d    (tx_start_gray),
      .q    (core_start_gray)
  );

  always @(*) begin
    core_start_count[TX_LOST_W-1] = core_start_gray[TX_LOST_W-1];
    for (bit_index = TX_LOST_W - 2; bit_index >= 0; bit_index = bit_index - 1) begin
      core_start_count[bit_index] = core_start_count[bit_index+1] ^ core_start_gray[bit_index];
    end
  end

  // A core reset loses the FIFO contents without a count, so the flush
  // that it causes reports nothing.
  als_sync_bit u_core_reset_sync (
      .clk  (clk),
      .rst_n(core_tx_event_rst_n),
      .d    (~rst_n),
      .q    (core_reset_request)
  );

  assign core_header_push = tx_queue_valid & tx_queue_ready & tx_queue_data[TXB_HDR_BIT];
  assign core_flush_end   = core_flush_previous & ~tx_queue_flush;
  assign core_lost_count  = core_header_count - core_start_count;

  always @(posedge clk or negedge core_tx_event_rst_n) begin
    if (!core_tx_event_rst_n) begin
      core_header_count   <= {TX_LOST_W{1'b0}};
      core_flush_previous <= 1'b0;
      core_reset_in_flush <= 1'b0;
      tx_queue_lost_valid <= 1'b0;
      tx_queue_lost_count <= {TX_LOST_W{1'b0}};
    end else begin
      core_flush_previous <= tx_queue_flush;
      tx_queue_lost_valid <= core_flush_end & ~core_reset_in_flush & (core_lost_count != 0);
      tx_queue_lost_count <= core_lost_count;
      if (core_flush_end) begin
        core_header_count <= core_start_count + {{TX_LOST_W - 1{1'b0}}, core_header_push};
      end else if (core_header_push) begin
        core_header_count <= core_header_count + 1'b1;
      end
      if (core_reset_request) begin
        core_reset_in_flush <= 1'b1;
      end else if (core_flush_end) begin
        core_reset_in_flush <= 1'b0;
      end
    end
  end

  als_sync_pulse u_drop_sync (
      .src_clk  (rx_clk),
      .src_rst_n(rx_event_rst_n),
      .src_pulse(rx_drop_port),
      .dst_clk  (clk),
      .dst_rst_n(core_rx_event_rst_n),
      .dst_pulse(rx_drop_pulse)
  );

endmodule
