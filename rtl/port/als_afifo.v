// Asynchronous FIFO between a port domain and the core, with gray-coded
// pointers and a first-word-fall-through read register. A reset of either
// side flushes both halves: the reset reaches the other side only through
// a synchronizer, each half clears its own pointers synchronously once
// the other half has stopped looking at them, and both sides see a flush
// level until the FIFO runs again.
module als_afifo #(
    parameter WIDTH    = 72,
    parameter ADDR_W   = 4,
    parameter MARK_BIT = 0
) (
    wr_clk,
    wr_rst_n,
    wr_valid,
    wr_ready,
    wr_data,
    wr_flush,
    rd_clk,
    rd_rst_n,
    rd_valid,
    rd_ready,
    rd_data,
    rd_flush,
    rd_level,
    rd_mark
);

  `include "als_params.vh"
  `include "als_port.vh"

  input wire wr_clk;
  input wire wr_rst_n;
  input wire wr_valid;
  output wire wr_ready;
  input wire [WIDTH-1:0] wr_data;
  output wire wr_flush;
  input wire rd_clk;
  input wire rd_rst_n;
  output wire rd_valid;
  input wire rd_ready;
  output wire [WIDTH-1:0] rd_data;
  output wire rd_flush;
  output wire [ADDR_W+1:0] rd_level;
  output wire rd_mark;

  localparam DEPTH = 1 << ADDR_W;
  localparam POINTER_W = ADDR_W + 1;

  // Storage is a flop array below the RAM macro size, written in the
  // write domain and read through the read pointer mux.
  reg     [       WIDTH-1:0] fifo_storage          [0:DEPTH-1];

  // The pointers and the handshake are cleared asynchronously only while
  // both sides are in reset; a reset of one side alone goes through the
  // handshake below.
  wire                       pair_rst_n_in;
  wire                       wr_pair_rst_n;
  wire                       rd_pair_rst_n;

  wire                       wr_own_reset_request;
  wire                       wr_peer_reset_request;
  wire                       rd_own_reset_request;
  wire                       rd_peer_reset_request;
  wire    [FIFO_PHASE_W-1:0] wr_phase;
  wire    [FIFO_PHASE_W-1:0] rd_phase;
  wire    [FIFO_PHASE_W-1:0] wr_peer_phase;
  wire    [FIFO_PHASE_W-1:0] rd_peer_phase;
  wire                       wr_clear;
  wire                       rd_clear;
  wire                       wr_active;
  wire                       rd_active;

  reg     [   POINTER_W-1:0] wr_pointer;
  reg     [   POINTER_W-1:0] wr_pointer_gray;
  wire    [   POINTER_W-1:0] wr_read_gray_sync;
  reg     [   POINTER_W-1:0] wr_read_pointer;
  wire    [   POINTER_W-1:0] wr_used;
  wire                       wr_full;
  wire                       wr_push;
  wire    [   POINTER_W-1:0] wr_pointer_next;

  reg     [   POINTER_W-1:0] rd_pointer;
  reg     [   POINTER_W-1:0] rd_pointer_gray;
  wire    [   POINTER_W-1:0] rd_write_gray_sync;
  reg     [   POINTER_W-1:0] rd_write_pointer;
  wire                       rd_storage_empty;
  wire                       rd_load;
  wire    [   POINTER_W-1:0] rd_pointer_next;
  reg                        rd_head_valid;
  reg     [       WIDTH-1:0] rd_head_data;
  wire    [   POINTER_W-1:0] rd_used;
  reg     [       DEPTH-1:0] rd_storage_mark;
  reg     [       DEPTH-1:0] rd_entry_mark;

  integer                    bit_index;
  integer                    entry_index;

  assign pair_rst_n_in = wr_rst_n | rd_rst_n;

  als_rst_sync u_wr_pair_rst (
      .clk      (wr_clk),
      .rst_n_in (pair_rst_n_in),
      .rst_n_out(wr_pair_rst_n)
  );

  als_rst_sync u_rd_pair_rst (
      .clk      (rd_clk),
      .rst_n_in (pair_rst_n_in),
      .rst_n_out(rd_pair_rst_n)
  );

  // Reset requests, own and peer
  als_sync_bit #(
      .WIDTH      (2),
      .RESET_VALUE(1'b1)
  ) u_wr_request_sync (
      .clk  (wr_clk),
      .rst_n(wr_pair_rst_n),
      .d    ({~rd_rst_n, ~wr_rst_n}),
      .q    ({wr_peer_reset_request, wr_own_reset_request})
  );

  als_sync_bit #(
      .WIDTH      (2),
      .RESET_VALUE(1'b1)
  ) u_rd_request_sync (
      .clk  (rd_clk),
      .rst_n(rd_pair_rst_n),
      .d    ({~wr_rst_n, ~rd_rst_n}),
      .q    ({rd_peer_reset_request, rd_own_reset_request})
  );

  // Handshake phases
  als_sync_bit #(
      .WIDTH      (FIFO_PHASE_W),
      .RESET_VALUE(1'b1)
  ) u_wr_phase_sync (
      .clk  (wr_clk),
      .rst_n(wr_pair_rst_n),
      .d    (rd_phase),
      .q    (wr_peer_phase)
  );

  als_sync_bit #(
      .WIDTH      (FIFO_PHASE_W),
      .RESET_VALUE(1'b1)
  ) u_rd_phase_sync (
      .clk  (rd_clk),
      .rst_n(rd_pair_rst_n),
      .d    (wr_phase),
      .q    (rd_peer_phase)
  );

  als_afifo_control u_wr_control (
      .clk               (wr_clk),
      .pair_rst_n        (wr_pair_rst_n),
      .own_reset_request (wr_own_reset_request),
      .peer_reset_request(wr_peer_reset_request),
      .peer_phase        (wr_peer_phase),
      .phase             (wr_phase),
      .clear             (wr_clear),
      .active            (wr_active),
      .flush             (wr_flush)
  );

  als_afifo_control u_rd_control (
      .clk               (rd_clk),
      .pair_rst_n        (rd_pair_rst_n),
      .own_reset_request (rd_own_reset_request),
      .peer_reset_request(rd_peer_reset_request),
      .peer_phase        (rd_peer_phase),
      .phase             (rd_phase),
      .clear             (rd_clear),
      .active            (rd_active),
      .flush             (rd_flush)
  );

  // Pointer synchronizers
  als_sync_bit #(
      .WIDTH(POINTER_W)
  ) u_write_pointer_sync (
      .clk  (wr_clk),
      .rst_n(wr_pair_rst_n),
      .d    (rd_pointer_gray),
      .q    (wr_read_gray_sync)
  );

  als_sync_bit #(
      .WIDTH(POINTER_W)
  ) u_read_pointer_sync (
      .clk  (rd_clk),
      .rst_n(rd_pair_rst_n),
      .d    (wr_pointer_gray),
      .q    (rd_write_gray_sync)
  );

  always @(*) begin
    wr_read_pointer[POINTER_W-1]  = wr_read_gray_sync[POINTER_W-1];
    rd_write_pointer[POINTER_W-1] = rd_write_gray_sync[POINTER_W-1];
    for (bit_index = POINTER_W - 2; bit_index >= 0; bit_index = bit_index - 1) begin
      wr_read_pointer[bit_index]  = wr_read_pointer[bit_index+1] ^ wr_read_gray_sync[bit_index];
      rd_write_pointer[bit_index] = rd_write_pointer[bit_index+1] ^ rd_write_gray_sync[bit_index];
    end
  end

  // Write side
  assign wr_used    = wr_pointer - wr_read_pointer;
  assign wr_full    = wr_used[POINTER_W-1];
  assign wr_ready   = wr_active & ~wr_full;
  assign wr_push    = wr_valid & wr_ready;
  assign wr_pointer_next = wr_pointer + 1'b1;

  always @(posedge wr_clk or negedge wr_pair_rst_n) begin
    if (!wr_pair_rst_n) begin
      wr_pointer <= {POINTER_W{1'b0}};
      wr_pointer_gray <= {POINTER_W{1'b0}};
    end else if (wr_clear) begin
      wr_pointer <= {POINTER_W{1'b0}};
      wr_pointer_gray <= {POINTER_W{1'b0}};
    end else if (wr_push) begin
      wr_pointer <= wr_pointer_next;
      wr_pointer_gray <= wr_pointer_next ^ (wr_pointer_next >> 1);
    end
  end

  always @(posedge wr_clk) begin
    if (wr_push) begin
      fifo_storage[wr_pointer[ADDR_W-1:0]] <= wr_data;
    end
  end

  // Read side
  assign rd_storage_empty = (rd_pointer == rd_write_pointer);
  assign rd_load = rd_active & ~rd_storage_empty & (~rd_head_valid | rd_ready);
  assign rd_pointer_next = rd_pointer + 1'b1;
  assign rd_valid = rd_active & rd_head_valid;
  assign rd_data = rd_head_data;
  assign rd_used = rd_write_pointer - rd_pointer;
  assign rd_level = {1'b0, rd_used} + {{ADDR_W + 1{1'b0}}, rd_head_valid};

  // Mark copies
  // We copy every entry's mark into the read clock on each edge, because a
  // mark read straight from storage put write-clock flops in front of the
  // reader's start decision. An entry counts from the read edge that brings
  // its write pointer out of the synchronizer, at least one read period
  // after the write, and its copy has settled by then. Copies of entries
  // not yet covered may be caught mid-change and are masked.
  always @(posedge rd_clk) begin
    for (entry_index = 0; entry_index < DEPTH; entry_index = entry_index + 1) begin
      rd_storage_mark[entry_index] <= fifo_storage[entry_index][MARK_BIT];
    end
  end

  // Mark bit seen in any beat the read side holds, so that a reader can
  // tell whether the end of a frame is already in the FIFO
  always @(*) begin
    for (entry_index = 0; entry_index < DEPTH; entry_index = entry_index + 1) begin
      rd_entry_mark[entry_index] = rd_storage_mark[entry_index] &
          ({1'b0, entry_index[ADDR_W-1:0] - rd_pointer[ADDR_W-1:0]} < rd_used);
    end
  end

  assign rd_mark = (rd_head_valid & rd_head_data[MARK_BIT]) | (|rd_entry_mark);

  always @(posedge rd_clk or negedge rd_pair_rst_n) begin
    if (!rd_pair_rst_n) begin
      rd_pointer      <= {POINTER_W{1'b0}};
      rd_pointer_gray <= {POINTER_W{1'b0}};
      rd_head_valid   <= 1'b0;
    end else if (rd_clear) begin
      rd_pointer      <= {POINTER_W{1'b0}};
      rd_pointer_gray <= {POINTER_W{1'b0}};
      rd_head_valid   <= 1'b0;
    end else begin
      if (rd_load) begin
        rd_pointer <= rd_pointer_next;
        rd_pointer_gray <= rd_pointer_next ^ (rd_pointer_next >> 1);
      end
      if (rd_load) begin
        rd_head_valid <= 1'b1;
      end else if (rd_valid & rd_ready) begin
        rd_head_valid <= 1'b0;
      end
    end
  end

  always @(posedge rd_clk) begin
    if (rd_load) begin
      rd_head_data <= fifo_storage[rd_pointer[ADDR_W-1:0]];
    end
  end

endmodule
