// Buffer arbiter: grants one buffer access per cycle. A 40-slot calendar
// gives every port its line-rate share of writes and reads, and a latency
// tier above it serves last writes and first reads first (TT and PCF last
// writes and race first reads at its top). Slots whose owner is idle go
// round robin to any requester.
module als_bm_arb (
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
    gnt_valid,
    gnt_read,
    gnt_port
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
  output reg gnt_valid;
  output reg gnt_read;
  output reg [PORT_W-1:0] gnt_port;


  localparam integer CAL_LAST_SLOT = CAL_GROUP_SLOTS - 1;

  // Requesters 0 to 10 are port writes, 11 to 21 port reads
  reg     [          2:0] cal_slot;
  reg     [          2:0] cal_group;
  reg     [    REQ_W-1:0] rr_ptr;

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

  wire [REQUESTERS-1:0] req_all = {rd_req, wr_eligible};
  wire [REQUESTERS-1:0] req_top = {rd_req & rd_first & rd_race, wr_urgent};
  wire [REQUESTERS-1:0] req_tier = {rd_req & rd_first & ~rd_race, wr_last};

  // Calendar owner: in every group of eight slots the two 10G ports own a
  // write and a read each, and two of the slower ports share the rest.
  reg  [    PORT_W-1:0] own_port;
  reg                   own_read;
  reg  [    PORT_W-1:0] own_slow_a;
  reg  [    PORT_W-1:0] own_slow_b;

  always @(*) begin
    if (cal_group == CAL_GROUPS - 1) begin
      own_slow_a = HOST_PORT;
      own_slow_b = HOST_PORT;
    end else begin
      own_slow_a = {1'b0, cal_group[1:0], 1'b0};
      own_slow_b = {1'b0, cal_group[1:0], 1'b1};
    end
    own_read = cal_slot[1];
    case ({
      cal_slot[2], cal_slot[0]
    })
      2'b00:   own_port = FIRST_XGMII_PORT;
      2'b01:   own_port = own_slow_a;
      2'b10:   own_port = FIRST_XGMII_PORT + 1;
      default: own_port = own_slow_b;
    endcase
  end

  wire [REQ_W-1:0] own_index = own_read ? own_port + ALL_PORTS : {1'b0, own_port};
  wire             own_wants = req_all[own_index];

  // Round robin from the pointer
  function [REQ_W:0] rr_pick;
    input [REQUESTERS-1:0] req;
    input [REQ_W-1:0] ptr;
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
        upper[k] = req[k] && (k >= ptr);
        if (upper[k]) begin
          found_upper = 1'b1;
          pick_upper  = k[REQ_W-1:0];
        end
        if (req[k]) begin
          found_any   = 1'b1;
          pick_lowest = k[REQ_W-1:0];
        end
      end
      rr_pick = {found_any, found_upper ? pick_upper : pick_lowest};
    end
  endfunction

  wire [  REQ_W:0] pick_top = rr_pick(req_top, rr_ptr);
  wire [  REQ_W:0] pick_tier = rr_pick(req_tier, rr_ptr);
  wire [  REQ_W:0] pick_any = rr_pick(req_all, rr_ptr);

  reg  [REQ_W-1:0] grant_index;
  reg              grant_valid;
  reg              grant_moves_ptr;

  always @(*) begin
    grant_valid = 1'b1;
    grant_moves_ptr = 1'b1;
    if (pick_top[REQ_W]) begin
      grant_index = pick_top[REQ_W-1:0];
    end else if (pick_tier[REQ_W]) begin
      grant_index = pick_tier[REQ_W-1:0];
    end else if (own_wants) begin
      grant_index = own_index;
      grant_moves_ptr = 1'b0;
    end else begin
      grant_index = pick_any[REQ_W-1:0];
      grant_valid = pick_any[REQ_W];
    end
  end

  always @(*) begin
    wr_gnt = {ALL_PORTS{1'b0}};
    rd_gnt = {ALL_PORTS{1'b0}};
    gnt_valid = grant_valid;
    gnt_read = grant_index >= ALL_PORTS;
    gnt_port = gnt_read ? grant_index[PORT_W-1:0] - ALL_PORTS[PORT_W-1:0] : grant_index[PORT_W-1:0];
    if (grant_valid) begin
      if (gnt_read) begin
        rd_gnt[gnt_port] = 1'b1;
      end else begin
        wr_gnt[gnt_port] = 1'b1;
      end
    end
  end

  // Calendar and pointer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cal_slot  <= 3'd0;
      cal_group <= 3'd0;
      rr_ptr    <= {REQ_W{1'b0}};
    end else begin
      cal_slot <= cal_slot + 3'd1;
      if (cal_slot == CAL_LAST_SLOT[2:0]) begin
        cal_group <= (cal_group == CAL_GROUPS - 1) ? 3'd0 : cal_group + 3'd1;
      end
      if (grant_valid && grant_moves_ptr) begin
        rr_ptr <= (grant_index == REQUESTERS - 1) ? {REQ_W{1'b0}} : grant_index + 1'b1;
      end
    end
  end

endmodule
