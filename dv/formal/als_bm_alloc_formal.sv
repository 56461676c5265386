// Formal harness of the cell allocator: two ingress ports build frames of
// up to three cells and free them, against a ghost flag per cell
module als_bm_alloc_formal #(
    parameter CELL_ADDR_W = 3
) (
    input wire clk,
    input wire [1:0] want_refill,
    input wire [1:0] want_step,
    input wire [1:0] want_free,
    input wire want_link,
    input wire link_read_busy,
    input wire [CELL_ADDR_W-1:0] other_read_address
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_bufsys.vh"

  localparam TABLE_CELLS = 1 << CELL_ADDR_W;
  localparam FRAME_MAX = 3;

  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  wire rst_n = started;

  // Ports 0 (1G) and 8 (10G) ask; the others stay idle
  function integer port_of;
    input integer side;
    begin
      port_of = side == 0 ? 0 : 8;
    end
  endfunction

  // Ingress side state per active port
  reg [1:0] asking;
  reg [ACC_OP_W-1:0] asking_op[0:1];
  reg spare_valid[0:1];
  reg [CELL_ADDR_W-1:0] spare_cell[0:1];
  reg [1:0] frame_cells[0:1];
  reg [CELL_ADDR_W-1:0] frame_cell[0:1][0:FRAME_MAX-1];
  reg link_pending[0:1];
  reg [CELL_ADDR_W-1:0] link_from[0:1];
  reg [CELL_ADDR_W-1:0] link_to[0:1];

  // Accounting requests
  reg [ALL_PORTS-1:0] acc_req;
  reg [ALL_PORTS*ACC_OP_W-1:0] acc_op;
  reg [ALL_PORTS*ACLASS_W-1:0] acc_class;
  reg [ALL_PORTS*FRAME_CELLS_W-1:0] acc_cells;
  reg [ALL_PORTS*CELL_ADDR_W-1:0] acc_head;
  reg [ALL_PORTS*CELL_ADDR_W-1:0] acc_tail;
  integer a;
  integer s;

  always @(*) begin
    acc_req = {ALL_PORTS{1'b0}};
    acc_op = {ALL_PORTS * ACC_OP_W{1'b0}};
    acc_class = {ALL_PORTS * ACLASS_W{1'b0}};
    acc_cells = {ALL_PORTS * FRAME_CELLS_W{1'b0}};
    acc_head = {ALL_PORTS * CELL_ADDR_W{1'b0}};
    acc_tail = {ALL_PORTS * CELL_ADDR_W{1'b0}};
    for (a = 0; a < 2; a = a + 1) begin
      acc_req[port_of(a)] = asking[a];
      acc_op[port_of(a)*ACC_OP_W+:ACC_OP_W] = asking_op[a];
      acc_class[port_of(a)*ACLASS_W+:ACLASS_W] = ACLASS_PRE;
      acc_cells[port_of(a)*FRAME_CELLS_W+:FRAME_CELLS_W] = {3'd0, frame_cells[a]};
      acc_head[port_of(a)*CELL_ADDR_W+:CELL_ADDR_W] = frame_cell[a][0];
      acc_tail[port_of(a)*CELL_ADDR_W+:CELL_ADDR_W] =
          frame_cell[a][frame_cells[a] == 2'd0 ? 0 : frame_cells[a] - 2'd1];
    end
  end

  wire [ALL_PORTS-1:0] acc_done;
  wire [ACC_RESULT_W-1:0] acc_result;
  wire [CELL_ADDR_W-1:0] acc_cell;
  wire [SPLICE_W:0] splice_count;
  wire pop_read_en;
  wire [CELL_ADDR_W-1:0] pop_read_address;
  wire [CELL_ADDR_W-1:0] link_read_data;
  wire splice_write_en;
  wire [CELL_ADDR_W-1:0] splice_write_address;
  wire [CELL_ADDR_W-1:0] splice_write_data;
  wire link_block;
  wire [CELL_COUNT_W-1:0] status_free_cells;
  wire [4*CELL_COUNT_W-1:0] status_class_cells;

  // Chaining links of the ingress ports, written when the allocator does
  // not block them
  wire [1:0] link_ready;
  assign link_ready[0] = link_pending[0] && !link_block;
  assign link_ready[1] = link_pending[1] && !link_block && !link_ready[0];
  wire link_write = want_link && (link_ready != 2'b00);
  wire link_side = !link_ready[0];

  als_bm_alloc #(
      .CELL_ADDR_W(CELL_ADDR_W)
  ) u_alloc (
      .clk                 (clk),
      .rst_n               (rst_n),
      .acc_req             (acc_req),
      .acc_op              (acc_op),
      .acc_class           (acc_class),
      .acc_cells           (acc_cells),
      .acc_head            (acc_head),
      .acc_tail            (acc_tail),
      .acc_done            (acc_done),
      .acc_result          (acc_result),
      .acc_cell            (acc_cell),
      .cfg_quota           ({4{12'd4095}}),
      .cfg_rsv_tt          (12'd0),
      .cfg_rsv_pcf         (12'd0),
      .release_free_valid  (1'b0),
      .release_free_head   ({CELL_ADDR_W{1'b0}}),
      .release_free_tail   ({CELL_ADDR_W{1'b0}}),
      .release_free_cells  ({FRAME_CELLS_W{1'b0}}),
      .release_free_class  ({CLASS_W{1'b0}}),
      .splice_count        (splice_count),
      .link_read_busy      (link_read_busy),
      .link_write_busy     (link_write),
      .pop_read_en         (pop_read_en),
      .pop_read_address    (pop_read_address),
      .link_read_data      (link_read_data),
      .splice_write_en     (splice_write_en),
      .splice_write_address(splice_write_address),
      .splice_write_data   (splice_write_data),
      .link_block          (link_block),
      .status_free_cells      (status_free_cells),
      .status_class_cells     (status_class_cells)
  );

  // The link table as in the buffer manager, with egress reads
  als_ram_1r1w #(
      .DEPTH (TABLE_CELLS),
      .WIDTH (CELL_ADDR_W),
      .ADDR_W(CELL_ADDR_W)
  ) u_links (
      .clk    (clk),
      .rd_en  (link_read_busy || pop_read_en),
      .rd_addr(link_read_busy ? other_read_address : pop_read_address),
      .rd_data(link_read_data),
      .wr_en  (link_write || splice_write_en),
      .wr_addr(link_write ? link_from[link_side] : splice_write_address),
      .wr_data(link_write ? link_to[link_side] : splice_write_data)
  );

  // Ghost flag per cell: handed out and not yet freed
  reg [TABLE_CELLS-1:0] in_use;
  wire [1:0] done;
  assign done[0] = acc_done[port_of(0)];
  assign done[1] = acc_done[port_of(1)];
  wire ok = acc_result == ACC_OK;
  reg [TABLE_CELLS-1:0] freed_now;
  integer f;
  integer g;
  integer k;

  always @(*) begin
    freed_now = {TABLE_CELLS{1'b0}};
    for (f = 0; f < 2; f = f + 1) begin
      if (done[f] && asking_op[f] == ACC_FREE) begin
        for (g = 0; g < FRAME_MAX; g = g + 1) begin
          if (g < frame_cells[f]) begin
            freed_now = freed_now | ({{(TABLE_CELLS - 1) {1'b0}}, 1'b1} << frame_cell[f][g]);
          end
        end
      end
    end
  end

  wire handed_out = (done[0] || done[1]) && ok &&
      asking_op[done[0] ? 0 : 1] == ACC_STEP;
  wire [TABLE_CELLS-1:0] handed_cell = {{(TABLE_CELLS - 1) {1'b0}}, 1'b1} << acc_cell;

  always @(posedge clk) begin
    if (!rst_n) begin
      asking <= 2'b00;
      in_use <= {TABLE_CELLS{1'b0}};
      for (s = 0; s < 2; s = s + 1) begin
        asking_op[s] <= ACC_STEP;
        spare_valid[s] <= 1'b0;
        spare_cell[s] <= {CELL_ADDR_W{1'b0}};
        frame_cells[s] <= 2'd0;
        link_pending[s] <= 1'b0;
        link_from[s] <= {CELL_ADDR_W{1'b0}};
        link_to[s] <= {CELL_ADDR_W{1'b0}};
        for (k = 0; k < FRAME_MAX; k = k + 1) begin
          frame_cell[s][k] <= {CELL_ADDR_W{1'b0}};
        end
      end
    end else begin
      in_use <= (in_use & ~freed_now) | (handed_out ? handed_cell : {TABLE_CELLS{1'b0}});
      for (s = 0; s < 2; s = s + 1) begin
        if (link_write && link_side == s) begin
          link_pending[s] <= 1'b0;
        end

        // One request at a time, held until its answer
        if (!asking[s]) begin
          if (want_refill[s] && !spare_valid[s]) begin
            asking[s] <= 1'b1;
            asking_op[s] <= ACC_STEP;
          end else if (want_step[s] && spare_valid[s] && frame_cells[s] != FRAME_MAX &&
                       !link_pending[s]) begin
            asking[s] <= 1'b1;
            asking_op[s] <= ACC_STEP;
          end else if (want_free[s] && frame_cells[s] != 2'd0 && !link_pending[s]) begin
            asking[s] <= 1'b1;
            asking_op[s] <= ACC_FREE;
          end
        end

        if (done[s]) begin
          asking[s] <= 1'b0;
          if (asking_op[s] == ACC_FREE) begin
            frame_cells[s] <= 2'd0;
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
              link_from[s] <= frame_cell[s][frame_cells[s]-2'd1];
              link_to[s] <= spare_cell[s];
            end
          end
        end
      end
    end
  end

  // A cell is handed out only while free, answers go to an asking port one
  // at a time, and a free of a chain is never refused
  always @(posedge clk) begin
    if (rst_n) begin
      assert ((acc_done & ~acc_req) == {ALL_PORTS{1'b0}});
      assert (!(done[0] && done[1]));
      if (handed_out) begin
        assert ((in_use & handed_cell) == {TABLE_CELLS{1'b0}});
      end
      if ((done[0] && asking_op[0] == ACC_FREE) || (done[1] && asking_op[1] == ACC_FREE)) begin
        assert (ok);
      end
    end
  end

  // The free count agrees with the ghost flags once no answer has come for
  // three cycles, so no cell leaks and none is counted twice
  reg [2:0] quiet;
  wire answered = done != 2'b00;
  reg [CELL_COUNT_W-1:0] ghost_free;
  integer c;
  always @(*) begin
    ghost_free = {CELL_COUNT_W{1'b0}};
    for (c = 0; c < TABLE_CELLS; c = c + 1) begin
      ghost_free = ghost_free + {{(CELL_COUNT_W - 1) {1'b0}}, !in_use[c]};
    end
  end
  always @(posedge clk) begin
    if (!rst_n) begin
      quiet <= 3'd0;
    end else begin
      quiet <= answered ? 3'd0 : (quiet == 3'd7 ? quiet : quiet + 3'd1);
    end
  end
  always @(posedge clk) begin
    if (rst_n && quiet >= 3'd3) begin
      assert (status_free_cells == ghost_free);
    end
  end

  // Cells freed once, to see the free list hand them out again
  reg [TABLE_CELLS-1:0] ever_freed;
  always @(posedge clk) begin
    if (!rst_n) begin
      ever_freed <= {TABLE_CELLS{1'b0}};
    end else begin
      ever_freed <= ever_freed | freed_now;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover (handed_out);
      cover (freed_now != {TABLE_CELLS{1'b0}});
      cover (handed_out && (ever_freed & handed_cell) != {TABLE_CELLS{1'b0}});
    end
  end

endmodule
