// Absolute time points of the synchronization control side. The line is
// kept as a 64-bit reference plus a short signed offset; this unit adds
// reference, offset, a term and the negated cluster offset into a 64-bit
// cluster or local time, or a new reference, in four 16-bit slices, so no
// stage holds a long carry chain. Every slice needs a quiet cycle (no frame
// in the first stages of the frame pipeline), and the sum starts over
// otherwise, so reference and offset are the same for all four slices.
module als_sync_point (
    clk,
    rst_n,
    operation_start,
    operation_kind,
    operation_term,
    quiet,
    line_reference,
    line_offset,
    tb_cycle_start,
    tb_offset,
    tb_grid_offset,
    operation_busy,
    operation_done,
    operation_result
);

  `include "als_params.vh"
  `include "als_sync.vh"

  // Operations
  localparam [2:0] OPERATION_FOLD = 3'd0;  // ref + offset, taken as the new ref
  localparam [2:0] OPERATION_POINT = 3'd2;  // ref + offset - tb_offset, local time of the line point
  localparam [2:0] OPERATION_LOCAL = 3'd3;  // ref + offset + term - tb_offset, local time
  localparam [2:0] OPERATION_CLUSTER = 3'd4;  // ref + offset + term, cluster time
  localparam [2:0] OPERATION_START_LOCAL = 3'd5;  // cycle start - tb_grid_offset, local time

  input wire clk;
  input wire rst_n;
  input wire operation_start;
  input wire [2:0] operation_kind;
  // held by the caller until operation_done
  input wire [SYNC_RELATIVE_W-1:0] operation_term;
  input wire quiet;
  input wire [TIME_W-1:0] line_reference;
  input wire [SYNC_RELATIVE_W-1:0] line_offset;
  input wire [TIME_W-1:0] tb_cycle_start;
  input wire [TIME_W-1:0] tb_offset;
  input wire [TIME_W-1:0] tb_grid_offset;
  output wire operation_busy;
  output wire operation_done;
  output wire [TIME_W-1:0] operation_result;

  localparam SLICE_W = 16;
  localparam CARRY_W = 3;

  reg busy;
  reg [1:0] slice;
  reg [2:0] kind;
  reg [TIME_W-SLICE_W-1:0] low_sum;
  reg [CARRY_W-1:0] carry;

  assign operation_busy = busy;

  wire takes_offset = kind == OPERATION_LOCAL || kind == OPERATION_START_LOCAL || kind == OPERATION_POINT;
  wire takes_term = kind == OPERATION_LOCAL || kind == OPERATION_CLUSTER;
  wire takes_line = kind != OPERATION_START_LOCAL;

  // Operands, each sign-extended to 64 bits, summed one slice a cycle
  wire [TIME_W-1:0] base = kind == OPERATION_START_LOCAL ? tb_cycle_start : line_reference;
  wire [TIME_W-1:0] term_wide = takes_term ?
      {{(TIME_W - SYNC_RELATIVE_W) {operation_term[SYNC_RELATIVE_W-1]}}, operation_term} : {TIME_W{1'b0}};
  // The cycle start goes with the grid's offset, which differs from
  // tb_offset while a derivation or load is under way. It takes the
  // line's operand, which the cycle start leaves free.
  wire [TIME_W-1:0] line_wide = takes_line ?
      {{(TIME_W - SYNC_RELATIVE_W) {line_offset[SYNC_RELATIVE_W-1]}}, line_offset} : ~tb_grid_offset;
  wire [TIME_W-1:0] offset_negated = takes_offset && takes_line ? ~tb_offset : {TIME_W{1'b0}};
  wire [CARRY_W-1:0] carry_in = slice == 2'd0 ? {{(CARRY_W - 1) {1'b0}}, takes_offset} : carry;
  wire [SLICE_W+CARRY_W-1:0] slice_sum = {{CARRY_W{1'b0}}, base[slice*SLICE_W+:SLICE_W]} +
      {{CARRY_W{1'b0}}, term_wide[slice*SLICE_W+:SLICE_W]} +
      {{CARRY_W{1'b0}}, line_wide[slice*SLICE_W+:SLICE_W]} +
      {{CARRY_W{1'b0}}, offset_negated[slice*SLICE_W+:SLICE_W]} + {{SLICE_W{1'b0}}, carry_in};

  // The result is taken in the cycle of operation_done
  assign operation_done   = busy && slice == 2'd3 && quiet;
  assign operation_result = {slice_sum[SLICE_W-1:0], low_sum};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy    <= 1'b0;
      slice   <= 2'd0;
      kind    <= OPERATION_FOLD;
      low_sum <= {(TIME_W - SLICE_W) {1'b0}};
      carry   <= {CARRY_W{1'b0}};
    end else if (!busy) begin
      if (operation_start) begin
        kind  <= operation_kind;
        busy  <= 1'b1;
        slice <= 2'd0;
      end
    end else if (!quiet) begin
      slice <= 2'd0;
    end else begin
      low_sum <= {slice_sum[SLICE_W-1:0], low_sum[TIME_W-SLICE_W-1:SLICE_W]};
      carry   <= slice_sum[SLICE_W+CARRY_W-1:SLICE_W];
      slice   <= slice + 1'b1;
      if (slice == 2'd3) begin
        busy <= 1'b0;
      end
    end
  end

endmodule
