// Buffer arbiter: grants one buffer access per cycle. A 40-slot calendar
// gives every port its line-rate share of writes and reads, and a latency
// tier above it serves last writes and first reads first (TT and PCF last
// writes and race first reads at its top). A 10G slot whose owner asks is
// never taken. The tier may take a 1G or host slot whose owner asks, and
// the taker then owes that slot and hands its own next slot to the owner.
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
    arbiter_port,
    arbiter_index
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
  // The granted requester: a port's write is its port number, its read
  // the port number plus ALL_PORTS
  output wire [REQ_W-1:0] arbiter_index;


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
  // write and a read each in the even slots, and two of the slower ports
  // share the odd ones. The owner of the next slot is decoded a cycle ahead
  // and registered, to keep the decode off the grant path.
  wire [2:0] next_slot = calendar_slot + 3'd1;
  wire [2:0] next_group = (calendar_slot != CAL_LAST_SLOT[2:0]) ? calendar_group :
      (calendar_group == CAL_GROUPS - 1) ? 3'd0 : calendar_group + 3'd1;
  reg [PORT_W-1:0] next_port;
  reg [PORT_W-1:0] next_slow_a;
  reg [PORT_W-1:0] next_slow_b;

  always @(*) begin
    if (next_group == CAL_GROUPS - 1) begin
      next_slow_a = HOST_PORT;
      next_slow_b = HOST_PORT;
    end else begin
      next_slow_a = {1'b0, next_group[1:0], 1'b0};
      next_slow_b = {1'b0, next_group[1:0], 1'b1};
    end
    case ({
      next_slot[2], next_slot[0]
    })
      2'b00:   next_port = FIRST_XGMII_PORT;
      2'b01:   next_port = next_slow_a;
      2'b10:   next_port = FIRST_XGMII_PORT + 1;
      default: next_port = next_slow_b;
    endcase
  end

  wire [REQ_W-1:0] next_index = next_slot[1] ? next_port + ALL_PORTS : {1'b0, next_port};
  reg  [REQ_W-1:0] own_index;
  reg              own_fast;

  // Padded to every value of an index, which never passes the requesters
  localparam REQUEST_SLOTS = 1 << REQ_W;
  localparam REQUEST_PAD = REQUEST_SLOTS - REQUESTERS;
  wire [REQUEST_SLOTS-1:0] request_slots = {{REQUEST_PAD{1'b0}}, request_all};
  wire [REQUEST_SLOTS-1:0] request_top_slots = {{REQUEST_PAD{1'b0}}, request_top};
  wire [REQUEST_SLOTS-1:0] request_tier_slots = {{REQUEST_PAD{1'b0}}, request_tier};
  wire own_wants = request_slots[own_index];
  wire own_top = request_top_slots[own_index];
  wire own_tier = request_tier_slots[own_index];

  // Debts: a requester that took a 1G or host slot from its asking owner
  // owes it its own next slot, and takes no other busy slot until then.
  reg [REQUESTERS-1:0] debt_valid;
  reg [REQUESTERS*REQ_W-1:0] debt_creditor;
  wire [REQUEST_SLOTS-1:0] debt_valid_slots = {{REQUEST_PAD{1'b0}}, debt_valid};
  wire [REQUEST_SLOTS*REQ_W-1:0] debt_creditor_slots = {
    {(REQUEST_PAD * REQ_W) {1'b0}}, debt_creditor
  };
  wire own_debt = debt_valid_slots[own_index];
  wire [REQ_W-1:0] own_creditor = debt_creditor_slots[own_index*REQ_W+:REQ_W];
  wire repay = own_debt && request_slots[own_creditor];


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

  // Who may take this slot from the tiers: anyone when its owner is idle,
  // nobody when it is a 10G slot whose owner asks, and otherwise only a
  // requester without a debt. Both picks are made at once and the owner's
  // request selects one late.
  wire [REQ_W:0] pick_top_open = round_robin_pick(request_top, round_robin_pointer);
  wire [REQ_W:0] pick_top_free = round_robin_pick(request_top & ~debt_valid, round_robin_pointer);
  wire [REQ_W:0] pick_tier_open = round_robin_pick(request_tier, round_robin_pointer);
  wire [REQ_W:0] pick_tier_free = round_robin_pick(request_tier & ~debt_valid, round_robin_pointer);
  wire [REQ_W:0] pick_any = round_robin_pick(request_all, round_robin_pointer);
  wire [REQ_W:0] pick_top = !own_wants ? pick_top_open : own_fast ? {(REQ_W + 1) {1'b0}} : pick_top_free;
  wire [REQ_W:0] pick_tier = !own_wants ? pick_tier_open : own_fast ? {(REQ_W + 1) {1'b0}} : pick_tier_free;

  reg [REQ_W-1:0] grant_index;
  reg grant_valid;
  reg grant_moves_pointer;
  reg grant_takes_slot;

  always @(*) begin
    grant_valid = 1'b1;
    grant_moves_pointer = 1'b1;
    grant_takes_slot = 1'b0;
    if (repay) begin
      grant_index = own_creditor;
      grant_moves_pointer = 1'b0;
    end else if (own_wants && (own_fast || own_top)) begin
      grant_index = own_index;
      grant_moves_pointer = 1'b0;
    end else if (pick_top[REQ_W]) begin
      grant_index = pick_top[REQ_W-1:0];
      grant_takes_slot = own_wants;
    end else if (own_wants && own_tier) begin
      grant_index = own_index;
      grant_moves_pointer = 1'b0;
    end else if (pick_tier[REQ_W]) begin
      grant_index = pick_tier[REQ_W-1:0];
      grant_takes_slot = own_wants;
    end else if (own_wants) begin
      grant_index = own_index;
      grant_moves_pointer = 1'b0;
    end else begin
      grant_index = pick_any[REQ_W-1:0];
      grant_valid = pick_any[REQ_W];
    end
  end

  // Each grant compares the index with its own constant, which is shorter
  // than decoding the port
  reg [REQ_W-1:0] grant_port;

  assign arbiter_index = grant_index;

  always @(*) begin
    arbiter_valid = grant_valid;
    arbiter_read = grant_index >= ALL_PORTS;
    arbiter_port = arbiter_read ? grant_index[PORT_W-1:0] - ALL_PORTS[PORT_W-1:0] : grant_index[PORT_W-1:0];
    for (i = 0; i < ALL_PORTS; i = i + 1) begin
      grant_port = i[REQ_W-1:0];
      wr_gnt[i]  = grant_valid && (grant_index == grant_port);
      rd_gnt[i]  = grant_valid && (grant_index == grant_port + ALL_PORTS[REQ_W-1:0]);
    end
  end

  // A debt ends at the debtor's own slot, repaid or not: a creditor that
  // no longer asks was served meanwhile.
  wire [REQUESTERS-1:0] own_select = {{(REQUESTERS - 1) {1'b0}}, 1'b1} << own_index;
  wire [REQUESTERS-1:0] taker_select = {{(REQUESTERS - 1) {1'b0}}, grant_takes_slot} << grant_index;

  // Calendar, pointer and debts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      calendar_slot <= 3'd0;
      calendar_group <= 3'd0;
      own_index <= FIRST_XGMII_PORT;
      own_fast <= 1'b1;
      round_robin_pointer <= {REQ_W{1'b0}};
      debt_valid <= {REQUESTERS{1'b0}};
      debt_creditor <= {(REQUESTERS * REQ_W) {1'b0}};
    end else begin
      calendar_slot <= next_slot;
      calendar_group <= next_group;
      own_index <= next_index;
      own_fast <= !next_slot[0];
      if (grant_valid && grant_moves_pointer) begin
        round_robin_pointer <= (grant_index == REQUESTERS - 1) ? {REQ_W{1'b0}} : grant_index + 1'b1;
      end
      debt_valid <= (debt_valid & ~own_select) | taker_select;
      for (i = 0; i < REQUESTERS; i = i + 1) begin
        if (taker_select[i]) begin
          debt_creditor[i*REQ_W+:REQ_W] <= own_index;
        end
      end
    end
  end

endmodule
