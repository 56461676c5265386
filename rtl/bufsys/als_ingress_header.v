// Header bytes of the frame being received, taken from the first five
// data beats, and the fields that the lookup and commit requests carry.
module als_ingress_header (
    clk,
    cfg_rtag_etype,
    cfg_pcf_etype,
    header_take,
    header_beat_count,
    beat_data,
    header_time,
    header_destination,
    header_vlan,
    header_vlan_id,
    header_ethertype,
    header_tagged,
    header_kind,
    header_pcf,
    header_clock_high,
    header_clock_low,
    header_commit
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_bufsys.vh"

  input wire clk;
  input wire [ETYPE_W-1:0] cfg_rtag_etype;
  input wire [ETYPE_W-1:0] cfg_pcf_etype;
  input wire header_take;
  input wire [BEAT_COUNT_W-1:0] header_beat_count;
  input wire [RXB_DATA_W-1:0] beat_data;
  input wire [TIME_W-1:0] header_time;
  output reg [MAC_W-1:0] header_destination;
  output wire header_vlan;
  output wire [VID_W-1:0] header_vlan_id;
  output wire [ETYPE_W-1:0] header_ethertype;
  output wire header_tagged;
  output wire header_kind;
  output wire header_pcf;
  output reg [31:0] header_clock_high;
  output reg [31:0] header_clock_low;
  output reg [CMQ_W-1:CMQ_VLAN_BIT] header_commit;

  // Header bytes, big-endian pairs
  reg [15:0] header_bytes_12;
  reg [15:0] header_bytes_14;
  reg [15:0] header_bytes_16;
  reg [15:0] header_bytes_18;
  reg [15:0] header_bytes_20;
  reg [15:0] header_bytes_22;
  reg [7:0] header_byte_24;
  reg [7:0] header_byte_25;

  wire [31:0] beat_clock_high = {
    beat_data[39:32], beat_data[47:40], beat_data[55:48], beat_data[63:56]
  };

  assign header_vlan = header_bytes_12 == ETYPE_VLAN;
  assign header_vlan_id = header_vlan ? header_bytes_14[VID_W-1:0] : {VID_W{1'b0}};
  wire [15:0] header_inner_type = header_vlan ? header_bytes_16 : header_bytes_12;
  assign header_tagged = header_inner_type == cfg_rtag_etype;
  wire [15:0] header_tag_control = header_vlan ? header_bytes_18 : header_bytes_14;
  wire [SEQ_W-1:0] header_sequence = header_vlan ? header_bytes_20 : header_bytes_16;
  assign header_ethertype = header_tagged ? (header_vlan ? header_bytes_22 : header_bytes_18) : header_inner_type;
  assign header_kind = header_tagged && header_tag_control[RTAG_CTRL_KIND_BIT];
  wire [TAG_PERIOD_W-1:0] header_period = header_tagged ? header_tag_control[RTAG_CTRL_PERIOD_LSB+:TAG_PERIOD_W] :
      {TAG_PERIOD_W{1'b0}};
  assign header_pcf = header_bytes_12 == cfg_pcf_etype;
  wire [PCF_TYPE_W-1:0] header_pcf_type = (header_byte_24[7:PCF_TYPE_W] == 0) ? header_byte_24[PCF_TYPE_W-1:0] :
      {PCF_TYPE_W{1'b0}};

  // Header bytes are data: each is written before a request or commit
  // that carries it, so they have no reset.
  always @(posedge clk) begin
    if (header_take) begin
      case (header_beat_count)
        3'd0:
        header_destination <= {
          beat_data[7:0],
          beat_data[15:8],
          beat_data[23:16],
          beat_data[31:24],
          beat_data[39:32],
          beat_data[47:40]
        };
        3'd1: begin
          header_bytes_12 <= {beat_data[39:32], beat_data[47:40]};
          header_bytes_14 <= {beat_data[55:48], beat_data[63:56]};
        end
        3'd2: begin
          header_bytes_16 <= {beat_data[7:0], beat_data[15:8]};
          header_bytes_18 <= {beat_data[23:16], beat_data[31:24]};
          header_bytes_20 <= {beat_data[39:32], beat_data[47:40]};
          header_bytes_22 <= {beat_data[55:48], beat_data[63:56]};
        end
        3'd3: begin
          header_byte_24 <= beat_data[7:0];
          header_byte_25 <= beat_data[15:8];
          header_clock_high <= beat_clock_high;
        end
        3'd4:
        header_clock_low <= {beat_data[7:0], beat_data[15:8], beat_data[23:16], beat_data[31:24]};
        default: ;
      endcase
    end
  end

  always @(*) begin
    header_commit = {(CMQ_W - CMQ_VLAN_BIT) {1'b0}};
    header_commit[CMQ_VLAN_BIT] = header_vlan;
    header_commit[CMQ_RTAG_BIT] = header_tagged;
    header_commit[CMQ_KIND_BIT] = header_kind;
    header_commit[CMQ_SEQ_LSB+:SEQ_W] = header_tagged ? header_sequence : {SEQ_W{1'b0}};
    header_commit[CMQ_TAG_PERIOD_LSB+:TAG_PERIOD_W] = header_period;
    header_commit[CMQ_TS_LSB+:TIME_W] = header_time;
    header_commit[CMQ_PCF_TYPE_LSB+:PCF_TYPE_W] = header_pcf_type;
    header_commit[CMQ_PCF_SENDER_LSB+:PCF_SENDER_W] = header_byte_25;
    header_commit[CMQ_PCF_ICYCLE_LSB+:ICYCLE_W] = {header_bytes_14, header_bytes_16};
    header_commit[CMQ_PCF_MEMBERSHIP_LSB+:PCF_MEMBERSHIP_W] = {header_bytes_18, header_bytes_20};
    header_commit[CMQ_PCF_PRIORITY_LSB+:PCF_PRIORITY_W] = header_bytes_22[15:8];
    header_commit[CMQ_PCF_DOMAIN_LSB+:PCF_DOMAIN_W] = header_bytes_22[7:0];
    header_commit[CMQ_PCF_TC_LSB+:TIME_W] = {header_clock_high, header_clock_low};
  end

endmodule
