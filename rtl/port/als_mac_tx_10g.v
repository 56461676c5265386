// XGMII transmit MAC. Frames start in lane 0 only, with the same launch
// gate as the 1G MAC. The FCS of the last word comes from the 64-bit
// parallel CRC in the same cycle and may spill into one tail word with
// the terminate character. A frame cut by a FIFO flush or an underrun
// ends with a word of error characters.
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
  input wire [TIME_W-1:0] time_local;
  input wire time_valid;
  input wire [TIME_W-1:0] time_cluster;
  output reg [63:0] xgmii_txd;
  output reg [7:0] xgmii_txc;
  output reg late_pulse;
  output reg abort_pulse;

  localparam GATE_W = LAUNCH_W + FRAC_W;
  localparam [GATE_W-1:0] GATE_LEAD = PERIOD_10G[GATE_W-1:0];
  localparam [GATE_W-1:0] GATE_HALF = PERIOD_10G[GATE_W-1:0] >> 1;

  localparam [63:0] IDLE_WORD = {8{XGC_IDLE}};
  localparam [63:0] ERROR_WORD = {8{XGC_ERROR}};
  localparam [63:0] START_WORD = {ETH_SFD, {6{ETH_PRE}}, XGC_START};

  localparam XT_IDLE = 2'd0;
  localparam XT_DATA = 2'd1;
  localparam XT_TAIL = 2'd2;

  reg     [           1:0] tx_state;
  reg     [           1:0] tx_gap;
  reg     [     CRC_W-1:0] tx_crc;
  reg                      abort_pending;
  reg     [          63:0] tail_data;
  reg     [           7:0] tail_ctrl;

  wire                     hdr_valid;
  wire    [TXB_DATA_W-1:0] hdr_word;
  wire                     word_valid;
  wire    [          63:0] word_data;
  wire    [           2:0] word_nb;
  wire                     word_last;
  wire                     word_ready;
  wire                     drop;

  wire    [    GATE_W-1:0] gate_diff;
  wire    [    GATE_W-1:0] gate_early;
  wire    [    GATE_W-1:0] gate_late;
  wire                     gate_fire;
  wire                     gate_is_late;
  wire                     start;
  wire    [           3:0] last_bytes;
  reg     [           7:0] word_mask;
  wire    [     CRC_W-1:0] crc_next;
  wire    [     CRC_W-1:0] fcs;
  reg     [         127:0] end_data;
  reg     [          15:0] end_ctrl;
  wire    [           3:0] term_lane;
  wire    [           1:0] end_gap;
  integer                  lane;
  integer                  last_count;

  // Launch times hold the low 40 bits of nanoseconds, so the gate leaves
  // the upper bits of cluster time unused.
  wire                     unused_ok = &{1'b0, time_cluster[TIME_W-1:GATE_W]};

  // Launch gate, as on the 1G MAC
  assign gate_diff    = time_cluster[GATE_W-1:0] + GATE_LEAD - {hdr_word[TXH_LAUNCH_LSB+:LAUNCH_W], {FRAC_W{1'b0}}};
  assign gate_early = gate_diff + GATE_HALF;
  assign gate_late = gate_diff - GATE_HALF;
  assign gate_fire = ~hdr_word[TXH_LAUNCH_EN_BIT] | ~gate_early[GATE_W-1];
  assign gate_is_late = hdr_word[TXH_LAUNCH_EN_BIT] & ~gate_late[GATE_W-1];
  assign start        = (tx_state == XT_IDLE) & (tx_gap == 2'd0) & hdr_valid & gate_fire & ~fifo_flush & time_valid;

  // Word and CRC
  assign last_bytes = word_last ? {word_nb == 3'd0, word_nb} : 4'd8;
  assign word_ready = (tx_state == XT_DATA) & word_valid;
  assign drop = (tx_state == XT_DATA) & ~word_valid & ~fifo_flush;

  always @(*) begin
    for (lane = 0; lane < 8; lane = lane + 1) begin
      word_mask[lane] = (lane < last_bytes);
    end
  end

  als_mac_crc #(
      .LANES(8)
  ) u_crc (
      .crc_in (tx_crc),
      .data   (word_data),
      .mask   (word_mask),
      .crc_out(crc_next)
  );

  assign fcs = ~crc_next;

  // Last word and tail: data, FCS, terminate, then idles
  always @(*) begin
    last_count = {28'd0, last_bytes};
    for (lane = 0; lane < 16; lane = lane + 1) begin
      if (lane < last_count) begin
        end_data[lane*8+:8] = word_data[(lane%8)*8+:8];
        end_ctrl[lane]      = 1'b0;
      end else if (lane < last_count + FCS_BYTES) begin
        end_data[lane*8+:8] = fcs[((lane-last_count)%4)*8+:8];
        end_ctrl[lane]      = 1'b0;
      end else if (lane == last_count + FCS_BYTES) begin
        end_data[lane*8+:8] = XGC_TERM;
        end_ctrl[lane]      = 1'b1;
      end else begin
        end_data[lane*8+:8] = XGC_IDLE;
        end_ctrl[lane]      = 1'b1;
      end
    end
  end

  // Idle words after the terminate so that the gap is at least 12 bytes
  assign term_lane = last_bytes + FCS_BYTES;
  assign end_gap   = (term_lane[2:0] <= 3'd4) ? 2'd1 : 2'd2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_state      <= XT_IDLE;
      tx_gap        <= 2'd0;
      tx_crc        <= CRC_INIT;
      tail_data     <= IDLE_WORD;
      tail_ctrl     <= 8'hFF;
      xgmii_txd     <= IDLE_WORD;
      xgmii_txc     <= 8'hFF;
      late_pulse    <= 1'b0;
      abort_pulse   <= 1'b0;
      abort_pending <= 1'b0;
    end else begin
      late_pulse  <= 1'b0;
      abort_pulse <= 1'b0;

      // A cut frame is reported once the FIFO runs again, so that a cut
      // by a core reset still reaches the core's counters.
      if (abort_pending & ~fifo_flush) begin
        abort_pulse   <= 1'b1;
        abort_pending <= 1'b0;
      end

      case (tx_state)
        XT_IDLE: begin
          xgmii_txd <= IDLE_WORD;
          xgmii_txc <= 8'hFF;
          if (tx_gap != 2'd0) begin
            tx_gap <= tx_gap - 1'b1;
          end else if (start) begin
            tx_state   <= XT_DATA;
            tx_crc     <= CRC_INIT;
            xgmii_txd  <= START_WORD;
            xgmii_txc  <= 8'h01;
            late_pulse <= gate_is_late;
          end
        end

        XT_DATA: begin
          if (!word_valid) begin
            tx_state      <= XT_IDLE;
            tx_gap        <= 2'd2;
            xgmii_txd     <= ERROR_WORD;
            xgmii_txc     <= 8'hFF;
            abort_pending <= 1'b1;
          end else if (!word_last) begin
            tx_crc    <= crc_next;
            xgmii_txd <= word_data;
            xgmii_txc <= 8'h00;
          end else begin
            xgmii_txd <= end_data[63:0];
            xgmii_txc <= end_ctrl[7:0];
            tail_data <= end_data[127:64];
            tail_ctrl <= end_ctrl[15:8];
            tx_gap    <= end_gap;
            tx_state  <= term_lane[3] ? XT_TAIL : XT_IDLE;
          end
        end

        default: begin
          xgmii_txd <= tail_data;
          xgmii_txc <= tail_ctrl;
          tx_state  <= XT_IDLE;
        end
      endcase
    end
  end

  als_mac_tx_edit #(
      .LEVEL_W(LEVEL_W)
  ) u_edit (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_valid(fifo_valid),
      .fifo_ready(fifo_ready),
      .fifo_data (fifo_data),
      .fifo_level(fifo_level),
      .fifo_flush(fifo_flush),
      .hdr_valid (hdr_valid),
      .hdr_word  (hdr_word),
      .start     (start),
      .start_time(time_local + PERIOD_10G),
      .drop      (drop),
      .word_valid(word_valid),
      .word_data (word_data),
      .word_nb   (word_nb),
      .word_last (word_last),
      .word_ready(word_ready)
  );

endmodule
