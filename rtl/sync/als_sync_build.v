// Frame builder. It turns the control side's own frames and the relays
// into receive FIFO beats for the host ingress: a directed header beat with
// the port mask and HRX_TC_READY, then the 60-byte PCF. Own frames go
// first. The transparent clock field is prepared so that the transmit
// MAC's add of its start time gives the residence time: minus the dispatch
// point for own frames, and the received value minus the receive time for
// relays, which equals D - P.
module als_sync_build (
    clk,
    rst_n,
    cfg_ports,
    cfg_dmac,
    cfg_switch_mac,
    cfg_pcf_etype,
    cfg_domain,
    cfg_priority,
    cfg_own_id,
    cfg_cm_id,
    cfg_max_delay,
    own_valid,
    own_ready,
    own_type,
    own_icycle,
    own_membership,
    own_reference_local,
    relay_ready,
    relay_start,
    relay_slot,
    relay_row_valid,
    relay_row,
    relay_point,
    pcf_frame_valid,
    pcf_frame_ready,
    pcf_frame_data
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_sync.vh"

  input wire clk;
  input wire rst_n;
  input wire [NET_PORTS-1:0] cfg_ports;
  input wire [MAC_W-1:0] cfg_dmac;
  input wire [MAC_W-1:0] cfg_switch_mac;
  input wire [ETYPE_W-1:0] cfg_pcf_etype;
  input wire [7:0] cfg_domain;
  input wire [7:0] cfg_priority;
  input wire [7:0] cfg_own_id;
  input wire [7:0] cfg_cm_id;
  input wire [SYNC_DELAY_W-1:0] cfg_max_delay;
  input wire own_valid;
  output wire own_ready;
  input wire [PCF_TYPE_W-1:0] own_type;
  input wire [ICYCLE_W-1:0] own_icycle;
  input wire [SYNC_MASTERS-1:0] own_membership;
  input wire [TIME_W-1:0] own_reference_local;
  output wire relay_ready;
  input wire relay_start;
  input wire [SYNC_SLOT_W-1:0] relay_slot;
  input wire relay_row_valid;
  input wire [SYNC_ROW_W-1:0] relay_row;
  input wire [TIME_W-1:0] relay_point;
  output wire pcf_frame_valid;
  input wire pcf_frame_ready;
  output wire [RXB_W-1:0] pcf_frame_data;

  localparam BEAT_W = 4;
  localparam [BEAT_W-1:0] LAST_BEAT = SYNC_FRAME_BEATS - 1;

  localparam STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_LOAD = 3'd1;
  localparam [STATE_W-1:0] ST_PREP_LOW = 3'd2;
  localparam [STATE_W-1:0] ST_PREP_HIGH = 3'd3;
  localparam [STATE_W-1:0] ST_SEND = 3'd4;
  localparam [STATE_W-1:0] ST_PREP_MIDDLE = 3'd5;

  reg [STATE_W-1:0] state;
  reg prep_borrow;
  reg [BEAT_W-1:0] beat;
  reg [PCF_TYPE_W-1:0] frame_type;
  reg frame_own;
  reg [SYNC_SLOT_W-1:0] frame_slot;
  reg [PORT_W-1:0] frame_port;
  reg [ICYCLE_W-1:0] frame_icycle;
  reg [SYNC_MASTERS-1:0] frame_membership;
  reg [TIME_W-1:0] frame_clock;

  wire idle = state == ST_IDLE;
  assign own_ready = idle && own_valid;
  assign relay_ready = idle && !own_valid;
  assign pcf_frame_valid = state == ST_SEND;
  wire beat_take = pcf_frame_valid && pcf_frame_ready;

  // Relay row fields; the point comes whole on relay_point
  wire unused_ok = &{1'b0, relay_row[SYNC_ROW_W-1:SYNC_ROW_FRAC_LSB]};
  // D - P for a relay, or minus the dispatch point for an own frame, in
  // three parts of about 21 bits, each a cycle after the one below with its
  // borrow, because a 32-bit subtract behind the state decode did not fit
  // the core clock
  localparam LOW_W = 22;
  localparam MIDDLE_W = 21;
  localparam HIGH_W = TIME_W - LOW_W - MIDDLE_W;
  wire [TIME_W-1:0] delay_time = frame_own ? {TIME_W{1'b0}} :
      {{(NS_W - SYNC_DELAY_W) {1'b0}}, cfg_max_delay, {FRAC_W{1'b0}}};
  wire [LOW_W:0] prep_low = {1'b0, delay_time[LOW_W-1:0]} - {1'b0, frame_clock[LOW_W-1:0]};
  wire [MIDDLE_W:0] prep_middle = {1'b0, delay_time[LOW_W+:MIDDLE_W]} - {1'b0, frame_clock[LOW_W+:MIDDLE_W]} -
      {{MIDDLE_W{1'b0}}, prep_borrow};
  wire [HIGH_W-1:0] prep_high = delay_time[TIME_W-1-:HIGH_W] - frame_clock[TIME_W-1-:HIGH_W] -
      {{(HIGH_W - 1) {1'b0}}, prep_borrow};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      beat  <= {BEAT_W{1'b0}};
    end else begin
      case (state)
        ST_IDLE: begin
          beat <= {BEAT_W{1'b0}};
          if (own_valid) begin
            state <= ST_PREP_LOW;
          end else if (relay_start) begin
            state <= ST_LOAD;
          end
        end
        ST_LOAD: begin
          if (relay_row_valid) begin
            state <= ST_PREP_LOW;
          end
        end
        ST_PREP_LOW: state <= ST_PREP_MIDDLE;
        ST_PREP_MIDDLE: state <= ST_PREP_HIGH;
        ST_PREP_HIGH: state <= ST_SEND;
        default: begin
          if (beat_take) begin
            beat <= beat + 1'b1;
            if (beat == LAST_BEAT) begin
              state <= ST_IDLE;
            end
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (own_ready) begin
      frame_own <= 1'b1;
      frame_type <= own_type;
      frame_icycle <= own_icycle;
      frame_membership <= own_membership;
      frame_clock <= own_reference_local;
    end else if (idle && relay_start) begin
      frame_own  <= 1'b0;
      frame_slot <= relay_slot;
    end else if (state == ST_LOAD && relay_row_valid) begin
      frame_type <= {
        {(PCF_TYPE_W - SYNC_ROW_TYPE_W) {1'b0}}, relay_row[SYNC_ROW_TYPE_LSB+:SYNC_ROW_TYPE_W]
      };
      frame_icycle <= relay_row[SYNC_ROW_ICYCLE_LSB+:ICYCLE_W];
      frame_membership <= relay_row[SYNC_ROW_MEMBERSHIP_LSB+:SYNC_MASTERS];
      frame_clock <= relay_point;
      frame_port <= relay_row[SYNC_ROW_PORT_LSB+:PORT_W];
    end else if (state == ST_PREP_LOW) begin
      frame_clock[LOW_W-1:0] <= prep_low[LOW_W-1:0];
      prep_borrow    <= prep_low[LOW_W];
    end else if (state == ST_PREP_MIDDLE) begin
      frame_clock[LOW_W+:MIDDLE_W] <= prep_middle[MIDDLE_W-1:0];
      prep_borrow                  <= prep_middle[MIDDLE_W];
    end else if (state == ST_PREP_HIGH) begin
      frame_clock[TIME_W-1-:HIGH_W] <= prep_high;
    end
  end

  // Sender and port mask: the unit's own number and every synchronization
  // port for its own frames; the slot's sender and every port but the
  // ingress for a relay
  wire [PCF_SENDER_W-1:0] frame_sender = frame_own ? cfg_own_id :
      ((frame_slot == SYNC_SLOT_CM) ? cfg_cm_id : {{(PCF_SENDER_W - SYNC_SLOT_W) {1'b0}}, frame_slot});
  wire [NET_PORTS-1:0] frame_ingress = frame_own ? {NET_PORTS{1'b0}} :
      ({{(NET_PORTS - 1) {1'b0}}, 1'b1} << frame_port);
  wire [NET_PORTS-1:0] frame_mask = cfg_ports & ~frame_ingress;

  // Beats, frame byte k of a data beat at bits 8k+7:8k
  reg [RXB_DATA_W-1:0] data;
  always @(*) begin
    data = {RXB_DATA_W{1'b0}};
    case (beat)
      4'd0: begin
        data[HRX_MASK_LSB+:PORT_MASK_W] = {1'b0, frame_mask};
        data[HRX_DIRECTED_BIT] = 1'b1;
        data[HRX_TC_READY_BIT] = 1'b1;
      end
      4'd1: begin
        data = {
          cfg_switch_mac[39:32],
          cfg_switch_mac[47:40],
          cfg_dmac[7:0],
          cfg_dmac[15:8],
          cfg_dmac[23:16],
          cfg_dmac[31:24],
          cfg_dmac[39:32],
          cfg_dmac[47:40]
        };
      end
      4'd2: begin
        data = {
          frame_icycle[23:16],
          frame_icycle[31:24],
          cfg_pcf_etype[7:0],
          cfg_pcf_etype[15:8],
          cfg_switch_mac[7:0],
          cfg_switch_mac[15:8],
          cfg_switch_mac[23:16],
          cfg_switch_mac[31:24]
        };
      end
      4'd3: begin
        data = {
          cfg_domain,
          cfg_priority,
          frame_membership[7:0],
          frame_membership[15:8],
          16'h0000,
          frame_icycle[7:0],
          frame_icycle[15:8]
        };
      end
      4'd4: begin
        data = {
          frame_clock[39:32],
          frame_clock[47:40],
          frame_clock[55:48],
          frame_clock[63:56],
          16'h0000,
          frame_sender,
          {(8 - PCF_TYPE_W) {1'b0}},
          frame_type
        };
      end
      4'd5: begin
        data[31:0] = {frame_clock[7:0], frame_clock[15:8], frame_clock[23:16], frame_clock[31:24]};
      end
      default: ;
    endcase
  end

  assign pcf_frame_data[RXB_DATA_LSB+:RXB_DATA_W] = data;
  assign pcf_frame_data[RXB_NB_LSB+:RXB_NB_W] = (beat == LAST_BEAT) ? PCF_LEN[RXB_NB_W-1:0] : {RXB_NB_W{1'b0}};
  assign pcf_frame_data[RXB_HDR_BIT] = beat == {BEAT_W{1'b0}};
  assign pcf_frame_data[RXB_EOF_BIT] = beat == LAST_BEAT;
  assign pcf_frame_data[RXB_ERR_LSB+:RXB_ERR_W] = RXERR_NONE;

endmodule
