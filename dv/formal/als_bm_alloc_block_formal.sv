// Formal harness of the allocator's splice queue: how long link_block
// can hold back a write that carries a cell link
module als_bm_alloc_block_formal #(
    parameter CELL_ADDR_W = 2
) (
    input wire clk,
    input wire [10:0] acc_req,
    input wire [21:0] acc_op,
    input wire [32:0] acc_class,
    input wire [54:0] acc_cells,
    input wire [11*CELL_ADDR_W-1:0] acc_head,
    input wire [11*CELL_ADDR_W-1:0] acc_tail,
    input wire release_free_valid,
    input wire [CELL_ADDR_W-1:0] release_free_head,
    input wire [CELL_ADDR_W-1:0] release_free_tail,
    input wire [4:0] release_free_cells,
    input wire [1:0] release_free_class,
    input wire link_read_busy,
    input wire link_write_busy,
    input wire [CELL_ADDR_W-1:0] link_read_data
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_bufsys.vh"

  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  wire rst_n = started;

  wire [ALL_PORTS-1:0] acc_done;
  wire [ACC_RESULT_W-1:0] acc_result;
  wire [CELL_ADDR_W-1:0] acc_cell;
  wire [SPLICE_W:0] splice_count;
  wire pop_read_en;
  wire [CELL_ADDR_W-1:0] pop_read_address;
  wire splice_write_en;
  wire [CELL_ADDR_W-1:0] splice_write_address;
  wire [CELL_ADDR_W-1:0] splice_write_data;
  wire link_block;
  wire [CELL_COUNT_W-1:0] status_free_cells;
  wire [4*CELL_COUNT_W-1:0] status_class_cells;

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
      .cfg_quota           ({4{12'd2048}}),
      .cfg_rsv_tt          (12'd0),
      .cfg_rsv_pcf         (12'd0),
      .release_free_valid  (release_free_valid),
      .release_free_head   (release_free_head),
      .release_free_tail   (release_free_tail),
      .release_free_cells  (release_free_cells),
      .release_free_class  (release_free_class),
      .splice_count        (splice_count),
      .link_read_busy      (link_read_busy),
      .link_write_busy     (link_write_busy),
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

  // Neighbours: an ingress holds its request until the answer; the frame
  // table takes a release or reference only with room for its free
  // (count at most 5) and frees then or one cycle later; a chaining link
  // is written in the cycle after a write grant, which link_block stops
  reg [ALL_PORTS-1:0] asked;
  reg [21:0] asked_op;
  reg [SPLICE_W:0] count_before;
  reg release_before;
  reg block_before;
  always @(posedge clk) begin
    asked <= acc_req & ~acc_done;
    asked_op <= acc_op;
    count_before <= splice_count;
    release_before <= release_free_valid;
    block_before <= link_block;
  end

  integer p;
  always @(*) begin
    if (rst_n) begin
      assume ((asked & ~acc_req) == {ALL_PORTS{1'b0}});
      for (p = 0; p < ALL_PORTS; p = p + 1) begin
        if (asked[p]) assume (acc_op[2*p+:2] == asked_op[2*p+:2]);
        if (acc_req[p]) assume (acc_op[2*p+:2] != 2'd3);
      end
      assume (!release_free_valid || splice_count <= 4'd5 || (count_before <= 4'd5 && !release_before));
      assume (!link_write_busy || !block_before);
    end
  end

  // Length of the present run of link_block and the ingress frees
  // answered in it
  reg [ALL_PORTS-1:0] free_answer;
  always @(*) begin
    for (p = 0; p < ALL_PORTS; p = p + 1) begin
      free_answer[p] = acc_done[p] && acc_result == ACC_OK && acc_op[2*p+:2] == ACC_FREE;
    end
  end
  wire answered_free = free_answer != {ALL_PORTS{1'b0}};

  // Cycles of the present run of link_block less the ingress frees
  // answered in it
  reg [4:0] block_excess;
  wire [4:0] excess_now = (block_before ? block_excess : 5'd0) + 5'd1 - {4'd0, answered_free};
  always @(posedge clk) begin
    if (!rst_n || !link_block) block_excess <= 5'd0;
    else block_excess <= excess_now;
  end

  // link_block lasts at most two cycles plus one for every ingress free
  // answered while it is high, and the splice queue never overflows. The
  // first assertion is the inductive form: while the queue stays above
  // five it drains one a cycle, and only ingress frees refill it.
  always @(posedge clk) begin
    if (rst_n) begin
      assert (splice_count <= 4'd7);
      if (link_block) begin
        assert ({1'b0, splice_count} + excess_now <= 5'd10);
        assert (excess_now <= 5'd2);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover (link_block && excess_now == 5'd2);
    end
  end

endmodule
