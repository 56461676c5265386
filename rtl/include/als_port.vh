// Port MAC, port FIFO and port time constants
// Needs als_params.vh included first.

// Port FIFO depths (entries = 2^ADDR_W)
localparam RX_FIFO_ADDR_W = 4;
localparam TX_FIFO_ADDR_W = 5;

// Port FIFO reset handshake phases, gray coded so that a synchronized
// copy is always an old or a new phase
localparam AFP_W = 2;
localparam AFP_RUN = 2'b00;
localparam AFP_ISOLATE = 2'b01;
localparam AFP_CLEARED = 2'b11;
localparam AFP_READY = 2'b10;

// Ethernet framing
localparam ETH_PRE = 8'h55;
localparam ETH_SFD = 8'hD5;
localparam ETH_PRE_BYTES = 8;
localparam ETH_IFG_BYTES = 12;
localparam CRC_W = 32;
localparam CRC_INIT = 32'hFFFF_FFFF;
localparam CRC_POLY = 32'hEDB8_8320;
localparam CRC_RESIDUE = 32'hDEBB_20E3;

// XGMII control characters
localparam XGC_IDLE = 8'h07;
localparam XGC_START = 8'hFB;
localparam XGC_TERM = 8'hFD;
localparam XGC_ERROR = 8'hFE;

// Receive packer: bytes held back so that the FCS can be stripped
localparam RXP_HOLD_BYTES = 13;
localparam RXP_COUNT_W = 5;
localparam RXP_TOTAL_W = 12;

// Transmit: data beats needed in the FIFO before a frame starts; every
// stored frame has at least this many
localparam TX_START_BEATS = 8;
localparam TXE_IDX_W = 3;

// Time in 48.16 ns units
localparam NS_ONE = 64'd65536;
localparam PERIOD_1G = 64'd8 * NS_ONE;
localparam PERIOD_10G = 64'd419430;  // 6.4 ns
localparam BYTE_TIME_10G = 64'd52429;  // 0.8 ns

// Port time filter: extra fraction bits of the copy, loop gains as
// shifts, and the error beyond which the copy is loaded outright
localparam PT_EXT_W = 16;
localparam PT_FREQ_W = 40;
localparam PT_FREQ_FRAC_W = 32;
localparam PT_ERR_W = 32;
localparam PT_PHASE_SHIFT = 5;
localparam PT_FREQ_SHIFT = 12;
