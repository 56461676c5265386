// Formal harness of the buffer arbiter: wait of every request against its
// calendar bound
module als_bm_arbiter_formal (
    input wire clk,
    input wire [10:0] wr_req,
    input wire [21:0] wr_tier,
    input wire [10:0] wr_link_en,
    input wire [10:0] rd_req,
    input wire [10:0] rd_first,
    input wire [10:0] rd_race
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_bufsys.vh"

  localparam AGE_W = 7;
  integer r;

  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  wire rst_n = started;

  wire [ALL_PORTS-1:0] wr_gnt;
  wire [ALL_PORTS-1:0] rd_gnt;
  wire arbiter_valid;
  wire arbiter_read;
  wire [PORT_W-1:0] arbiter_port;

  // A write that carries a link waits for link_block, which has a bound
  // of its own, so the splice queue is kept out of the way here
  als_bm_arbiter u_arbiter (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_req       (wr_req),
      .wr_tier      (wr_tier),
      .wr_link_en   (wr_link_en),
      .rd_req       (rd_req),
      .rd_first     (rd_first),
      .rd_race      (rd_race),
      .link_block   (1'b0),
      .wr_gnt       (wr_gnt),
      .rd_gnt       (rd_gnt),
      .arbiter_valid(arbiter_valid),
      .arbiter_read (arbiter_read),
      .arbiter_port (arbiter_port)
  );

  wire [REQUESTERS-1:0] request = {rd_req, wr_req};
  wire [REQUESTERS-1:0] granted = {rd_gnt, wr_gnt};
  reg [REQUESTERS-1:0] request_tier;
  always @(*) begin
    for (r = 0; r < ALL_PORTS; r = r + 1) begin
      request_tier[r] = wr_tier[2*r+:2] != WR_TIER_NONE;
      request_tier[ALL_PORTS+r] = rd_first[r];
    end
  end

  // Calendar owner, worked out from the cycle count since reset
  function [4:0] owner_of;
    input [5:0] position;
    reg [2:0] group;
    reg [3:0] port;
    begin
      group = position[5:3];
      if (!position[0]) port = position[2] ? 4'd9 : 4'd8;
      else if (group == 3'd4) port = 4'd10;
      else port = {group[1:0], position[2]};
      owner_of = position[1] ? {1'b0, port} + 5'd11 : {1'b0, port};
    end
  endfunction

  // Cycles back from a position to a requester's last own slot before it
  function [5:0] after_own;
    input [4:0] who;
    input [5:0] position;
    integer k;
    reg [6:0] behind;
    begin
      after_own = 6'd63;
      for (k = 40; k >= 1; k = k - 1) begin
        behind = {1'b0, position} + 7'd40 - k[6:0];
        if (behind >= 7'd40) behind = behind - 7'd40;
        if (owner_of(behind[5:0]) == who) after_own = k[5:0];
      end
    end
  endfunction

  reg [5:0] slot;
  always @(posedge clk) begin
    if (!rst_n) slot <= 6'd0;
    else slot <= (slot == 6'd39) ? 6'd0 : slot + 6'd1;
  end
  wire [4:0] owner = owner_of(slot);
  wire fast_slot = !slot[0];

  // Cycles from a position to a requester's next own slot, 0 in its own
  // slot
  function [5:0] until_own;
    input [4:0] who;
    input [5:0] position;
    integer k;
    reg [6:0] ahead;
    begin
      until_own = 6'd63;
      for (k = 39; k >= 0; k = k - 1) begin
        ahead = {1'b0, position} + k[6:0];
        if (ahead >= 7'd40) ahead = ahead - 7'd40;
        if (owner_of(ahead[5:0]) == who) until_own = k[5:0];
      end
    end
  endfunction

  // Ghost debts, kept from the grants seen: a requester granted a slow
  // slot whose owner asked and was not being repaid owes the owner until
  // its own next slot
  reg [REQUESTERS-1:0] debt;
  reg [REQUESTERS*5-1:0] creditor;
  reg [4:0] grant_index;
  reg grant_any;
  always @(*) begin
    grant_any = granted != {REQUESTERS{1'b0}};
    grant_index = 5'd0;
    for (r = 0; r < REQUESTERS; r = r + 1) begin
      if (granted[r]) grant_index = r[4:0];
    end
  end
  wire [31:0] request_wide = {10'd0, request};
  wire [31:0] debt_wide = {10'd0, debt};
  wire [159:0] creditor_wide = {50'd0, creditor};
  wire [4:0] owner_creditor = creditor_wide[owner*5+:5];
  wire repay_due = debt_wide[owner] && request_wide[owner_creditor];
  wire slot_taken = request_wide[owner] && !repay_due && grant_any && grant_index != owner;

  // A request is held until its grant, and it keeps its place in or out
  // of the tier (a last write may turn urgent)
  reg [REQUESTERS-1:0] pending;
  reg [REQUESTERS-1:0] pending_tier;
  always @(posedge clk) begin
    if (!rst_n) pending <= {REQUESTERS{1'b0}};
    else pending <= request & ~granted;
    pending_tier <= request_tier;
  end
  always @(*) begin
    if (rst_n) begin
      assume ((pending & ~request) == {REQUESTERS{1'b0}});
      assume ((pending & (request_tier ^ pending_tier)) == {REQUESTERS{1'b0}});
    end
  end
  wire [REQUESTERS-1:0] raised = request & ~pending;

  genvar gr;
  generate
    for (gr = 0; gr < REQUESTERS; gr = gr + 1) begin : g_debt
      localparam [4:0] INDEX = gr;
      always @(posedge clk) begin
        if (!rst_n) begin
          debt[gr] <= 1'b0;
          creditor[gr*5+:5] <= 5'd0;
        end else if (slot_taken && grant_index == INDEX) begin
          debt[gr] <= 1'b1;
          creditor[gr*5+:5] <= owner;
        end else if (owner == INDEX) begin
          debt[gr] <= 1'b0;
        end
      end
    end
  endgenerate

  // The arbiter's calendar and debts agree with the ghost ones
  always @(posedge clk) begin
    if (rst_n) begin
      assert (slot <= 6'd39);
      assert (u_arbiter.calendar_slot == slot[2:0] && u_arbiter.calendar_group == slot[5:3]);
      assert (u_arbiter.own_index == owner && u_arbiter.own_fast == fast_slot);
      assert (u_arbiter.debt_valid == debt);
      for (r = 0; r < REQUESTERS; r = r + 1) begin
        if (debt[r]) begin
          assert (u_arbiter.debt_creditor[r*5+:5] == creditor[r*5+:5]);
          assert (creditor[r*5+:5] < REQUESTERS && creditor[r*5+:5] != r[4:0]);
        end
      end
    end
  end

  // One requester, chosen freely once, is watched; the bounds below hold
  // for it whatever the others ask, so they hold for every requester
  reg [4:0] watched;
  always @(posedge clk) watched <= watched;
  always @(*) assume (watched < REQUESTERS);
  wire [3:0] watched_port = (watched >= ALL_PORTS) ? watched - ALL_PORTS : watched[3:0];
  wire watched_write = watched < ALL_PORTS;
  wire watched_fast = watched_port == FIRST_XGMII_PORT || watched_port == FIRST_XGMII_PORT + 1;
  wire watched_host = watched_port == HOST_PORT;

  // The 10G requesters and the others are proved in tasks of their own
`ifdef ALS_ARBITER_FAST
  always @(*) assume (watched_fast);
`else
  always @(*) assume (!watched_fast);
`endif

  wire watched_request = request_wide[watched];
  wire watched_granted = |(granted & ({{(REQUESTERS - 1) {1'b0}}, 1'b1} << watched));
  wire watched_raised = |(raised & ({{(REQUESTERS - 1) {1'b0}}, 1'b1} << watched));
  wire watched_tier = |(request_tier & ({{(REQUESTERS - 1) {1'b0}}, 1'b1} << watched));
  wire watched_debt = debt_wide[watched];
  wire [5:0] watched_until = until_own(watched, slot);
  wire watched_own = owner == watched;

  // Wait of its request, counted from the cycle it is raised to its
  // grant. The request is raised owing a slot or not; an owed own slot
  // passes to the creditor; a slot taken from it is owed by the taker.
  reg [AGE_W-1:0] age;
  reg owing;
  reg repaid;
  reg taken;
  reg [4:0] taker;
  wire owing_now = watched_raised ? watched_debt : owing;
  wire repaid_now = !watched_raised && repaid;
  wire taken_now = !watched_raised && taken;
  wire [5:0] taker_until = until_own(taker, slot);

  // The cycle, counted in age, of the own slot it waits for, or of the
  // taker's own slot once its slot was taken
  wire [5:0] slot_next = (slot == 6'd39) ? 6'd0 : slot + 6'd1;
  reg [6:0] debt_age;
  always @(posedge clk) begin
    if (slot_taken && grant_index == watched) debt_age <= 7'd1;
    else if (debt_age != 7'd127) debt_age <= debt_age + 7'd1;
  end

  reg [7:0] deadline;
  wire [7:0] deadline_now = watched_raised ? {2'b00, watched_until} : deadline;
  reg [6:0] since_update;
  wire take_now = !taken_now && watched_own && slot_taken;

  always @(posedge clk) begin
    if (!rst_n || !watched_request || watched_granted) begin
      age <= {AGE_W{1'b0}};
      owing <= 1'b0;
      repaid <= 1'b0;
      taken <= 1'b0;
      deadline <= 8'd0;
    end else begin
      if (age != {AGE_W{1'b1}}) age <= age + 1'b1;
      owing <= owing_now;
      repaid <= repaid_now || (watched_own && watched_debt);
      taken <= taken_now || take_now;
      since_update <= (take_now || watched_own || watched_raised) ? 7'd1 :
          (since_update == 7'd127 ? since_update : since_update + 7'd1);
      if (take_now) begin
        taker <= grant_index;
        deadline <= {1'b0, age} + {2'b00, until_own(grant_index, slot)};
      end else if (!taken_now && watched_own) begin
        deadline <= {1'b0, age} + 8'd1 + {2'b00, until_own(watched, slot_next)};
      end else begin
        deadline <= deadline_now;
      end
    end
  end

  // Port timing: a network port raises its next write at least 8 cycles
  // (10G) or 118 cycles (1G) after it raised the last write of a frame
  reg [AGE_W-1:0] since_last;
  always @(posedge clk) begin
    if (!rst_n) since_last <= {AGE_W{1'b1}};
    else if (watched_raised && watched_tier) since_last <= {AGE_W{1'b0}};
    else if (since_last != {AGE_W{1'b1}}) since_last <= since_last + 1'b1;
  end
  wire [AGE_W-1:0] gap = watched_fast ? 7'd8 : 7'd118;
  always @(*) begin
    if (rst_n && watched_write && !watched_host) assume (!watched_raised || since_last >= gap - 7'd1);
  end

  // Bounds of the wait, inclusive of the raise and grant cycles
  wire [AGE_W-1:0] bound = watched_fast ? (owing_now ? 7'd15 : 7'd8) :
      watched_host ? (owing_now ? 7'd77 : 7'd75) : (owing_now ? 7'd118 : 7'd79);

  // Deadlines: the next own slot while nothing is owed, the taker's own
  // slot once a slot was taken
  wire [7:0] own_deadline = {1'b0, age} + {2'b00, watched_until};
  wire [7:0] taker_deadline = {1'b0, age} + {2'b00, taker_until};
  wire [AGE_W-1:0] own_limit = watched_fast ? (owing_now ? (repaid_now ? 7'd14 : 7'd6) : 7'd7) :
      watched_host ? (owing_now ? (repaid_now ? 7'd37 : 7'd33) : 7'd35) :
      (owing_now ? (repaid_now ? 7'd78 : 7'd38) : 7'd39);

  always @(posedge clk) begin
    if (rst_n) begin
      assert (!watched_request || age < bound);
      if (watched_write && !watched_host) assert (!(watched_raised && watched_debt));
      if (watched_request && !taken_now) begin
        assert (own_deadline == deadline_now && deadline_now <= {1'b0, own_limit});
        if (!watched_raised) assert (since_update <= {1'b0, after_own(watched, slot)});
      end
      if (watched_request) assert (watched_debt == (owing_now && !repaid_now && !taken_now));
      if (watched_debt) assert (debt_age < {1'b0, after_own(watched, slot)} && (slot[0] ^ debt_age[0]));
      if (watched_request && watched_debt) assert (age < debt_age);
      if (watched_write && !watched_host) begin
        if (watched_request) assert (!owing_now && !repaid_now);
        if (watched_request && !watched_raised && watched_tier) assert ({1'b0, since_last} + 8'd1 == {1'b0, age});
        if (watched_debt) assert ({1'b0, since_last} + {2'b00, watched_until} <= (watched_fast ? 8'd6 : 8'd116));
      end
      if (watched_request && taken_now) begin
        assert (!watched_fast && debt_wide[taker] && creditor_wide[taker*5+:5] == watched);
        assert (taker_deadline == deadline_now && deadline_now < {1'b0, bound});
        assert (since_update <= {1'b0, after_own(taker, slot)});
      end
    end
  end

  // A 10G request raised while its port owes a slot waits beyond the
  // 8 cycles of an own slot
  always @(posedge clk) begin
    if (rst_n) begin
      cover (watched_granted && owing_now && !watched_write && age == 7'd8);
      cover (watched_granted && owing_now && age == 7'd14);
      cover (watched_granted && !owing_now && age == 7'd7);
    end
  end

endmodule
