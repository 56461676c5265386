// Alshain-TTS global sizes and encodings
// Included inside module bodies; holds localparams only, so it has no guard.

// Ports
localparam NET_PORTS = 10;
localparam GMII_PORTS = 8;
localparam XGMII_PORTS = 2;
localparam FIRST_XGMII_PORT = 8;
localparam HOST_PORT = 10;
localparam ALL_PORTS = 11;
localparam PORT_W = 4;
localparam PORT_MASK_W = ALL_PORTS;

// Frame buffer
localparam CELL_BYTES = 64;
localparam CELLS = 2048;
localparam CELL_W = 11;
localparam BUF_WORD_W = 256;
localparam BUF_WORD_BYTES = 32;
localparam BUF_WORDS = 4096;
localparam BUF_ADDR_W = 12;
localparam CELL_COUNT_W = 12;

// Frame lengths in bytes, without preamble, with FCS on the wire
localparam MIN_FRAME_WIRE = 64;
localparam MAX_FRAME_WIRE = 1536;
localparam FCS_BYTES = 4;
// Stored frames carry no FCS
localparam MIN_FRAME_STORED = MIN_FRAME_WIRE - FCS_BYTES;
localparam MAX_FRAME_STORED = MAX_FRAME_WIRE - FCS_BYTES;
localparam LEN_W = 11;
localparam FRAME_CELLS_MAX = 24;
localparam FRAME_CELLS_W = 5;

// Traffic classes
localparam CLASS_W = 2;
localparam CLASS_BE = 2'd0;
localparam CLASS_RC = 2'd1;
localparam CLASS_TT = 2'd2;
localparam CLASS_PCF = 2'd3;

// Buffer accounting class: the four traffic classes plus cells taken
// before the lookup result is known
localparam ACLASS_W = 3;
localparam ACLASS_PRE = 3'd4;

// Queues: four per port, index = port * QTYPES + queue type
localparam QTYPES = 4;
localparam QTYPE_W = 2;
localparam QTYPE_PCF = 2'd0;
localparam QTYPE_RACE = 2'd1;
localparam QTYPE_RC = 2'd2;
localparam QTYPE_BE = 2'd3;
localparam QUEUES = ALL_PORTS * QTYPES;
localparam QUEUE_W = 6;
localparam QPOOL_ENTRIES = 4096;
localparam QPOOL_W = 12;

// Flows and lookup table
localparam FLOWS = 1024;
localparam FLOW_W = 10;
localparam HASH_BUCKETS = 256;
localparam HASH_BUCKET_W = 8;
localparam HASH_WAYS = 4;
localparam HASH_CAM_ENTRIES = 8;
localparam VID_W = 12;
localparam MAC_W = 48;
localparam ETYPE_W = 16;
localparam SEQ_W = 16;
localparam TAG_PERIOD_W = 8;

// Schedule
localparam SCHED_BANKS = 2;
localparam SCHED_DISPATCH_ENTRIES = 2048;
localparam SCHED_RELEASE_ENTRIES = 1024;
localparam SCHED_LEAD_CYCLES = 128;

// Time: short time is nanoseconds [63:16] with a 16-bit fraction [15:0]
localparam NS_W = 48;
localparam FRAC_W = 16;
localparam TIME_W = NS_W + FRAC_W;
localparam FULL_NS_W = 64;
localparam FULL_TIME_W = FULL_NS_W + FRAC_W;
localparam LAUNCH_W = 40;
localparam ICYCLE_W = 32;
localparam CYCLE_TAG_W = 16;
// Core cycle time in ns with 32 fraction bits
localparam RATE_W = 40;
localparam RATE_FRAC_W = 32;

// Time synchronization
localparam SYNC_MASTERS = 16;

// Register file
localparam AXIL_ADDR_W = 16;
localparam AXIL_DATA_W = 32;
localparam HOST_DATA_W = 64;
localparam HOST_KEEP_W = 8;
localparam HOST_TUSER_IN_W = 12;
localparam HOST_TUSER_OUT_W = 80;
