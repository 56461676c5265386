// Buffer manager invariants and handshakes, bound into als_bm and als_bm_ftab.
`include "als_checker_arm.svh"

module als_bm_checker (
    input logic clk,
    input logic rst_n,
    input logic [10:0] acc_req,
    input logic [10:0] acc_done,
    input logic [1:0] acc_result,
    input logic [10:0] acc_cell,
    input logic [21:0] acc_op,
    input logic [32:0] acc_class,
    input logic [54:0] acc_cells,
    input logic [120:0] acc_head,
    input logic [120:0] acc_tail,
    input logic release_free_valid,
    input logic [10:0] release_free_head,
    input logic [10:0] release_free_tail,
    input logic [4:0] release_free_cells,
    input logic link_write_en,
    input logic [10:0] link_write_address,
    input logic [10:0] link_write_data,
    input logic splice_write_en,
    input logic [10:0] splice_write_address,
    input logic [11:0] free_cells,
    input logic [10:0] wr_req,
    input logic [10:0] wr_gnt,
    input logic [131:0] wr_addr,
    input logic [10:0] rd_req,
    input logic [10:0] rd_gnt,
    input logic [120:0] rd_cell,
    input logic [10:0] rd_half,
    input logic rd_valid,
    input logic reference_valid,
    input logic reference_ready,
    input logic [33:0] reference_data,
    input logic filter_release_valid,
    input logic filter_release_ready,
    input logic [15:0] filter_release_data,
    input logic egress_release_valid,
    input logic egress_release_ready,
    input logic [15:0] egress_release_data
);

  `ALS_ARM(clk, rst_n)

  localparam int CELLS = 2048;
  localparam int ACC_STEP = 0;
  localparam int ACC_FREE = 2;
  localparam int ACC_OK = 0;

  // Shadow of the links of cells in use, and which cells are in use
  logic [10:0] shadow_link[CELLS];
  logic [CELLS-1:0] in_use;
  int in_use_count;

  logic alloc_now;
  logic [10:0] free_port;
  logic chain_bad;
  logic [CELLS-1:0] in_use_next;
  int in_use_count_next;
  // The allocator answers a cycle after it decides, and its free count
  // is resolved a cycle after that, so the count is compared with the
  // cells in use one cycle back, the operation answered then included
  int answer_delta;
  int in_use_answered;

  // A link written in this cycle already counts
  function automatic logic [10:0] next_link(logic [10:0] from_cell);
    if (link_write_en && link_write_address == from_cell) return link_write_data;
    return shadow_link[from_cell];
  endfunction

  always_comb begin
    automatic logic [10:0] walk_cell;
    automatic int cells;
    in_use_next = in_use;
    in_use_count_next = in_use_count;
    chain_bad = 1'b0;
    alloc_now = 1'b0;
    answer_delta = 0;
    for (int p = 0; p < 11; p++) begin
      if (acc_done[p] && acc_result == ACC_OK && acc_op[p*2+:2] == ACC_STEP) begin
        alloc_now = 1'b1;
      end
      if (acc_done[p] && acc_result == ACC_OK && acc_op[p*2+:2] == ACC_FREE) begin
        walk_cell = acc_head[p*11+:11];
        cells = acc_cells[p*5+:5];
        for (int k = 0; k < cells; k++) begin
          if ($isunknown(walk_cell) || !in_use_next[walk_cell]) chain_bad = 1'b1;
          in_use_next[walk_cell] = 1'b0;
          if (k == cells - 1 && walk_cell !== acc_tail[p*11+:11]) chain_bad = 1'b1;
          walk_cell = next_link(walk_cell);
        end
        in_use_count_next -= cells;
        answer_delta -= cells;
      end
    end
    if (release_free_valid) begin
      walk_cell = release_free_head;
      cells = release_free_cells;
      for (int k = 0; k < cells; k++) begin
        if ($isunknown(walk_cell) || !in_use_next[walk_cell]) chain_bad = 1'b1;
        in_use_next[walk_cell] = 1'b0;
        if (k == cells - 1 && walk_cell !== release_free_tail) chain_bad = 1'b1;
        walk_cell = next_link(walk_cell);
      end
      in_use_count_next -= cells;
    end
    if (alloc_now) begin
      in_use_next[acc_cell] = 1'b1;
      in_use_count_next += 1;
      answer_delta += 1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_use <= '0;
      in_use_count <= 0;
      in_use_answered <= 0;
    end else begin
      in_use <= in_use_next;
      in_use_count <= in_use_count_next;
      in_use_answered <= in_use_count + answer_delta;
    end
  end

  always_ff @(posedge clk) begin
    if (link_write_en) shadow_link[link_write_address] <= link_write_data;
  end

  // Ownership of cells
  a_alloc_free_cell :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) alloc_now |-> !in_use[acc_cell]);
  a_chain_in_use :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) !chain_bad);
  a_splice_free_cell :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) splice_write_en |-> !in_use[splice_write_address]);
  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) in_use_answered == CELLS - free_cells);
  a_chain_link_in_use :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) link_write_en |-> in_use[link_write_address]);

  // Cells of committed frames that hold references, as in the formal
  // proof of the whole unit. A commit takes cells in use that no frame
  // references, a dropped chain holds no referenced cell, and the frame
  // table frees the referenced cells of a frame after its last release
  // or the unreferenced cells of a commit with no copy.
  logic [CELLS-1:0] referenced;
  logic [CELLS-1:0] referenced_next;
  logic commit_bad;
  logic drop_bad;
  logic release_bad;
  wire commit_take = reference_valid && reference_ready;
  wire commit_unreferenced = commit_take && reference_data[33:29] == 5'd0;

  always_comb begin
    automatic logic [10:0] walk_cell;
    referenced_next = referenced;
    commit_bad = 1'b0;
    drop_bad = 1'b0;
    release_bad = 1'b0;
    for (int p = 0; p < 11; p++) begin
      if (acc_done[p] && acc_result == ACC_OK && acc_op[p*2+:2] == ACC_FREE) begin
        walk_cell = acc_head[p*11+:11];
        for (int k = 0; k < acc_cells[p*5+:5]; k++) begin
          if (!$isunknown(walk_cell) && referenced[walk_cell]) drop_bad = 1'b1;
          walk_cell = next_link(walk_cell);
        end
      end
    end
    if (release_free_valid) begin
      walk_cell = release_free_head;
      for (int k = 0; k < release_free_cells; k++) begin
        if ($isunknown(walk_cell) || referenced[walk_cell] == commit_unreferenced) release_bad = 1'b1;
        else referenced_next[walk_cell] = 1'b0;
        walk_cell = next_link(walk_cell);
      end
    end
    if (commit_take && !commit_unreferenced) begin
      walk_cell = reference_data[10:0];
      for (int k = 0; k < reference_data[26:22]; k++) begin
        if ($isunknown(walk_cell) || !in_use[walk_cell] || referenced_next[walk_cell]) commit_bad = 1'b1;
        else referenced_next[walk_cell] = 1'b1;
        walk_cell = next_link(walk_cell);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) referenced <= '0;
    else referenced <= referenced_next;
  end

  a_commit_held :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) !commit_bad);
  a_drop_unreferenced :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) !drop_bad);
  a_free_referenced :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) !release_bad);

  // Grants
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) $onehot0({wr_gnt, rd_gnt}));
  a_write_grant_request :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) (wr_gnt & ~wr_req) == 0);
  a_read_grant_request :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) (rd_gnt & ~rd_req) == 0);
  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) (rd_gnt != 0) |-> ##3 rd_valid);

  // Handshakes
  a_ref_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      reference_valid && !reference_ready |=> reference_valid && $stable(
      reference_data
  ));
  a_rf_release_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      filter_release_valid && !filter_release_ready |=> filter_release_valid && $stable(
      filter_release_data
  ));
  a_eg_release_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      egress_release_valid && !egress_release_ready |=> egress_release_valid && $stable(
      egress_release_data
  ));

  for (genvar p = 0; p < 11; p++) begin : g_port
    a_read_hold :
    assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
        rd_req[p] && !rd_gnt[p] |=> rd_req[p] && $stable(
        rd_cell[p*11+:11]
    ) && $stable(
        rd_half[p]
    ));
    a_write_hold :
    assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
        wr_req[p] && !wr_gnt[p] |=> wr_req[p] && $stable(
        wr_addr[p*12+:12]
    ));
    a_access_hold :
    assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
        acc_req[p] && !acc_done[p] |=> acc_req[p] && $stable(
        acc_op[p*2+:2]
    ) && $stable(
        acc_class[p*3+:3]
    ) && $stable(
        acc_cells[p*5+:5]
    ) && $stable(
        acc_head[p*11+:11]
    ) && $stable(
        acc_tail[p*11+:11]
    ));
    a_done_request :
    assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) acc_done[p] |-> acc_req[p]);
  end

endmodule

// Reference counts never go below zero
module als_bm_ftab_checker (
    input logic clk,
    input logic rst_n,
    input logic rmw_busy,
    input logic [4:0] entry_count,
    input logic [4:0] rmw_subtract
);

  `ALS_ARM(clk, rst_n)

  a_count_not_negative :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) rmw_busy |-> entry_count >= rmw_subtract);
  a_release_live_frame :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) rmw_busy |-> entry_count != 0);

endmodule

bind als_bm als_bm_checker u_bm_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .acc_req             (acc_req),
    .acc_done            (acc_done),
    .acc_result          (acc_result),
    .acc_cell            (acc_cell),
    .acc_op              (acc_op),
    .acc_class           (acc_class),
    .acc_cells           (acc_cells),
    .acc_head            (acc_head),
    .acc_tail            (acc_tail),
    .release_free_valid  (release_free_valid),
    .release_free_head   (release_free_head),
    .release_free_tail   (release_free_tail),
    .release_free_cells  (release_free_cells),
    .link_write_en       (access_link_write_s1),
    .link_write_address  (access_link_previous_s1),
    .link_write_data     (access_address_s1[11:1]),
    .splice_write_en     (splice_write_en),
    .splice_write_address(splice_write_address),
    .free_cells          (status_free_cells),
    .wr_req              (wr_req),
    .wr_gnt              (wr_gnt),
    .wr_addr             (wr_addr),
    .rd_req              (rd_req),
    .rd_gnt              (rd_gnt),
    .rd_cell             (rd_cell),
    .rd_half             (rd_half),
    .rd_valid            (rd_valid),
    .reference_valid           (reference_valid),
    .reference_ready           (reference_ready),
    .reference_data            (reference_data),
    .filter_release_valid        (filter_release_valid),
    .filter_release_ready        (filter_release_ready),
    .filter_release_data         (filter_release_data),
    .egress_release_valid        (egress_release_valid),
    .egress_release_ready        (egress_release_ready),
    .egress_release_data         (egress_release_data)
);

bind als_bm_ftab als_bm_ftab_checker u_ftab_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .rmw_busy    (rmw_busy),
    .entry_count (entry_count),
    .rmw_subtract(rmw_subtract)
);

// Calendar shares. The checker works out each slot's owner itself and
// keeps its own copy of the debts from the grants it sees.
module als_bm_arbiter_checker (
    input logic clk,
    input logic rst_n,
    input logic [2:0] calendar_slot,
    input logic [2:0] calendar_group,
    input logic [21:0] request_all,
    input logic [21:0] request_top,
    input logic [21:0] request_tier,
    input logic [10:0] wr_gnt,
    input logic [10:0] rd_gnt,
    input logic [10:0] wr_req,
    input logic [10:0] rd_req,
    input logic [21:0] wr_tier,
    input logic [10:0] rd_first,
    input logic [10:0] wr_link_en,
    input logic link_block
);
  `ALS_ARM(clk, rst_n)

  localparam int REQUESTERS = 22;
  // A 1G requester's own slots are 40 cycles apart, so it repays within 39
  localparam int REPAY_BOUND = 39;

  int owner;
  logic fast_slot;
  logic granted;
  int grant;
  logic repay_due;
  logic slot_taken;
  logic [REQUESTERS-1:0] debt;
  int creditor[REQUESTERS];
  int lost_age[REQUESTERS];

  always_comb begin
    automatic int port;
    fast_slot = !calendar_slot[0];
    if (fast_slot) port = calendar_slot[2] ? 9 : 8;
    else if (calendar_group == 3'd4) port = 10;
    else port = 2 * calendar_group + calendar_slot[2];
    owner   = calendar_slot[1] ? port + 11 : port;
    granted = (wr_gnt != 0) || (rd_gnt != 0);
    grant   = 0;
    for (int p = 0; p < 11; p++) begin
      if (wr_gnt[p]) grant = p;
      if (rd_gnt[p]) grant = p + 11;
    end
    repay_due  = debt[owner] && request_all[creditor[owner]];
    slot_taken = request_all[owner] && !repay_due && granted && grant != owner;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      debt <= '0;
      for (int r = 0; r < REQUESTERS; r++) begin
        creditor[r] <= 0;
        lost_age[r] <= 0;
      end
    end else begin
      debt[owner] <= 1'b0;
      if (slot_taken) begin
        debt[grant] <= 1'b1;
        creditor[grant] <= owner;
      end
      for (int r = 0; r < REQUESTERS; r++) begin
        if (!request_all[r] || (granted && grant == r)) lost_age[r] <= 0;
        else if (r == owner && slot_taken) lost_age[r] <= 1;
        else if (lost_age[r] != 0) lost_age[r] <= lost_age[r] + 1;
      end
    end
  end

  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) request_all != 0 |-> granted);
  a_repay :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) repay_due |-> granted && grant == creditor[owner]);
  a_fast_slot_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      fast_slot && request_all[owner] && !repay_due |-> granted && grant == owner);
  a_slow_slot_taker :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      slot_taken |-> !fast_slot && (request_top[grant] || request_tier[grant]) && !debt[grant]);
  a_top_ahead_of_taker :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      slot_taken && !request_top[grant] |-> (request_top & ~debt) == 0);
  for (genvar r = 0; r < REQUESTERS; r++) begin : g_requester
    a_repay_bound :
    assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) lost_age[r] <= REPAY_BOUND);
  end

  // Wait of each request from the cycle it is raised to its grant, as in
  // the formal proof of the arbiter. A request raised while its requester
  // owes a slot can lose the next own slot to the repay, so it has a
  // longer bound. A write held back by link_block has a bound of its own,
  // and a request that moves into or out of the tier while it waits, which
  // the unit testbench does on purpose, is not judged.
  function automatic int wait_bound(int requester, logic owed);
    int port = requester % 11;
    if (port == 8 || port == 9) return owed ? 15 : 8;
    if (port == 10) return owed ? 77 : 75;
    return owed ? 118 : 79;
  endfunction

  logic [REQUESTERS-1:0] request_raw;
  logic [REQUESTERS-1:0] request_in_tier;
  logic [REQUESTERS-1:0] granted_mask;
  logic [REQUESTERS-1:0] wait_pending;
  logic [REQUESTERS-1:0] wait_pending_tier;
  logic [REQUESTERS-1:0] wait_raised;
  logic [REQUESTERS-1:0] wait_owing;
  logic [REQUESTERS-1:0] wait_blocked;
  logic [REQUESTERS-1:0] link_held;
  int wait_age[REQUESTERS];

  always_comb begin
    for (int p = 0; p < 11; p++) begin
      request_in_tier[p] = wr_tier[2*p+:2] != 2'd0;
      request_in_tier[11+p] = rd_first[p];
    end
    request_raw  = {rd_req, wr_req};
    granted_mask = {rd_gnt, wr_gnt};
    wait_raised  = request_raw & ~wait_pending;
    link_held    = {11'd0, wr_link_en & {11{link_block}}};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_pending <= '0;
      wait_owing <= '0;
      wait_blocked <= '0;
      for (int r = 0; r < REQUESTERS; r++) wait_age[r] <= 0;
    end else begin
      wait_pending <= request_raw & ~granted_mask;
      wait_pending_tier <= request_in_tier;
      for (int r = 0; r < REQUESTERS; r++) begin
        if (!request_raw[r] || granted_mask[r]) wait_age[r] <= 0;
        else wait_age[r] <= wait_age[r] + 1;
        if (wait_raised[r]) begin
          wait_owing[r] <= debt[r];
          wait_blocked[r] <= link_held[r];
        end else if (link_held[r] ||
                     (wait_pending[r] && request_in_tier[r] != wait_pending_tier[r])) begin
          wait_blocked[r] <= 1'b1;
        end
      end
    end
  end

  for (genvar r = 0; r < REQUESTERS; r++) begin : g_wait
    wire owed_now = wait_raised[r] ? debt[r] : wait_owing[r];
    wire tier_moved = wait_pending[r] && request_in_tier[r] != wait_pending_tier[r];
    wire blocked_now = (!wait_raised[r] && wait_blocked[r]) || link_held[r] || tier_moved;
    a_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
        request_raw[r] && !blocked_now |-> wait_age[r] < wait_bound(r, owed_now));
  end
endmodule

bind als_bm_arbiter als_bm_arbiter_checker u_arbiter_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .calendar_slot (calendar_slot),
    .calendar_group(calendar_group),
    .request_all   (request_all),
    .request_top   (request_top),
    .request_tier  (request_tier),
    .wr_gnt        (wr_gnt),
    .rd_gnt        (rd_gnt),
    .wr_req        (wr_req),
    .rd_req        (rd_req),
    .wr_tier       (wr_tier),
    .rd_first      (rd_first),
    .wr_link_en    (wr_link_en),
    .link_block    (link_block)
);

// A request keeps its place in or out of the tier until its grant, which
// the arbiter proof assumes of the ports
module als_bm_request_checker (
    input logic clk,
    input logic rst_n,
    input logic request,
    input logic grant,
    input logic in_tier
);
  `ALS_ARM(clk, rst_n)

  logic pending;
  logic pending_tier;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= 1'b0;
      pending_tier <= 1'b0;
    end else begin
      pending <= request && !grant;
      pending_tier <= in_tier;
    end
  end

  a_tier_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) pending |-> in_tier == pending_tier);
endmodule

bind als_ingress_receive als_bm_request_checker u_write_request_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .request(wr_req),
    .grant  (wr_gnt),
    .in_tier(wr_tier != 2'd0)
);

bind als_egress_port als_bm_request_checker u_read_request_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .request(rd_req),
    .grant  (rd_gnt),
    .in_tier(rd_first)
);

// How long link_block holds back a write that carries a link, as in the
// formal proof of the splice queue: at most two cycles plus one for
// every ingress free answered while it is high
module als_bm_link_block_checker (
    input logic clk,
    input logic rst_n,
    input logic link_block,
    input logic [3:0] splice_count,
    input logic [10:0] acc_done,
    input logic [1:0] acc_result,
    input logic [21:0] acc_op
);
  `ALS_ARM(clk, rst_n)

  logic block_before;
  int block_cycles;
  int block_frees;
  int cycles_now;
  int frees_now;
  logic answered_free;

  always_comb begin
    answered_free = 1'b0;
    for (int p = 0; p < 11; p++) begin
      if (acc_done[p] && acc_result == 2'd0 && acc_op[2*p+:2] == 2'd2) answered_free = 1'b1;
    end
    cycles_now = block_before ? block_cycles + 1 : 1;
    frees_now  = (block_before ? block_frees : 0) + int'(answered_free);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_before <= 1'b0;
      block_cycles <= 0;
      block_frees <= 0;
    end else begin
      block_before <= link_block;
      block_cycles <= link_block ? cycles_now : 0;
      block_frees <= link_block ? frees_now : 0;
    end
  end

  a_splice_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) splice_count <= 4'd7);
  a_link_block_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      link_block |-> cycles_now <= frees_now + 2);
endmodule

bind als_bm_alloc als_bm_link_block_checker u_link_block_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .link_block  (link_block),
    .splice_count(splice_count),
    .acc_done    (acc_done),
    .acc_result  (acc_result),
    .acc_op      (acc_op)
);

// Free cells of the allocator, as in the formal proofs of the buffer
// manager. The free count with its pending change equals the cells not yet
// used, in the supply queue, on the free list and in the splice queue, and
// the pending change is the frame table's free of the cycle before plus
// the answer of this cycle.
module als_bm_free_checker #(
    parameter int CELL_ADDR_W = 11
) (
    input logic clk,
    input logic rst_n,
    input logic [11:0] free_cells,
    input logic [8:0] pending_free,
    input logic [CELL_ADDR_W:0] fresh_next,
    input logic [2:0] supply_count,
    input logic [1:0] supply_read,
    input logic [1:0] supply_write,
    input logic [11:0] list_length,
    input logic pop_pending,
    input logic pop_keep,
    input logic [3:0] splice_count,
    input logic [2:0] splice_read,
    input logic [2:0] splice_write,
    input logic [39:0] splice_cells,
    input logic release_free_valid,
    input logic [4:0] release_free_cells,
    input logic [10:0] acc_done,
    input logic [1:0] acc_result,
    input logic [21:0] acc_op,
    input logic [54:0] acc_cells,
    input logic [10:0] acc_req,
    input logic [11*CELL_ADDR_W-1:0] acc_head,
    input logic [11*CELL_ADDR_W-1:0] acc_tail,
    input logic operation_valid,
    input logic [3:0] operation_port,
    input logic operation_free,
    input logic [CELL_ADDR_W-1:0] operation_head,
    input logic [CELL_ADDR_W-1:0] operation_tail,
    input logic [4:0] operation_cells
);
  `ALS_ARM(clk, rst_n)

  localparam int CELLS = 1 << CELL_ADDR_W;

  int queued;
  int answer_change;
  logic [4:0] released_cells;

  always_comb begin
    queued = CELLS - int'(fresh_next) + int'(supply_count) + int'(list_length);
    for (int i = 0; i < 8; i++) begin
      if (i < int'(splice_count)) queued += int'(splice_cells[((int'(splice_read) + i) % 8)*5+:5]);
    end
    answer_change = 0;
    for (int p = 0; p < 11; p++) begin
      if (acc_done[p] && acc_result == 2'd0 && acc_op[2*p+:2] == 2'd0) answer_change = -1;
      if (acc_done[p] && acc_result == 2'd0 && acc_op[2*p+:2] == 2'd2) answer_change = int'(acc_cells[5*p+:5]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) released_cells <= 5'd0;
    else released_cells <= release_free_valid ? release_free_cells : 5'd0;
  end

  a_free_queued :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      int'(free_cells) + int'($signed(pending_free)) == queued);
  a_pending_free :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      int'($signed(pending_free)) == int'(released_cells) + answer_change);
  a_supply_pointers :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      supply_count <= 3'd4 && supply_write == supply_read + supply_count[1:0]);
  a_splice_pointers :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      splice_write == splice_read + splice_count[2:0]);
  a_list_length :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      int'(list_length) <= CELLS && int'(fresh_next) <= CELLS && (!pop_keep || pop_pending && list_length != 0));

  // The decided operation is still the request of its port
  a_operation_request :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      operation_valid |-> operation_port < 4'd11 && acc_req[operation_port] && !acc_done[operation_port] &&
      operation_free == (acc_op[2*operation_port+:2] == 2'd2) &&
      operation_head == acc_head[CELL_ADDR_W*operation_port+:CELL_ADDR_W] &&
      operation_tail == acc_tail[CELL_ADDR_W*operation_port+:CELL_ADDR_W] &&
      operation_cells == acc_cells[5*operation_port+:5]);

endmodule

bind als_bm_alloc als_bm_free_checker #(
    .CELL_ADDR_W(CELL_ADDR_W)
) u_free_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .free_cells        (free_cells),
    .pending_free      (pending_free),
    .fresh_next        (fresh_next),
    .supply_count      (supply_count),
    .supply_read       (supply_read),
    .supply_write      (supply_write),
    .list_length       (list_length),
    .pop_pending       (pop_pending),
    .pop_keep          (pop_keep),
    .splice_count      (splice_count),
    .splice_read       (splice_read),
    .splice_write      (splice_write),
    .splice_cells      ({
      splice_cells[7],
      splice_cells[6],
      splice_cells[5],
      splice_cells[4],
      splice_cells[3],
      splice_cells[2],
      splice_cells[1],
      splice_cells[0]
    }),
    .release_free_valid(release_free_valid),
    .release_free_cells(release_free_cells),
    .acc_done          (acc_done),
    .acc_result        (acc_result),
    .acc_op            (acc_op),
    .acc_cells         (acc_cells),
    .acc_req           (acc_req),
    .acc_head          (acc_head),
    .acc_tail          (acc_tail),
    .operation_valid   (operation_valid),
    .operation_port    (operation_port),
    .operation_free    (operation_free),
    .operation_head    (operation_head),
    .operation_tail    (operation_tail),
    .operation_cells   (operation_cells)
);

// Line-rate bounds of the port FIFOs: no transmit FIFO runs dry inside a
// frame and no receive FIFO is full when a beat is due. They are bound from
// here rather than from the port checkers because they hold only with the
// buffer calendar behind the port; the port unit tests, which starve and
// fill the FIFOs on purpose, do not compile this file.
module als_port_line_rate_checker (
    input logic clk,
    input logic rst_n,
    input logic fault
);
  `ALS_ARM(clk, rst_n)

  a_line_rate :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) !fault);
endmodule

bind als_mac_tx_1g als_port_line_rate_checker u_tx_dry_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .fault(drop && !cut_request)
);

bind als_mac_tx_10g als_port_line_rate_checker u_tx_dry_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .fault(drop)
);

bind als_mac_rx_pack als_port_line_rate_checker u_rx_full_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .fault(beat_wanted && !wr_ready && !wr_flush)
);

// Reference counts as in the formal proof of the frame table: a frame is
// freed exactly when its last reference is taken, with the fields of its
// commit, and the commit stage and egress keep to the rules the proof
// assumes
module als_bm_ftab_reference_checker #(
    parameter int CELL_ADDR_W = 11
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   reference_valid,
    input logic                   reference_ready,
    input logic [           33:0] reference_data,
    input logic                   filter_release_valid,
    input logic                   filter_release_ready,
    input logic [           15:0] filter_release_data,
    input logic                   egress_release_valid,
    input logic                   egress_release_ready,
    input logic [           15:0] egress_release_data,
    input logic                   release_free_valid,
    input logic [CELL_ADDR_W-1:0] release_free_head,
    input logic [CELL_ADDR_W-1:0] release_free_tail,
    input logic [            4:0] release_free_cells,
    input logic [            1:0] release_free_class,
    input logic                   rmw_busy,
    input logic [CELL_ADDR_W-1:0] rmw_head,
    input logic [            4:0] rmw_subtract,
    input logic [           22:0] entry_read_data,
    input logic [            3:0] splice_count
);

  `ALS_ARM(clk, rst_n)

  localparam int HEADS = 1 << CELL_ADDR_W;

  wire [CELL_ADDR_W-1:0] ref_head = reference_data[CELL_ADDR_W-1:0];
  wire [4:0] ref_count = reference_data[33:29];
  wire [CELL_ADDR_W-1:0] rf_head = filter_release_data[CELL_ADDR_W-1:0];
  wire [4:0] rf_count = filter_release_data[15:11];
  wire [CELL_ADDR_W-1:0] eg_head = egress_release_data[CELL_ADDR_W-1:0];
  wire [4:0] eg_count = egress_release_data[15:11];

  // References left per head and the fields of each commit
  logic live[HEADS];
  logic [4:0] left[HEADS];
  logic [CELL_ADDR_W-1:0] tail[HEADS];
  logic [4:0] cells[HEADS];
  logic [1:0] frame_class[HEADS];
  logic freeing;
  logic [CELL_ADDR_W-1:0] freeing_head;

  wire ref_take = reference_valid && reference_ready;
  wire rf_take = filter_release_valid && filter_release_ready;
  wire eg_take = egress_release_valid && egress_release_ready;
  wire [CELL_ADDR_W-1:0] take_head = eg_take ? eg_head : rf_head;
  wire [4:0] take_count = eg_take ? eg_count : rf_count;
  wire take_last = (rf_take || eg_take) && left[take_head] == take_count;
  wire free_due = (ref_take && ref_count == 5'd0) || freeing;
  wire [CELL_ADDR_W-1:0] due_head = freeing ? freeing_head : ref_head;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (live[h]) begin
        live[h] <= 1'b0;
        left[h] <= 5'd0;
      end
      freeing <= 1'b0;
    end else begin
      freeing <= take_last;
      freeing_head <= take_head;
      if (ref_take && ref_count != 5'd0) begin
        live[ref_head] <= 1'b1;
        left[ref_head] <= ref_count;
      end
      if (ref_take) begin
        tail[ref_head] <= reference_data[11+:CELL_ADDR_W];
        cells[ref_head] <= reference_data[26:22];
        frame_class[ref_head] <= reference_data[28:27];
      end
      if (rf_take || eg_take) begin
        left[take_head] <= left[take_head] - take_count;
        if (take_last) live[take_head] <= 1'b0;
      end
    end
  end

  a_ftab_commit_new :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      ref_take |-> !live[ref_head] && !(freeing && freeing_head == ref_head));
  a_ftab_filter_release_held :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      rf_take |-> live[rf_head] && rf_count != 5'd0 && rf_count <= left[rf_head]);
  a_ftab_egress_release_held :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      eg_take |-> live[eg_head] && eg_count != 5'd0 && eg_count <= left[eg_head]);
  a_ftab_free_when_due :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      release_free_valid == free_due && (!release_free_valid || release_free_head == due_head));
  a_ftab_entry_read :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      rmw_busy |-> entry_read_data[22:18] == left[rmw_head] + rmw_subtract &&
      entry_read_data[CELL_ADDR_W-1:0] == tail[rmw_head] && entry_read_data[15:11] == cells[rmw_head] &&
      entry_read_data[17:16] == frame_class[rmw_head]);
  a_ftab_splice_room :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) rmw_busy |-> splice_count <= 4'd6);
  a_ftab_free_fields :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      freeing |-> release_free_tail == tail[freeing_head] &&
      release_free_cells == cells[freeing_head] && release_free_class == frame_class[freeing_head]);

endmodule

bind als_bm_ftab als_bm_ftab_reference_checker #(
    .CELL_ADDR_W(CELL_ADDR_W)
) u_ftab_reference_checker (
    .*
);

// Load of the latency tier for the tier load tests. It counts the cycles
// in which the top of the tier asks, its grants and the cycles of
// link_block. Each reset prints the counts since the one before, and so
// does the end of the run, so a line gives one test's figures.
module als_bm_tier_count (
    input logic clk,
    input logic rst_n,
    input logic [21:0] request_all,
    input logic [21:0] request_top,
    input logic [10:0] wr_gnt,
    input logic [10:0] rd_gnt,
    input logic link_block
);
  int   cycles = 0;
  int   busy = 0;
  int   top_asked = 0;
  int   top_granted = 0;
  int   blocked = 0;
  int   block_runs = 0;
  logic blocked_before = 1'b0;

  function automatic void report(string when);
    $display(
        "BUFFER TIER %s at %0t: %0d cycles, %0d with a request, top asked in %0d, %0d top grants, link_block in %0d cycles (%0d runs)",
        when, $time, cycles, busy, top_asked, top_granted, blocked, block_runs);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      if (cycles != 0) report("before reset");
      cycles <= 0;
      busy <= 0;
      top_asked <= 0;
      top_granted <= 0;
      blocked <= 0;
      block_runs <= 0;
    end else begin
      cycles <= cycles + 1;
      if (request_all != 0) busy <= busy + 1;
      if (request_top != 0) top_asked <= top_asked + 1;
      if ((request_top & {rd_gnt, wr_gnt}) != 0) top_granted <= top_granted + 1;
      if (link_block) blocked <= blocked + 1;
      if (link_block && !blocked_before) block_runs <= block_runs + 1;
    end
    blocked_before <= link_block;
  end

  final report("at the end");
endmodule

bind als_bm_arbiter als_bm_tier_count u_tier_count (
    .clk        (clk),
    .rst_n      (rst_n),
    .request_all(request_all),
    .request_top(request_top),
    .wr_gnt     (wr_gnt),
    .rd_gnt     (rd_gnt),
    .link_block (link_block)
);

// Splice queue occupancy for the tier load tests, the highest count and
// the cycles at the depth or one below, printed like the tier counts
module als_bm_splice_count #(
    parameter int DEPTH = 8
) (
    input logic clk,
    input logic rst_n,
    input logic [3:0] splice_count
);
  int cycles = 0;
  int highest = 0;
  int near_full = 0;

  function automatic void report(string when);
    $display(
        "SPLICE QUEUE %s at %0t: %0d cycles, highest count %0d of %0d, %0d cycles at %0d or more",
        when, $time, cycles, highest, DEPTH, near_full, DEPTH - 1);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      if (cycles != 0) report("before reset");
      cycles <= 0;
      highest <= 0;
      near_full <= 0;
    end else begin
      cycles <= cycles + 1;
      if (int'(splice_count) > highest) highest <= int'(splice_count);
      if (int'(splice_count) >= DEPTH - 1) near_full <= near_full + 1;
    end
  end

  final report("at the end");
endmodule

bind als_bm_ftab als_bm_splice_count u_splice_count (
    .clk         (clk),
    .rst_n       (rst_n),
    .splice_count(splice_count)
);
