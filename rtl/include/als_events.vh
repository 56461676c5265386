// Counter event and error log codes

// Counter event codes (CEV_CODE); the index names what is counted
localparam CEV_RX_OK = 5'd0;  // port, value = bytes
localparam CEV_RX_FCS = 5'd1;  // port
localparam CEV_RX_SYMBOL = 5'd2;  // port
localparam CEV_RX_RUNT = 5'd3;  // port
localparam CEV_RX_GIANT = 5'd4;  // port
localparam CEV_RX_ABORT = 5'd5;  // port
localparam CEV_RX_NOCELL = 5'd6;  // class
localparam CEV_RX_DISABLED = 5'd7;  // port
localparam CEV_FLOW_MAXLEN = 5'd8;  // flow
localparam CEV_FLOW_ACCEPT = 5'd9;  // flow
localparam CEV_FLOW_DUP = 5'd10;  // flow
localparam CEV_FLOW_STALE = 5'd11;  // flow
localparam CEV_FLOW_WINDOW = 5'd12;  // flow
localparam CEV_FLOW_POLICED = 5'd13;  // flow
localparam CEV_FLOW_OVERDUE = 5'd14;  // flow
localparam CEV_QUEUE_FULL = 5'd15;  // queue, value = refused copies
localparam CEV_TT_MISS = 5'd16;  // port
localparam CEV_TX_OK = 5'd17;  // port, value = bytes
localparam CEV_TX_LATE = 5'd18;  // port
localparam CEV_TX_ABORT = 5'd19;  // port
localparam CEV_LOOKUP_MISS = 5'd20;  // port
localparam CEV_FLOW_LATE = 5'd21;  // flow
localparam CEV_RX_DROP = 5'd22;  // port
localparam CEV_SYNC_REJECT = 5'd23;  // reject reason
localparam CEV_SYNC_STATE = 5'd24;  // state entered
localparam CEV_SYNC_CLIQUE = 5'd25;  // clique kind
localparam CEV_SYNC_WINDOW = 5'd26;  // sender slot
localparam CEV_SYNC_ACCEPT = 5'd27;  // sender slot
localparam CEV_CODES = 28;

// Error log codes (EEV_CODE)
localparam EEV_WINDOW = 4'd1;
localparam EEV_POLICED = 4'd2;
localparam EEV_TT_MISS = 4'd3;
localparam EEV_LATE_LAUNCH = 4'd4;
localparam EEV_OVERDUE = 4'd5;
localparam EEV_FLOW_LATE = 4'd6;
localparam EEV_HASH_FULL = 4'd7;
localparam EEV_PCF_REJECT = 4'd8;
localparam EEV_SYNC_WINDOW = 4'd9;
localparam EEV_SYNC_CLIQUE = 4'd10;
localparam EEV_CORR_REFUSED = 4'd11;
