// Receive stage of an ingress. It packs 64-bit receive beats into
// 256-bit words and writes them into cells taken from the buffer manager,
// always holding one spare cell so each cell's link is written once, with
// the first word of the next cell. It asks for the lookup once the first
// 24 bytes are in, and hands a finished frame to the commit stage. It also
// issues the accounting requests of both stages, one at a time.
module als_ingress_receive (
    clk,
    rst_n,
    sys_ready,
    cfg_port_en,
    cfg_rtag_etype,
    cfg_pcf_etype,
    tb_local,
    rx_queue_valid,
    rx_queue_ready,
    rx_queue_data,
    rx_queue_flush,
    lookup_request_valid,
    lookup_request_ready,
    lookup_request_data,
    lookup_result_valid,
    lookup_result_data,
    wr_req,
    wr_addr,
    wr_data,
    wr_tier,
    wr_link_en,
    wr_link_prev,
    wr_gnt,
    acc_req,
    acc_op,
    acc_class,
    acc_cells,
    acc_head,
    acc_tail,
    acc_done,
    acc_result,
    acc_cell,
    take_frame,
    take_wait,
    take_lookup,
    take_head,
    take_tail,
    take_cells,
    take_length,
    take_account_class,
    take_bad,
    take_code,
    take_truncated,
    take_truncated_class,
    take_header,
    receive_event,
    commit_charge_ok,
    commit_charge_deny,
    commit_free_ok,
    commit_state,
    commit_class,
    commit_cells,
    commit_account_class,
    commit_head,
    commit_tail,
    commit_event_taken
);

  parameter PORT = 0;

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_events.vh"
  `include "als_bufsys.vh"

  localparam IS_HOST = (PORT == HOST_PORT);
  // The host may send frames down to an Ethernet header; the transmit MACs
  // pad them
  localparam RUNT_LIMIT = IS_HOST ? OFS_ETYPE + 2 : MIN_FRAME_STORED;
  // A 1G port takes a beat every 23 cycles, far slower than its write
  // slots, so it keeps one word and parks at most one beat while the word
  // waits for its write. The faster ports queue a whole word.
  localparam WORD_QUEUE = (PORT >= FIRST_XGMII_PORT);

  input wire clk;
  input wire rst_n;
  input wire sys_ready;
  input wire [ALL_PORTS-1:0] cfg_port_en;
  input wire [ETYPE_W-1:0] cfg_rtag_etype;
  input wire [ETYPE_W-1:0] cfg_pcf_etype;
  input wire [TIME_W-1:0] tb_local;
  input wire rx_queue_valid;
  output reg rx_queue_ready;
  input wire [RXB_W-1:0] rx_queue_data;
  input wire rx_queue_flush;
  output wire lookup_request_valid;
  input wire lookup_request_ready;
  output wire [LKQ_W-1:0] lookup_request_data;
  input wire lookup_result_valid;
  input wire [LKR_W-1:0] lookup_result_data;
  output wire wr_req;
  output wire [BUF_ADDR_W-1:0] wr_addr;
  output wire [BUF_WORD_W-1:0] wr_data;
  output wire [WR_TIER_W-1:0] wr_tier;
  output wire wr_link_en;
  output wire [CELL_W-1:0] wr_link_prev;
  input wire wr_gnt;
  output wire acc_req;
  output wire [ACC_OP_W-1:0] acc_op;
  output wire [ACLASS_W-1:0] acc_class;
  output wire [FRAME_CELLS_W-1:0] acc_cells;
  output wire [CELL_W-1:0] acc_head;
  output wire [CELL_W-1:0] acc_tail;
  input wire acc_done;
  input wire [ACC_RESULT_W-1:0] acc_result;
  input wire [CELL_W-1:0] acc_cell;
  output wire take_frame;
  output wire take_wait;
  output wire [LKR_W-1:0] take_lookup;
  output wire [CELL_W-1:0] take_head;
  output wire [CELL_W-1:0] take_tail;
  output wire [FRAME_CELLS_W-1:0] take_cells;
  output wire [LEN_W-1:0] take_length;
  output wire [ACLASS_W-1:0] take_account_class;
  output wire take_bad;
  output wire [CEV_CODE_W-1:0] take_code;
  output wire take_truncated;
  output wire [CLASS_W-1:0] take_truncated_class;
  output wire [CMQ_W-1:CMQ_VLAN_BIT] take_header;
  output wire receive_event;
  output wire commit_charge_ok;
  output wire commit_charge_deny;
  output wire commit_free_ok;
  input wire [COMMIT_STATE_W-1:0] commit_state;
  input wire [CLASS_W-1:0] commit_class;
  input wire [FRAME_CELLS_W-1:0] commit_cells;
  input wire [ACLASS_W-1:0] commit_account_class;
  input wire [CELL_W-1:0] commit_head;
  input wire [CELL_W-1:0] commit_tail;
  input wire commit_event_taken;

  // Receive beat
  wire [RXB_DATA_W-1:0] beat_data = rx_queue_data[RXB_DATA_LSB+:RXB_DATA_W];
  wire [RXB_NB_W-1:0] beat_byte_code = rx_queue_data[RXB_NB_LSB+:RXB_NB_W];
  wire beat_header = rx_queue_data[RXB_HDR_BIT];
  wire beat_end = rx_queue_data[RXB_EOF_BIT];
  wire [RXB_ERR_W-1:0] beat_error = rx_queue_data[RXB_ERR_LSB+:RXB_ERR_W];
  wire [3:0] beat_bytes = (beat_byte_code == 0) ? 4'd8 : {1'b0, beat_byte_code};

  // Receive side state
  reg [RECEIVE_STATE_W-1:0] receive_state;
  reg [CELL_W-1:0] receive_head;
  reg [CELL_W-1:0] receive_tail;
  reg [FRAME_CELLS_W-1:0] receive_cells;
  reg [RECEIVE_LENGTH_W-1:0] receive_length;
  reg [BEAT_COUNT_W-1:0] receive_beat_count;
  reg [TIME_W-1:0] receive_time;
  reg receive_directed;
  reg [PORT_MASK_W-1:0] receive_host_mask;
  reg receive_ended;
  reg [RXB_ERR_W-1:0] receive_error;
  reg receive_giant;
  reg receive_truncated;
  reg [CLASS_W-1:0] receive_truncated_class;
  reg receive_dropped;
  reg [ACLASS_W-1:0] receive_account_class;
  reg receive_charge_pending;
  reg [LOOKUP_STATE_W-1:0] lookup_state;
  reg [LKR_W-1:0] lookup_result;
  reg lookup_ended;
  reg receive_step_needed;
  reg receive_link_pending;
  reg [CELL_W-1:0] receive_link_previous;
  reg [CELL_W-1:0] spare_cell;
  reg spare_valid;

  reg clock_high_patch;
  reg clock_low_borrow;

  // Word assembly and the word waiting for its write grant
  reg [BUF_WORD_W-1:0] assembly_data;
  reg [1:0] assembly_count;
  reg assembly_full;
  reg assembly_last;
  reg [ASSEMBLY_WORD_W-1:0] assembly_word;
  reg write_valid;
  reg [BUF_WORD_W-1:0] write_word;
  reg [CELL_W-1:0] write_cell;
  reg write_half;
  reg write_last;
  reg write_link_enable;
  reg [CELL_W-1:0] write_link_previous;
  reg write_hold;
  reg park_valid;
  reg [1:0] park_slot;
  wire [RXB_DATA_W-1:0] park_data;

  // Accounting request
  reg account_valid;
  reg [OWNER_W-1:0] account_owner;
  reg [ACC_OP_W-1:0] account_code;
  reg [ACLASS_W-1:0] account_class;
  reg [FRAME_CELLS_W-1:0] account_cells;
  reg [CELL_W-1:0] account_head;
  reg [CELL_W-1:0] account_tail;

  // Start-of-frame counter event, waiting for a free cycle
  reg receive_event_valid;

  // Header fields
  wire [MAC_W-1:0] header_destination;
  wire header_vlan;
  wire [VID_W-1:0] header_vlan_id;
  wire [ETYPE_W-1:0] header_ethertype;
  wire header_tagged;
  wire header_kind;
  wire header_pcf;
  wire [31:0] header_clock_high;
  wire [31:0] header_clock_low;

  // Lookup result fields
  wire lookup_mine = lookup_result_valid && (lookup_result_data[LKR_PORT_LSB+:PORT_W] == PORT);
  wire lookup_to_commit = lookup_mine && (commit_state == COMMIT_WAIT);
  wire lookup_to_receive = lookup_mine && !lookup_to_commit && (lookup_state == LOOKUP_WAIT);
  wire receive_is_directed = IS_HOST && receive_directed;
  wire receive_active = (receive_state == RECEIVE_DATA) || (receive_state == RECEIVE_END);
  wire local_result_now = receive_is_directed && receive_active && (lookup_state == LOOKUP_IDLE) &&
      ((receive_length >= OFS_ETYPE + 2) || receive_ended);

  reg [LKR_W-1:0] local_result;
  always @(*) begin
    local_result = {LKR_W{1'b0}};
    local_result[LKR_PORT_LSB+:PORT_W] = PORT;
    local_result[LKR_CLASS_LSB+:CLASS_W] = header_pcf ? CLASS_PCF : CLASS_BE;
    local_result[LKR_MASK_LSB+:PORT_MASK_W] = receive_host_mask & cfg_port_en;
  end

  wire receive_result = lookup_to_receive || local_result_now;
  wire [LKR_W-1:0] receive_result_data = lookup_to_receive ? lookup_result_data : local_result;
  wire [CLASS_W-1:0] receive_class = lookup_result[LKR_CLASS_LSB+:CLASS_W];
  wire receive_urgent = (lookup_state == LOOKUP_DONE) && !lookup_result[LKR_DROP_BIT] &&
      ((receive_class == CLASS_TT) || (receive_class == CLASS_PCF));
  wire receive_no_store = receive_giant || receive_truncated || receive_dropped || receive_ended;

  // Lookup request
  wire end_bad = (receive_error != RXERR_NONE) || receive_giant || (receive_length < RUNT_LIMIT);
  wire lookup_raise = (lookup_state == LOOKUP_IDLE) && receive_active && !receive_is_directed &&
      ((receive_length >= KEY_BYTES) || receive_ended) &&
      !(receive_ended && end_bad) && (commit_state != COMMIT_WAIT);

  assign lookup_request_valid = lookup_state == LOOKUP_REQUEST;
  assign lookup_request_data[LKQ_PORT_LSB+:PORT_W] = PORT;
  assign lookup_request_data[LKQ_DMAC_LSB+:MAC_W] = header_destination;
  assign lookup_request_data[LKQ_VID_LSB+:VID_W] = header_vlan_id;
  assign lookup_request_data[LKQ_VLAN_BIT] = header_vlan;
  assign lookup_request_data[LKQ_ETYPE_LSB+:ETYPE_W] = header_ethertype;
  assign lookup_request_data[LKQ_RTAG_BIT] = header_tagged;
  assign lookup_request_data[LKQ_KIND_BIT] = header_kind;
  assign lookup_request_data[LKQ_TS_LSB+:TIME_W] = receive_time;
  assign lookup_request_data[LKQ_ENDED_BIT] = lookup_ended;

  // Accounting request
  assign acc_req = account_valid;
  assign acc_op = account_code;
  assign acc_class = account_class;
  assign acc_cells = account_cells;
  assign acc_head = account_head;
  assign acc_tail = account_tail;

  wire account_done = account_valid && acc_done;
  wire account_ok = account_done && (acc_result == ACC_OK);
  wire account_deny = account_done && (acc_result == ACC_DENY);
  wire step_busy = account_valid && (account_owner == OWNER_STEP);
  wire step_ok = account_ok && (account_owner == OWNER_STEP);
  wire step_deny = account_deny && (account_owner == OWNER_STEP);
  wire receive_charge_ok = account_ok && (account_owner == OWNER_RECEIVE_CHARGE);
  wire receive_charge_deny = account_deny && (account_owner == OWNER_RECEIVE_CHARGE);
  assign commit_charge_ok = account_ok && (account_owner == OWNER_COMMIT_CHARGE);
  assign commit_charge_deny = account_deny && (account_owner == OWNER_COMMIT_CHARGE);
  assign commit_free_ok = account_ok && (account_owner == OWNER_COMMIT_FREE);

  // Write request
  assign wr_req = write_valid && !(write_hold && !receive_no_store);
  assign wr_addr = {write_cell, write_half};
  assign wr_data = WORD_QUEUE ? write_word : assembly_data;
  assign wr_tier = !write_last ? WR_TIER_NONE : receive_urgent ? WR_TIER_URGENT : WR_TIER_LAST;
  assign wr_link_en = write_link_enable;
  assign wr_link_prev = write_link_previous;
  wire write_done = write_valid && wr_gnt;

  // Beat acceptance
  // On a port that keeps one word, a word moves while its parked beat is
  // written in, and a beat that comes while the word waits is parked.
  wire move_now = assembly_full && !write_valid && !receive_step_needed;
  wire assembly_busy = !WORD_QUEUE && (write_valid || move_now);
  wire park_drain = park_valid && !write_valid;
  wire park_room = !park_valid || park_drain;
  wire start_ok = spare_valid || !sys_ready || !cfg_port_en[PORT];

  always @(*) begin
    case (receive_state)
      RECEIVE_IDLE:
      rx_queue_ready = rx_queue_flush || !beat_header || (!receive_event_valid && start_ok);
      RECEIVE_DATA:
      rx_queue_ready = rx_queue_flush || (!beat_header && (receive_no_store || ((!assembly_full || move_now) && park_room)));
      RECEIVE_DISCARD: rx_queue_ready = rx_queue_flush || !beat_header;
      default: rx_queue_ready = 1'b0;
    endcase
  end

  wire take = rx_queue_valid && rx_queue_ready;
  wire take_start = take && (receive_state == RECEIVE_IDLE) && beat_header && !rx_queue_flush;
  wire take_data = take && (receive_state == RECEIVE_DATA) && !rx_queue_flush;
  wire abort_now = (receive_state == RECEIVE_DATA) && (rx_queue_flush || (rx_queue_valid && beat_header));

  wire [RECEIVE_LENGTH_W-1:0] length_next = receive_length + {{(RECEIVE_LENGTH_W - 4) {1'b0}}, beat_bytes};
  wire over_length = length_next > MAX_FRAME_STORED;
  wire store_beat = take_data && !receive_no_store && !over_length;
  wire beat_write = take_data && !receive_no_store;
  wire [1:0] slot = move_now ? 2'd0 : assembly_count;
  wire [ASSEMBLY_WORD_W-1:0] slot_word = move_now ? assembly_word + 1'b1 : assembly_word;
  wire new_cell_beat = store_beat && (slot == 0) && !slot_word[0] && (slot_word != 0);

  // Transparent clock: subtract the receive time from the field in bytes
  // 28 to 35, split at the word boundary. Both halves are taken from the
  // registered header bytes, so no subtract follows the receive port. The
  // lower half is patched into the word being assembled one cycle after
  // its beat, and the upper half into the held first word one cycle
  // later, with the registered borrow.
  reg receive_clock_ready;
  reg clock_low_patch;
  wire clock_take = take_data && (receive_beat_count == 4) && header_pcf && !receive_no_store && !receive_clock_ready;
  wire [32:0] clock_low_difference = {1'b0, header_clock_low} - {1'b0, receive_time[31:0]};
  wire [31:0] clock_high_new = header_clock_high - receive_time[63:32] - {31'd0, clock_low_borrow};
  wire [31:0] clock_low_swapped = {
    clock_low_difference[7:0],
    clock_low_difference[15:8],
    clock_low_difference[23:16],
    clock_low_difference[31:24]
  };
  wire [31:0] clock_high_swapped = {
    clock_high_new[7:0], clock_high_new[15:8], clock_high_new[23:16], clock_high_new[31:24]
  };

  // Header parsing
  als_ingress_header u_header (
      .clk               (clk),
      .cfg_rtag_etype    (cfg_rtag_etype),
      .cfg_pcf_etype     (cfg_pcf_etype),
      .header_take       (take_data),
      .header_beat_count (receive_beat_count),
      .beat_data         (beat_data),
      .header_time       (receive_time),
      .header_destination(header_destination),
      .header_vlan       (header_vlan),
      .header_vlan_id    (header_vlan_id),
      .header_ethertype  (header_ethertype),
      .header_tagged     (header_tagged),
      .header_kind       (header_kind),
      .header_pcf        (header_pcf),
      .header_clock_high (header_clock_high),
      .header_clock_low  (header_clock_low),
      .header_commit     (take_header)
  );

  // Events that stop storing the frame
  wire stop_now = !receive_no_store && (abort_now || (take_data && over_length) ||
      (take_data && beat_end && (beat_error != RXERR_NONE)) ||
      (receive_result && receive_result_data[LKR_DROP_BIT]) || receive_charge_deny || step_deny);
  wire receive_halted = receive_giant || receive_truncated || receive_dropped || (receive_error != RXERR_NONE);
  wire halt_now = receive_halted || stop_now;
  wire step_retry = account_done && (acc_result == ACC_RETRY) && (account_owner == OWNER_STEP);
  wire keep_word = receive_link_pending && !move_now && ((assembly_count != 0) || store_beat);
  // A halt that comes after the last beat, when no stop is made, leaves a
  // word waiting for a step that is never asked for; that word is dropped
  wire step_abandon = receive_step_needed && receive_halted && !step_busy;

  // Commit side handoff
  wire lookup_handoff_ok = (lookup_state == LOOKUP_WAIT) || (lookup_state == LOOKUP_DONE) ||
      ((lookup_state == LOOKUP_IDLE) && end_bad);
  wire handoff = (receive_state == RECEIVE_END) && (commit_state == COMMIT_IDLE) && !assembly_full &&
      (assembly_count == 0) && !write_valid && !receive_step_needed && !local_result_now && lookup_handoff_ok &&
      !(account_valid && ((account_owner == OWNER_STEP) || (account_owner == OWNER_RECEIVE_CHARGE)));

  // Receive side
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      receive_state <= RECEIVE_IDLE;
      receive_head <= {CELL_W{1'b0}};
      receive_tail <= {CELL_W{1'b0}};
      receive_cells <= {FRAME_CELLS_W{1'b0}};
      receive_length <= {RECEIVE_LENGTH_W{1'b0}};
      receive_beat_count <= {BEAT_COUNT_W{1'b0}};
      receive_time <= {TIME_W{1'b0}};
      receive_directed <= 1'b0;
      receive_host_mask <= {PORT_MASK_W{1'b0}};
      receive_ended <= 1'b0;
      receive_error <= RXERR_NONE;
      receive_giant <= 1'b0;
      receive_truncated <= 1'b0;
      receive_truncated_class <= CLASS_BE;
      receive_dropped <= 1'b0;
      receive_account_class <= ACLASS_PRE;
      receive_charge_pending <= 1'b0;
      lookup_state <= LOOKUP_IDLE;
      lookup_result <= {LKR_W{1'b0}};
      lookup_ended <= 1'b0;
      receive_step_needed <= 1'b0;
      receive_link_pending <= 1'b0;
      receive_link_previous <= {CELL_W{1'b0}};
      spare_cell <= {CELL_W{1'b0}};
      spare_valid <= 1'b0;
      assembly_count <= 2'd0;
      assembly_full <= 1'b0;
      assembly_last <= 1'b0;
      assembly_word <= {ASSEMBLY_WORD_W{1'b0}};
      write_valid <= 1'b0;
      write_cell <= {CELL_W{1'b0}};
      write_half <= 1'b0;
      write_last <= 1'b0;
      write_link_enable <= 1'b0;
      write_link_previous <= {CELL_W{1'b0}};
      write_hold <= 1'b0;
      park_valid <= 1'b0;
      park_slot <= 2'd0;
      clock_low_patch <= 1'b0;
      clock_high_patch <= 1'b0;
      receive_event_valid <= 1'b0;
      account_valid <= 1'b0;
      account_owner <= OWNER_REFILL;
      account_code <= ACC_STEP;
      account_class <= ACLASS_PRE;
      account_cells <= {FRAME_CELLS_W{1'b0}};
      account_head <= {CELL_W{1'b0}};
      account_tail <= {CELL_W{1'b0}};
    end else begin
      // frame start
      if (take_start) begin
        if (!sys_ready) begin
          receive_state <= RECEIVE_DISCARD;
        end else if (!cfg_port_en[PORT]) begin
          receive_state <= RECEIVE_DISCARD;
          receive_event_valid <= 1'b1;
        end else begin
          receive_state <= RECEIVE_DATA;
          receive_head <= spare_cell;
          receive_tail <= spare_cell;
          spare_valid <= 1'b0;
          receive_cells <= 1;
          receive_length <= {RECEIVE_LENGTH_W{1'b0}};
          receive_beat_count <= {BEAT_COUNT_W{1'b0}};
          receive_time <= IS_HOST ? tb_local : beat_data;
          receive_directed <= IS_HOST && beat_data[HRX_DIRECTED_BIT];
          receive_host_mask <= beat_data[HRX_MASK_LSB+:PORT_MASK_W];
          receive_ended <= 1'b0;
          receive_error <= RXERR_NONE;
          receive_giant <= 1'b0;
          receive_truncated <= 1'b0;
          receive_dropped <= 1'b0;
          receive_account_class <= ACLASS_PRE;
          receive_charge_pending <= 1'b0;
          lookup_state <= LOOKUP_IDLE;
          receive_step_needed <= 1'b0;
          receive_link_pending <= 1'b0;
          assembly_count <= 2'd0;
          assembly_full <= 1'b0;
          assembly_last <= 1'b0;
          assembly_word <= {ASSEMBLY_WORD_W{1'b0}};
        end
      end
      if (receive_event_valid && !commit_event_taken) begin
        receive_event_valid <= 1'b0;
      end

      // discarded frame
      if ((receive_state == RECEIVE_DISCARD) && ((take && beat_end) || rx_queue_flush ||
          (rx_queue_valid && beat_header))) begin
        receive_state <= RECEIVE_IDLE;
      end

      // data beats and header parsing
      if (take_data) begin
        receive_length <= over_length ? receive_length : length_next;
        if (receive_beat_count != {BEAT_COUNT_W{1'b1}}) begin
          receive_beat_count <= receive_beat_count + 1'b1;
        end
        if (over_length) begin
          receive_giant <= 1'b1;
        end
        if (beat_end) begin
          receive_ended <= 1'b1;
          receive_error <= beat_error;
          receive_state <= RECEIVE_END;
        end
      end
      if (abort_now) begin
        receive_ended <= 1'b1;
        receive_error <= RXERR_ABORT;
        receive_state <= RECEIVE_END;
      end

      // lookup request and result
      if (lookup_raise) begin
        lookup_state <= LOOKUP_REQUEST;
        lookup_ended <= receive_ended;
      end
      if (lookup_request_valid && lookup_request_ready) begin
        lookup_state <= LOOKUP_WAIT;
      end
      if (receive_result) begin
        lookup_state  <= LOOKUP_DONE;
        lookup_result <= receive_result_data;
        if (receive_result_data[LKR_DROP_BIT]) begin
          receive_dropped <= 1'b1;
        end else begin
          receive_charge_pending <= 1'b1;
        end
      end

      // word assembly
      if (move_now) begin
        assembly_full  <= 1'b0;
        assembly_count <= 2'd0;
        assembly_word  <= assembly_word + 1'b1;
      end
      if (store_beat) begin
        assembly_count <= slot + 1'b1;
        assembly_full  <= (slot == 2'd3) || beat_end;
        assembly_last  <= beat_end;
        assembly_word  <= slot_word;
      end
      if (new_cell_beat) begin
        receive_step_needed <= 1'b1;
      end
      if (park_drain) begin
        park_valid <= 1'b0;
      end
      if (store_beat && assembly_busy) begin
        park_valid <= 1'b1;
        park_slot  <= slot;
      end

      // A stop keeps a started first word of a cell, whose write carries
      // the cell's link, and drops anything else not yet in the queue.
      if (stop_now && !step_busy) begin
        if (keep_word) begin
          assembly_full <= 1'b1;
          assembly_last <= 1'b1;
        end else begin
          assembly_full <= 1'b0;
          assembly_count <= 2'd0;
          receive_step_needed <= 1'b0;
          park_valid <= 1'b0;
        end
      end
      if ((step_retry && halt_now) || step_abandon) begin
        assembly_full <= 1'b0;
        assembly_count <= 2'd0;
        receive_step_needed <= 1'b0;
        park_valid <= 1'b0;
      end

      // write queue
      if (write_done) begin
        write_valid <= 1'b0;
      end
      if (move_now) begin
        write_valid <= 1'b1;
        write_cell <= receive_tail;
        write_half <= assembly_word[0];
        write_last <= assembly_last;
        write_link_enable <= receive_link_pending;
        write_link_previous <= receive_link_previous;
        write_hold <= (assembly_word == 0) && header_pcf && !assembly_last && !receive_clock_ready;
        receive_link_pending <= 1'b0;
      end
      clock_low_patch  <= clock_take;
      clock_high_patch <= clock_low_patch;
      if (clock_high_patch) begin
        write_hold <= 1'b0;
      end

      // accounting results
      if (account_done) begin
        account_valid <= 1'b0;
      end
      if (account_ok && (account_owner == OWNER_REFILL)) begin
        spare_cell  <= acc_cell;
        spare_valid <= 1'b1;
      end
      if (step_ok) begin
        receive_link_previous <= receive_tail;
        receive_tail <= spare_cell;
        receive_cells <= receive_cells + 1'b1;
        spare_cell <= acc_cell;
        receive_link_pending <= 1'b1;
        receive_step_needed <= 1'b0;
        if (halt_now && !assembly_full) begin
          assembly_full <= 1'b1;
          assembly_last <= 1'b1;
        end
      end
      if (step_deny) begin
        receive_truncated <= 1'b1;
        receive_truncated_class <= account_class[CLASS_W-1:0];
        receive_step_needed <= 1'b0;
        assembly_full <= 1'b0;
        assembly_count <= 2'd0;
        park_valid <= 1'b0;
      end
      if (receive_charge_ok) begin
        receive_account_class  <= account_class;
        receive_charge_pending <= 1'b0;
      end
      if (receive_charge_deny) begin
        receive_truncated <= 1'b1;
        receive_truncated_class <= account_class[CLASS_W-1:0];
        receive_charge_pending <= 1'b0;
      end

      // next accounting request; the commit side goes first
      if (!account_valid) begin
        if (commit_state == COMMIT_CHARGE) begin
          account_valid <= 1'b1;
          account_owner <= OWNER_COMMIT_CHARGE;
          account_code  <= ACC_CHARGE;
          account_class <= {1'b0, commit_class};
          account_cells <= commit_cells;
        end else if (commit_state == COMMIT_FREE) begin
          account_valid <= 1'b1;
          account_owner <= OWNER_COMMIT_FREE;
          account_code  <= ACC_FREE;
          account_class <= commit_account_class;
          account_cells <= commit_cells;
          account_head  <= commit_head;
          account_tail  <= commit_tail;
        end else if (receive_charge_pending && receive_active && !receive_truncated && !receive_dropped && !handoff) begin
          // A frame handed off in this cycle is charged by the commit
          // side, so charging it here as well would count its cells twice.
          account_valid <= 1'b1;
          account_owner <= OWNER_RECEIVE_CHARGE;
          account_code  <= ACC_CHARGE;
          account_class <= {1'b0, receive_class};
          account_cells <= receive_cells;
        end else if (!spare_valid) begin
          account_valid <= 1'b1;
          account_owner <= OWNER_REFILL;
          account_code  <= ACC_STEP;
          account_class <= ACLASS_PRE;
        end else if (receive_step_needed && !receive_halted && !receive_charge_pending) begin
          account_valid <= 1'b1;
          account_owner <= OWNER_STEP;
          account_code  <= ACC_STEP;
          account_class <= receive_account_class;
        end
      end

      // frame passes to the commit side
      if (handoff) begin
        receive_state <= RECEIVE_IDLE;
        lookup_state <= LOOKUP_IDLE;
        receive_charge_pending <= 1'b0;
      end
    end
  end

  // Word data and the transparent clock sums. Each is written before it
  // is read, so they are not reset.
  always @(posedge clk) begin
    if (park_drain) begin
      assembly_data[park_slot*RXB_DATA_W+:RXB_DATA_W] <= park_data;
    end
    // The data registers are written without the length check, which
    // only decides whether the beat counts.
    if (beat_write && !assembly_busy) begin
      assembly_data[slot*RXB_DATA_W+:RXB_DATA_W] <= beat_data;
    end

    // A parked beat 4 is patched in the park, since the first word still
    // waits in the assembly register.
    if (clock_low_patch) begin
      if (!(park_valid && !park_drain)) begin
        assembly_data[31:0] <= clock_low_swapped;
      end
      clock_low_borrow <= clock_low_difference[32];
    end
    if (move_now && WORD_QUEUE) begin
      write_word <= assembly_data;
    end
    if (clock_high_patch) begin
      if (WORD_QUEUE) begin
        write_word[255:224] <= clock_high_swapped;
      end else begin
        assembly_data[255:224] <= clock_high_swapped;
      end
    end
  end

  // Parked beat, on the ports that keep one word
  generate
    if (WORD_QUEUE) begin : g_no_park
      assign park_data = {RXB_DATA_W{1'b0}};
    end else begin : g_park
      reg [RXB_DATA_W-1:0] park_beat;
      always @(posedge clk) begin
        if (beat_write && assembly_busy) begin
          park_beat <= beat_data;
        end
        if (clock_low_patch && park_valid && !park_drain) begin
          park_beat[31:0] <= clock_low_swapped;
        end
      end
      assign park_data = park_beat;
    end
  endgenerate

  // Verdict known at the end of the frame
  reg verdict_bad;
  reg [CEV_CODE_W-1:0] verdict_code;
  always @(*) begin
    verdict_bad  = 1'b1;
    verdict_code = CEV_RX_ABORT;
    case (receive_error)
      RXERR_NONE: begin
        if (receive_giant) begin
          verdict_code = CEV_RX_GIANT;
        end else if (receive_length < RUNT_LIMIT) begin
          verdict_code = CEV_RX_RUNT;
        end else begin
          verdict_bad = 1'b0;
        end
      end
      RXERR_FCS: verdict_code = CEV_RX_FCS;
      RXERR_SYMBOL: verdict_code = CEV_RX_SYMBOL;
      RXERR_RUNT: verdict_code = CEV_RX_RUNT;
      RXERR_GIANT: verdict_code = CEV_RX_GIANT;
      default: verdict_code = CEV_RX_ABORT;
    endcase
  end

  // Frame to the commit stage
  assign take_frame = handoff;
  assign take_wait = (lookup_state == LOOKUP_WAIT) && !lookup_to_receive;
  assign take_lookup = lookup_to_receive ? lookup_result_data : lookup_result;
  assign take_head = receive_head;
  assign take_tail = receive_tail;
  assign take_cells = receive_cells;
  assign take_length = receive_length[LEN_W-1:0];
  assign take_account_class = receive_account_class;
  assign take_bad = verdict_bad;
  assign take_code = verdict_code;
  assign take_truncated = receive_truncated;
  assign take_truncated_class = receive_truncated_class;
  assign receive_event = receive_event_valid;


  // The synchronization unit's PCFs come with the field already prepared
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      receive_clock_ready <= 1'b0;
    end else if (take_start) begin
      receive_clock_ready <= IS_HOST && beat_data[HRX_TC_READY_BIT];
    end
  end

endmodule
