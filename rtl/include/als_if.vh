// Packed buses between core units
// Each field is FIELD_LSB and FIELD_W; a bus is BUS_W wide.
// Needs als_params.vh included first.

// Lookup request, ingress to lookup engine
localparam LKQ_PORT_LSB = 0;
localparam LKQ_DMAC_LSB = LKQ_PORT_LSB + PORT_W;
localparam LKQ_VID_LSB = LKQ_DMAC_LSB + MAC_W;
localparam LKQ_VLAN_BIT = LKQ_VID_LSB + VID_W;
localparam LKQ_ETYPE_LSB = LKQ_VLAN_BIT + 1;
localparam LKQ_RTAG_BIT = LKQ_ETYPE_LSB + ETYPE_W;
localparam LKQ_KIND_BIT = LKQ_RTAG_BIT + 1;
localparam LKQ_TS_LSB = LKQ_KIND_BIT + 1;
localparam LKQ_ENDED_BIT = LKQ_TS_LSB + TIME_W;
localparam LKQ_W = LKQ_ENDED_BIT + 1;

// Lookup response, lookup engine to ingress, broadcast with the port
localparam LKR_DROP_NONE = 2'd0;
localparam LKR_DROP_WINDOW = 2'd1;
localparam LKR_DROP_POLICED = 2'd2;
localparam LKR_DROP_DISABLED = 2'd3;
localparam LKR_PORT_LSB = 0;
localparam LKR_CLASS_LSB = LKR_PORT_LSB + PORT_W;
localparam LKR_HIT_BIT = LKR_CLASS_LSB + CLASS_W;
localparam LKR_DROP_BIT = LKR_HIT_BIT + 1;
localparam LKR_DROP_WHY_LSB = LKR_DROP_BIT + 1;
localparam LKR_DROP_WHY_W = 2;
localparam LKR_MASK_LSB = LKR_DROP_WHY_LSB + LKR_DROP_WHY_W;
localparam LKR_RACE_MASK_LSB = LKR_MASK_LSB + PORT_MASK_W;
localparam LKR_FLOW_VALID_BIT = LKR_RACE_MASK_LSB + PORT_MASK_W;
localparam LKR_FLOW_LSB = LKR_FLOW_VALID_BIT + 1;
localparam LKR_MAX_LEN_LSB = LKR_FLOW_LSB + FLOW_W;
localparam LKR_BANK_BIT = LKR_MAX_LEN_LSB + LEN_W;
localparam LKR_LAG_BIT = LKR_BANK_BIT + 1;
localparam LKR_PERIOD_LOG2_LSB = LKR_LAG_BIT + 1;
localparam LKR_PERIOD_LOG2_W = 3;
localparam LKR_CYCLE_LSB = LKR_PERIOD_LOG2_LSB + LKR_PERIOD_LOG2_W;
localparam LKR_HOST_REASON_LSB = LKR_CYCLE_LSB + CYCLE_TAG_W;
localparam LKR_W = LKR_HOST_REASON_LSB + 2;

// Commit request, ingress to commit stage; begins with the lookup response
localparam CMQ_LKR_LSB = 0;
localparam CMQ_HEAD_LSB = CMQ_LKR_LSB + LKR_W;
localparam CMQ_TAIL_LSB = CMQ_HEAD_LSB + CELL_W;
localparam CMQ_NCELLS_LSB = CMQ_TAIL_LSB + CELL_W;
localparam CMQ_LEN_LSB = CMQ_NCELLS_LSB + FRAME_CELLS_W;
localparam CMQ_VLAN_BIT = CMQ_LEN_LSB + LEN_W;
localparam CMQ_RTAG_BIT = CMQ_VLAN_BIT + 1;
localparam CMQ_KIND_BIT = CMQ_RTAG_BIT + 1;
localparam CMQ_SEQ_LSB = CMQ_KIND_BIT + 1;
localparam CMQ_TAG_PERIOD_LSB = CMQ_SEQ_LSB + SEQ_W;
localparam CMQ_TS_LSB = CMQ_TAG_PERIOD_LSB + TAG_PERIOD_W;
localparam CMQ_PCF_TYPE_LSB = CMQ_TS_LSB + TIME_W;
localparam CMQ_PCF_SENDER_LSB = CMQ_PCF_TYPE_LSB + PCF_TYPE_W;
localparam CMQ_PCF_ICYCLE_LSB = CMQ_PCF_SENDER_LSB + PCF_SENDER_W;
localparam CMQ_PCF_MEMBERSHIP_LSB = CMQ_PCF_ICYCLE_LSB + ICYCLE_W;
localparam CMQ_PCF_PRIORITY_LSB = CMQ_PCF_MEMBERSHIP_LSB + PCF_MEMBERSHIP_W;
localparam CMQ_PCF_DOMAIN_LSB = CMQ_PCF_PRIORITY_LSB + PCF_PRIORITY_W;
localparam CMQ_PCF_TC_LSB = CMQ_PCF_DOMAIN_LSB + PCF_DOMAIN_W;
localparam CMQ_W = CMQ_PCF_TC_LSB + TIME_W;

// Queue entry, also carried by a launch request
localparam QE_HEAD_LSB = 0;
localparam QE_LEN_LSB = QE_HEAD_LSB + CELL_W;
localparam QE_TAG_SET_BIT = QE_LEN_LSB + LEN_W;
localparam QE_TAG_KIND_BIT = QE_TAG_SET_BIT + 1;
localparam QE_TC_ADD_BIT = QE_TAG_KIND_BIT + 1;
localparam QE_VLAN_BIT = QE_TC_ADD_BIT + 1;
localparam QE_SRC_PORT_LSB = QE_VLAN_BIT + 1;
localparam QE_REASON_LSB = QE_SRC_PORT_LSB + PORT_W;
localparam QE_W = QE_REASON_LSB + 2;

// Enqueue command, commit stage to queue manager
localparam ENQ_ENTRY_LSB = 0;
localparam ENQ_QTYPE_LSB = ENQ_ENTRY_LSB + QE_W;
localparam ENQ_MASK_LSB = ENQ_QTYPE_LSB + QTYPE_W;
localparam ENQ_W = ENQ_MASK_LSB + PORT_MASK_W;

// TT launch request, commit stage to egress
localparam TTQ_PORT_LSB = 0;
localparam TTQ_ENTRY_LSB = TTQ_PORT_LSB + PORT_W;
localparam TTQ_LAUNCH_LSB = TTQ_ENTRY_LSB + QE_W;
localparam TTQ_RELEASE_BIT = TTQ_LAUNCH_LSB + LAUNCH_W;
localparam TTQ_W = TTQ_RELEASE_BIT + 1;

// Schedule event, schedule engine to commit stage
localparam SEV_KIND_DISPATCH = 1'b0;
localparam SEV_KIND_RELEASE = 1'b1;
localparam SEV_PORT_LSB = 0;
localparam SEV_FLOW_LSB = SEV_PORT_LSB + PORT_W;
localparam SEV_KIND_BIT = SEV_FLOW_LSB + FLOW_W;
localparam SEV_CYCLE_LSB = SEV_KIND_BIT + 1;
localparam SEV_LAUNCH_LSB = SEV_CYCLE_LSB + CYCLE_TAG_W;
localparam SEV_W = SEV_LAUNCH_LSB + LAUNCH_W;

// Frame table write, commit stage to buffer manager
localparam REF_HEAD_LSB = 0;
localparam REF_TAIL_LSB = REF_HEAD_LSB + CELL_W;
localparam REF_NCELLS_LSB = REF_TAIL_LSB + CELL_W;
localparam REF_CLASS_LSB = REF_NCELLS_LSB + FRAME_CELLS_W;
localparam REF_COUNT_LSB = REF_CLASS_LSB + CLASS_W;
localparam REF_COUNT_W = 5;
localparam REF_W = REF_COUNT_LSB + REF_COUNT_W;

// Reference release, egress or commit stage to buffer manager
localparam REL_HEAD_LSB = 0;
localparam REL_COUNT_LSB = REL_HEAD_LSB + CELL_W;
localparam REL_W = REL_COUNT_LSB + REF_COUNT_W;

// Counter event, any unit to the register block; never back-pressured
localparam CEV_CODE_LSB = 0;
localparam CEV_CODE_W = 5;
localparam CEV_INDEX_LSB = CEV_CODE_LSB + CEV_CODE_W;
localparam CEV_INDEX_W = 10;
localparam CEV_VALUE_LSB = CEV_INDEX_LSB + CEV_INDEX_W;
localparam CEV_VALUE_W = 16;
localparam CEV_W = CEV_VALUE_LSB + CEV_VALUE_W;

// Counter events a unit could not report in one cycle, to CNT_LOST
localparam CEV_LOST_W = 4;

// Error log event, any unit to the register block
localparam EEV_CODE_LSB = 0;
localparam EEV_CODE_W = 4;
localparam EEV_PORT_LSB = EEV_CODE_LSB + EEV_CODE_W;
localparam EEV_FLOW_LSB = EEV_PORT_LSB + PORT_W;
localparam EEV_W = EEV_FLOW_LSB + FLOW_W;

// Indirect table access, register block to table owners
localparam TBL_DATA_W = 128;
localparam TBL_ADDR_W = 16;
localparam TBL_TARGET_W = 3;
localparam TBL_HASH = 3'd0;
localparam TBL_FLOW = 3'd1;
localparam TBL_SEQ = 3'd2;
localparam TBL_SCHED = 3'd3;
localparam TBL_COUNTER = 3'd4;
localparam TBL_SYNC = 3'd5;
localparam TBL_OP_W = 3;
localparam TBL_OP_READ = 3'd0;
localparam TBL_OP_WRITE = 3'd1;
localparam TBL_OP_INSERT = 3'd2;
localparam TBL_OP_DELETE = 3'd3;
localparam TBL_OP_SEARCH = 3'd4;
localparam TBL_STATUS_W = 2;
localparam TBL_OK = 2'd0;
localparam TBL_NOT_FOUND = 2'd1;
localparam TBL_FULL = 2'd2;
localparam TBL_ERROR = 2'd3;

// Time samples, time base to every port time copy; a sample is held
// stable for at least SAMPLE_HOLD_CYCLES core cycles after its toggle
localparam SAMPLE_HOLD_CYCLES = 32;

// PCF capture, commit stage to synchronization unit, one cycle wide: a
// PCF from a network port taken by a good commit, its fields as received
localparam PCFC_PORT_LSB = 0;
localparam PCFC_TS_LSB = PCFC_PORT_LSB + PORT_W;
localparam PCFC_TYPE_LSB = PCFC_TS_LSB + TIME_W;
localparam PCFC_SENDER_LSB = PCFC_TYPE_LSB + PCF_TYPE_W;
localparam PCFC_ICYCLE_LSB = PCFC_SENDER_LSB + PCF_SENDER_W;
localparam PCFC_MEMBERSHIP_LSB = PCFC_ICYCLE_LSB + ICYCLE_W;
localparam PCFC_PRIORITY_LSB = PCFC_MEMBERSHIP_LSB + PCF_MEMBERSHIP_W;
localparam PCFC_DOMAIN_LSB = PCFC_PRIORITY_LSB + PCF_PRIORITY_W;
localparam PCFC_TC_LSB = PCFC_DOMAIN_LSB + PCF_DOMAIN_W;
localparam PCFC_LEN_LSB = PCFC_TC_LSB + TIME_W;
localparam PCFC_VLAN_BIT = PCFC_LEN_LSB + LEN_W;
localparam PCFC_W = PCFC_VLAN_BIT + 1;
