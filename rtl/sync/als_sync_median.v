// Fault-tolerant median of the deviations of one acceptance window. The
// median of k values uses v[f] and v[k-1-f] with f at most 2, so only the
// three smallest and the three largest values are ever needed: we keep
// them in two short sorted register arrays. Each deviation is inserted as
// it arrives, one per cycle: it is compared with every entry at once and
// the entries it displaces move one place. On a take pulse the two middle
// extremes for the current count are picked, and their halved sum is ready
// two cycles later.
module als_sync_median #(
    parameter VALUE_W = 32
) (
    clk,
    rst_n,
    median_clear,
    median_insert,
    median_value,
    median_take,
    median_valid,
    median_result,
    median_count
);

  `include "als_params.vh"
  `include "als_sync.vh"

  localparam KEEP = 3;
  localparam COUNT_W = 5;
  localparam [COUNT_W-1:0] COUNT_MAX = SYNC_MASTERS;

  input wire clk;
  input wire rst_n;
  input wire median_clear;
  input wire median_insert;
  input wire [VALUE_W-1:0] median_value;
  input wire median_take;
  output reg median_valid;
  output reg [VALUE_W-1:0] median_result;
  output reg [COUNT_W-1:0] median_count;

  // smallest[0] <= smallest[1] <= smallest[2], largest[0] >= largest[1] >= largest[2]
  reg [VALUE_W-1:0] smallest[0:KEEP-1];
  reg [VALUE_W-1:0] largest[0:KEEP-1];
  reg [COUNT_W-1:0] count;

  // Places of the new value; entries beyond the count are empty
  wire [COUNT_W-1:0] count_base = median_clear ? {COUNT_W{1'b0}} : count;
  reg [KEEP-1:0] below;
  reg [KEEP-1:0] above;
  integer i;

  always @(*) begin
    for (i = 0; i < KEEP; i = i + 1) begin
      below[i] = (i >= count_base) || ($signed(median_value) < $signed(smallest[i]));
      above[i] = (i >= count_base) || ($signed(median_value) > $signed(largest[i]));
    end
  end

  // Insert and clear
  reg [1:0] drop;
  wire [COUNT_W-1:0] count_next = median_insert ? (count_base == COUNT_MAX ? count_base : count_base + 1'b1) :
      median_clear ? {COUNT_W{1'b0}} : count;
  wire [1:0] drop_next = count_next <= 5'd2 ? 2'd0 : count_next <= 5'd4 ? 2'd1 : 2'd2;
  integer j;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= {COUNT_W{1'b0}};
      for (j = 0; j < KEEP; j = j + 1) begin
        smallest[j] <= {VALUE_W{1'b0}};
        largest[j]  <= {VALUE_W{1'b0}};
      end
    end else begin
      if (median_insert) begin
        for (j = 0; j < KEEP; j = j + 1) begin
          if (below[j]) begin
            smallest[j] <= (j > 0 && below[j-1]) ? smallest[j-1] : median_value;
          end
          if (above[j]) begin
            largest[j] <= (j > 0 && above[j-1]) ? largest[j-1] : median_value;
          end
        end
      end
      count <= count_next;
    end
  end

  // Two middle extremes: f = 0, 1 or 2 values dropped at each end, kept
  // in a register next to the count so that the pick starts from a flop.
  // It holds for the cycle after a take, whose clear has already emptied
  // the count, because the upper half of the sum is added then.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop <= 2'd0;
    end else if (!median_take) begin
      drop <= drop_next;
    end
  end

  // The halved sum is bits 32:1 of the 33-bit sum, which rounds down. Its
  // low 16 bits are added in the take cycle and the rest with their carry
  // in the next, because the pick and a whole add do not fit one cycle.
  // The entries cannot change meanwhile: a take comes only while no frame
  // is in the control side's pipeline.
  localparam LOW_W = VALUE_W / 2;
  localparam HIGH_W = VALUE_W - LOW_W;
  wire [VALUE_W-1:0] low_value = drop[1] ? smallest[2] : (drop[0] ? smallest[1] : smallest[0]);
  wire [VALUE_W-1:0] high_value = drop[1] ? largest[2] : (drop[0] ? largest[1] : largest[0]);
  wire [LOW_W:0] sum_low = {1'b0, low_value[LOW_W-1:0]} + {1'b0, high_value[LOW_W-1:0]};
  reg sum_carry;
  reg take_second;
  wire [HIGH_W:0] sum_high = {low_value[VALUE_W-1], low_value[VALUE_W-1:LOW_W]} +
      {high_value[VALUE_W-1], high_value[VALUE_W-1:LOW_W]} + {{HIGH_W{1'b0}}, sum_carry};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_carry     <= 1'b0;
      take_second   <= 1'b0;
      median_valid  <= 1'b0;
      median_result <= {VALUE_W{1'b0}};
      median_count  <= {COUNT_W{1'b0}};
    end else begin
      take_second  <= median_take;
      median_valid <= take_second;
      if (median_take) begin
        sum_carry                <= sum_low[LOW_W];
        median_result[LOW_W-2:0] <= sum_low[LOW_W-1:1];
        median_count             <= count;
      end
      if (take_second) begin
        median_result[VALUE_W-1:LOW_W-1] <= sum_high;
      end
    end
  end

endmodule
