// One entry of the policer window: a passed frame's flow, start, links to
// its flow's neighbours in start order and its rank bounds. It places
// itself against a lookup and takes the lookup's update four cycles later.
module als_cls_police_entry (
    clk,
    rst_n,
    entry_index_s4,
    entry_stamp_low_s4,
    entry_release_s6,
    entry_fill_s7,
    entry_later_s7,
    entry_earlier_s7,
    entry_after_s7,
    entry_link_previous_s7,
    entry_link_next_s7,
    entry_stamp_low_s7,
    entry_new_flow_s7,
    entry_new_previous_valid_s7,
    entry_new_previous_s7,
    entry_new_next_valid_s7,
    entry_new_next_s7,
    entry_new_rank_s7,
    entry_new_high_s7,
    entry_new_high_gap_s7,
    entry_new_low_s7,
    entry_gap_s7,
    entry_valid,
    entry_flow,
    entry_start,
    entry_rank,
    entry_high,
    entry_low,
    entry_before_s4,
    entry_after_s4,
    entry_previous_s4,
    entry_next_s4
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_cls_tables.vh"

  localparam RANK_W = PS_RANK_W;
  localparam START_W = PW_START_W;
  // Carry-select blocks of the rank arithmetic
  localparam BLOCK_W = 16;
  localparam TOP_W = RANK_W - 2 * BLOCK_W;
  localparam PART_W = 14;

  input wire clk;
  input wire rst_n;
  input wire [FLOW_W-1:0] entry_index_s4;
  input wire [START_W-1:0] entry_stamp_low_s4;
  input wire entry_release_s6;
  input wire entry_fill_s7;
  input wire entry_later_s7;
  input wire entry_earlier_s7;
  input wire entry_after_s7;
  input wire entry_link_previous_s7;
  input wire entry_link_next_s7;
  input wire [START_W-1:0] entry_stamp_low_s7;
  input wire [FLOW_W-1:0] entry_new_flow_s7;
  input wire entry_new_previous_valid_s7;
  input wire [START_W-1:0] entry_new_previous_s7;
  input wire entry_new_next_valid_s7;
  input wire [START_W-1:0] entry_new_next_s7;
  input wire [RANK_W-1:0] entry_new_rank_s7;
  input wire [RANK_W-1:0] entry_new_high_s7;
  input wire [RANK_W-1:0] entry_new_high_gap_s7;
  input wire [RANK_W-1:0] entry_new_low_s7;
  input wire [FE_GAP_W-1:0] entry_gap_s7;
  output reg entry_valid;
  output reg [FLOW_W-1:0] entry_flow;
  output reg [START_W-1:0] entry_start;
  output reg [RANK_W-1:0] entry_rank;
  output reg [RANK_W-1:0] entry_high;
  output reg [RANK_W-1:0] entry_low;
  output wire entry_before_s4;
  output wire entry_after_s4;
  output wire entry_previous_s4;
  output wire entry_next_s4;

  reg previous_valid;
  reg [START_W-1:0] previous;
  reg next_valid;
  reg [START_W-1:0] next;

  // Place against the lookup
  wire same = entry_valid && entry_flow == entry_index_s4;
  wire [START_W-1:0] since_start = entry_stamp_low_s4 - entry_start;
  wire [START_W-1:0] since_previous = entry_stamp_low_s4 - previous;
  wire [START_W-1:0] until_next = next - entry_stamp_low_s4;
  assign entry_before_s4 = same && !since_start[START_W-1];
  assign entry_after_s4 = same && since_start[START_W-1];
  assign entry_previous_s4 = entry_before_s4 && (!next_valid ||
      (!until_next[START_W-1] && until_next != {START_W{1'b0}}));
  assign entry_next_s4 = entry_after_s4 && (!previous_valid || !since_previous[START_W-1]);

  // Rank, high and low less the gap, in carry-select blocks. The blocks
  // are kept as nets of their own, because synthesis otherwise joins them
  // into one chain of adder cells that does not fit in the cycle.
  wire [3*RANK_W-1:0] value = {entry_low, entry_high, entry_rank};
  wire [3*RANK_W-1:0] value_less;
  genvar v;
  generate
    for (v = 0; v < 3; v = v + 1) begin : g_less
      wire [RANK_W-1:0] operand = value[v*RANK_W+:RANK_W];
      (* keep *)
      wire [BLOCK_W:0] low = {1'b0, operand[BLOCK_W-1:0]} - {1'b0, entry_gap_s7[BLOCK_W-1:0]};
      (* keep *)
      wire [BLOCK_W:0] middle = {1'b0, operand[2*BLOCK_W-1:BLOCK_W]} -
          {1'b0, entry_gap_s7[2*BLOCK_W-1:BLOCK_W]};
      (* keep *)
      wire [BLOCK_W:0] middle_borrow = {1'b0, operand[2*BLOCK_W-1:BLOCK_W]} -
          {1'b0, entry_gap_s7[2*BLOCK_W-1:BLOCK_W]} - 1'b1;
      (* keep *)
      wire [TOP_W-1:0] top_borrow = operand[RANK_W-1:2*BLOCK_W] - 1'b1;
      wire [BLOCK_W:0] middle_picked = low[BLOCK_W] ? middle_borrow : middle;
      assign value_less[v*RANK_W+:RANK_W] = {
        middle_picked[BLOCK_W] ? top_borrow : operand[RANK_W-1:2*BLOCK_W],
        middle_picked[BLOCK_W-1:0],
        low[BLOCK_W-1:0]
      };
    end
  endgenerate

  wire [RANK_W-1:0] rank_less = value_less[0+:RANK_W];
  wire [RANK_W-1:0] high_less = value_less[RANK_W+:RANK_W];
  wire [RANK_W-1:0] low_less = value_less[2*RANK_W+:RANK_W];

  // A later frame keeps high - G when it is not below the new frame's high,
  // and an earlier one keeps low when it is below the new frame's low. The
  // sign of the difference needs only the borrows of three parts.
  wire [RANK_W-1:0] bound = entry_after_s7 ? entry_high : entry_low;
  wire [RANK_W-1:0] bound_new = entry_after_s7 ? entry_new_high_gap_s7 : entry_new_low_s7;
  (* keep *)
  wire [PART_W:0] part_low = {1'b0, bound[PART_W-1:0]} - {1'b0, bound_new[PART_W-1:0]};
  (* keep *)
  wire [PART_W:0] part_middle = {1'b0, bound[2*PART_W-1:PART_W]} -
      {1'b0, bound_new[2*PART_W-1:PART_W]};
  (* keep *)
  wire [PART_W:0] part_middle_borrow = {1'b0, bound[2*PART_W-1:PART_W]} -
      {1'b0, bound_new[2*PART_W-1:PART_W]} - 1'b1;
  (* keep *)
  wire [PART_W:0] part_top = {1'b0, bound[3*PART_W-1:2*PART_W]} -
      {1'b0, bound_new[3*PART_W-1:2*PART_W]};
  (* keep *)
  wire [PART_W:0] part_top_borrow = {1'b0, bound[3*PART_W-1:2*PART_W]} -
      {1'b0, bound_new[3*PART_W-1:2*PART_W]} - 1'b1;
  wire borrow_middle = part_low[PART_W] ? part_middle_borrow[PART_W] : part_middle[PART_W];
  wire borrow_top = borrow_middle ? part_top_borrow[PART_W] : part_top[PART_W];
  wire bound_kept = !(bound[RANK_W-1] ^ bound_new[RANK_W-1] ^ borrow_top);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid <= 1'b0;
      entry_flow <= {FLOW_W{1'b0}};
      entry_start <= {START_W{1'b0}};
      previous_valid <= 1'b0;
      previous <= {START_W{1'b0}};
      next_valid <= 1'b0;
      next <= {START_W{1'b0}};
      entry_rank <= {RANK_W{1'b0}};
      entry_high <= {RANK_W{1'b0}};
      entry_low <= {RANK_W{1'b0}};
    end else begin
      if (entry_release_s6) begin
        entry_valid <= 1'b0;
      end
      if (entry_fill_s7) begin
        entry_valid <= 1'b1;
        entry_flow <= entry_new_flow_s7;
        entry_start <= entry_stamp_low_s7;
        previous_valid <= entry_new_previous_valid_s7;
        previous <= entry_new_previous_s7;
        next_valid <= entry_new_next_valid_s7;
        next <= entry_new_next_s7;
        entry_rank <= entry_new_rank_s7;
        entry_high <= entry_new_high_s7;
        entry_low <= entry_new_low_s7;
      end else if (entry_later_s7) begin
        entry_rank <= rank_less;
        entry_low  <= low_less;
        entry_high <= bound_kept ? high_less : entry_new_high_s7;
        if (entry_link_next_s7) begin
          previous_valid <= 1'b1;
          previous <= entry_stamp_low_s7;
        end
      end else if (entry_earlier_s7) begin
        if (bound_kept) begin
          entry_low <= entry_new_low_s7;
        end
        if (entry_link_previous_s7) begin
          next_valid <= 1'b1;
          next <= entry_stamp_low_s7;
        end
      end
    end
  end

endmodule
