// Schedule table formats and timing constants of the time base, the
// schedule engine and egress. Needs als_params.vh and als_if.vh first.

// TBL_SCHED address: {zero, bank, kind, index}
localparam SCH_ADDR_INDEX_LSB = 0;
localparam SCH_ADDR_INDEX_W = 12;
localparam SCH_ADDR_KIND_LSB = 12;
localparam SCH_ADDR_KIND_W = 2;
localparam SCH_ADDR_BANK_BIT = 14;
localparam SCH_ADDR_ZERO_BIT = 15;
localparam SCH_KIND_DISPATCH = 2'd0;
localparam SCH_KIND_RELEASE = 2'd1;
localparam SCH_KIND_LIST = 2'd2;

// List descriptor index inside kind SCH_KIND_LIST: {list kind, port}
localparam SCH_LIST_PORT_LSB = 0;
localparam SCH_LIST_KIND_BIT = 4;
localparam SCH_LIST_DISPATCH = 1'b0;
localparam SCH_LIST_RELEASE = 1'b1;
localparam SCH_LIST_INDEX_MAX = 26;

// Schedule entry, same layout in the table word and in the RAM
localparam SCH_E_OFFSET_LSB = 0;
localparam SCH_E_OFFSET_W = 32;
localparam SCH_E_INDEX_LSB = 32;
localparam SCH_E_INDEX_W = 7;
localparam SCH_E_FLOW_LSB = 39;
localparam SCH_E_PORT_LSB = 49;
localparam SCH_E_PLOG2_LSB = 53;
localparam SCH_E_PLOG2_W = 3;
localparam SCH_ENTRY_W = 56;

// List descriptor
localparam SCH_D_BASE_LSB = 0;
localparam SCH_D_COUNT_LSB = 12;
localparam SCH_D_FIELD_W = 12;
localparam SCH_DESC_W = 24;

// RAM sizes
localparam SCH_DISPATCH_ADDR_W = 11;
localparam SCH_RELEASE_ADDR_W = 10;

// Engine timing
localparam SCH_LIST_PORTS = ALL_PORTS;
localparam SCH_LISTS = 2 * ALL_PORTS;
localparam SCH_SLOTS = 12;
localparam SCH_ISSUE_MAX_CYCLES = 24;
// Cycles from tb_cycle_jump until the lookahead shows the new cycle
localparam SCH_JUMP_DELAY_CYCLES = 5;
localparam SCH_LEAD_SHIFT = 7;
localparam SCH_LEAD_W = RATE_W - RATE_FRAC_W + SCH_LEAD_SHIFT;

// Time base
localparam TB_SAMPLE_PERIOD = SAMPLE_HOLD_CYCLES;
localparam TB_MIN_ICYCLE_NS = 4096;
localparam TB_RATE_INT_W = RATE_W - RATE_FRAC_W;
localparam TB_ACC_FRAC_W = RATE_FRAC_W;

// Time base, derivation of the cycle grid from cluster time
localparam TB_DERIVE_QUOTIENT_W = 36;
localparam TB_DERIVE_SPLIT_W = 24;
localparam TB_DERIVE_PARTIAL_W = 34;
localparam TB_DERIVE_COUNT_W = 6;
localparam TB_DERIVE_WAIT_CYCLES = 5;
localparam TB_DERIVE_HOLD_CYCLES = 4;
localparam TB_DERIVE_MAX_CYCLES = 64;
localparam TB_DERIVE_STATE_W = 3;
localparam [TB_DERIVE_STATE_W-1:0] TB_DERIVE_IDLE = 3'd0;
localparam [TB_DERIVE_STATE_W-1:0] TB_DERIVE_WAIT = 3'd1;
localparam [TB_DERIVE_STATE_W-1:0] TB_DERIVE_DIVIDE = 3'd2;
localparam [TB_DERIVE_STATE_W-1:0] TB_DERIVE_START = 3'd3;
localparam [TB_DERIVE_STATE_W-1:0] TB_DERIVE_CHECK = 3'd4;
localparam [TB_DERIVE_STATE_W-1:0] TB_DERIVE_LOAD = 3'd5;
localparam [TB_DERIVE_STATE_W-1:0] TB_DERIVE_JOIN = 3'd6;
localparam [TB_DERIVE_STATE_W-1:0] TB_DERIVE_FIX = 3'd7;

// Egress
localparam EG_TTQ_DEPTH = 4;
localparam EG_TTQ_PTR_W = 2;
// Bytes charged beyond the padded length: preamble 8, FCS 4 and a gap of
// 12. A 10G frame's padded length is rounded up to a multiple of 4 first.
localparam EG_OVERHEAD_1G = 24;
localparam EG_OVERHEAD_10G = 24;
localparam EG_BYTE_Q16_1G = 24'd524288;
localparam EG_BYTE_Q16_10G = 24'd52429;
localparam EG_START_NS = 512;
localparam EG_POP_BLACKOUT = 3;
