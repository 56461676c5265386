// Frame layouts, port FIFO beat formats and the transmit header word
// Byte offsets count from the first destination MAC byte. Multi-byte
// fields are big-endian on the wire. Beat and buffer words are
// little-endian: frame byte k of a beat sits at data[8k+7:8k].

// Ethernet header
localparam OFS_DMAC = 0;
localparam OFS_SMAC = 6;
localparam OFS_ETYPE = 12;
localparam ETYPE_VLAN = 16'h8100;
localparam VLAN_BYTES = 4;
localparam OFS_VLAN_TCI = 14;

// Redundancy tag, at OFS_ETYPE (untagged) or OFS_ETYPE + VLAN_BYTES
localparam RTAG_BYTES = 6;
localparam RTAG_OFS_TPID = 0;
localparam RTAG_OFS_CTRL = 2;
localparam RTAG_OFS_SEQ = 4;
localparam RTAG_CTRL_KIND_BIT = 15;
localparam RTAG_CTRL_PERIOD_LSB = 0;
localparam KIND_ORIGINAL = 1'b0;
localparam KIND_CLONE = 1'b1;
localparam ETYPE_RTAG_DEFAULT = 16'h88B5;

// Protocol control frame, untagged, EtherType at OFS_ETYPE
localparam ETYPE_PCF_DEFAULT = 16'h88B6;
localparam PCF_OFS_ICYCLE = 14;
localparam PCF_OFS_MEMBERSHIP = 18;
localparam PCF_OFS_PRIORITY = 22;
localparam PCF_OFS_DOMAIN = 23;
localparam PCF_OFS_TYPE = 24;
localparam PCF_OFS_SENDER = 25;
localparam PCF_OFS_TC = 28;
localparam PCF_TC_BYTES = 8;
localparam PCF_LEN = 60;
localparam PCF_TYPE_W = 4;
localparam PCF_TYPE_CS = 4'd1;
localparam PCF_TYPE_CA = 4'd2;
localparam PCF_TYPE_IN = 4'd3;
localparam PCF_SENDER_W = 8;
localparam PCF_MEMBERSHIP_W = 32;
localparam PCF_PRIORITY_W = 8;
localparam PCF_DOMAIN_W = 8;

// Lookup key and tag fields lie inside the first 24 bytes
localparam KEY_BYTES = 24;

// Receive FIFO beat, MAC to core. Each frame is one header beat
// (RXB_HDR set, data = start-of-frame local time) and its data beats.
// NB is the number of valid bytes modulo 8 (0 means eight); only the
// last beat of a frame may be partial. TXB_NB follows the same rule.
localparam RXB_W = 72;
localparam RXB_DATA_LSB = 0;
localparam RXB_DATA_W = 64;
localparam RXB_NB_LSB = 64;
localparam RXB_NB_W = 3;
localparam RXB_HDR_BIT = 67;
localparam RXB_EOF_BIT = 68;
localparam RXB_ERR_LSB = 69;
localparam RXB_ERR_W = 3;

// Receive error codes, valid on the EOF beat
localparam RXERR_NONE = 3'd0;
localparam RXERR_FCS = 3'd1;
localparam RXERR_SYMBOL = 3'd2;
localparam RXERR_RUNT = 3'd3;
localparam RXERR_GIANT = 3'd4;
localparam RXERR_ABORT = 3'd5;

// Host header beat fields (RXB_HDR set on the host ingress)
localparam HRX_MASK_LSB = 0;
localparam HRX_DIRECTED_BIT = 11;
// Set by the synchronization unit on the PCFs it sends through the host
// ingress: the transparent clock field already holds minus the reference
// time, so the ingress leaves it alone
localparam HRX_TC_READY_BIT = 12;

// Transmit FIFO beat, core to MAC. Each frame is one header beat
// (TXB_HDR set, data = transmit header word) and its data beats.
localparam TXB_W = 69;
localparam TXB_DATA_LSB = 0;
localparam TXB_DATA_W = 64;
localparam TXB_NB_LSB = 64;
localparam TXB_NB_W = 3;
localparam TXB_HDR_BIT = 67;
localparam TXB_EOF_BIT = 68;

// Transmit header word
localparam TXH_LAUNCH_LSB = 0;
localparam TXH_LAUNCH_EN_BIT = 40;
localparam TXH_TAG_SET_BIT = 41;
localparam TXH_TAG_KIND_BIT = 42;
localparam TXH_TC_ADD_BIT = 43;
localparam TXH_VLAN_BIT = 44;
localparam TXH_SRC_PORT_LSB = 48;
localparam TXH_REASON_LSB = 52;
localparam TXH_REASON_W = 2;

// Host delivery reasons
localparam HOST_REASON_TABLE = 2'd0;
localparam HOST_REASON_LOCAL = 2'd1;
localparam HOST_REASON_PCF = 2'd2;
localparam HOST_REASON_DIAG = 2'd3;

// Host output tuser: ingress port, delivery reason, then the receive
// time (local time) of a PCF copy, zero for other frames
localparam HTU_PORT_LSB = 0;
localparam HTU_REASON_LSB = 4;
localparam HTU_TIME_LSB = 16;
