// Buffer system internals: ingress to buffer manager, frame table format
// Needs als_params.vh included first.

// Cell accounting operations
localparam ACC_OP_W = 2;
localparam ACC_STEP = 2'd0;  // take a new spare, move the old one to aclass
localparam ACC_CHARGE = 2'd1;  // move n pre-class cells to a class
localparam ACC_FREE = 2'd2;  // return a chain of n cells
localparam ACC_RES_W = 2;
localparam ACC_OK = 2'd0;
localparam ACC_DENY = 2'd1;
localparam ACC_RETRY = 2'd2;

// Pre-class reserve per ingress port, in cells
localparam PRE_W = 6;
localparam PRE_RSV_1G = 6'd2;
localparam PRE_RSV_FAST = 6'd4;
localparam PRE_MAX = 6'd50;
localparam PRE_RSV_SUM_W = 6;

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
localparam FT_NCELLS_LSB = FT_TAIL_LSB + CELL_W;
localparam FT_CLASS_LSB = FT_NCELLS_LSB + FRAME_CELLS_W;
localparam FT_COUNT_LSB = FT_CLASS_LSB + CLASS_W;
localparam FT_W = FT_COUNT_LSB + REF_COUNT_W;

// Suggested register reset values for the quotas and reserves
localparam QUOTA_RESET = 12'd2048;
localparam RSV_TT_RESET = 12'd256;
localparam RSV_PCF_RESET = 12'd64;

// Ingress receive side
localparam ING_F_W = 2;
localparam ING_F_IDLE = 2'd0;
localparam ING_F_DATA = 2'd1;
localparam ING_F_DISCARD = 2'd2;
localparam ING_F_END = 2'd3;

// Ingress lookup progress
localparam ING_LK_W = 2;
localparam ING_LK_IDLE = 2'd0;
localparam ING_LK_REQ = 2'd1;
localparam ING_LK_WAIT = 2'd2;
localparam ING_LK_DONE = 2'd3;

// Ingress commit side
localparam ING_B_W = 3;
localparam ING_B_IDLE = 3'd0;
localparam ING_B_WAIT = 3'd1;
localparam ING_B_EVAL = 3'd2;
localparam ING_B_CHARGE = 3'd3;
localparam ING_B_FREE = 3'd4;
localparam ING_B_COMMIT = 3'd5;

// Owner of the ingress accounting request
localparam ING_OWN_W = 3;
localparam ING_OWN_REFILL = 3'd0;
localparam ING_OWN_STEP = 3'd1;
localparam ING_OWN_FCHARGE = 3'd2;
localparam ING_OWN_BCHARGE = 3'd3;
localparam ING_OWN_BFREE = 3'd4;

// Header bytes parsed by the ingress
localparam ING_BEAT_W = 3;
localparam ING_LEN_W = 12;
localparam ING_WORD_W = 6;
