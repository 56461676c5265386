// Buffer system internals: ingress to buffer manager, frame table format
// Needs als_params.vh included first.

// Cell accounting operations
localparam ACC_OP_W = 2;
localparam ACC_STEP = 2'd0;  // take a new spare, move the old one to aclass
localparam ACC_CHARGE = 2'd1;  // move n pre-class cells to a class
localparam ACC_FREE = 2'd2;  // return a chain of n cells
localparam ACC_RESULT_W = 2;
localparam ACC_OK = 2'd0;
localparam ACC_DENY = 2'd1;
localparam ACC_RETRY = 2'd2;

// Pre-class reserve per ingress port, in cells
localparam PRE_W = 6;
localparam PRE_RSV_1G = 6'd2;
localparam PRE_RSV_FAST = 6'd4;
localparam PRE_MAX = 6'd50;
localparam PRE_RSV_SUM_W = 6;

// Accounting headroom (signed, a reserve or quota less a count) and the
// pending change of one cycle (signed; with an operation's own term it
// stays below a quarter of its range)
localparam HEADROOM_W = CELL_COUNT_W + 3;
localparam PENDING_W = FRAME_CELLS_W + 4;

// Write request latency tier
localparam WR_TIER_W = 2;
localparam WR_TIER_NONE = 2'd0;
localparam WR_TIER_LAST = 2'd1;
localparam WR_TIER_URGENT = 2'd2;

// Arbiter calendar
localparam CAL_GROUPS = 5;
localparam CAL_GROUP_SLOTS = 8;
localparam REQUESTERS = 2 * ALL_PORTS;
localparam REQ_W = 5;

// Queues inside the buffer manager
localparam SUPPLY_DEPTH = 4;
localparam SUPPLY_W = 2;
localparam SPLICE_DEPTH = 8;
localparam SPLICE_W = 3;

// Frame table entry
localparam FT_TAIL_LSB = 0;
localparam FT_CELLS_LSB = FT_TAIL_LSB + CELL_W;
localparam FT_CLASS_LSB = FT_CELLS_LSB + FRAME_CELLS_W;
localparam FT_COUNT_LSB = FT_CLASS_LSB + CLASS_W;
localparam FT_W = FT_COUNT_LSB + REF_COUNT_W;

// Suggested register reset values for the quotas and reserves
localparam QUOTA_RESET = 12'd2048;
localparam RSV_TT_RESET = 12'd256;
localparam RSV_PCF_RESET = 12'd64;

// Ingress receive side
localparam RECEIVE_STATE_W = 2;
localparam RECEIVE_IDLE = 2'd0;
localparam RECEIVE_DATA = 2'd1;
localparam RECEIVE_DISCARD = 2'd2;
localparam RECEIVE_END = 2'd3;

// Ingress lookup progress
localparam LOOKUP_STATE_W = 2;
localparam LOOKUP_IDLE = 2'd0;
localparam LOOKUP_REQUEST = 2'd1;
localparam LOOKUP_WAIT = 2'd2;
localparam LOOKUP_DONE = 2'd3;

// Ingress commit side
localparam COMMIT_STATE_W = 3;
localparam COMMIT_IDLE = 3'd0;
localparam COMMIT_WAIT = 3'd1;
localparam COMMIT_EVALUATE = 3'd2;
localparam COMMIT_CHARGE = 3'd3;
localparam COMMIT_FREE = 3'd4;
localparam COMMIT_SEND = 3'd5;

// Owner of the ingress accounting request
localparam OWNER_W = 3;
localparam OWNER_REFILL = 3'd0;
localparam OWNER_STEP = 3'd1;
localparam OWNER_RECEIVE_CHARGE = 3'd2;
localparam OWNER_COMMIT_CHARGE = 3'd3;
localparam OWNER_COMMIT_FREE = 3'd4;

// Header bytes parsed by the ingress
localparam BEAT_COUNT_W = 3;
localparam RECEIVE_LENGTH_W = 12;
localparam ASSEMBLY_WORD_W = 6;
