// Port MAC, port FIFO and port time constants
// Needs als_params.vh included first.

// Port FIFO depths (entries = 2^ADDR_W). A 1G port fills or drains its
// FIFOs ten times slower than a 10G port, so half the entries still
// cover five times the core stall that the 10G FIFOs cover.
localparam RX_FIFO_ADDR_W_1G = 3;
localparam TX_FIFO_ADDR_W_1G = 4;
localparam RX_FIFO_ADDR_W_10G = 4;
localparam TX_FIFO_ADDR_W_10G = 5;

// Port FIFO reset handshake phases, gray coded so that a synchronized
// copy is always an old or a new phase
localparam FIFO_PHASE_W = 2;
localparam FIFO_PHASE_RUN = 2'b00;
localparam FIFO_PHASE_ISOLATE = 2'b01;
localparam FIFO_PHASE_CLEARED = 2'b11;
localparam FIFO_PHASE_READY = 2'b10;

// Ethernet framing
localparam ETH_PREAMBLE = 8'h55;
localparam ETH_SFD = 8'hD5;
localparam ETH_PREAMBLE_BYTES = 8;
localparam ETH_GAP_BYTES = 12;
localparam CRC_W = 32;
localparam CRC_INIT = 32'hFFFF_FFFF;
localparam CRC_POLY = 32'hEDB8_8320;
localparam CRC_RESIDUE = 32'hDEBB_20E3;

// XGMII control characters
localparam XGMII_IDLE = 8'h07;
localparam XGMII_START = 8'hFB;
localparam XGMII_TERMINATE = 8'hFD;
localparam XGMII_ERROR = 8'hFE;

// Receive packer: bytes held back so that the FCS can be stripped
localparam RX_PACK_HOLD_BYTES = 13;

// Receive start delay: the packer drops every frame whose delimiter it
// sees in the first RX_START_DELAY cycles after the MAC leaves reset. The
// receive copy is valid within 17 cycles at 1G and 19 at 10G (a sample
// every 32 core cycles plus the synchronizers, one more at a toggle
// synchronizer edge), so the delay, not the sample phase, decides.
localparam RX_START_DELAY = 21;
localparam RX_START_COUNT_W = 5;
localparam RX_PACK_COUNT_W = 5;
localparam RX_PACK_TOTAL_W = 12;

// Transmit: data beats needed in the FIFO before a frame starts, unless
// the whole frame is there already
localparam TX_START_BEATS = 8;
localparam TX_WORD_INDEX_W = 4;

// Transmit losses: headers pushed and frames started are counted modulo
// 2^TX_LOST_W, which exceeds the frames a 10G FIFO can hold (two beats
// each at least). Egress reports an abort only after TX_ABORT_QUIET cycles
// without an event on its counter stream.
localparam TX_LOST_W = TX_FIFO_ADDR_W_10G + 1;
localparam TX_ABORT_QUIET_W = 5;
localparam [TX_ABORT_QUIET_W-1:0] TX_ABORT_QUIET = 16;
localparam TX_ABORT_OWED_W = 7;

// Transmit padding: frames shorter than MIN_FRAME_STORED are padded with
// zero bytes; the padded frame ends in word 7 with 4 bytes
localparam TX_PAD_LAST_WORD = 7;
localparam TX_PAD_LAST_BYTES = 3'd4;

// Time in 48.16 ns units
localparam TIME_ONE_NS = 64'd65536;
localparam PERIOD_1G = 64'd8 * TIME_ONE_NS;
localparam PERIOD_10G = 64'd419430;  // 6.4 ns
localparam BYTE_TIME_10G = 64'd52429;  // 0.8 ns

// Port time filter: extra fraction bits of the copy, loop gains as
// shifts, and the error beyond which the copy is loaded outright
localparam PORT_TIME_EXTRA_W = 16;
localparam PORT_TIME_STEP_W = 40;
localparam PORT_TIME_STEP_FRACTION_W = 32;
localparam PORT_TIME_ERROR_W = 32;
localparam PORT_TIME_PHASE_SHIFT = 5;
localparam PORT_TIME_STEP_SHIFT = 12;
