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

  parameter POOL_W = QPOOL_W;
  localparam POOL_ENTRIES = 1 << POOL_W;

  input wire clk;
  input wire rst_n;
  input wire free_valid;
  input wire [POOL_W-1:0] free_index;
  input wire alloc_take;
  output wire alloc_valid;
  output wire [POOL_W-1:0] alloc_index;

  localparam READY_DEPTH = 4;
  localparam READY_COUNT_W = 3;

  reg [POOL_W:0] unused_next;
  reg [POOL_W-1:0] read_pointer;
  reg [POOL_W-1:0] write_pointer;
  reg [POOL_W:0] freed_count;
  reg read_pending;
  wire [POOL_W-1:0] read_data;
  wire [READY_COUNT_W-1:0] ready_count;

  wire ready_low =
      ({1'b0, ready_count} + {{READY_COUNT_W{1'b0}}, read_pending}) < (READY_DEPTH - 1);
  wire fill_unused = ready_low & !unused_next[POOL_W];
  wire fill_ram = ready_low & unused_next[POOL_W] & (freed_count != {(POOL_W + 1) {1'b0}});

  als_ram_1r1w #(
      .DEPTH (POOL_ENTRIES),
      .WIDTH (POOL_W),
      .ADDR_W(POOL_W)
  ) u_free_ram (
      .clk    (clk),
      .rd_en  (fill_ram),
      .rd_addr(read_pointer),
      .rd_data(read_data),
      .wr_en  (free_valid),
      .wr_addr(write_pointer),
      .wr_data(free_index)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unused_next   <= {(POOL_W + 1) {1'b0}};
      read_pointer  <= {POOL_W{1'b0}};
      write_pointer <= {POOL_W{1'b0}};
      freed_count   <= {(POOL_W + 1) {1'b0}};
      read_pending  <= 1'b0;
    end else begin
      if (fill_unused) begin
        unused_next <= unused_next + 1'b1;
      end
      if (fill_ram) begin
        read_pointer <= read_pointer + 1'b1;
      end
      if (free_valid) begin
        write_pointer <= write_pointer + 1'b1;
      end
      freed_count  <= freed_count + {{POOL_W{1'b0}}, free_valid} - {{POOL_W{1'b0}}, fill_ram};
      read_pending <= fill_ram;
    end
  end

  als_fwd_fifo #(
      .WIDTH  (POOL_W),
      .DEPTH  (READY_DEPTH),
      .COUNT_W(READY_COUNT_W)
  ) u_ready (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (fill_unused | read_pending),
      .push_data (read_pending ? read_data : unused_next[POOL_W-1:0]),
      .pop       (alloc_take),
      .head_valid(alloc_valid),
      .head_data (alloc_index),
      .count     (ready_count)
  );

endmodule
