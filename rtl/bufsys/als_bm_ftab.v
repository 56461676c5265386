// Frame table: one entry per head cell with tail, cell count, class and
// reference count. The commit stage writes an entry once per frame, and
// each release reads it, subtracts its count and writes it back, or frees
// the frame when no reference is left. A release takes two cycles of the
// single-port RAM, so back-to-back releases of one frame need no bypass.
module als_bm_ftab (
    clk,
    rst_n,
    reference_valid,
    reference_ready,
    reference_data,
    filter_release_valid,
    filter_release_ready,
    filter_release_data,
    egress_release_valid,
    egress_release_ready,
    egress_release_data,
    splice_count,
    release_free_valid,
    release_free_head,
    release_free_tail,
    release_free_cells,
    release_free_class
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_bufsys.vh"

  // Cell index width, narrowed only by the formal harness
  parameter CELL_ADDR_W = CELL_W;
  localparam [CELL_COUNT_W-1:0] CELL_TOTAL = 1 << CELL_ADDR_W;

  input wire clk;
  input wire rst_n;
  input wire reference_valid;
  output wire reference_ready;
  input wire [REF_W-1:0] reference_data;
  input wire filter_release_valid;
  output wire filter_release_ready;
  input wire [REL_W-1:0] filter_release_data;
  input wire egress_release_valid;
  output wire egress_release_ready;
  input wire [REL_W-1:0] egress_release_data;
  input wire [SPLICE_W:0] splice_count;
  output wire release_free_valid;
  output wire [CELL_ADDR_W-1:0] release_free_head;
  output wire [CELL_ADDR_W-1:0] release_free_tail;
  output wire [FRAME_CELLS_W-1:0] release_free_cells;
  output wire [CLASS_W-1:0] release_free_class;

  wire [CELL_ADDR_W-1:0] ref_head = reference_data[REF_HEAD_LSB+:CELL_ADDR_W];
  wire [CELL_ADDR_W-1:0] ref_tail = reference_data[REF_TAIL_LSB+:CELL_ADDR_W];
  wire [FRAME_CELLS_W-1:0] ref_cells = reference_data[REF_NCELLS_LSB+:FRAME_CELLS_W];
  wire [CLASS_W-1:0] ref_class = reference_data[REF_CLASS_LSB+:CLASS_W];
  wire [REF_COUNT_W-1:0] ref_count = reference_data[REF_COUNT_LSB+:REF_COUNT_W];

  reg rmw_busy;
  reg [CELL_ADDR_W-1:0] rmw_head;
  reg [REF_COUNT_W-1:0] rmw_subtract;
  reg release_prefer_egress;

  // Room for this engine's free and one more from the ingress
  wire can_free = splice_count <= SPLICE_DEPTH - 3;

  // References go first, so a release never meets an unwritten entry
  wire ref_now = reference_valid && !rmw_busy && ((ref_count != 0) || can_free);
  wire ref_write = ref_now && (ref_count != 0);
  wire ref_free = ref_now && (ref_count == 0);
  wire release_slot = !rmw_busy && !reference_valid && can_free;
  wire take_egress = release_slot && egress_release_valid && (release_prefer_egress || !filter_release_valid);
  wire take_filter = release_slot && filter_release_valid && !take_egress;
  wire [REL_W-1:0] release_data = take_egress ? egress_release_data : filter_release_data;

  assign reference_ready = ref_now;
  assign egress_release_ready = take_egress;
  assign filter_release_ready = take_filter;

  // Entry RAM
  wire [FT_W-1:0] entry_read_data;
  wire [REF_COUNT_W-1:0] entry_count = entry_read_data[FT_COUNT_LSB+:REF_COUNT_W];
  wire rmw_free = rmw_busy && (entry_count <= rmw_subtract);
  wire rmw_write = rmw_busy && !rmw_free;

  wire [FT_W-1:0] ref_entry;
  assign ref_entry[FT_TAIL_LSB+:CELL_W] = ref_tail;
  assign ref_entry[FT_CELLS_LSB+:FRAME_CELLS_W] = ref_cells;
  assign ref_entry[FT_CLASS_LSB+:CLASS_W] = ref_class;
  assign ref_entry[FT_COUNT_LSB+:REF_COUNT_W] = ref_count;

  wire [FT_W-1:0] rmw_entry = {entry_count - rmw_subtract, entry_read_data[FT_COUNT_LSB-1:0]};

  wire ram_en = ref_write || take_egress || take_filter || rmw_write;
  wire ram_we = ref_write || rmw_write;
  wire [CELL_ADDR_W-1:0] ram_address = rmw_busy ? rmw_head : ref_write ? ref_head :
      release_data[REL_HEAD_LSB+:CELL_ADDR_W];
  wire [FT_W-1:0] ram_write_data = rmw_busy ? rmw_entry : ref_entry;

  als_ram_sp #(
      .DEPTH (CELL_TOTAL),
      .WIDTH (FT_W),
      .ADDR_W(CELL_ADDR_W)
  ) u_entries (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_address),
      .wdata(ram_write_data),
      .rdata(entry_read_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmw_busy <= 1'b0;
      rmw_head <= {CELL_ADDR_W{1'b0}};
      rmw_subtract <= {REF_COUNT_W{1'b0}};
      release_prefer_egress <= 1'b0;
    end else begin
      rmw_busy <= take_egress || take_filter;
      if (take_egress || take_filter) begin
        rmw_head <= release_data[REL_HEAD_LSB+:CELL_ADDR_W];
        rmw_subtract <= release_data[REL_COUNT_LSB+:REF_COUNT_W];
        release_prefer_egress <= !take_egress;
      end
    end
  end

  // Freed frames to the allocator
  assign release_free_valid = ref_free || rmw_free;
  assign release_free_head  = rmw_busy ? rmw_head : ref_head;
  assign release_free_tail  = rmw_busy ? entry_read_data[FT_TAIL_LSB+:CELL_ADDR_W] : ref_tail;
  assign release_free_cells = rmw_busy ? entry_read_data[FT_CELLS_LSB+:FRAME_CELLS_W] : ref_cells;
  assign release_free_class = rmw_busy ? entry_read_data[FT_CLASS_LSB+:CLASS_W] : ref_class;

endmodule
