// Counter engine: event FIFOs, sixteen counter banks and the table access
// that reads or writes one counter number across every bank holding it.
// Port streams are served by stream in four lanes and the transmit pulses
// in a fifth; the lookup and commit streams go to one bank per code.
module als_regs_cnt (
    clk,
    rst_n,
    cev_valid,
    cev_data,
    tx_late_pulse,
    tx_abort_pulse,
    cmd_valid,
    cmd_write,
    cmd_number,
    cmd_wdata,
    cmd_done,
    cmd_status,
    cmd_rdata,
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
  input wire [CEV_STREAMS-1:0] cev_valid;
  input wire [CEV_STREAMS*CEV_W-1:0] cev_data;
  input wire [NET_PORTS-1:0] tx_late_pulse;
  input wire [NET_PORTS-1:0] tx_abort_pulse;
  input wire cmd_valid;
  input wire cmd_write;
  input wire [TBL_ADDR_W-1:0] cmd_number;
  input wire [TBL_DATA_W-1:0] cmd_wdata;
  output reg cmd_done;
  output reg [TBL_STATUS_W-1:0] cmd_status;
  output reg [TBL_DATA_W-1:0] cmd_rdata;
  output wire clear_done;
  output reg [5:0] lost_count;

  localparam RX_ENTRY_W = 1 + FLOW_W + 3 + CEV_VALUE_W;
  localparam TX_ENTRY_W = TX_LANE_ADDR_W + CEV_VALUE_W;
  localparam CORE_ENTRY_W = CNT_BANK_W + FLOW_W + CEV_VALUE_W;
  localparam CORE_STREAMS = 3;
  localparam PULSES = 2 * NET_PORTS;
  localparam LOST_W = 2 * ALL_PORTS + CORE_STREAMS + PULSES;
  localparam integer LAST_BANK_NUM = CNT_BANKS - 1;
  localparam [CNT_BANK_W-1:0] LAST_BANK = LAST_BANK_NUM[CNT_BANK_W-1:0];
  localparam ST_IDLE = 2'd0;
  localparam ST_WAIT = 2'd1;
  localparam ST_SUM = 2'd2;
  localparam ST_DONE = 2'd3;

  genvar s;
  integer b;

  wire [CNT_BANKS-1:0] bank_clear_done;
  wire all_clear = &bank_clear_done;
  reg counting;

  // Events are taken once every bank is clear
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counting <= 1'b0;
    end else if (all_clear) begin
      counting <= 1'b1;
    end
  end

  assign clear_done = counting;

  // Receive lanes; an ingress stream may also report a flow too long for
  // its entry, which goes to the flow code bank instead of the lane
  wire [ALL_PORTS-1:0] rx_head_valid;
  wire [ALL_PORTS-1:0] rx_head_lane;
  wire [ALL_PORTS-1:0] rx_head_flow;
  wire [ALL_PORTS*RX_ENTRY_W-1:0] rx_head_data;
  wire [ALL_PORTS-1:0] rx_pop;
  wire [ALL_PORTS-1:0] rx_lane_pop;
  wire [ALL_PORTS-1:0] rx_flow_pop;
  wire [ALL_PORTS-1:0] rx_lost;

  generate
    for (s = 0; s < ALL_PORTS; s = s + 1) begin : g_rx
      wire [CEV_W-1:0] event_data = cev_data[(CEV_INGRESS_FIRST+s)*CEV_W+:CEV_W];
      wire [CEV_CODE_W-1:0] event_code = event_data[CEV_CODE_LSB+:CEV_CODE_W];
      wire [CEV_INDEX_W-1:0] event_index = event_data[CEV_INDEX_LSB+:CEV_INDEX_W];
      wire event_lane = (event_code <= CEV_RX_DISABLED) && (event_index < PORT_BANK_DEPTH);
      wire event_flow = (event_code == CEV_FLOW_MAXLEN);
      wire event_valid = cev_valid[CEV_INGRESS_FIRST+s] & counting;
      wire fifo_full;

      als_regs_evfifo #(
          .DEPTH(PORT_EVQ_DEPTH),
          .PTR_W(1),
          .WIDTH(RX_ENTRY_W)
      ) u_fifo (
          .clk(clk),
          .rst_n(rst_n),
          .push(event_valid & (event_lane | event_flow)),
          .push_data({
            event_flow, event_index, event_code[2:0], event_data[CEV_VALUE_LSB+:CEV_VALUE_W]
          }),
          .pop(rx_pop[s]),
          .head_valid(rx_head_valid[s]),
          .head_data(rx_head_data[s*RX_ENTRY_W+:RX_ENTRY_W]),
          .full(fifo_full)
      );

      assign rx_head_flow[s] = rx_head_valid[s] & rx_head_data[(s+1)*RX_ENTRY_W-1];
      assign rx_head_lane[s] = rx_head_valid[s] & ~rx_head_data[(s+1)*RX_ENTRY_W-1];
      assign rx_pop[s] = rx_lane_pop[s] | rx_flow_pop[s];
      assign rx_lost[s] = event_valid & (~(event_lane | event_flow) | fifo_full);
    end
  endgenerate

  // Transmit lanes
  wire [ALL_PORTS-1:0] tx_head_valid;
  wire [ALL_PORTS*TX_ENTRY_W-1:0] tx_head_data;
  wire [ALL_PORTS-1:0] tx_pop;
  wire [ALL_PORTS-1:0] tx_lost;

  generate
    for (s = 0; s < ALL_PORTS; s = s + 1) begin : g_tx
      wire [CEV_W-1:0] event_data = cev_data[(CEV_EGRESS_FIRST+s)*CEV_W+:CEV_W];
      wire [CEV_CODE_W-1:0] event_code = event_data[CEV_CODE_LSB+:CEV_CODE_W];
      wire [CEV_INDEX_W-1:0] event_index = event_data[CEV_INDEX_LSB+:CEV_INDEX_W];
      wire event_mapped = (event_code >= CEV_TT_MISS) && (event_code <= CEV_TX_ABORT) &&
          (event_index < PORT_BANK_DEPTH);
      wire event_valid = cev_valid[CEV_EGRESS_FIRST+s] & counting;
      wire fifo_full;

      als_regs_evfifo #(
          .DEPTH(PORT_EVQ_DEPTH),
          .PTR_W(1),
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

      assign tx_lost[s] = event_valid & (~event_mapped | fifo_full);
    end
  endgenerate

  // Transmit pulses: late launches at 0 to 9, aborts at 10 to 19
  reg [2*PULSES-1:0] pulse_pending;
  wire [PULSES-1:0] pulse_in = {tx_abort_pulse, tx_late_pulse};
  wire [PULSES-1:0] pulse_grant;
  wire [PULSES-1:0] pulse_valid;
  wire [PULSES*TX_LANE_ADDR_W-1:0] pulse_addr;
  reg [PULSES-1:0] pulse_lost;

  generate
    for (s = 0; s < PULSES; s = s + 1) begin : g_pulse
      localparam integer SLOT_NUM = (s < NET_PORTS) ? {27'd0, CEV_TX_LATE} - TX_LANE_FIRST_CODE :
          {27'd0, CEV_TX_ABORT} - TX_LANE_FIRST_CODE;
      localparam integer PORT_NUM = (s < NET_PORTS) ? s : s - NET_PORTS;
      localparam [1:0] SLOT = SLOT_NUM[1:0];
      localparam [3:0] PORT = PORT_NUM[3:0];
      assign pulse_valid[s] = (pulse_pending[2*s+:2] != 2'd0);
      assign pulse_addr[s*TX_LANE_ADDR_W+:TX_LANE_ADDR_W] = {SLOT, PORT};
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pulse_pending <= {2 * PULSES{1'b0}};
      pulse_lost <= {PULSES{1'b0}};
    end else begin
      for (b = 0; b < PULSES; b = b + 1) begin
        pulse_lost[b] <= 1'b0;
        if (counting && pulse_in[b] && !pulse_grant[b]) begin
          if (pulse_pending[2*b+:2] == 2'd3) begin
            pulse_lost[b] <= 1'b1;
          end else begin
            pulse_pending[2*b+:2] <= pulse_pending[2*b+:2] + 2'd1;
          end
        end else if (!(counting && pulse_in[b]) && pulse_grant[b]) begin
          pulse_pending[2*b+:2] <= pulse_pending[2*b+:2] - 2'd1;
        end
      end
    end
  end

  // Lookup and commit streams, routed to a bank by code
  reg [CORE_STREAMS*CNT_BANK_W-1:0] core_bank;
  reg [CORE_STREAMS-1:0] core_mapped;
  wire [CORE_STREAMS-1:0] core_head_valid;
  wire [CORE_STREAMS*CORE_ENTRY_W-1:0] core_head_data;
  wire [CORE_STREAMS-1:0] core_pop;
  wire [CORE_STREAMS-1:0] core_full;
  wire [CORE_STREAMS-1:0] core_lost;

  always @(*) begin
    for (b = 0; b < CORE_STREAMS; b = b + 1) begin
      core_mapped[b] = 1'b1;
      case (cev_data[(CEV_LOOKUP+b)*CEV_W+CEV_CODE_LSB+:CEV_CODE_W])
        CEV_FLOW_MAXLEN:  core_bank[b*CNT_BANK_W+:CNT_BANK_W] = CBANK_FLOW_MAXLEN;
        CEV_FLOW_ACCEPT:  core_bank[b*CNT_BANK_W+:CNT_BANK_W] = CBANK_FLOW_ACCEPT;
        CEV_FLOW_DUP:     core_bank[b*CNT_BANK_W+:CNT_BANK_W] = CBANK_FLOW_DUP;
        CEV_FLOW_STALE:   core_bank[b*CNT_BANK_W+:CNT_BANK_W] = CBANK_FLOW_STALE;
        CEV_FLOW_WINDOW:  core_bank[b*CNT_BANK_W+:CNT_BANK_W] = CBANK_FLOW_WINDOW;
        CEV_FLOW_POLICED: core_bank[b*CNT_BANK_W+:CNT_BANK_W] = CBANK_FLOW_POLICED;
        CEV_FLOW_OVERDUE: core_bank[b*CNT_BANK_W+:CNT_BANK_W] = CBANK_FLOW_OVERDUE;
        CEV_FLOW_LATE:    core_bank[b*CNT_BANK_W+:CNT_BANK_W] = CBANK_FLOW_LATE;
        CEV_QUEUE_FULL: begin
          core_bank[b*CNT_BANK_W+:CNT_BANK_W] = CBANK_QUEUE_FULL;
          core_mapped[b] = (cev_data[(CEV_LOOKUP+b)*CEV_W+CEV_INDEX_LSB+:CEV_INDEX_W] <
                            QUEUE_BANK_DEPTH);
        end
        CEV_TT_MISS: begin
          core_bank[b*CNT_BANK_W+:CNT_BANK_W] = CBANK_TT_MISS;
          core_mapped[b] = (cev_data[(CEV_LOOKUP+b)*CEV_W+CEV_INDEX_LSB+:CEV_INDEX_W] <
                            PORT_BANK_DEPTH);
        end
        CEV_LOOKUP_MISS: begin
          core_bank[b*CNT_BANK_W+:CNT_BANK_W] = CBANK_LOOKUP_MISS;
          core_mapped[b] = (cev_data[(CEV_LOOKUP+b)*CEV_W+CEV_INDEX_LSB+:CEV_INDEX_W] <
                            PORT_BANK_DEPTH);
        end
        default: begin
          core_bank[b*CNT_BANK_W+:CNT_BANK_W] = CBANK_FLOW_MAXLEN;
          core_mapped[b] = 1'b0;
        end
      endcase
    end
  end

  generate
    for (s = 0; s < CORE_STREAMS; s = s + 1) begin : g_core
      wire [FLOW_W-1:0] event_flow = cev_data[(CEV_LOOKUP+s)*CEV_W+CEV_INDEX_LSB+:FLOW_W];
      wire [CEV_VALUE_W-1:0] event_value = cev_data[(CEV_LOOKUP+s)*CEV_W+CEV_VALUE_LSB+:CEV_VALUE_W];
      wire event_valid = cev_valid[CEV_LOOKUP+s] & counting;

      als_regs_evfifo #(
          .DEPTH(CORE_EVQ_DEPTH),
          .PTR_W(2),
          .WIDTH(CORE_ENTRY_W)
      ) u_fifo (
          .clk(clk),
          .rst_n(rst_n),
          .push(event_valid & core_mapped[s]),
          .push_data({core_bank[s*CNT_BANK_W+:CNT_BANK_W], event_flow, event_value}),
          .pop(core_pop[s]),
          .head_valid(core_head_valid[s]),
          .head_data(core_head_data[s*CORE_ENTRY_W+:CORE_ENTRY_W]),
          .full(core_full[s])
      );

      assign core_lost[s] = event_valid & (~core_mapped[s] | core_full[s]);
    end
  endgenerate

  // Table access state
  reg [1:0] host_state;
  reg [CNT_BANKS-1:0] host_mask;
  reg [CNT_BANKS-1:0] host_pending;
  reg [CNT_BANKS-1:0] host_got;
  reg [CNT_BANKS-1:0] host_first;
  reg host_write;
  reg [CNT_BANK_W-1:0] sum_index;
  reg [CNT_COUNT_W-1:0] sum_count;
  reg [CNT_SUM_W-1:0] sum_value;
  wire [CNT_BANKS-1:0] host_ack;
  wire [CNT_BANKS-1:0] host_rvalid;
  wire [CNT_BANKS*CNT_COUNT_W-1:0] host_rcount;
  wire [CNT_BANKS*CNT_SUM_W-1:0] host_rsum;

  wire [CEV_CODE_W-1:0] host_code = cmd_number[CEV_INDEX_W+:CEV_CODE_W];
  wire [CEV_INDEX_W-1:0] host_index = cmd_number[CEV_INDEX_W-1:0];
  wire host_index_port = (host_index < PORT_BANK_DEPTH);
  reg [CNT_BANKS-1:0] decode_mask;

  always @(*) begin
    decode_mask = {CNT_BANKS{1'b0}};
    if (!cmd_number[TBL_ADDR_W-1]) begin
      case (host_code)
        CEV_RX_OK, CEV_RX_FCS, CEV_RX_SYMBOL, CEV_RX_RUNT, CEV_RX_GIANT, CEV_RX_ABORT,
            CEV_RX_NOCELL, CEV_RX_DISABLED: begin
          if (host_index_port) begin
            decode_mask[CBANK_RX_LO] = 1'b1;
            decode_mask[CBANK_RX_HI] = 1'b1;
          end
        end
        CEV_TT_MISS, CEV_TX_OK, CEV_TX_LATE, CEV_TX_ABORT: begin
          if (host_index_port) begin
            decode_mask[CBANK_TX_LO] = 1'b1;
            decode_mask[CBANK_TX_HI] = 1'b1;
            decode_mask[CBANK_TX_PULSE] = 1'b1;
            decode_mask[CBANK_TT_MISS] = (host_code == CEV_TT_MISS);
          end
        end
        CEV_FLOW_MAXLEN:  decode_mask[CBANK_FLOW_MAXLEN] = 1'b1;
        CEV_FLOW_ACCEPT:  decode_mask[CBANK_FLOW_ACCEPT] = 1'b1;
        CEV_FLOW_DUP:     decode_mask[CBANK_FLOW_DUP] = 1'b1;
        CEV_FLOW_STALE:   decode_mask[CBANK_FLOW_STALE] = 1'b1;
        CEV_FLOW_WINDOW:  decode_mask[CBANK_FLOW_WINDOW] = 1'b1;
        CEV_FLOW_POLICED: decode_mask[CBANK_FLOW_POLICED] = 1'b1;
        CEV_FLOW_OVERDUE: decode_mask[CBANK_FLOW_OVERDUE] = 1'b1;
        CEV_FLOW_LATE:    decode_mask[CBANK_FLOW_LATE] = 1'b1;
        CEV_QUEUE_FULL:   decode_mask[CBANK_QUEUE_FULL] = (host_index < QUEUE_BANK_DEPTH);
        CEV_LOOKUP_MISS:  decode_mask[CBANK_LOOKUP_MISS] = host_index_port;
        default:          decode_mask = {CNT_BANKS{1'b0}};
      endcase
    end
  end

  // Lowest bank of the mask takes the written value
  wire [CNT_BANKS-1:0] decode_first = decode_mask & (~decode_mask + 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_state   <= ST_IDLE;
      host_mask    <= {CNT_BANKS{1'b0}};
      host_pending <= {CNT_BANKS{1'b0}};
      host_got     <= {CNT_BANKS{1'b0}};
      host_first   <= {CNT_BANKS{1'b0}};
      host_write   <= 1'b0;
      sum_index    <= {CNT_BANK_W{1'b0}};
      cmd_done     <= 1'b0;
      cmd_status   <= TBL_OK;
    end else begin
      cmd_done <= 1'b0;
      case (host_state)
        ST_IDLE: begin
          if (cmd_valid) begin
            host_mask <= decode_mask;
            host_pending <= decode_mask;
            host_got <= {CNT_BANKS{1'b0}};
            host_first <= decode_first;
            host_write <= cmd_write;
            host_state <= (decode_mask == {CNT_BANKS{1'b0}}) ? ST_DONE : ST_WAIT;
          end
        end
        ST_WAIT: begin
          host_pending <= host_pending & ~host_ack;
          host_got <= host_got | host_rvalid;
          if ((host_got | host_rvalid) == host_mask) begin
            host_state <= ST_SUM;
            sum_index  <= {CNT_BANK_W{1'b0}};
          end
        end
        ST_SUM: begin
          sum_index <= sum_index + 1'b1;
          if (sum_index == LAST_BANK) begin
            host_state <= ST_DONE;
          end
        end
        default: begin
          cmd_done   <= 1'b1;
          cmd_status <= (host_mask == {CNT_BANKS{1'b0}}) ? TBL_ERROR : TBL_OK;
          host_state <= ST_IDLE;
        end
      endcase
    end
  end

  // Bank sum, one bank per cycle
  always @(posedge clk) begin
    if (host_state == ST_WAIT) begin
      sum_count <= {CNT_COUNT_W{1'b0}};
      sum_value <= {CNT_SUM_W{1'b0}};
    end else if ((host_state == ST_SUM) && host_mask[sum_index]) begin
      sum_count <= sum_count + host_rcount[sum_index*CNT_COUNT_W+:CNT_COUNT_W];
      sum_value <= sum_value + host_rsum[sum_index*CNT_SUM_W+:CNT_SUM_W];
    end
    if (host_state == ST_DONE) begin
      cmd_rdata <= {
        {(TBL_DATA_W - CNT_RDATA_SUM_LSB - CNT_SUM_W) {1'b0}},
        sum_value,
        {(CNT_RDATA_SUM_LSB - CNT_COUNT_W) {1'b0}},
        sum_count
      };
    end
  end

  // Write data per bank
  wire [CNT_COUNT_W-1:0] host_wcount = cmd_wdata[CNT_COUNT_W-1:0];
  wire [CNT_SUM_W-1:0] host_wsum = cmd_wdata[CNT_RDATA_SUM_LSB+:CNT_SUM_W];

  // Padding bits of the counter word are not read
  wire unused_wdata = &{
    1'b0,
    cmd_wdata[TBL_DATA_W-1:CNT_RDATA_SUM_LSB+CNT_SUM_W],
    cmd_wdata[CNT_RDATA_SUM_LSB-1:CNT_COUNT_W]
  };
  wire [CNT_BANKS*CNT_COUNT_W-1:0] bank_wcount;
  wire [CNT_BANKS*CNT_SUM_W-1:0] bank_wsum;

  generate
    for (s = 0; s < CNT_BANKS; s = s + 1) begin : g_wdata
      assign bank_wcount[s*CNT_COUNT_W+:CNT_COUNT_W] = host_first[s] ? host_wcount :
          {CNT_COUNT_W{1'b0}};
      assign bank_wsum[s*CNT_SUM_W+:CNT_SUM_W] = host_first[s] ? host_wsum : {CNT_SUM_W{1'b0}};
    end
  endgenerate

  wire [RX_LANE_ADDR_W-1:0] host_rx_addr = {host_code[2:0], host_index[LANE_INDEX_W-1:0]};
  wire [TX_LANE_ADDR_W-1:0] host_tx_addr = {host_code[1:0], host_index[LANE_INDEX_W-1:0]};
  wire [CNT_BANKS-1:0] host_valid = host_pending & {CNT_BANKS{host_state == ST_WAIT}};

  // Receive lanes: ports 0 to 5 and 6 to 10
  wire [LANE_STREAMS_LO-1:0] rx_lo_grant;
  wire [LANE_STREAMS_HI-1:0] rx_hi_grant;
  wire [LANE_STREAMS_LO*RX_LANE_ADDR_W-1:0] rx_lo_addr;
  wire [LANE_STREAMS_LO*CEV_VALUE_W-1:0] rx_lo_value;
  wire [LANE_STREAMS_HI*RX_LANE_ADDR_W-1:0] rx_hi_addr;
  wire [LANE_STREAMS_HI*CEV_VALUE_W-1:0] rx_hi_value;

  generate
    for (s = 0; s < ALL_PORTS; s = s + 1) begin : g_rx_split
      if (s < LANE_STREAMS_LO) begin : g_lo
        assign rx_lo_addr[s*RX_LANE_ADDR_W+:RX_LANE_ADDR_W] = {
          rx_head_data[s*RX_ENTRY_W+CEV_VALUE_W+:3],
          rx_head_data[s*RX_ENTRY_W+CEV_VALUE_W+3+:LANE_INDEX_W]
        };
        assign rx_lo_value[s*CEV_VALUE_W+:CEV_VALUE_W] = rx_head_data[s*RX_ENTRY_W+:CEV_VALUE_W];
        assign rx_lane_pop[s] = rx_lo_grant[s];
      end else begin : g_hi
        localparam L = s - LANE_STREAMS_LO;
        assign rx_hi_addr[L*RX_LANE_ADDR_W+:RX_LANE_ADDR_W] = {
          rx_head_data[s*RX_ENTRY_W+CEV_VALUE_W+:3],
          rx_head_data[s*RX_ENTRY_W+CEV_VALUE_W+3+:LANE_INDEX_W]
        };
        assign rx_hi_value[L*CEV_VALUE_W+:CEV_VALUE_W] = rx_head_data[s*RX_ENTRY_W+:CEV_VALUE_W];
        assign rx_lane_pop[s] = rx_hi_grant[L];
      end
    end
  endgenerate

  als_regs_cbank #(
      .INPUTS (LANE_STREAMS_LO),
      .DEPTH  (RX_LANE_DEPTH),
      .ADDR_W (RX_LANE_ADDR_W),
      .COUNT_W(CNT_COUNT_W),
      .SUM_W  (CNT_SUM_W),
      .HAS_SUM(1)
  ) u_rx_lo (
      .clk        (clk),
      .rst_n      (rst_n),
      .ev_valid   (rx_head_lane[LANE_STREAMS_LO-1:0]),
      .ev_addr    (rx_lo_addr),
      .ev_value   (rx_lo_value),
      .ev_grant   (rx_lo_grant),
      .host_valid (host_valid[CBANK_RX_LO]),
      .host_write (host_write),
      .host_addr  (host_rx_addr),
      .host_wcount(bank_wcount[CBANK_RX_LO*CNT_COUNT_W+:CNT_COUNT_W]),
      .host_wsum  (bank_wsum[CBANK_RX_LO*CNT_SUM_W+:CNT_SUM_W]),
      .host_ack   (host_ack[CBANK_RX_LO]),
      .host_rvalid(host_rvalid[CBANK_RX_LO]),
      .host_rcount(host_rcount[CBANK_RX_LO*CNT_COUNT_W+:CNT_COUNT_W]),
      .host_rsum  (host_rsum[CBANK_RX_LO*CNT_SUM_W+:CNT_SUM_W]),
      .clear_done (bank_clear_done[CBANK_RX_LO])
  );

  als_regs_cbank #(
      .INPUTS (LANE_STREAMS_HI),
      .DEPTH  (RX_LANE_DEPTH),
      .ADDR_W (RX_LANE_ADDR_W),
      .COUNT_W(CNT_COUNT_W),
      .SUM_W  (CNT_SUM_W),
      .HAS_SUM(1)
  ) u_rx_hi (
      .clk        (clk),
      .rst_n      (rst_n),
      .ev_valid   (rx_head_lane[ALL_PORTS-1:LANE_STREAMS_LO]),
      .ev_addr    (rx_hi_addr),
      .ev_value   (rx_hi_value),
      .ev_grant   (rx_hi_grant),
      .host_valid (host_valid[CBANK_RX_HI]),
      .host_write (host_write),
      .host_addr  (host_rx_addr),
      .host_wcount(bank_wcount[CBANK_RX_HI*CNT_COUNT_W+:CNT_COUNT_W]),
      .host_wsum  (bank_wsum[CBANK_RX_HI*CNT_SUM_W+:CNT_SUM_W]),
      .host_ack   (host_ack[CBANK_RX_HI]),
      .host_rvalid(host_rvalid[CBANK_RX_HI]),
      .host_rcount(host_rcount[CBANK_RX_HI*CNT_COUNT_W+:CNT_COUNT_W]),
      .host_rsum  (host_rsum[CBANK_RX_HI*CNT_SUM_W+:CNT_SUM_W]),
      .clear_done (bank_clear_done[CBANK_RX_HI])
  );

  // Transmit lanes: ports 0 to 5 and 6 to 10
  wire [LANE_STREAMS_LO-1:0] tx_lo_grant;
  wire [LANE_STREAMS_HI-1:0] tx_hi_grant;
  wire [LANE_STREAMS_LO*TX_LANE_ADDR_W-1:0] tx_lo_addr;
  wire [LANE_STREAMS_LO*CEV_VALUE_W-1:0] tx_lo_value;
  wire [LANE_STREAMS_HI*TX_LANE_ADDR_W-1:0] tx_hi_addr;
  wire [LANE_STREAMS_HI*CEV_VALUE_W-1:0] tx_hi_value;

  generate
    for (s = 0; s < ALL_PORTS; s = s + 1) begin : g_tx_split
      if (s < LANE_STREAMS_LO) begin : g_lo
        assign tx_lo_addr[s*TX_LANE_ADDR_W+:TX_LANE_ADDR_W] =
            tx_head_data[s*TX_ENTRY_W+CEV_VALUE_W+:TX_LANE_ADDR_W];
        assign tx_lo_value[s*CEV_VALUE_W+:CEV_VALUE_W] = tx_head_data[s*TX_ENTRY_W+:CEV_VALUE_W];
        assign tx_pop[s] = tx_lo_grant[s];
      end else begin : g_hi
        localparam L = s - LANE_STREAMS_LO;
        assign tx_hi_addr[L*TX_LANE_ADDR_W+:TX_LANE_ADDR_W] =
            tx_head_data[s*TX_ENTRY_W+CEV_VALUE_W+:TX_LANE_ADDR_W];
        assign tx_hi_value[L*CEV_VALUE_W+:CEV_VALUE_W] = tx_head_data[s*TX_ENTRY_W+:CEV_VALUE_W];
        assign tx_pop[s] = tx_hi_grant[L];
      end
    end
  endgenerate

  als_regs_cbank #(
      .INPUTS (LANE_STREAMS_LO),
      .DEPTH  (TX_LANE_DEPTH),
      .ADDR_W (TX_LANE_ADDR_W),
      .COUNT_W(CNT_COUNT_W),
      .SUM_W  (CNT_SUM_W),
      .HAS_SUM(1)
  ) u_tx_lo (
      .clk        (clk),
      .rst_n      (rst_n),
      .ev_valid   (tx_head_valid[LANE_STREAMS_LO-1:0]),
      .ev_addr    (tx_lo_addr),
      .ev_value   (tx_lo_value),
      .ev_grant   (tx_lo_grant),
      .host_valid (host_valid[CBANK_TX_LO]),
      .host_write (host_write),
      .host_addr  (host_tx_addr),
      .host_wcount(bank_wcount[CBANK_TX_LO*CNT_COUNT_W+:CNT_COUNT_W]),
      .host_wsum  (bank_wsum[CBANK_TX_LO*CNT_SUM_W+:CNT_SUM_W]),
      .host_ack   (host_ack[CBANK_TX_LO]),
      .host_rvalid(host_rvalid[CBANK_TX_LO]),
      .host_rcount(host_rcount[CBANK_TX_LO*CNT_COUNT_W+:CNT_COUNT_W]),
      .host_rsum  (host_rsum[CBANK_TX_LO*CNT_SUM_W+:CNT_SUM_W]),
      .clear_done (bank_clear_done[CBANK_TX_LO])
  );

  als_regs_cbank #(
      .INPUTS (LANE_STREAMS_HI),
      .DEPTH  (TX_LANE_DEPTH),
      .ADDR_W (TX_LANE_ADDR_W),
      .COUNT_W(CNT_COUNT_W),
      .SUM_W  (CNT_SUM_W),
      .HAS_SUM(1)
  ) u_tx_hi (
      .clk        (clk),
      .rst_n      (rst_n),
      .ev_valid   (tx_head_valid[ALL_PORTS-1:LANE_STREAMS_LO]),
      .ev_addr    (tx_hi_addr),
      .ev_value   (tx_hi_value),
      .ev_grant   (tx_hi_grant),
      .host_valid (host_valid[CBANK_TX_HI]),
      .host_write (host_write),
      .host_addr  (host_tx_addr),
      .host_wcount(bank_wcount[CBANK_TX_HI*CNT_COUNT_W+:CNT_COUNT_W]),
      .host_wsum  (bank_wsum[CBANK_TX_HI*CNT_SUM_W+:CNT_SUM_W]),
      .host_ack   (host_ack[CBANK_TX_HI]),
      .host_rvalid(host_rvalid[CBANK_TX_HI]),
      .host_rcount(host_rcount[CBANK_TX_HI*CNT_COUNT_W+:CNT_COUNT_W]),
      .host_rsum  (host_rsum[CBANK_TX_HI*CNT_SUM_W+:CNT_SUM_W]),
      .clear_done (bank_clear_done[CBANK_TX_HI])
  );

  // Pulse lane
  als_regs_cbank #(
      .INPUTS (PULSES),
      .DEPTH  (TX_LANE_DEPTH),
      .ADDR_W (TX_LANE_ADDR_W),
      .COUNT_W(CNT_COUNT_W),
      .SUM_W  (CNT_SUM_W),
      .HAS_SUM(0)
  ) u_tx_pulse (
      .clk        (clk),
      .rst_n      (rst_n),
      .ev_valid   (pulse_valid),
      .ev_addr    (pulse_addr),
      .ev_value   ({PULSES * CEV_VALUE_W{1'b0}}),
      .ev_grant   (pulse_grant),
      .host_valid (host_valid[CBANK_TX_PULSE]),
      .host_write (host_write),
      .host_addr  (host_tx_addr),
      .host_wcount(bank_wcount[CBANK_TX_PULSE*CNT_COUNT_W+:CNT_COUNT_W]),
      .host_wsum  (bank_wsum[CBANK_TX_PULSE*CNT_SUM_W+:CNT_SUM_W]),
      .host_ack   (host_ack[CBANK_TX_PULSE]),
      .host_rvalid(host_rvalid[CBANK_TX_PULSE]),
      .host_rcount(host_rcount[CBANK_TX_PULSE*CNT_COUNT_W+:CNT_COUNT_W]),
      .host_rsum  (host_rsum[CBANK_TX_PULSE*CNT_SUM_W+:CNT_SUM_W]),
      .clear_done (bank_clear_done[CBANK_TX_PULSE])
  );

  // Code banks
  wire [CODE_BANKS*CORE_STREAMS-1:0] code_grant;
  wire [CORE_STREAMS*FLOW_W-1:0] core_addr;
  wire [CORE_STREAMS*CEV_VALUE_W-1:0] core_value;

  generate
    for (s = 0; s < CORE_STREAMS; s = s + 1) begin : g_core_split
      wire [CODE_BANKS-1:0] bank_grant;
      genvar g;
      for (g = 0; g < CODE_BANKS; g = g + 1) begin : g_grant
        assign bank_grant[g] = code_grant[g*CORE_STREAMS+s];
      end
      assign core_addr[s*FLOW_W+:FLOW_W] = core_head_data[s*CORE_ENTRY_W+CEV_VALUE_W+:FLOW_W];
      assign core_value[s*CEV_VALUE_W+:CEV_VALUE_W] = core_head_data[s*CORE_ENTRY_W+:CEV_VALUE_W];
      assign core_pop[s] = |bank_grant;
    end

    for (s = 0; s < CODE_BANKS; s = s + 1) begin : g_code
      localparam [CNT_BANK_W-1:0] BANK = CODE_BANK_FIRST + s;
      localparam DEPTH = (BANK == CBANK_QUEUE_FULL) ? QUEUE_BANK_DEPTH :
          (BANK >= CBANK_TT_MISS) ? PORT_BANK_DEPTH : FLOW_BANK_DEPTH;
      localparam ADDR_W = (BANK == CBANK_QUEUE_FULL) ? QUEUE_BANK_ADDR_W :
          (BANK >= CBANK_TT_MISS) ? LANE_INDEX_W : FLOW_W;
      localparam COUNT_W = (DEPTH == FLOW_BANK_DEPTH) ? CNT_FLOW_COUNT_W : CNT_COUNT_W;
      localparam INPUTS = (BANK == CBANK_FLOW_MAXLEN) ? CORE_STREAMS + ALL_PORTS : CORE_STREAMS;
      wire [INPUTS-1:0] bank_valid;
      wire [INPUTS-1:0] bank_grant;
      wire [INPUTS*ADDR_W-1:0] bank_addr;
      wire [INPUTS*CEV_VALUE_W-1:0] bank_value;
      wire [COUNT_W-1:0] bank_rcount;
      genvar j;
      for (j = 0; j < CORE_STREAMS; j = j + 1) begin : g_in
        assign bank_valid[j] = core_head_valid[j] &&
            (core_head_data[j*CORE_ENTRY_W+CEV_VALUE_W+FLOW_W+:CNT_BANK_W] == BANK);
        assign bank_addr[j*ADDR_W+:ADDR_W] = core_addr[j*FLOW_W+:ADDR_W];
      end
      assign bank_value[CORE_STREAMS*CEV_VALUE_W-1:0] = core_value;
      assign code_grant[s*CORE_STREAMS+:CORE_STREAMS] = bank_grant[CORE_STREAMS-1:0];

      // Flows too long for their entry, reported at ingress
      if (BANK == CBANK_FLOW_MAXLEN) begin : g_rx_in
        for (j = 0; j < ALL_PORTS; j = j + 1) begin : g_rx_flow
          assign bank_valid[CORE_STREAMS+j] = rx_head_flow[j];
          assign bank_addr[(CORE_STREAMS+j)*ADDR_W+:ADDR_W] =
              rx_head_data[j*RX_ENTRY_W+CEV_VALUE_W+3+:ADDR_W];
          assign bank_value[(CORE_STREAMS+j)*CEV_VALUE_W+:CEV_VALUE_W] =
              rx_head_data[j*RX_ENTRY_W+:CEV_VALUE_W];
        end
        assign rx_flow_pop = bank_grant[INPUTS-1:CORE_STREAMS];
      end

      als_regs_cbank #(
          .INPUTS      (INPUTS),
          .FIRST_INPUTS(CORE_STREAMS),
          .DEPTH       (DEPTH),
          .ADDR_W      (ADDR_W),
          .COUNT_W     (COUNT_W),
          .SUM_W       (CNT_SUM_W),
          .HAS_SUM     (0)
      ) u_bank (
          .clk        (clk),
          .rst_n      (rst_n),
          .ev_valid   (bank_valid),
          .ev_addr    (bank_addr),
          .ev_value   (bank_value),
          .ev_grant   (bank_grant),
          .host_valid (host_valid[BANK]),
          .host_write (host_write),
          .host_addr  (host_index[ADDR_W-1:0]),
          .host_wcount(bank_wcount[BANK*CNT_COUNT_W+:COUNT_W]),
          .host_wsum  (bank_wsum[BANK*CNT_SUM_W+:CNT_SUM_W]),
          .host_ack   (host_ack[BANK]),
          .host_rvalid(host_rvalid[BANK]),
          .host_rcount(bank_rcount),
          .host_rsum  (host_rsum[BANK*CNT_SUM_W+:CNT_SUM_W]),
          .clear_done (bank_clear_done[BANK])
      );

      if (COUNT_W < CNT_COUNT_W) begin : g_narrow
        // A flow bank holds a narrower count, so a table write drops the high bits
        wire unused_wcount = &{1'b0, bank_wcount[BANK*CNT_COUNT_W+COUNT_W+:CNT_COUNT_W-COUNT_W]};
        assign host_rcount[BANK*CNT_COUNT_W+:CNT_COUNT_W] = {
          {(CNT_COUNT_W - COUNT_W) {1'b0}}, bank_rcount
        };
      end else begin : g_wide
        assign host_rcount[BANK*CNT_COUNT_W+:CNT_COUNT_W] = bank_rcount;
      end
    end
  endgenerate

  // Lost events
  wire [LOST_W-1:0] lost_vector = {pulse_lost, core_lost, tx_lost, rx_lost};

  reg [5:0] lost_sum;

  always @(*) begin
    lost_sum = 6'd0;
    for (b = 0; b < LOST_W; b = b + 1) begin
      lost_sum = lost_sum + {5'd0, lost_vector[b]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_count <= 6'd0;
    end else begin
      lost_count <= lost_sum;
    end
  end

endmodule
