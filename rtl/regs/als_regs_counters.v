// Counter engine: the port streams and pulses are served in lanes with
// small event FIFOs, and each stream that may report in every cycle has a
// bank of its own that takes its event in the cycle it comes. Every bank
// therefore sees at most one event per cycle, so no event is lost at line
// rate. Table accesses go to the banks one after the other and add up.
module als_regs_counters (
    clk,
    rst_n,
    counter_event_valid,
    counter_event_data,
    tx_late_pulse,
    tx_abort_pulse,
    rx_drop_pulse,
    command_valid,
    command_write,
    command_number,
    command_wdata,
    command_done,
    command_status,
    command_rdata,
    clear_done,
    lost_count
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_events.vh"
  `include "als_regmap.vh"

  input wire clk;
  input wire rst_n;
  input wire [CEV_STREAMS-1:0] counter_event_valid;
  input wire [CEV_STREAMS*CEV_W-1:0] counter_event_data;
  input wire [NET_PORTS-1:0] tx_late_pulse;
  input wire [NET_PORTS-1:0] tx_abort_pulse;
  input wire [NET_PORTS-1:0] rx_drop_pulse;
  input wire command_valid;
  input wire command_write;
  input wire [TBL_ADDR_W-1:0] command_number;
  input wire [TBL_DATA_W-1:0] command_wdata;
  output wire command_done;
  output wire [TBL_STATUS_W-1:0] command_status;
  output wire [TBL_DATA_W-1:0] command_rdata;
  output wire clear_done;
  output wire [5:0] lost_count;

  localparam PULSES = 3 * NET_PORTS;
  localparam STREAM_BANKS = CNT_BANKS - LANE_BANKS;
  localparam PLACE_W = CNT_PLACE_ADDR_W + 3;

  genvar s;

  wire [CNT_BANKS-1:0] bank_clear_done;
  reg counting;

  // Events are taken once every bank is clear
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counting <= 1'b0;
    end else if (&bank_clear_done) begin
      counting <= 1'b1;
    end
  end

  assign clear_done = counting;

  // Port lanes and pulses
  wire [ALL_PORTS-1:0] rx_lost;
  wire [ALL_PORTS-1:0] tx_lost;
  wire [PULSES-1:0] pulse_lost;
  wire [LANE_STREAMS_LO-1:0] rx_low_valid;
  wire [LANE_STREAMS_LO*RX_LANE_ADDR_W-1:0] rx_low_addr;
  wire [LANE_STREAMS_LO*CEV_VALUE_W-1:0] rx_low_value;
  wire [LANE_STREAMS_LO-1:0] rx_low_grant;
  wire [LANE_STREAMS_HI-1:0] rx_high_valid;
  wire [LANE_STREAMS_HI*RX_LANE_ADDR_W-1:0] rx_high_addr;
  wire [LANE_STREAMS_HI*CEV_VALUE_W-1:0] rx_high_value;
  wire [LANE_STREAMS_HI-1:0] rx_high_grant;
  wire [LANE_STREAMS_LO-1:0] maxlen_low_valid;
  wire [LANE_STREAMS_LO*MAXLEN_LANE_ADDR_W-1:0] maxlen_low_addr;
  wire [LANE_STREAMS_LO*2-1:0] maxlen_low_field;
  wire [LANE_STREAMS_LO-1:0] maxlen_low_grant;
  wire [LANE_STREAMS_HI-1:0] maxlen_high_valid;
  wire [LANE_STREAMS_HI*MAXLEN_LANE_ADDR_W-1:0] maxlen_high_addr;
  wire [LANE_STREAMS_HI*2-1:0] maxlen_high_field;
  wire [LANE_STREAMS_HI-1:0] maxlen_high_grant;
  wire [LANE_STREAMS_LO-1:0] tx_low_valid;
  wire [LANE_STREAMS_LO*TX_LANE_ADDR_W-1:0] tx_low_addr;
  wire [LANE_STREAMS_LO*CEV_VALUE_W-1:0] tx_low_value;
  wire [LANE_STREAMS_LO-1:0] tx_low_grant;
  wire [LANE_STREAMS_HI-1:0] tx_high_valid;
  wire [LANE_STREAMS_HI*TX_LANE_ADDR_W-1:0] tx_high_addr;
  wire [LANE_STREAMS_HI*CEV_VALUE_W-1:0] tx_high_value;
  wire [LANE_STREAMS_HI-1:0] tx_high_grant;
  wire [PULSES-1:0] pulse_valid;
  wire [PULSES*PULSE_LANE_ADDR_W-1:0] pulse_addr;
  wire [PULSES-1:0] pulse_grant;

  als_regs_counter_lanes u_lanes (
      .clk                (clk),
      .rst_n              (rst_n),
      .counting           (counting),
      .counter_event_valid(counter_event_valid),
      .counter_event_data (counter_event_data),
      .tx_late_pulse      (tx_late_pulse),
      .tx_abort_pulse     (tx_abort_pulse),
      .rx_drop_pulse      (rx_drop_pulse),
      .rx_low_valid       (rx_low_valid),
      .rx_low_addr        (rx_low_addr),
      .rx_low_value       (rx_low_value),
      .rx_low_grant       (rx_low_grant),
      .rx_high_valid      (rx_high_valid),
      .rx_high_addr       (rx_high_addr),
      .rx_high_value      (rx_high_value),
      .rx_high_grant      (rx_high_grant),
      .maxlen_low_valid   (maxlen_low_valid),
      .maxlen_low_addr    (maxlen_low_addr),
      .maxlen_low_field   (maxlen_low_field),
      .maxlen_low_grant   (maxlen_low_grant),
      .maxlen_high_valid  (maxlen_high_valid),
      .maxlen_high_addr   (maxlen_high_addr),
      .maxlen_high_field  (maxlen_high_field),
      .maxlen_high_grant  (maxlen_high_grant),
      .tx_low_valid       (tx_low_valid),
      .tx_low_addr        (tx_low_addr),
      .tx_low_value       (tx_low_value),
      .tx_low_grant       (tx_low_grant),
      .tx_high_valid      (tx_high_valid),
      .tx_high_addr       (tx_high_addr),
      .tx_high_value      (tx_high_value),
      .tx_high_grant      (tx_high_grant),
      .pulse_valid        (pulse_valid),
      .pulse_addr         (pulse_addr),
      .pulse_grant        (pulse_grant),
      .rx_lost            (rx_lost),
      .tx_lost            (tx_lost),
      .pulse_lost         (pulse_lost)
  );

  // Streams that may report in every cycle: the event is registered, then
  // placed in its stream bank, then taken by the bank
  wire [STREAM_BANKS-1:0] stream_valid;
  wire [STREAM_BANKS*CNT_PLACE_ADDR_W-1:0] stream_addr;
  wire [STREAM_BANKS*2-1:0] stream_field;
  wire [STREAM_BANKS*CEV_VALUE_W-1:0] stream_value;
  wire [STREAM_BANKS-1:0] stream_lost;

  generate
    for (s = 0; s < STREAM_BANKS; s = s + 1) begin : g_stream
      localparam integer STREAM = (s < 3) ? CEV_LOOKUP + s : CEV_SYNC_FIRST + s - 3;
      localparam [CNT_BANK_W-1:0] BANK = CBANK_LOOKUP + s;
      reg input_valid;
      reg [CEV_CODE_W-1:0] input_code;
      reg [CEV_INDEX_W-1:0] input_index;
      reg [CEV_VALUE_W-1:0] input_value;
      reg place_valid;
      reg place_lost;
      reg [CNT_PLACE_ADDR_W-1:0] place_addr;
      reg [1:0] place_field;
      reg [CEV_VALUE_W-1:0] place_value;
      wire [PLACE_W-1:0] place = cnt_place(BANK, input_code, input_index);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          input_valid <= 1'b0;
          place_valid <= 1'b0;
          place_lost  <= 1'b0;
        end else begin
          input_valid <= counter_event_valid[STREAM] && counting;
          place_valid <= input_valid && place[PLACE_W-1];
          place_lost  <= input_valid && !place[PLACE_W-1];
        end
      end

      always @(posedge clk) begin
        input_code  <= counter_event_data[STREAM*CEV_W+CEV_CODE_LSB+:CEV_CODE_W];
        input_index <= counter_event_data[STREAM*CEV_W+CEV_INDEX_LSB+:CEV_INDEX_W];
        input_value <= counter_event_data[STREAM*CEV_W+CEV_VALUE_LSB+:CEV_VALUE_W];
        place_addr  <= place[CNT_PLACE_ADDR_W-1:0];
        place_field <= place[CNT_PLACE_ADDR_W+:2];
        place_value <= input_value;
      end

      assign stream_valid[s] = place_valid;
      assign stream_addr[s*CNT_PLACE_ADDR_W+:CNT_PLACE_ADDR_W] = place_addr;
      assign stream_field[s*2+:2] = place_field;
      assign stream_value[s*CEV_VALUE_W+:CEV_VALUE_W] = place_value;
      assign stream_lost[s] = place_lost;
    end
  endgenerate

  // Table access
  wire [CNT_BANKS-1:0] host_valid;
  wire host_write;
  wire [CNT_BANKS*CNT_PLACE_ADDR_W-1:0] host_addr;
  wire [CNT_BANKS*2-1:0] host_field;
  wire [CNT_BANKS*CNT_COUNT_W-1:0] host_write_count;
  wire [CNT_BANKS*CNT_SUM_W-1:0] host_write_sum;
  wire [CNT_BANKS-1:0] host_ack;
  wire [CNT_BANKS-1:0] host_read_valid;
  wire [CNT_BANKS*CNT_COUNT_W-1:0] host_read_count;
  wire [CNT_BANKS*CNT_SUM_W-1:0] host_read_sum;

  als_regs_counter_access u_access (
      .clk             (clk),
      .rst_n           (rst_n),
      .command_valid   (command_valid),
      .command_write   (command_write),
      .command_number  (command_number),
      .command_wdata   (command_wdata),
      .command_done    (command_done),
      .command_status  (command_status),
      .command_rdata   (command_rdata),
      .host_valid      (host_valid),
      .host_write      (host_write),
      .host_addr       (host_addr),
      .host_field      (host_field),
      .host_write_count(host_write_count),
      .host_write_sum  (host_write_sum),
      .host_ack        (host_ack),
      .host_read_valid (host_read_valid),
      .host_read_count (host_read_count),
      .host_read_sum   (host_read_sum)
  );

  // Lane banks; their addresses are narrower than a place
  wire unused_lane_addr = &{1'b0, host_addr[LANE_BANKS*CNT_PLACE_ADDR_W-1:0]};

  als_regs_counter_bank #(
      .INPUTS (LANE_STREAMS_LO),
      .DEPTH  (RX_LANE_DEPTH),
      .ADDR_W (RX_LANE_ADDR_W),
      .WORD_W (LANE_WORD_W),
      .HAS_SUM(1)
  ) u_rx_lo (
      .clk             (clk),
      .rst_n           (rst_n),
      .event_valid     (rx_low_valid),
      .event_addr      (rx_low_addr),
      .event_field     ({LANE_STREAMS_LO{CNT_FIELD_WIDE}}),
      .event_value     (rx_low_value),
      .event_grant     (rx_low_grant),
      .host_valid      (host_valid[CBANK_RX_LO]),
      .host_write      (host_write),
      .host_addr       (host_addr[CBANK_RX_LO*CNT_PLACE_ADDR_W+:RX_LANE_ADDR_W]),
      .host_field      (host_field[CBANK_RX_LO*2+:2]),
      .host_write_count(host_write_count[CBANK_RX_LO*CNT_COUNT_W+:CNT_COUNT_W]),
      .host_write_sum  (host_write_sum[CBANK_RX_LO*CNT_SUM_W+:CNT_SUM_W]),
      .host_ack        (host_ack[CBANK_RX_LO]),
      .host_read_valid (host_read_valid[CBANK_RX_LO]),
      .host_read_count (host_read_count[CBANK_RX_LO*CNT_COUNT_W+:CNT_COUNT_W]),
      .host_read_sum   (host_read_sum[CBANK_RX_LO*CNT_SUM_W+:CNT_SUM_W]),
      .clear_done      (bank_clear_done[CBANK_RX_LO])
  );

  als_regs_counter_bank #(
      .INPUTS (LANE_STREAMS_HI),
      .DEPTH  (RX_LANE_DEPTH),
      .ADDR_W (RX_LANE_ADDR_W),
      .WORD_W (LANE_WORD_W),
      .HAS_SUM(1)
  ) u_rx_hi (
      .clk             (clk),
      .rst_n           (rst_n),
      .event_valid     (rx_high_valid),
      .event_addr      (rx_high_addr),
      .event_field     ({LANE_STREAMS_HI{CNT_FIELD_WIDE}}),
      .event_value     (rx_high_value),
      .event_grant     (rx_high_grant),
      .host_valid      (host_valid[CBANK_RX_HI]),
      .host_write      (host_write),
      .host_addr       (host_addr[CBANK_RX_HI*CNT_PLACE_ADDR_W+:RX_LANE_ADDR_W]),
      .host_field      (host_field[CBANK_RX_HI*2+:2]),
      .host_write_count(host_write_count[CBANK_RX_HI*CNT_COUNT_W+:CNT_COUNT_W]),
      .host_write_sum  (host_write_sum[CBANK_RX_HI*CNT_SUM_W+:CNT_SUM_W]),
      .host_ack        (host_ack[CBANK_RX_HI]),
      .host_read_valid (host_read_valid[CBANK_RX_HI]),
      .host_read_count (host_read_count[CBANK_RX_HI*CNT_COUNT_W+:CNT_COUNT_W]),
      .host_read_sum   (host_read_sum[CBANK_RX_HI*CNT_SUM_W+:CNT_SUM_W]),
      .clear_done      (bank_clear_done[CBANK_RX_HI])
  );

  als_regs_counter_bank #(
      .INPUTS (LANE_STREAMS_LO),
      .DEPTH  (TX_LANE_DEPTH),
      .ADDR_W (TX_LANE_ADDR_W),
      .WORD_W (LANE_WORD_W),
      .HAS_SUM(1)
  ) u_tx_lo (
      .clk             (clk),
      .rst_n           (rst_n),
      .event_valid     (tx_low_valid),
      .event_addr      (tx_low_addr),
      .event_field     ({LANE_STREAMS_LO{CNT_FIELD_WIDE}}),
      .event_value     (tx_low_value),
      .event_grant     (tx_low_grant),
      .host_valid      (host_valid[CBANK_TX_LO]),
      .host_write      (host_write),
      .host_addr       (host_addr[CBANK_TX_LO*CNT_PLACE_ADDR_W+:TX_LANE_ADDR_W]),
      .host_field      (host_field[CBANK_TX_LO*2+:2]),
      .host_write_count(host_write_count[CBANK_TX_LO*CNT_COUNT_W+:CNT_COUNT_W]),
      .host_write_sum  (host_write_sum[CBANK_TX_LO*CNT_SUM_W+:CNT_SUM_W]),
      .host_ack        (host_ack[CBANK_TX_LO]),
      .host_read_valid (host_read_valid[CBANK_TX_LO]),
      .host_read_count (host_read_count[CBANK_TX_LO*CNT_COUNT_W+:CNT_COUNT_W]),
      .host_read_sum   (host_read_sum[CBANK_TX_LO*CNT_SUM_W+:CNT_SUM_W]),
      .clear_done      (bank_clear_done[CBANK_TX_LO])
  );

  als_regs_counter_bank #(
      .INPUTS (LANE_STREAMS_HI),
      .DEPTH  (TX_LANE_DEPTH),
      .ADDR_W (TX_LANE_ADDR_W),
      .WORD_W (LANE_WORD_W),
      .HAS_SUM(1)
  ) u_tx_hi (
      .clk             (clk),
      .rst_n           (rst_n),
      .event_valid     (tx_high_valid),
      .event_addr      (tx_high_addr),
      .event_field     ({LANE_STREAMS_HI{CNT_FIELD_WIDE}}),
      .event_value     (tx_high_value),
      .event_grant     (tx_high_grant),
      .host_valid      (host_valid[CBANK_TX_HI]),
      .host_write      (host_write),
      .host_addr       (host_addr[CBANK_TX_HI*CNT_PLACE_ADDR_W+:TX_LANE_ADDR_W]),
      .host_field      (host_field[CBANK_TX_HI*2+:2]),
      .host_write_count(host_write_count[CBANK_TX_HI*CNT_COUNT_W+:CNT_COUNT_W]),
      .host_write_sum  (host_write_sum[CBANK_TX_HI*CNT_SUM_W+:CNT_SUM_W]),
      .host_ack        (host_ack[CBANK_TX_HI]),
      .host_read_valid (host_read_valid[CBANK_TX_HI]),
      .host_read_count (host_read_count[CBANK_TX_HI*CNT_COUNT_W+:CNT_COUNT_W]),
      .host_read_sum   (host_read_sum[CBANK_TX_HI*CNT_SUM_W+:CNT_SUM_W]),
      .clear_done      (bank_clear_done[CBANK_TX_HI])
  );

  als_regs_counter_bank #(
      .INPUTS (PULSES),
      .DEPTH  (PULSE_LANE_DEPTH),
      .ADDR_W (PULSE_LANE_ADDR_W),
      .WORD_W (CNT_WORD_W),
      .HAS_SUM(0)
  ) u_pulse (
      .clk             (clk),
      .rst_n           (rst_n),
      .event_valid     (pulse_valid),
      .event_addr      (pulse_addr),
      .event_field     ({PULSES{CNT_FIELD_WIDE}}),
      .event_value     ({PULSES * CEV_VALUE_W{1'b0}}),
      .event_grant     (pulse_grant),
      .host_valid      (host_valid[CBANK_PULSE]),
      .host_write      (host_write),
      .host_addr       (host_addr[CBANK_PULSE*CNT_PLACE_ADDR_W+:PULSE_LANE_ADDR_W]),
      .host_field      (host_field[CBANK_PULSE*2+:2]),
      .host_write_count(host_write_count[CBANK_PULSE*CNT_COUNT_W+:CNT_COUNT_W]),
      .host_write_sum  (host_write_sum[CBANK_PULSE*CNT_SUM_W+:CNT_SUM_W]),
      .host_ack        (host_ack[CBANK_PULSE]),
      .host_read_valid (host_read_valid[CBANK_PULSE]),
      .host_read_count (host_read_count[CBANK_PULSE*CNT_COUNT_W+:CNT_COUNT_W]),
      .host_read_sum   (host_read_sum[CBANK_PULSE*CNT_SUM_W+:CNT_SUM_W]),
      .clear_done      (bank_clear_done[CBANK_PULSE])
  );

  als_regs_counter_bank #(
      .INPUTS (LANE_STREAMS_LO),
      .DEPTH  (MAXLEN_LANE_DEPTH),
      .ADDR_W (MAXLEN_LANE_ADDR_W),
      .WORD_W (CNT_WORD_W),
      .HAS_SUM(0)
  ) u_maxlen_lo (
      .clk             (clk),
      .rst_n           (rst_n),
      .event_valid     (maxlen_low_valid),
      .event_addr      (maxlen_low_addr),
      .event_field     (maxlen_low_field),
      .event_value     ({LANE_STREAMS_LO * CEV_VALUE_W{1'b0}}),
      .event_grant     (maxlen_low_grant),
      .host_valid      (host_valid[CBANK_MAXLEN_LO]),
      .host_write      (host_write),
      .host_addr       (host_addr[CBANK_MAXLEN_LO*CNT_PLACE_ADDR_W+:MAXLEN_LANE_ADDR_W]),
      .host_field      (host_field[CBANK_MAXLEN_LO*2+:2]),
      .host_write_count(host_write_count[CBANK_MAXLEN_LO*CNT_COUNT_W+:CNT_COUNT_W]),
      .host_write_sum  (host_write_sum[CBANK_MAXLEN_LO*CNT_SUM_W+:CNT_SUM_W]),
      .host_ack        (host_ack[CBANK_MAXLEN_LO]),
      .host_read_valid (host_read_valid[CBANK_MAXLEN_LO]),
      .host_read_count (host_read_count[CBANK_MAXLEN_LO*CNT_COUNT_W+:CNT_COUNT_W]),
      .host_read_sum   (host_read_sum[CBANK_MAXLEN_LO*CNT_SUM_W+:CNT_SUM_W]),
      .clear_done      (bank_clear_done[CBANK_MAXLEN_LO])
  );

  als_regs_counter_bank #(
      .INPUTS (LANE_STREAMS_HI),
      .DEPTH  (MAXLEN_LANE_DEPTH),
      .ADDR_W (MAXLEN_LANE_ADDR_W),
      .WORD_W (CNT_WORD_W),
      .HAS_SUM(0)
  ) u_maxlen_hi (
      .clk             (clk),
      .rst_n           (rst_n),
      .event_valid     (maxlen_high_valid),
      .event_addr      (maxlen_high_addr),
      .event_field     (maxlen_high_field),
      .event_value     ({LANE_STREAMS_HI * CEV_VALUE_W{1'b0}}),
      .event_grant     (maxlen_high_grant),
      .host_valid      (host_valid[CBANK_MAXLEN_HI]),
      .host_write      (host_write),
      .host_addr       (host_addr[CBANK_MAXLEN_HI*CNT_PLACE_ADDR_W+:MAXLEN_LANE_ADDR_W]),
      .host_field      (host_field[CBANK_MAXLEN_HI*2+:2]),
      .host_write_count(host_write_count[CBANK_MAXLEN_HI*CNT_COUNT_W+:CNT_COUNT_W]),
      .host_write_sum  (host_write_sum[CBANK_MAXLEN_HI*CNT_SUM_W+:CNT_SUM_W]),
      .host_ack        (host_ack[CBANK_MAXLEN_HI]),
      .host_read_valid (host_read_valid[CBANK_MAXLEN_HI]),
      .host_read_count (host_read_count[CBANK_MAXLEN_HI*CNT_COUNT_W+:CNT_COUNT_W]),
      .host_read_sum   (host_read_sum[CBANK_MAXLEN_HI*CNT_SUM_W+:CNT_SUM_W]),
      .clear_done      (bank_clear_done[CBANK_MAXLEN_HI])
  );

  // Stream banks, each with a read copy
  generate
    for (s = 0; s < STREAM_BANKS; s = s + 1) begin : g_stream_bank
      localparam [CNT_BANK_W-1:0] BANK = CBANK_LOOKUP + s;
      localparam DEPTH = (BANK == CBANK_LOOKUP) ? LOOKUP_BANK_DEPTH :
          (BANK == CBANK_COMMIT0) ? COMMIT0_BANK_DEPTH :
          (BANK == CBANK_COMMIT1) ? COMMIT1_BANK_DEPTH : SYNC_BANK_DEPTH;
      localparam ADDR_W = (BANK == CBANK_LOOKUP) ? LOOKUP_BANK_ADDR_W :
          (BANK == CBANK_COMMIT0) ? COMMIT0_BANK_ADDR_W :
          (BANK == CBANK_COMMIT1) ? COMMIT1_BANK_ADDR_W : SYNC_BANK_ADDR_W;

      // A stream bank has one input, which it always takes
      wire event_grant;

      // Places above the bank's address width are never formed
      wire unused_addr = &{
        1'b0,
        event_grant,
        stream_addr[s*CNT_PLACE_ADDR_W+:CNT_PLACE_ADDR_W],
        host_addr[BANK*CNT_PLACE_ADDR_W+:CNT_PLACE_ADDR_W]
      };

      als_regs_counter_bank #(
          .INPUTS     (1),
          .DEPTH      (DEPTH),
          .ADDR_W     (ADDR_W),
          .WORD_W     (CNT_WORD_W),
          .HAS_SUM    (0),
          // A QUEUE_FULL event carries the number of refused copies
          .COUNT_VALUE(BANK == CBANK_COMMIT1),
          .READ_COPY  (1)
      ) u_bank (
          .clk             (clk),
          .rst_n           (rst_n),
          .event_valid     (stream_valid[s]),
          .event_addr      (stream_addr[s*CNT_PLACE_ADDR_W+:ADDR_W]),
          .event_field     (stream_field[s*2+:2]),
          .event_value     (stream_value[s*CEV_VALUE_W+:CEV_VALUE_W]),
          .event_grant     (event_grant),
          .host_valid      (host_valid[BANK]),
          .host_write      (host_write),
          .host_addr       (host_addr[BANK*CNT_PLACE_ADDR_W+:ADDR_W]),
          .host_field      (host_field[BANK*2+:2]),
          .host_write_count(host_write_count[BANK*CNT_COUNT_W+:CNT_COUNT_W]),
          .host_write_sum  (host_write_sum[BANK*CNT_SUM_W+:CNT_SUM_W]),
          .host_ack        (host_ack[BANK]),
          .host_read_valid (host_read_valid[BANK]),
          .host_read_count (host_read_count[BANK*CNT_COUNT_W+:CNT_COUNT_W]),
          .host_read_sum   (host_read_sum[BANK*CNT_SUM_W+:CNT_SUM_W]),
          .clear_done      (bank_clear_done[BANK])
      );
    end
  endgenerate

  // Lost events: the flags are registered and summed in the cycle after,
  // because they come late from the banks and lanes
  localparam LOST_W = 2 * ALL_PORTS + PULSES + STREAM_BANKS;
  wire [LOST_W-1:0] lost_vector = {stream_lost, pulse_lost, tx_lost, rx_lost};
  reg [LOST_W-1:0] lost_vector_q;
  reg [5:0] lost_sum;
  integer b;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_vector_q <= {LOST_W{1'b0}};
    end else begin
      lost_vector_q <= lost_vector;
    end
  end

  always @(*) begin
    lost_sum = 6'd0;
    for (b = 0; b < LOST_W; b = b + 1) begin
      lost_sum = lost_sum + {5'd0, lost_vector_q[b]};
    end
  end

  assign lost_count = lost_sum;

endmodule
