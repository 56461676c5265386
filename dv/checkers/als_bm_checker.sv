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
    input logic ref_valid,
    input logic ref_ready,
    input logic [32:0] ref_data,
    input logic rf_rel_valid,
    input logic rf_rel_ready,
    input logic [14:0] rf_rel_data,
    input logic eg_rel_valid,
    input logic eg_rel_ready,
    input logic [14:0] eg_rel_data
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
      ref_valid && !ref_ready |=> ref_valid && $stable(
      ref_data
  ));
  a_rf_release_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      rf_rel_valid && !rf_rel_ready |=> rf_rel_valid && $stable(
      rf_rel_data
  ));
  a_eg_release_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      eg_rel_valid && !eg_rel_ready |=> eg_rel_valid && $stable(
      eg_rel_data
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
    .free_cells          (sts_free_cells),
    .wr_req              (wr_req),
    .wr_gnt              (wr_gnt),
    .wr_addr             (wr_addr),
    .rd_req              (rd_req),
    .rd_gnt              (rd_gnt),
    .rd_cell             (rd_cell),
    .rd_half             (rd_half),
    .rd_valid            (rd_valid),
    .ref_valid           (ref_valid),
    .ref_ready           (ref_ready),
    .ref_data            (ref_data),
    .rf_rel_valid        (rf_rel_valid),
    .rf_rel_ready        (rf_rel_ready),
    .rf_rel_data         (rf_rel_data),
    .eg_rel_valid        (eg_rel_valid),
    .eg_rel_ready        (eg_rel_ready),
    .eg_rel_data         (eg_rel_data)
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
    input logic [10:0] rd_gnt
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
    .rd_gnt        (rd_gnt)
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
    input logic                   ref_valid,
    input logic                   ref_ready,
    input logic [           33:0] ref_data,
    input logic                   rf_rel_valid,
    input logic                   rf_rel_ready,
    input logic [           15:0] rf_rel_data,
    input logic                   eg_rel_valid,
    input logic                   eg_rel_ready,
    input logic [           15:0] eg_rel_data,
    input logic                   release_free_valid,
    input logic [CELL_ADDR_W-1:0] release_free_head,
    input logic [CELL_ADDR_W-1:0] release_free_tail,
    input logic [            4:0] release_free_cells,
    input logic [            1:0] release_free_class
);

  `ALS_ARM(clk, rst_n)

  localparam int HEADS = 1 << CELL_ADDR_W;

  wire [CELL_ADDR_W-1:0] ref_head = ref_data[CELL_ADDR_W-1:0];
  wire [4:0] ref_count = ref_data[33:29];
  wire [CELL_ADDR_W-1:0] rf_head = rf_rel_data[CELL_ADDR_W-1:0];
  wire [4:0] rf_count = rf_rel_data[15:11];
  wire [CELL_ADDR_W-1:0] eg_head = eg_rel_data[CELL_ADDR_W-1:0];
  wire [4:0] eg_count = eg_rel_data[15:11];

  // References left per head and the fields of each commit
  logic live[HEADS];
  logic [4:0] left[HEADS];
  logic [CELL_ADDR_W-1:0] tail[HEADS];
  logic [4:0] cells[HEADS];
  logic [1:0] frame_class[HEADS];
  logic freeing;
  logic [CELL_ADDR_W-1:0] freeing_head;

  wire ref_take = ref_valid && ref_ready;
  wire rf_take = rf_rel_valid && rf_rel_ready;
  wire eg_take = eg_rel_valid && eg_rel_ready;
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
        tail[ref_head] <= ref_data[11+:CELL_ADDR_W];
        cells[ref_head] <= ref_data[26:22];
        frame_class[ref_head] <= ref_data[28:27];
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
