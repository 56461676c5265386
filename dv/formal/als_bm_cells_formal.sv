// Formal harness of the buffer manager: cell accounting of the whole unit
// against a ghost state per cell
//
// The proof is k-induction, so it holds for a run of any length after
// reset. The invariants at the end place every cell, which makes the
// properties inductive.
module als_bm_cells_formal #(
    parameter CELL_ADDR_W = 2
) (
    input wire clk,
    input wire [1:0] want_refill,
    input wire [1:0] want_step,
    input wire [1:0] want_free,
    input wire [1:0] want_charge,
    input wire [1:0] want_commit,
    input wire [3:0] charge_class,
    input wire [3:0] commit_count,
    input wire want_read,
    input wire [CELL_ADDR_W-1:0] read_cell,
    input wire read_half,
    input wire eg_valid,
    input wire [CELL_ADDR_W-1:0] eg_head,
    input wire [1:0] eg_count,
    input wire rf_valid,
    input wire [CELL_ADDR_W-1:0] rf_head,
    input wire [1:0] rf_count
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_bufsys.vh"

  localparam TABLE_CELLS = 1 << CELL_ADDR_W;
  localparam WORD_ADDR_W = CELL_ADDR_W + 1;
  localparam FRAME_MAX = 3;
  localparam SIDES = 2;

  // Ghost cell states
  localparam [1:0] CELL_FREE = 2'd0;
  localparam [1:0] CELL_HELD = 2'd1;
  localparam [1:0] CELL_REFERENCED = 2'd2;

  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  wire rst_n = started;

  // Ports 8 and 9 (10G) build frames; the others stay idle
  function integer port_of;
    input integer side;
    begin
      port_of = FIRST_XGMII_PORT + side;
    end
  endfunction

  // Ingress side state
  reg [SIDES-1:0] asking;
  reg [ACC_OP_W-1:0] asking_op[0:SIDES-1];
  reg [CLASS_W-1:0] asking_class[0:SIDES-1];
  reg spare_valid[0:SIDES-1];
  reg [CELL_ADDR_W-1:0] spare_cell[0:SIDES-1];
  reg [1:0] frame_cells[0:SIDES-1];
  reg [CELL_ADDR_W-1:0] frame_cell[0:SIDES-1][0:FRAME_MAX-1];
  reg [CLASS_W-1:0] frame_class[0:SIDES-1];
  reg charged[0:SIDES-1];
  reg committing[0:SIDES-1];
  reg [1:0] committing_count[0:SIDES-1];
  reg link_pending[0:SIDES-1];
  reg [CELL_ADDR_W-1:0] link_from[0:SIDES-1];
  reg [CELL_ADDR_W-1:0] link_to[0:SIDES-1];
  reg reading;
  reg [CELL_ADDR_W-1:0] reading_cell;
  reg reading_half;

  reg [CELL_ADDR_W-1:0] frame_tail[0:SIDES-1];
  reg [TABLE_CELLS-1:0] frame_mask[0:SIDES-1];
  integer a;
  integer s;
  integer k;
  integer c;

  always @(*) begin
    for (a = 0; a < SIDES; a = a + 1) begin
      frame_tail[a] = frame_cell[a][frame_cells[a] == 2'd0 ? 0 : frame_cells[a] - 2'd1];
      frame_mask[a] = {TABLE_CELLS{1'b0}};
      for (k = 0; k < FRAME_MAX; k = k + 1) begin
        if (k < frame_cells[a]) begin
          frame_mask[a] = frame_mask[a] | ({{(TABLE_CELLS - 1) {1'b0}}, 1'b1} << frame_cell[a][k]);
        end
      end
    end
  end

  // Accounting requests, chaining writes and a reader on port 8
  reg [ALL_PORTS-1:0] acc_req;
  reg [ALL_PORTS*ACC_OP_W-1:0] acc_op;
  reg [ALL_PORTS*ACLASS_W-1:0] acc_class;
  reg [ALL_PORTS*FRAME_CELLS_W-1:0] acc_cells;
  reg [ALL_PORTS*CELL_ADDR_W-1:0] acc_head;
  reg [ALL_PORTS*CELL_ADDR_W-1:0] acc_tail;
  reg [ALL_PORTS-1:0] wr_req;
  reg [ALL_PORTS*WORD_ADDR_W-1:0] wr_addr;
  reg [ALL_PORTS-1:0] wr_link_en;
  reg [ALL_PORTS*CELL_ADDR_W-1:0] wr_link_prev;
  reg [ALL_PORTS-1:0] rd_req;
  reg [ALL_PORTS*CELL_ADDR_W-1:0] rd_cell;
  reg [ALL_PORTS-1:0] rd_half;

  always @(*) begin
    acc_req = {ALL_PORTS{1'b0}};
    acc_op = {ALL_PORTS * ACC_OP_W{1'b0}};
    acc_class = {ALL_PORTS * ACLASS_W{1'b0}};
    acc_cells = {ALL_PORTS * FRAME_CELLS_W{1'b0}};
    acc_head = {ALL_PORTS * CELL_ADDR_W{1'b0}};
    acc_tail = {ALL_PORTS * CELL_ADDR_W{1'b0}};
    wr_req = {ALL_PORTS{1'b0}};
    wr_addr = {ALL_PORTS * WORD_ADDR_W{1'b0}};
    wr_link_en = {ALL_PORTS{1'b0}};
    wr_link_prev = {ALL_PORTS * CELL_ADDR_W{1'b0}};
    rd_req = {ALL_PORTS{1'b0}};
    rd_cell = {ALL_PORTS * CELL_ADDR_W{1'b0}};
    rd_half = {ALL_PORTS{1'b0}};
    for (a = 0; a < SIDES; a = a + 1) begin
      acc_req[port_of(a)] = asking[a];
      acc_op[port_of(a)*ACC_OP_W+:ACC_OP_W] = asking_op[a];
      acc_class[port_of(a)*ACLASS_W+:ACLASS_W] = asking_op[a] == ACC_CHARGE ?
          {1'b0, asking_class[a]} : ACLASS_PRE;
      acc_cells[port_of(a)*FRAME_CELLS_W+:FRAME_CELLS_W] = {3'd0, frame_cells[a]};
      acc_head[port_of(a)*CELL_ADDR_W+:CELL_ADDR_W] = frame_cell[a][0];
      acc_tail[port_of(a)*CELL_ADDR_W+:CELL_ADDR_W] = frame_tail[a];
      wr_req[port_of(a)] = link_pending[a];
      wr_addr[port_of(a)*WORD_ADDR_W+:WORD_ADDR_W] = {link_to[a], 1'b0};
      wr_link_en[port_of(a)] = link_pending[a];
      wr_link_prev[port_of(a)*CELL_ADDR_W+:CELL_ADDR_W] = link_from[a];
    end
    rd_req[FIRST_XGMII_PORT] = reading;
    rd_cell[FIRST_XGMII_PORT*CELL_ADDR_W+:CELL_ADDR_W] = reading_cell;
    rd_half[FIRST_XGMII_PORT] = reading_half;
  end

  // Commits of both ports share the reference interface, port 8 first
  wire commit_side = !committing[0];
  wire commit_valid = committing[0] || committing[1];
  wire [REF_W-1:0] reference_data;
  assign reference_data[REF_HEAD_LSB+:CELL_W] = {{(CELL_W - CELL_ADDR_W) {1'b0}}, frame_cell[commit_side][0]};
  assign reference_data[REF_TAIL_LSB+:CELL_W] = {{(CELL_W - CELL_ADDR_W) {1'b0}}, frame_tail[commit_side]};
  assign reference_data[REF_NCELLS_LSB+:FRAME_CELLS_W] = {3'd0, frame_cells[commit_side]};
  assign reference_data[REF_CLASS_LSB+:CLASS_W] = frame_class[commit_side];
  assign reference_data[REF_COUNT_LSB+:REF_COUNT_W] = {3'd0, committing_count[commit_side]};

  wire [REL_W-1:0] egress_release_data = {3'd0, eg_count, {(CELL_W - CELL_ADDR_W) {1'b0}}, eg_head};
  wire [REL_W-1:0] filter_release_data = {3'd0, rf_count, {(CELL_W - CELL_ADDR_W) {1'b0}}, rf_head};

  wire [ALL_PORTS-1:0] wr_gnt;
  wire [ALL_PORTS-1:0] rd_gnt;
  wire [ALL_PORTS-1:0] acc_done;
  wire [ACC_RESULT_W-1:0] acc_result;
  wire [CELL_ADDR_W-1:0] acc_cell;
  wire reference_ready;
  wire filter_release_ready;
  wire egress_release_ready;
  wire rd_valid;
  wire [PORT_W-1:0] rd_port;
  wire rd_resp_half;
  wire [BUF_WORD_W-1:0] rd_data;
  wire [CELL_ADDR_W-1:0] rd_next;
  wire [CELL_COUNT_W-1:0] status_free_cells;
  wire [4*CELL_COUNT_W-1:0] status_class_cells;
  wire init_done;

  als_bm #(
      .CELL_ADDR_W(CELL_ADDR_W)
  ) u_bm (
      .clk           (clk),
      .rst_n         (rst_n),
      .wr_req        (wr_req),
      .wr_addr       (wr_addr),
      .wr_data       ({ALL_PORTS * BUF_WORD_W{1'b0}}),
      .wr_tier       ({ALL_PORTS * WR_TIER_W{1'b0}}),
      .wr_link_en    (wr_link_en),
      .wr_link_prev  (wr_link_prev),
      .wr_gnt        (wr_gnt),
      .acc_req       (acc_req),
      .acc_op        (acc_op),
      .acc_class     (acc_class),
      .acc_cells     (acc_cells),
      .acc_head      (acc_head),
      .acc_tail      (acc_tail),
      .acc_done      (acc_done),
      .acc_result    (acc_result),
      .acc_cell      (acc_cell),
      .cfg_quota     ({4{12'd4095}}),
      .cfg_rsv_tt    (12'd0),
      .cfg_rsv_pcf   (12'd0),
      .reference_valid     (commit_valid),
      .reference_ready     (reference_ready),
      .reference_data      (reference_data),
      .filter_release_valid  (rf_valid),
      .filter_release_ready  (filter_release_ready),
      .filter_release_data   (filter_release_data),
      .rd_req        (rd_req),
      .rd_cell       (rd_cell),
      .rd_half       (rd_half),
      .rd_first      ({ALL_PORTS{1'b0}}),
      .rd_race       ({ALL_PORTS{1'b0}}),
      .rd_gnt        (rd_gnt),
      .rd_valid      (rd_valid),
      .rd_port       (rd_port),
      .rd_resp_half  (rd_resp_half),
      .rd_data       (rd_data),
      .rd_next       (rd_next),
      .egress_release_valid  (eg_valid),
      .egress_release_ready  (egress_release_ready),
      .egress_release_data   (egress_release_data),
      .status_free_cells(status_free_cells),
      .status_class_cells(status_class_cells),
      .init_done     (init_done)
  );

  // Ghost state: per cell, and per committed head the references left
  // and the frame's cells, tail and class
  reg [1:0] cell_state[0:TABLE_CELLS-1];
  reg [TABLE_CELLS-1:0] live;
  reg [4:0] left[0:TABLE_CELLS-1];
  reg [TABLE_CELLS-1:0] head_cells[0:TABLE_CELLS-1];
  reg [CELL_ADDR_W-1:0] head_tail[0:TABLE_CELLS-1];
  reg [1:0] head_count[0:TABLE_CELLS-1];
  reg [CLASS_W-1:0] head_class[0:TABLE_CELLS-1];
  reg freeing;
  reg [CELL_ADDR_W-1:0] freeing_head;

  wire [SIDES-1:0] done;
  assign done[0] = acc_done[port_of(0)];
  assign done[1] = acc_done[port_of(1)];
  wire done_side = !done[0];
  wire ok = acc_result == ACC_OK;
  wire handed_out = done != 2'b00 && ok && asking_op[done_side] == ACC_STEP;
  wire dropped = done != 2'b00 && ok && asking_op[done_side] == ACC_FREE;

  wire ref_take = commit_valid && reference_ready;
  wire [CELL_ADDR_W-1:0] ref_head = frame_cell[commit_side][0];
  wire [1:0] ref_count = committing_count[commit_side];
  wire rf_take = rf_valid && filter_release_ready;
  wire eg_take = eg_valid && egress_release_ready;
  wire [CELL_ADDR_W-1:0] take_head = eg_take ? eg_head : rf_head;
  wire [4:0] take_count = {3'd0, eg_take ? eg_count : rf_count};
  wire take_last = (rf_take || eg_take) && left[take_head] == take_count;
  wire free_due = (ref_take && ref_count == 2'd0) || freeing;
  wire [CELL_ADDR_W-1:0] due_head = freeing ? freeing_head : ref_head;
  wire [TABLE_CELLS-1:0] due_cells = freeing ? head_cells[freeing_head] : frame_mask[commit_side];

  // The arbiter's pick is cut: a grant goes to any one asking requester,
  // and a chaining write only while link_block is low. The arbiter's own
  // proofs cover its order and bounds. The allocator's quota and reserve
  // tests are cut as well, because the pre-class reserves of the eleven
  // ports (28 cells) exceed four cells and no charge would pass.
  always @(*) begin
    if (rst_n && u_bm.u_arbiter.grant_valid) begin
      assume (u_bm.u_arbiter.grant_index < 2 * ALL_PORTS);
      assume (u_bm.u_arbiter.request_all[u_bm.u_arbiter.grant_index]);
    end
  end

  // Egress and filter release at least one reference still held and no
  // more
  always @(*) begin
    if (rst_n) begin
      assume (!eg_valid || (live[eg_head] && eg_count != 2'd0 && {3'd0, eg_count} <= left[eg_head]));
      assume (!rf_valid || (live[rf_head] && rf_count != 2'd0 && {3'd0, rf_count} <= left[rf_head]));
    end
  end

  reg [TABLE_CELLS-1:0] freed_now;
  reg [TABLE_CELLS-1:0] referenced_now;
  always @(*) begin
    freed_now = {TABLE_CELLS{1'b0}};
    if (dropped) begin
      freed_now = freed_now | frame_mask[done_side];
    end
    if (u_bm.release_free_valid) begin
      freed_now = freed_now | due_cells;
    end
    referenced_now = ref_take && ref_count != 2'd0 ? frame_mask[commit_side] : {TABLE_CELLS{1'b0}};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      asking <= {SIDES{1'b0}};
      reading <= 1'b0;
      reading_cell <= {CELL_ADDR_W{1'b0}};
      reading_half <= 1'b0;
      live <= {TABLE_CELLS{1'b0}};
      freeing <= 1'b0;
      freeing_head <= {CELL_ADDR_W{1'b0}};
      for (c = 0; c < TABLE_CELLS; c = c + 1) begin
        cell_state[c] <= CELL_FREE;
        left[c] <= 5'd0;
        head_cells[c] <= {TABLE_CELLS{1'b0}};
        head_tail[c] <= {CELL_ADDR_W{1'b0}};
        head_count[c] <= 2'd0;
        head_class[c] <= {CLASS_W{1'b0}};
      end
      for (s = 0; s < SIDES; s = s + 1) begin
        asking_op[s] <= ACC_STEP;
        asking_class[s] <= {CLASS_W{1'b0}};
        spare_valid[s] <= 1'b0;
        spare_cell[s] <= {CELL_ADDR_W{1'b0}};
        frame_cells[s] <= 2'd0;
        frame_class[s] <= {CLASS_W{1'b0}};
        charged[s] <= 1'b0;
        committing[s] <= 1'b0;
        committing_count[s] <= 2'd0;
        link_pending[s] <= 1'b0;
        link_from[s] <= {CELL_ADDR_W{1'b0}};
        link_to[s] <= {CELL_ADDR_W{1'b0}};
        for (k = 0; k < FRAME_MAX; k = k + 1) begin
          frame_cell[s][k] <= {CELL_ADDR_W{1'b0}};
        end
      end
    end else begin
      // Cell states
      for (c = 0; c < TABLE_CELLS; c = c + 1) begin
        if (freed_now[c]) begin
          cell_state[c] <= CELL_FREE;
        end
        if (referenced_now[c]) begin
          cell_state[c] <= CELL_REFERENCED;
        end
        if (handed_out && acc_cell == c) begin
          cell_state[c] <= CELL_HELD;
        end
      end

      // References
      freeing <= take_last;
      freeing_head <= take_head;
      if (ref_take) begin
        live[ref_head] <= ref_count != 2'd0;
        left[ref_head] <= {3'd0, ref_count};
        head_cells[ref_head] <= frame_mask[commit_side];
        head_tail[ref_head] <= frame_tail[commit_side];
        head_count[ref_head] <= frame_cells[commit_side];
        head_class[ref_head] <= frame_class[commit_side];
      end
      if (rf_take || eg_take) begin
        left[take_head] <= left[take_head] - take_count;
        if (take_last) begin
          live[take_head] <= 1'b0;
        end
      end

      // Egress reads of any cell, held until granted
      if (rd_gnt[FIRST_XGMII_PORT]) begin
        reading <= 1'b0;
      end
      if (!reading && want_read) begin
        reading <= 1'b1;
        reading_cell <= read_cell;
        reading_half <= read_half;
      end

      for (s = 0; s < SIDES; s = s + 1) begin
        if (wr_gnt[port_of(s)]) begin
          link_pending[s] <= 1'b0;
        end

        if (ref_take && commit_side == s) begin
          committing[s] <= 1'b0;
          charged[s] <= 1'b0;
          frame_cells[s] <= 2'd0;
        end

        // One operation at a time, held until its answer
        if (!asking[s] && !committing[s] && !link_pending[s]) begin
          if (want_refill[s] && !spare_valid[s]) begin
            asking[s] <= 1'b1;
            asking_op[s] <= ACC_STEP;
          end else if (want_step[s] && spare_valid[s] && frame_cells[s] != FRAME_MAX && !charged[s]) begin
            asking[s] <= 1'b1;
            asking_op[s] <= ACC_STEP;
          end else if (want_free[s] && frame_cells[s] != 2'd0 && !charged[s]) begin
            asking[s] <= 1'b1;
            asking_op[s] <= ACC_FREE;
          end else if (want_charge[s] && frame_cells[s] != 2'd0 && !charged[s]) begin
            asking[s] <= 1'b1;
            asking_op[s] <= ACC_CHARGE;
            asking_class[s] <= charge_class[2*s+:2];
          end else if (want_commit[s] && charged[s]) begin
            committing[s] <= 1'b1;
            committing_count[s] <= commit_count[2*s+:2];
          end
        end

        if (done[s]) begin
          asking[s] <= 1'b0;
          if (asking_op[s] == ACC_FREE) begin
            if (ok) begin
              frame_cells[s] <= 2'd0;
            end
          end else if (asking_op[s] == ACC_CHARGE) begin
            if (ok) begin
              charged[s] <= 1'b1;
              frame_class[s] <= asking_class[s];
            end
          end else if (ok && !spare_valid[s]) begin
            spare_valid[s] <= 1'b1;
            spare_cell[s] <= acc_cell;
          end else if (ok) begin
            // The spare joins the frame and the new cell is the spare
            frame_cell[s][frame_cells[s]] <= spare_cell[s];
            frame_cells[s] <= frame_cells[s] + 2'd1;
            spare_cell[s] <= acc_cell;
            if (frame_cells[s] != 2'd0) begin
              link_pending[s] <= 1'b1;
              link_from[s] <= frame_tail[s];
              link_to[s] <= spare_cell[s];
            end
          end
        end
      end
    end
  end

  // A cell is handed out only while free, and a freed cell was held by
  // the dropping port or referenced by the freed frame. The frame table
  // frees a frame exactly when its last reference is taken, so a free
  // never meets a count of zero.
  integer g;
  always @(posedge clk) begin
    if (rst_n) begin
      assert (!(done[0] && done[1]));
      if (handed_out) begin
        assert (cell_state[acc_cell] == CELL_FREE);
      end
      assert (u_bm.release_free_valid == free_due);
      if (u_bm.release_free_valid) begin
        assert (u_bm.release_free_head == due_head);
        if (freeing) begin
          assert (u_bm.release_free_tail == head_tail[freeing_head]);
          assert (u_bm.release_free_cells == {3'd0, head_count[freeing_head]});
        end
      end
      for (g = 0; g < TABLE_CELLS; g = g + 1) begin
        if (dropped && frame_mask[done_side][g]) begin
          assert (cell_state[g] == CELL_HELD);
        end
        if (u_bm.release_free_valid && due_cells[g]) begin
          assert (cell_state[g] == (freeing ? CELL_REFERENCED : CELL_HELD));
        end
      end
    end
  end

  // The free count equals the ghost count of free cells once no answer
  // and no free has come for three cycles, so no cell leaks and none is
  // counted twice
  reg [2:0] quiet;
  wire changed = done != 2'b00 || u_bm.release_free_valid;
  reg [CELL_COUNT_W-1:0] ghost_free;
  always @(*) begin
    ghost_free = {CELL_COUNT_W{1'b0}};
    for (c = 0; c < TABLE_CELLS; c = c + 1) begin
      ghost_free = ghost_free + {{(CELL_COUNT_W - 1) {1'b0}}, cell_state[c] == CELL_FREE};
    end
  end
  always @(posedge clk) begin
    if (!rst_n) begin
      quiet <= 3'd0;
    end else begin
      quiet <= changed ? 3'd0 : (quiet == 3'd7 ? quiet : quiet + 3'd1);
    end
  end
  always @(posedge clk) begin
    if (rst_n && quiet >= 3'd3) begin
      assert (status_free_cells == ghost_free);
    end
  end

  // Inductive invariants. Every cell sits in exactly one place: not yet
  // used, in the supply queue, on the free list, in a chain of the splice
  // queue, in a step's answer, held by a port, or in a frame of the frame
  // table. The free list and the chains are walked through the real link
  // table, so a lost or doubled link shows as a cell in no place or two.
`define ALS_BM_ALLOC u_bm.u_alloc
`define ALS_BM_LINKS u_bm.u_links
`define ALS_BM_LINK_READ u_bm.link_read_data
  `include "als_bm_free_places.svh"
`undef ALS_BM_ALLOC
`undef ALS_BM_LINKS
`undef ALS_BM_LINK_READ

  // Copy of the frame table
  reg [FT_W-1:0] entry[0:TABLE_CELLS-1];
  integer entry_index;
  always @(*) begin
    for (entry_index = 0; entry_index < TABLE_CELLS; entry_index = entry_index + 1) begin
      entry[entry_index] = u_bm.u_ftab.u_entries.g_flops.mem[entry_index];
    end
  end

  // Ports and a step's answer. A dropped chain is already in the splice
  // queue when its answer comes.
  reg [PLACES_W-1:0] port_places;
  reg [TABLE_CELLS-1:0] port_mask;
  reg port_ok;
  integer port_side;
  integer port_step;
  always @(*) begin
    port_places = {PLACES_W{1'b0}};
    port_mask = {TABLE_CELLS{1'b0}};
    port_ok = 1'b1;
    for (port_side = 0; port_side < SIDES; port_side = port_side + 1) begin
      if (spare_valid[port_side]) begin
        port_places = add_places(port_places, cell_bit(spare_cell[port_side]));
        port_mask = port_mask | cell_bit(spare_cell[port_side]);
      end
      for (port_step = 0; port_step < FRAME_MAX; port_step = port_step + 1) begin
        if (port_step < frame_cells[port_side] && !(dropped && done_side == port_side)) begin
          port_places = add_places(port_places, cell_bit(frame_cell[port_side][port_step]));
          port_mask = port_mask | cell_bit(frame_cell[port_side][port_step]);
        end
        if (port_step >= 1 && port_step < frame_cells[port_side] &&
            links[frame_cell[port_side][port_step-1]*CELL_ADDR_W+:CELL_ADDR_W] !=
            frame_cell[port_side][port_step] &&
            !(port_step == frame_cells[port_side] - 1 && (link_pending[port_side] ||
            (u_bm.access_link_write_s1 && u_bm.access_port_s1 == port_of(port_side))))) begin
          port_ok = 1'b0;
        end
      end
    end
  end
  wire [TABLE_CELLS-1:0] answer_mask = handed_out ? cell_bit(acc_cell) : {TABLE_CELLS{1'b0}};

  // Frames of the frame table
  reg [PLACES_W-1:0] frame_places;
  reg [TABLE_CELLS-1:0] frame_mask_all;
  reg [TABLE_CELLS-1:0] frame_walk_mask;
  reg [2:0] frame_walk_count;
  reg [CELL_ADDR_W-1:0] frame_walk;
  reg frame_ok;
  integer frame_head;
  integer frame_step;
  integer frame_bit;
  always @(*) begin
    frame_places = {PLACES_W{1'b0}};
    frame_mask_all = {TABLE_CELLS{1'b0}};
    frame_ok = 1'b1;
    for (frame_head = 0; frame_head < TABLE_CELLS; frame_head = frame_head + 1) begin
      frame_walk = frame_head;
      frame_walk_mask = {TABLE_CELLS{1'b0}};
      frame_walk_count = 3'd0;
      if (live[frame_head] || (freeing && freeing_head == frame_head)) begin
        frame_places = add_places(frame_places, head_cells[frame_head]);
        frame_mask_all = frame_mask_all | head_cells[frame_head];
        for (frame_step = 0; frame_step < FRAME_MAX; frame_step = frame_step + 1) begin
          if (frame_step < head_count[frame_head]) begin
            frame_walk_mask = frame_walk_mask | cell_bit(frame_walk);
            if (frame_step == head_count[frame_head] - 1 && frame_walk != head_tail[frame_head]) begin
              frame_ok = 1'b0;
            end
            frame_walk = links[frame_walk*CELL_ADDR_W+:CELL_ADDR_W];
          end
        end
        for (frame_bit = 0; frame_bit < TABLE_CELLS; frame_bit = frame_bit + 1) begin
          frame_walk_count = frame_walk_count + {2'd0, head_cells[frame_head][frame_bit]};
        end
        if (head_count[frame_head] == 2'd0 || frame_walk_mask != head_cells[frame_head] ||
            frame_walk_count != {1'b0, head_count[frame_head]}) begin
          frame_ok = 1'b0;
        end
      end
    end
  end

  wire [PLACES_W-1:0] places = add_places(sum_places(sum_places(supply_places, list_places),
      sum_places(sum_places(splice_places, port_places), frame_places)), answer_mask);
  wire [TABLE_CELLS-1:0] free_place = supply_mask | list_mask | splice_mask | answer_mask;
  wire [TABLE_CELLS-1:0] held_place = port_mask;
  wire [TABLE_CELLS-1:0] referenced_place = frame_mask_all;
  wire chains_ok = list_ok && splice_ok && port_ok && frame_ok;
  wire [CELL_COUNT_W-1:0] queued_free = TABLE_CELLS - u_bm.u_alloc.fresh_next +
      u_bm.u_alloc.supply_count + u_bm.u_alloc.list_length + splice_total;

  reg [2:0] dropped_count;
  integer dropped_index;
  always @(*) begin
    dropped_count = 3'd0;
    for (dropped_index = 0; dropped_index < TABLE_CELLS; dropped_index = dropped_index + 1) begin
      dropped_count = dropped_count + {2'd0, frame_mask[done_side][dropped_index]};
    end
  end

  reg one_place;
  reg states_ok;
  integer state_index;
  always @(*) begin
    one_place = 1'b1;
    states_ok = 1'b1;
    for (state_index = 0; state_index < TABLE_CELLS; state_index = state_index + 1) begin
      if (places[state_index*PLACE_W+:PLACE_W] != 1) one_place = 1'b0;
      if (cell_state[state_index] == 2'd3) states_ok = 1'b0;
      if ((cell_state[state_index] == CELL_REFERENCED) != referenced_place[state_index]) states_ok = 1'b0;
      if ((cell_state[state_index] == CELL_HELD) !=
          (held_place[state_index] || (dropped && frame_mask[done_side][state_index]))) begin
        states_ok = 1'b0;
      end
    end
  end

  // Ingress sides
  reg sides_ok;
  integer side_index;
  always @(*) begin
    sides_ok = 1'b1;
    for (side_index = 0; side_index < SIDES; side_index = side_index + 1) begin
      if (asking_op[side_index] == 2'd3) sides_ok = 1'b0;
      if (asking[side_index] && committing[side_index]) sides_ok = 1'b0;
      if (asking[side_index] && link_pending[side_index]) sides_ok = 1'b0;
      if (committing[side_index] && link_pending[side_index]) sides_ok = 1'b0;
      if (charged[side_index] && frame_cells[side_index] == 2'd0) sides_ok = 1'b0;
      if (committing[side_index] && !charged[side_index]) sides_ok = 1'b0;
      if (asking[side_index] && asking_op[side_index] != ACC_STEP &&
          (frame_cells[side_index] == 2'd0 || charged[side_index])) begin
        sides_ok = 1'b0;
      end
      if (asking[side_index] && asking_op[side_index] == ACC_STEP && spare_valid[side_index] &&
          (frame_cells[side_index] == FRAME_MAX || charged[side_index])) begin
        sides_ok = 1'b0;
      end
      if (link_pending[side_index] && (frame_cells[side_index] < 2'd2 ||
          link_from[side_index] != frame_cell[side_index][frame_cells[side_index]-2'd2] ||
          link_to[side_index] != frame_cell[side_index][frame_cells[side_index]-2'd1])) begin
        sides_ok = 1'b0;
      end
    end
  end

  // Frame table entries against the ghost references
  reg entries_ok;
  integer entry_head;
  always @(*) begin
    entries_ok = 1'b1;
    for (entry_head = 0; entry_head < TABLE_CELLS; entry_head = entry_head + 1) begin
      if (live[entry_head] || (freeing && freeing_head == entry_head)) begin
        if (entry[entry_head][FT_TAIL_LSB+:CELL_W] != {{(CELL_W - CELL_ADDR_W) {1'b0}}, head_tail[entry_head]} ||
            entry[entry_head][FT_CELLS_LSB+:FRAME_CELLS_W] != {3'd0, head_count[entry_head]} ||
            entry[entry_head][FT_CLASS_LSB+:CLASS_W] != head_class[entry_head]) begin
          entries_ok = 1'b0;
        end
      end
      if (live[entry_head]) begin
        if (left[entry_head] == 5'd0 || left[entry_head] > 5'd3) entries_ok = 1'b0;
        if (entry[entry_head][FT_COUNT_LSB+:REF_COUNT_W] != left[entry_head] +
            (u_bm.u_ftab.rmw_busy && u_bm.u_ftab.rmw_head == entry_head ? u_bm.u_ftab.rmw_subtract : 5'd0)) begin
          entries_ok = 1'b0;
        end
      end
    end
  end

  // Cells of the frame table's last free, for the pending free count
  reg [FRAME_CELLS_W-1:0] released_cells;
  always @(posedge clk) begin
    if (!rst_n) begin
      released_cells <= {FRAME_CELLS_W{1'b0}};
    end else begin
      released_cells <= u_bm.release_free_valid ? u_bm.release_free_cells : {FRAME_CELLS_W{1'b0}};
    end
  end

  wire [PENDING_W-1:0] answer_change = handed_out ? {PENDING_W{1'b1}} :
      dropped ? {{(PENDING_W - 2) {1'b0}}, frame_cells[done_side]} : {PENDING_W{1'b0}};
  wire [CELL_COUNT_W-1:0] counted_free = status_free_cells +
      {{(CELL_COUNT_W - PENDING_W) {u_bm.u_alloc.pending_free[PENDING_W-1]}}, u_bm.u_alloc.pending_free};
  wire operation_side = u_bm.u_alloc.operation_port == port_of(1);
  wire write_side = u_bm.access_port_s1 == port_of(1);
  wire [FT_W-1:0] rmw_entry = entry[u_bm.u_ftab.rmw_head];

  always @(posedge clk) begin
    if (rst_n) begin
      // Places and ghost states
      assert (chains_ok);
      assert (one_place);
      assert (states_ok);
      if (dropped) begin
        assert ((frame_mask[done_side] & ~(splice_mask | list_mask)) == {TABLE_CELLS{1'b0}});
        assert (dropped_count == {1'b0, frame_cells[done_side]});
      end

      // Counts and queue pointers of the allocator
      assert (counted_free == queued_free);
      assert (u_bm.u_alloc.pending_free == {{(PENDING_W - FRAME_CELLS_W) {1'b0}}, released_cells} + answer_change);
      assert (quiet == 3'd0 || released_cells == {FRAME_CELLS_W{1'b0}});
      assert (u_bm.u_alloc.fresh_next <= TABLE_CELLS);
      assert (u_bm.u_alloc.supply_count <= SUPPLY_DEPTH);
      assert (u_bm.u_alloc.supply_write == u_bm.u_alloc.supply_read + u_bm.u_alloc.supply_count[SUPPLY_W-1:0]);
      assert (u_bm.u_alloc.splice_count <= SPLICE_DEPTH - 1);
      assert (u_bm.u_alloc.splice_write == u_bm.u_alloc.splice_read + u_bm.u_alloc.splice_count[SPLICE_W-1:0]);
      assert (u_bm.u_alloc.list_length <= TABLE_CELLS);
      assert (!u_bm.u_alloc.pop_keep || u_bm.u_alloc.pop_pending);
      if (u_bm.u_alloc.pop_pending && u_bm.u_alloc.pop_keep) begin
        assert (u_bm.link_read_data == links[u_bm.u_alloc.list_head*CELL_ADDR_W+:CELL_ADDR_W]);
        assert (u_bm.u_alloc.list_length != 0);
      end

      // Operation in the allocator's decision stage and its answer
      assert ((acc_done & ~acc_req) == {ALL_PORTS{1'b0}});
      if (u_bm.u_alloc.operation_valid) begin
        assert (u_bm.u_alloc.operation_port == port_of(0) || u_bm.u_alloc.operation_port == port_of(1));
        assert (asking[operation_side]);
        assert (!done[operation_side]);
        assert (u_bm.u_alloc.operation_head == frame_cell[operation_side][0]);
        assert (u_bm.u_alloc.operation_tail == frame_tail[operation_side]);
        assert (u_bm.u_alloc.operation_cells == {3'd0, frame_cells[operation_side]});
        assert (u_bm.u_alloc.operation_free == (asking_op[operation_side] == ACC_FREE));
        assert (u_bm.u_alloc.operation_step_pre == (asking_op[operation_side] == ACC_STEP));
        assert (!u_bm.u_alloc.operation_step_class && !u_bm.u_alloc.operation_charge_pre);
        assert (u_bm.u_alloc.operation_charge_class == (asking_op[operation_side] == ACC_CHARGE));
        assert (u_bm.u_alloc.operation_effect_free == (asking_op[operation_side] == ACC_STEP ?
            {PENDING_W{1'b1}} : asking_op[operation_side] == ACC_FREE ?
            {{(PENDING_W - 2) {1'b0}}, frame_cells[operation_side]} : {PENDING_W{1'b0}}));
      end

      // Ingress sides and frame table entries
      assert (sides_ok);
      assert (entries_ok);
      if (u_bm.access_link_write_s1) begin
        assert (u_bm.access_port_s1 == port_of(0) || u_bm.access_port_s1 == port_of(1));
        assert (!link_pending[write_side] && !asking[write_side] && !committing[write_side]);
        assert (frame_cells[write_side] >= 2'd2);
        assert (u_bm.access_link_previous_s1 == frame_cell[write_side][frame_cells[write_side]-2'd2]);
        assert (u_bm.access_address_s1[WORD_ADDR_W-1:1] == frame_cell[write_side][frame_cells[write_side]-2'd1]);
      end

      if (freeing) begin
        assert (!live[freeing_head]);
        assert (u_bm.u_ftab.rmw_busy && u_bm.u_ftab.rmw_head == freeing_head);
        assert (entry[freeing_head][FT_COUNT_LSB+:REF_COUNT_W] == u_bm.u_ftab.rmw_subtract);
      end
      if (u_bm.u_ftab.rmw_busy) begin
        assert (live[u_bm.u_ftab.rmw_head] || freeing);
        assert (u_bm.u_ftab.rmw_subtract != 5'd0);
        assert (u_bm.u_ftab.entry_read_data == rmw_entry);
        assert (u_bm.u_alloc.splice_count <= SPLICE_DEPTH - 2);
      end
    end
  end

  // Cells referenced and freed once, to see them handed out again
  reg [TABLE_CELLS-1:0] ever_referenced;
  reg [TABLE_CELLS-1:0] ever_returned;
  always @(posedge clk) begin
    if (!rst_n) begin
      ever_referenced <= {TABLE_CELLS{1'b0}};
      ever_returned <= {TABLE_CELLS{1'b0}};
    end else begin
      ever_referenced <= ever_referenced | referenced_now;
      ever_returned <= ever_returned | (freed_now & (ever_referenced | referenced_now));
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover (ref_take && ref_count == 2'd3);
      cover (eg_take && rf_take == 1'b0 && take_last);
      cover (handed_out && ever_returned[acc_cell]);
    end
  end

endmodule
