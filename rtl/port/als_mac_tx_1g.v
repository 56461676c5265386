// GMII transmit MAC. A frame leaves when its header reaches the FIFO
// head and enough of it is buffered, or, for a scheduled frame, when the
// launch gate fires at the port edge nearest its launch time. The MAC
// sends preamble, the edited bytes and a fresh FCS, then keeps the gap.
// A frame cut by a FIFO flush, an underrun or a reset request ends with
// TX_ER. The reset request comes two cycles before the reset itself.
// start_pulse follows the first preamble byte on the pins.
module als_mac_tx_1g #(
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
    gmii_txd,
    gmii_tx_en,
    gmii_tx_er,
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
  output reg [7:0] gmii_txd;
  output reg gmii_tx_en;
  output reg gmii_tx_er;
  output reg late_pulse;
  output reg abort_pulse;
  output reg start_pulse;

  localparam GATE_W = LAUNCH_W + FRAC_W;
  localparam [GATE_W-1:0] GATE_LEAD = PERIOD_1G[GATE_W-1:0];
  localparam [GATE_W-1:0] GATE_HALF = PERIOD_1G[GATE_W-1:0] >> 1;

  localparam TX_IDLE = 2'd0;
  localparam TX_PREAMBLE = 2'd1;
  localparam TX_DATA = 2'd2;
  localparam TX_FCS = 2'd3;

  reg  [           1:0] tx_state;
  reg  [           3:0] tx_count;
  reg  [           2:0] tx_lane;
  reg  [     CRC_W-1:0] tx_crc;
  reg                   abort_pending;

  wire                  header_valid;
  wire [TXB_DATA_W-1:0] header_word;
  wire                  word_valid;
  wire [          63:0] word_data;
  wire [           2:0] word_bytes;
  wire                  word_last;
  reg                   word_ready;
  reg                   drop;

  wire [    GATE_W-1:0] gate_diff;
  wire [    GATE_W-1:0] gate_early;
  wire [    GATE_W-1:0] gate_late;
  wire                  gate_fire;
  wire                  gate_is_late;
  wire                  start;
  wire [           7:0] tx_byte;
  wire [           2:0] last_lane;
  wire [     CRC_W-1:0] tx_crc_next;
  wire [     CRC_W-1:0] fcs;

  // Launch times hold the low 40 bits of nanoseconds, so the gate leaves
  // the upper bits of cluster time unused.
  wire                  unused_ok = &{1'b0, time_cluster[TIME_W-1:GATE_W]};

  // Launch gate: the frame starts at the next edge, so compare the time
  // of that edge with the launch time.
  assign gate_diff    = time_cluster[GATE_W-1:0] + GATE_LEAD - {header_word[TXH_LAUNCH_LSB+:LAUNCH_W], {FRAC_W{1'b0}}};
  assign gate_early = gate_diff + GATE_HALF;
  assign gate_late = gate_diff - GATE_HALF;
  assign gate_fire = ~header_word[TXH_LAUNCH_EN_BIT] | ~gate_early[GATE_W-1];
  assign gate_is_late = header_word[TXH_LAUNCH_EN_BIT] & ~gate_late[GATE_W-1];
  assign start        = (tx_state == TX_IDLE) & (tx_count == 4'd0) & header_valid & gate_fire & ~fifo_flush & time_valid & ~cut_request;

  // Byte select
  assign tx_byte = word_data[{tx_lane, 3'b000}+:8];
  assign last_lane = word_last ? word_bytes - 1'b1 : 3'd7;
  assign fcs = ~tx_crc;

  always @(*) begin
    word_ready = 1'b0;
    drop       = 1'b0;
    if (tx_state == TX_DATA) begin
      if (!word_valid) begin
        drop = ~fifo_flush;
      end else begin
        word_ready = (tx_lane == last_lane);
      end
    end
  end

  als_mac_crc #(
      .LANES(1)
  ) u_crc (
      .crc_in (tx_crc),
      .data   (tx_byte),
      .mask   (1'b1),
      .crc_out(tx_crc_next)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_state      <= TX_IDLE;
      tx_count      <= 4'd0;
      tx_lane       <= 3'd0;
      tx_crc        <= CRC_INIT;
      gmii_txd      <= 8'd0;
      gmii_tx_en    <= 1'b0;
      gmii_tx_er    <= 1'b0;
      late_pulse    <= 1'b0;
      abort_pulse   <= 1'b0;
      abort_pending <= 1'b0;
      start_pulse   <= 1'b0;
    end else begin
      late_pulse  <= 1'b0;
      abort_pulse <= 1'b0;
      start_pulse <= 1'b0;

      // A cut frame is reported once the FIFO runs again, so that a cut
      // by a core reset still reaches the core's counters. A reset request
      // reports it at once, because the reset clears abort_pending.
      if (abort_pending & (~fifo_flush | cut_request)) begin
        abort_pulse   <= 1'b1;
        abort_pending <= 1'b0;
      end
      gmii_tx_er <= 1'b0;

      if (cut_request) begin
        // frame on the wire: one byte with TX_ER, then the reset idles it
        if (tx_state != TX_IDLE) begin
          gmii_tx_er  <= 1'b1;
          abort_pulse <= 1'b1;
        end else begin
          gmii_tx_en <= 1'b0;
          gmii_txd   <= 8'd0;
        end
        tx_state <= TX_IDLE;
        tx_count <= ETH_GAP_BYTES;
      end else begin
        case (tx_state)
          TX_IDLE: begin
            gmii_tx_en <= 1'b0;
            gmii_txd   <= 8'd0;
            if (tx_count != 4'd0) begin
              tx_count <= tx_count - 1'b1;
            end else if (start) begin
              tx_state <= TX_PREAMBLE;
              tx_count <= 4'd1;
              gmii_txd <= ETH_PREAMBLE;
              gmii_tx_en <= 1'b1;
              late_pulse <= gate_is_late;
              start_pulse <= 1'b1;
            end
          end

          TX_PREAMBLE: begin
            tx_crc <= CRC_INIT;
            if (fifo_flush) begin
              tx_state    <= TX_IDLE;
              tx_count    <= ETH_GAP_BYTES;
              gmii_tx_er  <= 1'b1;
              abort_pending <= 1'b1;
            end else if (tx_count == ETH_PREAMBLE_BYTES - 1) begin
              tx_state <= TX_DATA;
              tx_lane  <= 3'd0;
              gmii_txd <= ETH_SFD;
            end else begin
              tx_count <= tx_count + 1'b1;
              gmii_txd <= ETH_PREAMBLE;
            end
          end

          TX_DATA: begin
            if (!word_valid) begin
              // flush or underrun: mark the byte in error and end the frame
              tx_state    <= TX_IDLE;
              tx_count    <= ETH_GAP_BYTES;
              gmii_tx_er  <= 1'b1;
              abort_pending <= 1'b1;
            end else begin
              gmii_txd <= tx_byte;
              tx_crc   <= tx_crc_next;
              tx_lane  <= word_ready ? 3'd0 : tx_lane + 1'b1;
              if (word_ready & word_last) begin
                tx_state <= TX_FCS;
                tx_count <= 4'd0;
              end
            end
          end

          default: begin
            gmii_txd <= fcs[{tx_count[1:0], 3'b000}+:8];
            if (tx_count == FCS_BYTES - 1) begin
              tx_state <= TX_IDLE;
              tx_count <= ETH_GAP_BYTES;
            end else begin
              tx_count <= tx_count + 1'b1;
            end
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
      .start_time  (time_local + PERIOD_1G),
      .drop        (drop),
      .word_valid  (word_valid),
      .word_data   (word_data),
      .word_bytes  (word_bytes),
      .word_last   (word_last),
      .word_ready  (word_ready)
  );

endmodule
