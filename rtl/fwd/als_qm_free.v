// Free entries of the queue pool. Entries never used since reset come
// from a counter; freed entries go through a FIFO in a 1R1W RAM. A few
// are kept ready in flops so that an append never waits for the RAM.
module als_qm_free (
    clk,
    rst_n,
    free_valid,
    free_index,
    alloc_take,
    alloc_valid,
    alloc_index
);

  `include "als_params.vh"

  input wire clk;
  input wire rst_n;
  input wire free_valid;
  input wire [QPOOL_W-1:0] free_index;
  input wire alloc_take;
  output wire alloc_valid;
  output wire [QPOOL_W-1:0] alloc_index;

  localparam READY_DEPTH = 4;
  localparam READY_CNT_W = 3;

  reg [QPOOL_W:0] free_unused;
  reg [QPOOL_W-1:0] free_rd_ptr;
  reg [QPOOL_W-1:0] free_wr_ptr;
  reg [QPOOL_W:0] free_count;
  reg free_rd_pending;
  wire [QPOOL_W-1:0] free_rd_data;
  wire [READY_CNT_W-1:0] ready_count;

  wire ready_low =
      ({1'b0, ready_count} + {{READY_CNT_W{1'b0}}, free_rd_pending}) < (READY_DEPTH - 1);
  wire fill_unused = ready_low & !free_unused[QPOOL_W];
  wire fill_ram = ready_low & free_unused[QPOOL_W] & (free_count != {(QPOOL_W + 1) {1'b0}});

  als_ram_1r1w #(
      .DEPTH (QPOOL_ENTRIES),
      .WIDTH (QPOOL_W),
      .ADDR_W(QPOOL_W)
  ) u_free_ram (
      .clk    (clk),
      .rd_en  (fill_ram),
      .rd_addr(free_rd_ptr),
      .rd_data(free_rd_data),
      .wr_en  (free_valid),
      .wr_addr(free_wr_ptr),
      .wr_data(free_index)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_unused     <= {(QPOOL_W + 1) {1'b0}};
      free_rd_ptr     <= {QPOOL_W{1'b0}};
      free_wr_ptr     <= {QPOOL_W{1'b0}};
      free_count      <= {(QPOOL_W + 1) {1'b0}};
      free_rd_pending <= 1'b0;
    end else begin
      if (fill_unused) begin
        free_unused <= free_unused + 1'b1;
      end
      if (fill_ram) begin
        free_rd_ptr <= free_rd_ptr + 1'b1;
      end
      if (free_valid) begin
        free_wr_ptr <= free_wr_ptr + 1'b1;
      end
      free_count <= free_count + {{QPOOL_W{1'b0}}, free_valid} - {{QPOOL_W{1'b0}}, fill_ram};
      free_rd_pending <= fill_ram;
    end
  end

  als_fwd_fifo #(
      .WIDTH(QPOOL_W),
      .DEPTH(READY_DEPTH),
      .CNT_W(READY_CNT_W)
  ) u_ready (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (fill_unused | free_rd_pending),
      .push_data (free_rd_pending ? free_rd_data : free_unused[QPOOL_W-1:0]),
      .pop       (alloc_take),
      .head_valid(alloc_valid),
      .head_data (alloc_index),
      .count     (ready_count)
  );

endmodule
