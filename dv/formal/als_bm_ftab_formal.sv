// Formal harness of the frame table: reference counts of the buffer manager
module als_bm_ftab_formal #(
    parameter CELL_ADDR_W = 3
) (
    input wire clk,
    input wire reference_valid,
    input wire [CELL_ADDR_W-1:0] ref_head,
    input wire [CELL_ADDR_W-1:0] ref_tail,
    input wire [4:0] ref_cells,
    input wire [1:0] ref_class,
    input wire [4:0] ref_count,
    input wire filter_release_valid,
    input wire [CELL_ADDR_W-1:0] filter_release_head,
    input wire [4:0] filter_release_count,
    input wire egress_release_valid,
    input wire [CELL_ADDR_W-1:0] egress_release_head,
    input wire [4:0] egress_release_count,
    input wire [3:0] splice_count
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_bufsys.vh"

  localparam HEADS = 1 << CELL_ADDR_W;

  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  wire rst_n = started;

  // Head and tail fields keep the interface's 11 bits, upper bits zero
  wire [REF_W-1:0] reference_data;
  assign reference_data[REF_HEAD_LSB+:CELL_W] = {{(CELL_W - CELL_ADDR_W) {1'b0}}, ref_head};
  assign reference_data[REF_TAIL_LSB+:CELL_W] = {{(CELL_W - CELL_ADDR_W) {1'b0}}, ref_tail};
  assign reference_data[REF_NCELLS_LSB+:FRAME_CELLS_W] = ref_cells;
  assign reference_data[REF_CLASS_LSB+:CLASS_W] = ref_class;
  assign reference_data[REF_COUNT_LSB+:REF_COUNT_W] = ref_count;
  wire [REL_W-1:0] filter_release_data = {filter_release_count, {(CELL_W - CELL_ADDR_W) {1'b0}}, filter_release_head};
  wire [REL_W-1:0] egress_release_data = {egress_release_count, {(CELL_W - CELL_ADDR_W) {1'b0}}, egress_release_head};

  wire reference_ready;
  wire filter_release_ready;
  wire egress_release_ready;
  wire release_free_valid;
  wire [CELL_ADDR_W-1:0] release_free_head;
  wire [CELL_ADDR_W-1:0] release_free_tail;
  wire [FRAME_CELLS_W-1:0] release_free_cells;
  wire [CLASS_W-1:0] release_free_class;

  als_bm_ftab #(
      .CELL_ADDR_W(CELL_ADDR_W)
  ) u_ftab (
      .clk               (clk),
      .rst_n             (rst_n),
      .reference_valid         (reference_valid),
      .reference_ready         (reference_ready),
      .reference_data          (reference_data),
      .filter_release_valid      (filter_release_valid),
      .filter_release_ready      (filter_release_ready),
      .filter_release_data       (filter_release_data),
      .egress_release_valid      (egress_release_valid),
      .egress_release_ready      (egress_release_ready),
      .egress_release_data       (egress_release_data),
      .splice_count      (splice_count),
      .release_free_valid(release_free_valid),
      .release_free_head (release_free_head),
      .release_free_tail (release_free_tail),
      .release_free_cells(release_free_cells),
      .release_free_class(release_free_class)
  );

  // Ghost table: references left per head, and the frame's fields
  reg [HEADS-1:0] live;
  reg [4:0] left[0:HEADS-1];
  reg [CELL_ADDR_W-1:0] tail[0:HEADS-1];
  reg [4:0] cells[0:HEADS-1];
  reg [1:0] frame_class[0:HEADS-1];

  // The last reference of a head taken in the cycle before
  reg freeing;
  reg [CELL_ADDR_W-1:0] freeing_head;

  wire ref_take = reference_valid && reference_ready;
  wire rf_take = filter_release_valid && filter_release_ready;
  wire eg_take = egress_release_valid && egress_release_ready;
  wire [CELL_ADDR_W-1:0] take_head = eg_take ? egress_release_head : filter_release_head;
  wire [4:0] take_count = eg_take ? egress_release_count : filter_release_count;
  wire take_last = (rf_take || eg_take) && left[take_head] == take_count;

  // Commit stage, egress and allocator: a frame is committed once while
  // it is not live, a release returns at least one of the references
  // still held, and the splice queue holds at most its depth
  always @(*) begin
    if (rst_n) begin
      assume (!reference_valid || (!live[ref_head] && !(freeing && freeing_head == ref_head)));
      assume (!filter_release_valid || (live[filter_release_head] && filter_release_count != 5'd0 &&
                                filter_release_count <= left[filter_release_head]));
      assume (!egress_release_valid || (live[egress_release_head] && egress_release_count != 5'd0 &&
                                egress_release_count <= left[egress_release_head]));
      assume (splice_count <= SPLICE_DEPTH);
    end
  end

  integer h;
  always @(posedge clk) begin
    if (!rst_n) begin
      live <= {HEADS{1'b0}};
      freeing <= 1'b0;
      freeing_head <= {CELL_ADDR_W{1'b0}};
      for (h = 0; h < HEADS; h = h + 1) begin
        left[h] <= 5'd0;
      end
    end else begin
      freeing <= take_last;
      freeing_head <= take_head;
      if (ref_take && ref_count != 5'd0) begin
        live[ref_head] <= 1'b1;
        left[ref_head] <= ref_count;
      end
      if (ref_take) begin
        tail[ref_head] <= ref_tail;
        cells[ref_head] <= ref_cells;
        frame_class[ref_head] <= ref_class;
      end
      if (rf_take || eg_take) begin
        left[take_head] <= left[take_head] - take_count;
        if (take_last) begin
          live[take_head] <= 1'b0;
        end
      end
    end
  end

  // A frame is freed exactly when its last reference is taken (at once for
  // a count of zero, one cycle after the last release otherwise), with
  // the tail, cells and class of its commit
  wire free_due = (ref_take && ref_count == 5'd0) || freeing;
  wire [CELL_ADDR_W-1:0] due_head = freeing ? freeing_head : ref_head;

  always @(posedge clk) begin
    if (rst_n) begin
      assert (release_free_valid == free_due);
      assert (!(freeing && ref_take && ref_count == 5'd0));
      assert (!(rf_take && eg_take));
      if (release_free_valid) begin
        assert (release_free_head == due_head);
        if (freeing) begin
          assert (release_free_tail == tail[freeing_head]);
          assert (release_free_cells == cells[freeing_head]);
          assert (release_free_class == frame_class[freeing_head]);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover (freeing && live != {HEADS{1'b0}});
      cover (ref_take && ref_count == 5'd0);
      cover (rf_take && left[filter_release_head] > filter_release_count);
    end
  end

endmodule
