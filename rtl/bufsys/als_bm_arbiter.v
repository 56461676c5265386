// Buffer arbiter: grants one buffer access per cycle. A 40-slot calendar
// gives every port its line-rate share of writes and reads, and a latency
// tier above it serves last writes and first reads first (TT and PCF last
// writes and race first reads at its top). A 10G port's read slot yields
// only to the top of the tier. Slots whose owner is idle go to a 10G read
// that the top took a slot from, then round robin to any requester.
module als_bm_arbiter (
    clk,
    rst_n,
    wr_req,
    wr_tier,
    wr_link_en,
    rd_req,
    rd_first,
    rd_race,
    link_block,
    wr_gnt,
    rd_gnt,
    arbiter_valid,
    arbiter_read,
    arbiter_port
);


  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_bufsys.vh"

  input wire clk;
  input wire rst_n;
  input wire [ALL_PORTS-1:0] wr_req;
  input wire [ALL_PORTS*WR_TIER_W-1:0] wr_tier;
  input wire [ALL_PORTS-1:0] wr_link_en;
  input wire [ALL_PORTS-1:0] rd_req;
  input wire [ALL_PORTS-1:0] rd_first;
  input wire [ALL_PORTS-1:0] rd_race;
  input wire link_block;
  output reg [ALL_PORTS-1:0] wr_gnt;
  output reg [ALL_PORTS-1:0] rd_gnt;
  output reg arbiter_valid;
  output reg arbiter_read;
  output reg [PORT_W-1:0] arbiter_port;


  localparam integer CAL_LAST_SLOT = CAL_GROUP_SLOTS - 1;

  // Requesters 0 to 10 are port writes, 11 to 21 port reads
  reg     [          2:0] calendar_slot;
  reg     [          2:0] calendar_group;
  reg     [    REQ_W-1:0] round_robin_pointer;

  wire    [ALL_PORTS-1:0] wr_eligible = wr_req & ~(wr_link_en &{ALL_PORTS{link_block}});
  reg     [ALL_PORTS-1:0] wr_urgent;
  reg     [ALL_PORTS-1:0] wr_last;
  integer                 i;

  always @(*) begin
    for (i = 0; i < ALL_PORTS; i = i + 1) begin
      wr_urgent[i] = wr_eligible[i] && (wr_tier[i*WR_TIER_W+:WR_TIER_W] == WR_TIER_URGENT);
      wr_last[i]   = wr_eligible[i] && (wr_tier[i*WR_TIER_W+:WR_TIER_W] == WR_TIER_LAST);
    end
  end

  wire [REQUESTERS-1:0] request_all = {rd_req, wr_eligible};
  wire [REQUESTERS-1:0] request_top = {rd_req & rd_first & rd_race, wr_urgent};
  wire [REQUESTERS-1:0] request_tier = {rd_req & rd_first & ~rd_race, wr_last};

  // Calendar owner: in every group of eight slots the two 10G ports own a
  // write and a read each, and two of the slower ports share the rest.
  reg  [    PORT_W-1:0] own_port;
  reg                   own_read;
  reg  [    PORT_W-1:0] own_slow_a;
  reg  [    PORT_W-1:0] own_slow_b;

  always @(*) begin
    if (calendar_group == CAL_GROUPS - 1) begin
      own_slow_a = HOST_PORT;
      own_slow_b = HOST_PORT;
    end else begin
      own_slow_a = {1'b0, calendar_group[1:0], 1'b0};
      own_slow_b = {1'b0, calendar_group[1:0], 1'b1};
    end
    own_read = calendar_slot[1];
    case ({
      calendar_slot[2], calendar_slot[0]
    })
      2'b00:   own_port = FIRST_XGMII_PORT;
      2'b01:   own_port = own_slow_a;
      2'b10:   own_port = FIRST_XGMII_PORT + 1;
      default: own_port = own_slow_b;
    endcase
  end

  wire [REQ_W-1:0] own_index = own_read ? own_port + ALL_PORTS : {1'b0, own_port};
  // Padded to every value of an index, which never passes the requesters
  wire [(1<<REQ_W)-1:0] request_slots = {{((1 << REQ_W) - REQUESTERS) {1'b0}}, request_all};
  wire own_wants = request_slots[own_index];

  // A 10G transmit FIFO drains one word per 9.2 cycles and its read slots
  // come every eight, so a slot lost to the lower tier in mid-frame can run
  // the FIFO dry. The owner keeps its read slot against the lower tier, and
  // one taken by the top of the tier is owed and repaid from an idle slot.
  wire fast_read_slot = own_read && !calendar_slot[0];
  wire fast_read_wants = fast_read_slot && own_wants;
  reg [XGMII_PORTS-1:0] fast_read_owed;
  wire [XGMII_PORTS-1:0] fast_owed_wants = fast_read_owed & rd_req[FIRST_XGMII_PORT+:XGMII_PORTS];
  wire [     REQ_W-1:0] fast_owed_index = fast_owed_wants[0] ? ALL_PORTS + FIRST_XGMII_PORT :
      ALL_PORTS + FIRST_XGMII_PORT + 1;

  // Round robin from the pointer
  function [REQ_W:0] round_robin_pick;
    input [REQUESTERS-1:0] request;
    input [REQ_W-1:0] pointer;
    reg [REQUESTERS-1:0] upper;
    integer k;
    reg found_upper;
    reg found_any;
    reg [REQ_W-1:0] pick_upper;
    reg [REQ_W-1:0] pick_lowest;
    begin
      found_upper = 1'b0;
      found_any   = 1'b0;
      pick_upper  = {REQ_W{1'b0}};
      pick_lowest = {REQ_W{1'b0}};
      for (k = REQUESTERS - 1; k >= 0; k = k - 1) begin
        upper[k] = request[k] && (k >= pointer);
        if (upper[k]) begin
          found_upper = 1'b1;
          pick_upper  = k[REQ_W-1:0];
        end
        if (request[k]) begin
          found_any   = 1'b1;
          pick_lowest = k[REQ_W-1:0];
        end
      end
      round_robin_pick = {found_any, found_upper ? pick_upper : pick_lowest};
    end
  endfunction

  wire [REQ_W:0] pick_top = round_robin_pick(request_top, round_robin_pointer);
  wire [REQ_W:0] pick_tier = round_robin_pick(request_tier, round_robin_pointer);
  wire [REQ_W:0] pick_any = round_robin_pick(request_all, round_robin_pointer);

  // the top of the tier took a 10G read slot from its owner
  wire [XGMII_PORTS-1:0] fast_slot_taken = {XGMII_PORTS{fast_read_wants && pick_top[REQ_W]}} &
      {calendar_slot[2], !calendar_slot[2]};

  reg [REQ_W-1:0] grant_index;
  reg grant_valid;
  reg grant_moves_pointer;

  always @(*) begin
    grant_valid = 1'b1;
    grant_moves_pointer = 1'b1;
    if (pick_top[REQ_W]) begin
      grant_index = pick_top[REQ_W-1:0];
    end else if (fast_read_wants) begin
      grant_index = own_index;
      grant_moves_pointer = 1'b0;
    end else if (pick_tier[REQ_W]) begin
      grant_index = pick_tier[REQ_W-1:0];
    end else if (own_wants) begin
      grant_index = own_index;
      grant_moves_pointer = 1'b0;
    end else if (|fast_owed_wants) begin
      grant_index = fast_owed_index;
      grant_moves_pointer = 1'b0;
    end else begin
      grant_index = pick_any[REQ_W-1:0];
      grant_valid = pick_any[REQ_W];
    end
  end

  always @(*) begin
    wr_gnt = {ALL_PORTS{1'b0}};
    rd_gnt = {ALL_PORTS{1'b0}};
    arbiter_valid = grant_valid;
    arbiter_read = grant_index >= ALL_PORTS;
    arbiter_port = arbiter_read ? grant_index[PORT_W-1:0] - ALL_PORTS[PORT_W-1:0] : grant_index[PORT_W-1:0];
    if (grant_valid) begin
      if (arbiter_read) begin
        rd_gnt[arbiter_port] = 1'b1;
      end else begin
        wr_gnt[arbiter_port] = 1'b1;
      end
    end
  end

  // Calendar and pointer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      calendar_slot  <= 3'd0;
      calendar_group <= 3'd0;
      round_robin_pointer    <= {REQ_W{1'b0}};
      fast_read_owed <= {XGMII_PORTS{1'b0}};
    end else begin
      // owed until the port's next read grant
      fast_read_owed <= (fast_read_owed | fast_slot_taken) & ~rd_gnt[FIRST_XGMII_PORT+:XGMII_PORTS];
      calendar_slot <= calendar_slot + 3'd1;
      if (calendar_slot == CAL_LAST_SLOT[2:0]) begin
        calendar_group <= (calendar_group == CAL_GROUPS - 1) ? 3'd0 : calendar_group + 3'd1;
      end
      if (grant_valid && grant_moves_pointer) begin
        round_robin_pointer <= (grant_index == REQUESTERS - 1) ? {REQ_W{1'b0}} : grant_index + 1'b1;
      end
    end
  end

endmodule
