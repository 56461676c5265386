// Commit stage and queue manager: flow state word, table access and the
// interface between als_rfilt and als_qm. Needs als_params.vh and als_if.vh.

// Flow state word, one per flow. Its low TBL_DATA_W bits are the TBL_SEQ
// table data word. Above them lie the source ports of the two hold slots
// and the end-system ports whose race queue may still hold a frame of the
// flow.
localparam FS_SEQ_LSB = 0;
localparam FS_SEQ_W = SEQ_W;
localparam FS_SYNC_BIT = 16;
localparam FS_IDLE_LSB = 17;
localparam FS_IDLE_W = 8;
localparam FS_PLOG2_LSB = 25;
localparam FS_PLOG2_W = 3;
localparam FS_DISP_VALID_BIT = 28;
localparam FS_DISP_LSB = 29;
localparam FS_SEQ_PART_W = 38;
localparam FS_SLOT0_LSB = 38;
localparam FS_SLOT1_LSB = 83;
localparam FS_SRC0_LSB = TBL_DATA_W;
localparam FS_SRC1_LSB = FS_SRC0_LSB + PORT_W;
localparam FS_ES_QUEUED_LSB = FS_SRC1_LSB + PORT_W;
localparam FS_W = FS_ES_QUEUED_LSB + PORT_MASK_W;

// Period numbers kept in the word: the low bits of an integration cycle
// number, one bit wider than the tag's source period so that a slot due
// one 128-cycle period ahead is not taken for one that has passed
localparam PERIOD_W = 9;

// Hold slot, at FS_SLOT0_LSB or FS_SLOT1_LSB
localparam HS_VALID_BIT = 0;
localparam HS_DUE_LSB = 1;
localparam HS_PEND_LSB = HS_DUE_LSB + PERIOD_W;
localparam HS_HEAD_LSB = HS_PEND_LSB + PORT_MASK_W;
localparam HS_LEN_LSB = HS_HEAD_LSB + CELL_W;
localparam HS_TAG_BIT = HS_LEN_LSB + LEN_W;
localparam HS_VLAN_BIT = HS_TAG_BIT + 1;
localparam HS_W = HS_VLAN_BIT + 1;

// Idle count saturates here
localparam FS_IDLE_MAX = 8'd255;

// Admission request, rfilt to qm (answered in the same cycle)
localparam ADMISSION_ENTRY_LSB = 0;
localparam ADMISSION_QTYPE_LSB = ADMISSION_ENTRY_LSB + QE_W;
localparam ADMISSION_MASK_LSB = ADMISSION_QTYPE_LSB + QTYPE_W;
localparam ADMISSION_W = ADMISSION_MASK_LSB + PORT_MASK_W;

// Enqueue command FIFOs in the queue manager: one for PCF and race
// commands, one for RC and BE
localparam QM_COMMAND_DEPTH = 8;
localparam QM_COMMAND_COUNT_W = 4;

// Output FIFOs of the commit stage
localparam RF_REF_DEPTH = 8;
localparam RF_REL_DEPTH = 8;
localparam RF_EVENT_QUEUE_DEPTH = 8;
localparam RF_FIFO_COUNT_W = 4;

// An event that has waited this many cycles goes ahead of commits
localparam RF_EVENT_WAIT_MAX = 4;

// A frame leaves at most this many cycles after its launch request is
// decided (about twice the schedule lead); until then no race copy may
// overtake it on an end-system port
localparam RF_LAUNCH_GUARD_W = 8;
localparam [RF_LAUNCH_GUARD_W-1:0] RF_LAUNCH_GUARD = 8'd255;

// Refusals waiting per queue; one event a cycle carries a whole count
localparam RF_QUEUE_FULL_COUNT_W = 8;

// Commit stage operations
localparam RF_OP_W = 2;
localparam RF_OP_COMMIT = 2'd0;
localparam RF_OP_EVENT = 2'd1;
localparam RF_OP_TABLE = 2'd2;
localparam RF_OP_SWEEP = 2'd3;
