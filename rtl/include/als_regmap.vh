// Host register map, counter numbering and counter bank layout
// Byte addresses on the AXI4-Lite port; every register is 32 bits wide.
// sw/include/als_regs.h carries the same names with an ALS_ prefix.

// System
localparam REG_ID = 16'h0000;
localparam REG_SYS_STATUS = 16'h0004;
localparam REG_IRQ_STATUS = 16'h0008;
localparam REG_IRQ_ENABLE = 16'h000C;
localparam REG_CNT_LOST = 16'h0010;

localparam RST_ID = 32'h414C5301;
localparam SYS_STATUS_READY_BIT = 0;
localparam SYS_STATUS_CNT_CLEAR_BIT = 1;
localparam SYS_STATUS_INIT_LSB = 2;
localparam SYS_STATUS_INIT_W = 3;

localparam IRQ_ELOG_BIT = 0;
localparam IRQ_ELOG_OVF_BIT = 1;
localparam IRQ_TBL_DONE_BIT = 2;
localparam IRQ_CNT_LOST_BIT = 3;
localparam IRQ_W = 4;
localparam RST_IRQ_ENABLE = 32'h00000000;

// Ports
localparam REG_PORT_EN = 16'h0100;
localparam REG_PORT_ES = 16'h0104;
localparam REG_PORT_HOLD = 16'h0108;
localparam REG_PORT_SHUFFLE = 16'h010C;
localparam REG_HOST_CTRL = 16'h0110;
localparam REG_FLOOD_MASK_BASE = 16'h0140;
localparam REG_SWITCH_MAC_LO = 16'h0180;
localparam REG_SWITCH_MAC_HI = 16'h0184;
localparam REG_RTAG_ETYPE = 16'h0188;
localparam REG_PCF_ETYPE = 16'h018C;

localparam RST_PORT_EN = 32'h000007FF;
localparam RST_PORT_ES = 32'h00000000;
localparam RST_PORT_HOLD = 32'h00000000;
localparam RST_PORT_SHUFFLE = 32'h00000000;
localparam HOST_CTRL_PCF_TO_HOST_BIT = 0;
localparam RST_HOST_CTRL = 32'h00000000;
// Flood mask of port p: every network port except p
localparam RST_FLOOD_NET = 32'h000003FF;
localparam RST_SWITCH_MAC_LO = 32'h00000000;
localparam RST_SWITCH_MAC_HI = 32'h00000200;
localparam RST_RTAG_ETYPE = 32'h000088B5;
localparam RST_PCF_ETYPE = 32'h000088B6;

// Buffer and queue resources, counted in cells or pool entries
localparam REG_QUOTA_BASE = 16'h0200;
localparam REG_RSV_TT = 16'h0210;
localparam REG_RSV_PCF = 16'h0214;
localparam REG_POOL_RSV_PCF = 16'h0218;
localparam REG_POOL_RSV_RACE = 16'h021C;
localparam REG_QLIM_BASE = 16'h0300;

localparam RST_QUOTA_BE = 32'h00000400;
localparam RST_QUOTA_RC = 32'h00000400;
localparam RST_QUOTA_TT = 32'h00000400;
localparam RST_QUOTA_PCF = 32'h00000100;
localparam RST_RSV_TT = 32'h00000100;
localparam RST_RSV_PCF = 32'h00000040;
localparam RST_POOL_RSV_PCF = 32'h00000100;
localparam RST_POOL_RSV_RACE = 32'h00000200;
// Queue limits by queue type; each is at most an eighth of its class quota
localparam RST_QLIM_PCF = 32'h00000010;
localparam RST_QLIM_RACE = 32'h00000040;
localparam RST_QLIM_RC = 32'h00000080;
localparam RST_QLIM_BE = 32'h00000080;

// Time base, schedule and redundancy filter
localparam REG_TB_RATE_LO = 16'h0400;
localparam REG_TB_RATE_HI = 16'h0404;
localparam REG_ICYCLE_LEN = 16'h0408;
localparam REG_CLUSTER_K = 16'h040C;
localparam REG_TB_CORR_LO = 16'h0410;
localparam REG_TB_CORR_HI = 16'h0414;
localparam REG_TB_CORR_CTRL = 16'h0418;
localparam REG_SC_CTRL = 16'h0420;
localparam REG_SC_STATUS = 16'h0424;
localparam REG_SEQ_WINDOW = 16'h0430;
localparam REG_SEQ_RESYNC = 16'h0434;

// 1e9 / 360e6 ns in 8.32 fixed point
localparam RST_TB_RATE_LO = 32'hC71C71C7;
localparam RST_TB_RATE_HI = 32'h00000002;
localparam RST_ICYCLE_LEN = 32'h000F4240;
localparam RST_CLUSTER_K = 32'h00000000;
localparam TB_CORR_APPLY_BIT = 0;
localparam SC_CTRL_TT_EN_BIT = 0;
localparam SC_CTRL_SWITCH_BIT = 1;
localparam RST_SC_CTRL = 32'h00000000;
localparam SC_STATUS_BANK_BIT = 0;
localparam SC_STATUS_PENDING_BIT = 1;
localparam RST_SEQ_WINDOW = 32'h00000010;
localparam RST_SEQ_RESYNC = 32'h00000008;

// Status
localparam REG_FREE_CELLS = 16'h0500;
localparam REG_POOL_FREE = 16'h0504;
localparam REG_CLASS_CELLS_BASE = 16'h0510;
localparam REG_CLUSTER_NS_LO = 16'h0520;
localparam REG_CLUSTER_NS_HI = 16'h0524;
localparam REG_ICYCLE_NUM = 16'h0528;

// Table command
localparam REG_TBL_DATA_BASE = 16'h0600;
localparam REG_TBL_ADDR = 16'h0610;
localparam REG_TBL_CMD = 16'h0614;
localparam REG_TBL_STATUS = 16'h0618;

localparam TBL_CMD_TARGET_LSB = 0;
localparam TBL_CMD_OP_LSB = 4;
localparam TBL_CMD_GO_BIT = 31;
localparam TBL_STATUS_BUSY_BIT = 0;
localparam TBL_STATUS_DONE_BIT = 1;
localparam TBL_STATUS_RESULT_LSB = 4;
localparam TBL_STATUS_TIMEOUT_BIT = 6;
// Cycles before an unanswered table command ends with TBL_ERROR
localparam TBL_TIMEOUT_CYCLES = 4096;
localparam TBL_TIMEOUT_W = 13;

// Error log
localparam REG_ELOG_STATUS = 16'h0700;
localparam REG_ELOG_TIME_LO = 16'h0704;
localparam REG_ELOG_TIME_HI = 16'h0708;
localparam REG_ELOG_INFO = 16'h070C;
localparam REG_ELOG_POP = 16'h0710;
localparam REG_ELOG_OVERFLOW = 16'h0714;

localparam ELOG_STATUS_COUNT_LSB = 0;
localparam ELOG_INFO_CODE_LSB = 0;
localparam ELOG_INFO_PORT_LSB = 4;
localparam ELOG_INFO_FLOW_LSB = 8;
localparam ELOG_INFO_VALID_BIT = 31;
localparam ELOG_DEPTH = 32;
localparam ELOG_ADDR_W = 5;
localparam ELOG_COUNT_W = 6;

// Counter numbers for target TBL_COUNTER: code * 1024 + index
localparam CNT_CODE_STRIDE = 32'h00000400;
localparam CNT_COUNT_W = 48;
localparam CNT_SUM_W = 48;
localparam CNT_FLOW_COUNT_W = 32;
localparam CNT_RDATA_SUM_LSB = 64;

// Counter banks. Lanes take the port streams by stream and hold the
// codes those streams report. Code banks take the lookup and commit
// streams by code. A counter is the sum of every bank that holds it.
localparam CNT_BANKS = 16;
localparam CNT_BANK_W = 4;
localparam CBANK_RX_LO = 4'd0;        // ingress streams 0 to 5
localparam CBANK_RX_HI = 4'd1;        // ingress streams 6 to 10
localparam CBANK_TX_LO = 4'd2;        // egress streams 0 to 5
localparam CBANK_TX_HI = 4'd3;        // egress streams 6 to 10
localparam CBANK_TX_PULSE = 4'd4;     // tx_late_pulse, tx_abort_pulse
localparam CBANK_FLOW_MAXLEN = 4'd5;
localparam CBANK_FLOW_ACCEPT = 4'd6;
localparam CBANK_FLOW_DUP = 4'd7;
localparam CBANK_FLOW_STALE = 4'd8;
localparam CBANK_FLOW_WINDOW = 4'd9;
localparam CBANK_FLOW_POLICED = 4'd10;
localparam CBANK_FLOW_OVERDUE = 4'd11;
localparam CBANK_FLOW_LATE = 4'd12;
localparam CBANK_QUEUE_FULL = 4'd13;
localparam CBANK_TT_MISS = 4'd14;
localparam CBANK_LOOKUP_MISS = 4'd15;
localparam CODE_BANKS = 11;
localparam CODE_BANK_FIRST = 5;

// Lane layouts: receive lanes hold codes 0 to 7, transmit lanes 16 to 19,
// each at code slot * 16 + index
localparam LANE_INDEX_W = 4;
localparam RX_LANE_DEPTH = 128;
localparam RX_LANE_ADDR_W = 7;
localparam TX_LANE_DEPTH = 64;
localparam TX_LANE_ADDR_W = 6;
localparam TX_LANE_FIRST_CODE = 16;
localparam FLOW_BANK_DEPTH = 1024;
localparam QUEUE_BANK_DEPTH = 64;
localparam QUEUE_BANK_ADDR_W = 6;
localparam PORT_BANK_DEPTH = 16;

// Stream numbers of the counter inputs
localparam CEV_STREAMS = 25;
localparam EEV_STREAMS = 2;
localparam CEV_INGRESS_FIRST = 0;
localparam CEV_LOOKUP = 11;
localparam CEV_COMMIT_FIRST = 12;
localparam CEV_EGRESS_FIRST = 14;
localparam LANE_STREAMS_LO = 6;
localparam LANE_STREAMS_HI = 5;

// Event FIFO depths, from the stream rates
localparam PORT_EVQ_DEPTH = 2;
localparam CORE_EVQ_DEPTH = 4;
localparam ELOG_EVQ_DEPTH = 4;
