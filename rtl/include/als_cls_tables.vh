// Lookup engine table formats and timing
// Needs als_params.vh included first.

// Hash table entry, bits of the table data word; a stored entry is
// word bits [HE_W-1:0]
localparam HE_DMAC_LSB = 0;
localparam HE_VID_LSB = HE_DMAC_LSB + MAC_W;
localparam HE_KEY_LSB = HE_DMAC_LSB;
localparam HE_KEY_W = MAC_W + VID_W;
localparam HE_VALID_BIT = HE_KEY_LSB + HE_KEY_W;
localparam HE_CLASS_LSB = HE_VALID_BIT + 1;
localparam HE_MASK_LSB = HE_CLASS_LSB + CLASS_W;
localparam HE_FLOW_VALID_BIT = HE_MASK_LSB + PORT_MASK_W;
localparam HE_FLOW_LSB = HE_FLOW_VALID_BIT + 1;
localparam HE_REASON_LSB = HE_FLOW_LSB + FLOW_W;
localparam HE_REASON_W = 2;
localparam HE_W = HE_REASON_LSB + HE_REASON_W;
localparam HE_RESULT_LSB = HE_VALID_BIT;
localparam HE_RESULT_W = HE_W - HE_RESULT_LSB;

// Place of an entry, returned in the response word by every hash command
localparam HE_LOC_LSB = 96;
localparam HE_LOC_W = 12;

// Hash table index: {bank, bucket, way} below HASH_INDEXES, then the CAM
localparam HASH_WAY_W = 2;
localparam HASH_TABLE_ENTRIES = 2 * HASH_BUCKETS * HASH_WAYS;
localparam HASH_CAM_BASE = HASH_TABLE_ENTRIES;
localparam HASH_CAM_W = 3;
localparam HASH_INDEXES = HASH_CAM_BASE + HASH_CAM_ENTRIES;
localparam HASH_BANK_BIT = HASH_BUCKET_W + HASH_WAY_W;
localparam HASH_ROW_W = HASH_WAYS * HE_W;

// Flow entry, bits of the table data word; one per {bank, flow}
localparam FE_MAX_LEN_LSB = 0;
localparam FE_WIN_START_LSB = FE_MAX_LEN_LSB + LEN_W;
localparam FE_WIN_W = 32;
localparam FE_WIN_END_LSB = FE_WIN_START_LSB + FE_WIN_W;
localparam FE_PERIOD_LOG2_LSB = FE_WIN_END_LSB + FE_WIN_W;
localparam FE_PERIOD_LOG2_W = 3;
localparam FE_LAG_BIT = FE_PERIOD_LOG2_LSB + FE_PERIOD_LOG2_W;
localparam FE_TT_MASK_LSB = FE_LAG_BIT + 1;
localparam FE_RACE_MASK_LSB = FE_TT_MASK_LSB + PORT_MASK_W;
// Bits 111:101 are reserved: stored and read back, with no effect
localparam FE_RESERVED_LSB = FE_RACE_MASK_LSB + PORT_MASK_W;
localparam FE_W = FE_RESERVED_LSB + PORT_MASK_W;
// Rate-constrained view of the same bits
localparam FE_GAP_LSB = FE_WIN_START_LSB;
localparam FE_GAP_W = 32;
localparam FE_BURST_LSB = FE_GAP_LSB + FE_GAP_W;
localparam FE_BURST_W = 8;

// Flow table address
localparam FLOW_BANK_BIT = FLOW_W;
localparam FLOW_ENTRIES = SCHED_BANKS * FLOWS;
localparam FLOW_ADDR_W = FLOW_W + 1;

// Policer summary of a flow's released frames, one word per flow: the
// latest released frame in start order {start, rank} and the largest rank
// of the flow's frames up to it, less its own rank
localparam PS_RANK_W = 43;
localparam PS_EXCESS_W = 40;
localparam PS_VALID_BIT = 0;
localparam PS_START_LSB = PS_VALID_BIT + 1;
localparam PS_RANK_LSB = PS_START_LSB + PS_RANK_W;
localparam PS_EXCESS_LSB = PS_RANK_LSB + PS_RANK_W;
localparam PS_W = PS_EXCESS_LSB + PS_EXCESS_W;
// A summary 2^PS_AGE_BIT ns old or more is stale and cleared by the scrub
localparam PS_AGE_BIT = 41;

// Policer window of the latest passed frames, in lookup order
localparam CLS_WINDOW = 32;
localparam CLS_WINDOW_W = 5;
localparam CLS_WINDOW_COUNT_W = CLS_WINDOW_W + 1;
localparam CLS_WINDOW_RELEASE = 31;
localparam PW_START_W = 16;
// Lookups and window entries 2^CLS_LATE_BIT ns after their start are late
localparam CLS_LATE_BIT = 12;

// Pipeline timing in core cycles
localparam CLS_SLOT_CYCLES = 4;
localparam CLS_LATENCY = 8;
localparam CLS_TBL_LATENCY = 4;
// The policer scrub takes at least one slot in CLS_SCRUB_SHARE
localparam CLS_SCRUB_SHARE = 16;
// A port asks again at the earliest this many cycles after its grant
localparam CLS_REQUEST_GAP = 10;
localparam CLS_SCRUB_WAIT_W = 4;
// Frames arriving up to this many integration cycles before the
// switch cycle use the old bank
localparam CLS_BANK_LOOKAHEAD = 256;
// Arrival cycles told apart: the current one and the three before it.
// als_cls_time forms the cycle lengths for exactly four.
localparam CLS_ARRIVAL_CYCLES = 4;
localparam CLS_SWEEP_ENTRIES = FLOW_ENTRIES;
localparam CLS_SWEEP_W = FLOW_ADDR_W;

// Slot kinds
localparam CLS_KIND_W = 2;
localparam CLS_KIND_LOOKUP = 2'd0;
localparam CLS_KIND_TABLE = 2'd1;
localparam CLS_KIND_SCRUB = 2'd2;
