// New word of a counter: one field incremented (and the value added to the
// sum of a wide counter), or one field replaced by a table write. With
// COUNT_VALUE set, a wide count adds the event's value instead of one.
module als_regs_counter_update #(
    parameter WORD_W      = 64,
    parameter HAS_SUM     = 0,
    parameter COUNT_VALUE = 0,
    parameter COUNT_W     = 48,
    parameter SUM_W       = 48,
    parameter VALUE_W     = 16
) (
    input  wire [ WORD_W-1:0] old_word,
    input  wire               write,
    input  wire [        1:0] field,
    input  wire [VALUE_W-1:0] value,
    input  wire [COUNT_W-1:0] write_count,
    input  wire [  SUM_W-1:0] write_sum,
    output reg  [ WORD_W-1:0] new_word
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_events.vh"
  `include "als_regmap.vh"

  localparam NARROW_W = 32;

  wire [CNT_COUNT_W-1:0] count_step = (COUNT_VALUE != 0) ?
      {{(CNT_COUNT_W - VALUE_W) {1'b0}}, value} : 48'd1;
  wire [CNT_COUNT_W-1:0] count_next = cnt_split_add(old_word[COUNT_W-1:0], count_step);
  wire [CNT_COUNT_W-1:0] low_next = cnt_split_add({16'd0, old_word[NARROW_W-1:0]}, 48'd1);
  wire [CNT_COUNT_W-1:0] high_next = cnt_split_add({16'd0, old_word[2*NARROW_W-1:NARROW_W]}, 48'd1);
  wire [WORD_W-1:0] sum_word;

  // Narrow counters wrap at 32 bits
  wire unused_carry = &{1'b0, low_next[CNT_COUNT_W-1:NARROW_W], high_next[CNT_COUNT_W-1:NARROW_W]};

  always @(*) begin
    new_word = old_word;
    case (field)
      CNT_FIELD_LOW: begin
        new_word[NARROW_W-1:0] = write ? write_count[NARROW_W-1:0] : low_next[NARROW_W-1:0];
      end
      CNT_FIELD_HIGH: begin
        new_word[2*NARROW_W-1:NARROW_W] = write ? write_count[NARROW_W-1:0] :
            high_next[NARROW_W-1:0];
      end
      default: begin
        new_word = sum_word;
        new_word[COUNT_W-1:0] = write ? write_count : count_next;
      end
    endcase
  end

  // Value sum above the wide count
  generate
    if (HAS_SUM != 0) begin : g_sum
      wire [SUM_W-1:0] value_wide = {{(SUM_W - VALUE_W) {1'b0}}, value};
      wire [SUM_W-1:0] sum_next = cnt_split_add(old_word[COUNT_W+:SUM_W], value_wide);
      assign sum_word[COUNT_W-1:0] = old_word[COUNT_W-1:0];
      assign sum_word[COUNT_W+:SUM_W] = write ? write_sum : sum_next;
    end else begin : g_count
      assign sum_word = old_word;

      // A count-only word keeps no sum, so the sum inputs are not read
      wire unused_ok = &{1'b0, write_sum, value};
    end
  endgenerate

endmodule
