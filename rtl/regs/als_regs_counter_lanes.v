// Port stream intake of the counter engine. Each ingress and egress stream
// has a two-entry event FIFO whose head requests its lane bank, or, for a
// flow too long at ingress, its lane's FLOW_MAXLEN bank. The transmit and
// receive-drop pulses keep 2-bit pending counts for the pulse lane.
module als_regs_counter_lanes (
    clk,
    rst_n,
    counting,
    counter_event_valid,
    counter_event_data,
    tx_late_pulse,
    tx_abort_pulse,
    rx_drop_pulse,
    rx_low_valid,
    rx_low_addr,
    rx_low_value,
    rx_low_grant,
    rx_high_valid,
    rx_high_addr,
    rx_high_value,
    rx_high_grant,
    maxlen_low_valid,
    maxlen_low_addr,
    maxlen_low_field,
    maxlen_low_grant,
    maxlen_high_valid,
    maxlen_high_addr,
    maxlen_high_field,
    maxlen_high_grant,
    tx_low_valid,
    tx_low_addr,
    tx_low_value,
    tx_low_grant,
    tx_high_valid,
    tx_high_addr,
    tx_high_value,
    tx_high_grant,
    pulse_valid,
    pulse_addr,
    pulse_grant,
    rx_lost,
    tx_lost,
    pulse_lost
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_events.vh"
  `include "als_regmap.vh"

  localparam PULSES = 3 * NET_PORTS;

  input wire clk;
  input wire rst_n;
  input wire counting;
  input wire [CEV_STREAMS-1:0] counter_event_valid;
  input wire [CEV_STREAMS*CEV_W-1:0] counter_event_data;
  input wire [NET_PORTS-1:0] tx_late_pulse;
  input wire [NET_PORTS-1:0] tx_abort_pulse;
  input wire [NET_PORTS-1:0] rx_drop_pulse;
  output wire [LANE_STREAMS_LO-1:0] rx_low_valid;
  output wire [LANE_STREAMS_LO*RX_LANE_ADDR_W-1:0] rx_low_addr;
  output wire [LANE_STREAMS_LO*CEV_VALUE_W-1:0] rx_low_value;
  input wire [LANE_STREAMS_LO-1:0] rx_low_grant;
  output wire [LANE_STREAMS_HI-1:0] rx_high_valid;
  output wire [LANE_STREAMS_HI*RX_LANE_ADDR_W-1:0] rx_high_addr;
  output wire [LANE_STREAMS_HI*CEV_VALUE_W-1:0] rx_high_value;
  input wire [LANE_STREAMS_HI-1:0] rx_high_grant;
  output wire [LANE_STREAMS_LO-1:0] maxlen_low_valid;
  output wire [LANE_STREAMS_LO*MAXLEN_LANE_ADDR_W-1:0] maxlen_low_addr;
  output wire [LANE_STREAMS_LO*2-1:0] maxlen_low_field;
  input wire [LANE_STREAMS_LO-1:0] maxlen_low_grant;
  output wire [LANE_STREAMS_HI-1:0] maxlen_high_valid;
  output wire [LANE_STREAMS_HI*MAXLEN_LANE_ADDR_W-1:0] maxlen_high_addr;
  output wire [LANE_STREAMS_HI*2-1:0] maxlen_high_field;
  input wire [LANE_STREAMS_HI-1:0] maxlen_high_grant;
  output wire [LANE_STREAMS_LO-1:0] tx_low_valid;
  output wire [LANE_STREAMS_LO*TX_LANE_ADDR_W-1:0] tx_low_addr;
  output wire [LANE_STREAMS_LO*CEV_VALUE_W-1:0] tx_low_value;
  input wire [LANE_STREAMS_LO-1:0] tx_low_grant;
  output wire [LANE_STREAMS_HI-1:0] tx_high_valid;
  output wire [LANE_STREAMS_HI*TX_LANE_ADDR_W-1:0] tx_high_addr;
  output wire [LANE_STREAMS_HI*CEV_VALUE_W-1:0] tx_high_value;
  input wire [LANE_STREAMS_HI-1:0] tx_high_grant;
  output wire [PULSES-1:0] pulse_valid;
  output wire [PULSES*PULSE_LANE_ADDR_W-1:0] pulse_addr;
  input wire [PULSES-1:0] pulse_grant;
  output wire [ALL_PORTS-1:0] rx_lost;
  output wire [ALL_PORTS-1:0] tx_lost;
  output reg [PULSES-1:0] pulse_lost;

  // FIFO entries: receive {maxlen, index, code bits 2:0, value}, transmit
  // {code bits 1:0, index, value}. A receive entry takes its low index and
  // code bits from the lane word, which differs from the event only for
  // RX_DROP, so a FLOW_MAXLEN entry still holds its whole flow.
  localparam RX_ENTRY_W = 1 + CEV_INDEX_W + 3 + CEV_VALUE_W;
  localparam TX_ENTRY_W = TX_LANE_ADDR_W + CEV_VALUE_W;

  genvar s;
  integer b;

  // The lookup, commit and synchronization streams go to their own banks
  wire unused_streams = &{
    1'b0,
    counter_event_valid[CEV_EGRESS_FIRST-1:CEV_LOOKUP],
    counter_event_valid[CEV_STREAMS-1:CEV_SYNC_FIRST],
    counter_event_data[CEV_EGRESS_FIRST*CEV_W-1:CEV_LOOKUP*CEV_W],
    counter_event_data[CEV_STREAMS*CEV_W-1:CEV_SYNC_FIRST*CEV_W]
  };

  // Receive streams
  wire [ALL_PORTS-1:0] rx_head_valid;
  wire [ALL_PORTS*RX_ENTRY_W-1:0] rx_head_data;
  wire [ALL_PORTS-1:0] rx_lane_request;
  wire [ALL_PORTS-1:0] rx_maxlen_request;
  wire [ALL_PORTS*RX_LANE_ADDR_W-1:0] rx_lane_addr;
  wire [ALL_PORTS*MAXLEN_LANE_ADDR_W-1:0] rx_maxlen_addr;
  wire [ALL_PORTS*2-1:0] rx_maxlen_field;
  wire [ALL_PORTS*CEV_VALUE_W-1:0] rx_value;
  wire [ALL_PORTS-1:0] rx_pop = {maxlen_high_grant, maxlen_low_grant} | {rx_high_grant, rx_low_grant};

  generate
    for (s = 0; s < ALL_PORTS; s = s + 1) begin : g_rx
      wire [CEV_W-1:0] event_data = counter_event_data[(CEV_INGRESS_FIRST+s)*CEV_W+:CEV_W];
      wire [CEV_CODE_W-1:0] event_code = event_data[CEV_CODE_LSB+:CEV_CODE_W];
      wire [CEV_INDEX_W-1:0] event_index = event_data[CEV_INDEX_LSB+:CEV_INDEX_W];
      wire event_lane = cnt_rx_lane_code(event_code) && cnt_index_valid(event_code, event_index);
      wire event_maxlen = (event_code == CEV_FLOW_MAXLEN);
      wire event_valid = counter_event_valid[CEV_INGRESS_FIRST+s] & counting;
      wire [RX_LANE_ADDR_W-1:0] event_word = cnt_rx_lane_word(
          event_code, event_index[LANE_INDEX_W-1:0]
      );
      wire fifo_full;
      wire [RX_ENTRY_W-1:0] head = rx_head_data[s*RX_ENTRY_W+:RX_ENTRY_W];
      wire [CEV_INDEX_W-1:0] head_index = head[CEV_VALUE_W+3+:CEV_INDEX_W];

      als_regs_event_fifo #(
          .DEPTH(PORT_EVENT_DEPTH),
          .POINTER_W(1),
          .WIDTH(RX_ENTRY_W)
      ) u_fifo (
          .clk(clk),
          .rst_n(rst_n),
          .push(event_valid & (event_lane | event_maxlen)),
          .push_data({
            event_maxlen,
            event_index[CEV_INDEX_W-1:LANE_INDEX_W],
            event_word[LANE_INDEX_W-1:0],
            event_word[RX_LANE_ADDR_W-1:LANE_INDEX_W],
            event_data[CEV_VALUE_LSB+:CEV_VALUE_W]
          }),
          .pop(rx_pop[s]),
          .head_valid(rx_head_valid[s]),
          .head_data(rx_head_data[s*RX_ENTRY_W+:RX_ENTRY_W]),
          .full(fifo_full)
      );

      assign rx_lane_request[s] = rx_head_valid[s] & ~head[RX_ENTRY_W-1];
      assign rx_maxlen_request[s] = rx_head_valid[s] & head[RX_ENTRY_W-1];
      assign rx_lane_addr[s*RX_LANE_ADDR_W+:RX_LANE_ADDR_W] = {
        head[CEV_VALUE_W+:3], head_index[LANE_INDEX_W-1:0]
      };
      assign rx_maxlen_addr[s*MAXLEN_LANE_ADDR_W+:MAXLEN_LANE_ADDR_W] = head_index[FLOW_W-1:1];
      assign rx_maxlen_field[s*2+:2] = head_index[0] ? CNT_FIELD_HIGH : CNT_FIELD_LOW;
      assign rx_value[s*CEV_VALUE_W+:CEV_VALUE_W] = head[CEV_VALUE_W-1:0];
      assign rx_lost[s] = event_valid & (~(event_lane | event_maxlen) | fifo_full);
    end
  endgenerate

  assign rx_low_valid = rx_lane_request[LANE_STREAMS_LO-1:0];
  assign rx_high_valid = rx_lane_request[ALL_PORTS-1:LANE_STREAMS_LO];
  assign rx_low_addr = rx_lane_addr[LANE_STREAMS_LO*RX_LANE_ADDR_W-1:0];
  assign rx_high_addr = rx_lane_addr[ALL_PORTS*RX_LANE_ADDR_W-1:LANE_STREAMS_LO*RX_LANE_ADDR_W];
  assign rx_low_value = rx_value[LANE_STREAMS_LO*CEV_VALUE_W-1:0];
  assign rx_high_value = rx_value[ALL_PORTS*CEV_VALUE_W-1:LANE_STREAMS_LO*CEV_VALUE_W];
  assign maxlen_low_valid = rx_maxlen_request[LANE_STREAMS_LO-1:0];
  assign maxlen_high_valid = rx_maxlen_request[ALL_PORTS-1:LANE_STREAMS_LO];
  assign maxlen_low_addr = rx_maxlen_addr[LANE_STREAMS_LO*MAXLEN_LANE_ADDR_W-1:0];
  assign maxlen_high_addr =
      rx_maxlen_addr[ALL_PORTS*MAXLEN_LANE_ADDR_W-1:LANE_STREAMS_LO*MAXLEN_LANE_ADDR_W];
  assign maxlen_low_field = rx_maxlen_field[LANE_STREAMS_LO*2-1:0];
  assign maxlen_high_field = rx_maxlen_field[ALL_PORTS*2-1:LANE_STREAMS_LO*2];

  // Transmit streams
  wire [ALL_PORTS-1:0] tx_head_valid;
  wire [ALL_PORTS*TX_ENTRY_W-1:0] tx_head_data;
  wire [ALL_PORTS*TX_LANE_ADDR_W-1:0] tx_addr;
  wire [ALL_PORTS*CEV_VALUE_W-1:0] tx_value;
  wire [ALL_PORTS-1:0] tx_pop = {tx_high_grant, tx_low_grant};

  generate
    for (s = 0; s < ALL_PORTS; s = s + 1) begin : g_tx
      wire [CEV_W-1:0] event_data = counter_event_data[(CEV_EGRESS_FIRST+s)*CEV_W+:CEV_W];
      wire [CEV_CODE_W-1:0] event_code = event_data[CEV_CODE_LSB+:CEV_CODE_W];
      wire [CEV_INDEX_W-1:0] event_index = event_data[CEV_INDEX_LSB+:CEV_INDEX_W];
      wire event_mapped = (event_code >= CEV_TT_MISS) && (event_code <= CEV_TX_ABORT) &&
          cnt_index_valid(
          event_code, event_index
      );
      wire event_valid = counter_event_valid[CEV_EGRESS_FIRST+s] & counting;
      wire fifo_full;

      als_regs_event_fifo #(
          .DEPTH(PORT_EVENT_DEPTH),
          .POINTER_W(1),
          .WIDTH(TX_ENTRY_W)
      ) u_fifo (
          .clk(clk),
          .rst_n(rst_n),
          .push(event_valid & event_mapped),
          .push_data({
            event_code[1:0], event_index[LANE_INDEX_W-1:0], event_data[CEV_VALUE_LSB+:CEV_VALUE_W]
          }),
          .pop(tx_pop[s]),
          .head_valid(tx_head_valid[s]),
          .head_data(tx_head_data[s*TX_ENTRY_W+:TX_ENTRY_W]),
          .full(fifo_full)
      );

      assign tx_addr[s*TX_LANE_ADDR_W+:TX_LANE_ADDR_W] =
          tx_head_data[s*TX_ENTRY_W+CEV_VALUE_W+:TX_LANE_ADDR_W];
      assign tx_value[s*CEV_VALUE_W+:CEV_VALUE_W] = tx_head_data[s*TX_ENTRY_W+:CEV_VALUE_W];
      assign tx_lost[s] = event_valid & (~event_mapped | fifo_full);
    end
  endgenerate

  assign tx_low_valid  = tx_head_valid[LANE_STREAMS_LO-1:0];
  assign tx_high_valid = tx_head_valid[ALL_PORTS-1:LANE_STREAMS_LO];
  assign tx_low_addr   = tx_addr[LANE_STREAMS_LO*TX_LANE_ADDR_W-1:0];
  assign tx_high_addr  = tx_addr[ALL_PORTS*TX_LANE_ADDR_W-1:LANE_STREAMS_LO*TX_LANE_ADDR_W];
  assign tx_low_value  = tx_value[LANE_STREAMS_LO*CEV_VALUE_W-1:0];
  assign tx_high_value = tx_value[ALL_PORTS*CEV_VALUE_W-1:LANE_STREAMS_LO*CEV_VALUE_W];

  // Pulses: late launches at 0 to 9, aborts at 10 to 19, receive drops at
  // 20 to 29. An abort that comes before the counter clear has ended is
  // held, one per port, because a core reset cuts the frames on the wire.
  reg  [2*PULSES-1:0] pulse_pending;
  wire [  PULSES-1:0] pulse_in = {rx_drop_pulse, tx_abort_pulse, tx_late_pulse};

  generate
    for (s = 0; s < PULSES; s = s + 1) begin : g_pulse
      localparam [CEV_CODE_W-1:0] CODE = (s < NET_PORTS) ? CEV_TX_LATE :
          (s < 2 * NET_PORTS) ? CEV_TX_ABORT : CEV_RX_DROP;
      localparam integer PORT_NUM = s % NET_PORTS;
      localparam [LANE_INDEX_W-1:0] PORT = PORT_NUM[LANE_INDEX_W-1:0];
      assign pulse_valid[s] = counting && (pulse_pending[2*s+:2] != 2'd0);
      assign pulse_addr[s*PULSE_LANE_ADDR_W+:PULSE_LANE_ADDR_W] = {CODE[2:0], PORT};
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pulse_pending <= {2 * PULSES{1'b0}};
      pulse_lost <= {PULSES{1'b0}};
    end else begin
      for (b = 0; b < PULSES; b = b + 1) begin
        pulse_lost[b] <= 1'b0;
        if (!counting) begin
          if (pulse_in[b] && (b >= NET_PORTS) && (b < 2 * NET_PORTS)) begin
            pulse_pending[2*b+:2] <= 2'd1;
          end
        end else if (pulse_in[b] && !pulse_grant[b]) begin
          if (pulse_pending[2*b+:2] == 2'd3) begin
            pulse_lost[b] <= 1'b1;
          end else begin
            pulse_pending[2*b+:2] <= pulse_pending[2*b+:2] + 2'd1;
          end
        end else if (!pulse_in[b] && pulse_grant[b]) begin
          pulse_pending[2*b+:2] <= pulse_pending[2*b+:2] - 2'd1;
        end
      end
    end
  end

endmodule
