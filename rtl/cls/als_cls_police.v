// RC policer of the lookup engine. Every frame is judged in its place in
// start order among its flow's passed frames, in the rank form u = s - i * G
// of the theoretical arrival time rule. The 32 latest passed frames of all
// flows are kept in a window with start-order links and rank bounds, and
// the frames that leave it are folded into one summary word per flow.
module als_cls_police (
    clk,
    rst_n,
    sweep_en,
    sweep_address,
    police_slot_s3,
    police_query_s3,
    police_scrub_s3,
    police_index_s3,
    police_stamp_ns_s3,
    police_stamp_ns_s4,
    police_now_ns,
    police_gap_s4,
    police_burst_s4,
    police_conform_s7
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_cls_tables.vh"

  input wire clk;
  input wire rst_n;
  input wire sweep_en;
  input wire [CLS_SWEEP_W-1:0] sweep_address;
  input wire police_slot_s3;
  input wire police_query_s3;
  input wire police_scrub_s3;
  input wire [FLOW_W-1:0] police_index_s3;
  input wire [NS_W-1:0] police_stamp_ns_s3;
  input wire [NS_W-1:0] police_stamp_ns_s4;
  input wire [NS_W-1:0] police_now_ns;
  input wire [FE_GAP_W-1:0] police_gap_s4;
  input wire [FE_BURST_W-1:0] police_burst_s4;
  output reg police_conform_s7;

  localparam RANK_W = PS_RANK_W;
  localparam START_W = PW_START_W;
  localparam TAU_HALF_W = FE_BURST_W + 16;
  localparam HIGH_PAD = RANK_W - START_W;
  localparam [CLS_WINDOW_COUNT_W-1:0] WINDOW_FULL = CLS_WINDOW;
  localparam [CLS_WINDOW_COUNT_W-1:0] WINDOW_RELEASE = CLS_WINDOW_RELEASE;
  localparam [RANK_W-1:0] RANK_ONE = 1;
  localparam [RANK_W-1:0] RANK_TWO = 2;

  // Adds written as a parallel prefix of carries, because synthesis builds
  // the + operator as a chain of adder cells, which is too slow after a
  // RAM read or a wide mux
  function [RANK_W-1:0] prefix_sum;
    input [RANK_W-1:0] a;
    input [RANK_W-1:0] b;
    reg [RANK_W-1:0] generate_bits;
    reg [RANK_W-1:0] propagate_bits;
    reg [RANK_W-1:0] generate_next;
    reg [RANK_W-1:0] propagate_next;
    integer distance;
    integer bit_index;
    begin
      generate_bits  = a & b;
      propagate_bits = a ^ b;
      for (distance = 1; distance < RANK_W; distance = distance * 2) begin
        generate_next  = generate_bits;
        propagate_next = propagate_bits;
        for (bit_index = distance; bit_index < RANK_W; bit_index = bit_index + 1) begin
          generate_next[bit_index] = generate_bits[bit_index] |
              (propagate_bits[bit_index] & generate_bits[bit_index-distance]);
          propagate_next[bit_index] = propagate_bits[bit_index] & propagate_bits[bit_index-distance];
        end
        generate_bits  = generate_next;
        propagate_bits = propagate_next;
      end
      prefix_sum = (a ^ b) ^ {generate_bits[RANK_W-2:0], 1'b0};
    end
  endfunction

  // Sums of several terms, carried through 3:2 compressors, so that only
  // the last add has a carry chain
  function [2*RANK_W-1:0] compress;
    input [RANK_W-1:0] a;
    input [RANK_W-1:0] b;
    input [RANK_W-1:0] c;
    begin
      compress = {((a & b) | (a & c) | (b & c)) << 1, a ^ b ^ c};
    end
  endfunction

  function [RANK_W-1:0] sum4;
    input [RANK_W-1:0] a;
    input [RANK_W-1:0] b;
    input [RANK_W-1:0] c;
    input [RANK_W-1:0] d;
    reg [2*RANK_W-1:0] first;
    reg [2*RANK_W-1:0] second;
    begin
      first  = compress(a, b, c);
      second = compress(first[RANK_W-1:0], first[2*RANK_W-1:RANK_W], d);
      sum4   = prefix_sum(second[RANK_W-1:0], second[2*RANK_W-1:RANK_W]);
    end
  endfunction

  function [RANK_W-1:0] sum6;
    input [RANK_W-1:0] a;
    input [RANK_W-1:0] b;
    input [RANK_W-1:0] c;
    input [RANK_W-1:0] d;
    input [RANK_W-1:0] e;
    input [RANK_W-1:0] f;
    reg [2*RANK_W-1:0] first;
    reg [2*RANK_W-1:0] second;
    reg [2*RANK_W-1:0] third;
    reg [2*RANK_W-1:0] fourth;
    begin
      first  = compress(a, b, c);
      second = compress(d, e, f);
      third  = compress(first[RANK_W-1:0], first[2*RANK_W-1:RANK_W], second[RANK_W-1:0]);
      fourth = compress(third[RANK_W-1:0], third[2*RANK_W-1:RANK_W], second[2*RANK_W-1:RANK_W]);
      sum6   = prefix_sum(fourth[RANK_W-1:0], fourth[2*RANK_W-1:RANK_W]);
    end
  endfunction

  // A rank plus a short start difference, the upper part picked by the carry
  function [RANK_W-1:0] add_short;
    input [RANK_W-1:0] rank;
    input [START_W-1:0] delta;
    input negative;
    reg [START_W:0] low;
    reg [HIGH_PAD-1:0] up;
    reg [HIGH_PAD-1:0] down;
    begin
      low  = {1'b0, rank[START_W-1:0]} + {1'b0, delta};
      up   = rank[RANK_W-1:START_W] + 1'b1;
      down = rank[RANK_W-1:START_W] - 1'b1;
      if (negative) begin
        add_short = {low[START_W] ? rank[RANK_W-1:START_W] : down, low[START_W-1:0]};
      end else begin
        add_short = {low[START_W] ? up : rank[RANK_W-1:START_W], low[START_W-1:0]};
      end
    end
  endfunction

  // Summary RAM port
  reg summary_en;
  reg summary_we;
  reg [FLOW_W-1:0] summary_address;
  reg [PS_W-1:0] summary_write_data;
  wire [PS_W-1:0] summary_read_data;

  // Window control
  reg [CLS_WINDOW_W-1:0] window_head;
  reg [CLS_WINDOW_COUNT_W-1:0] window_count;
  wire [CLS_WINDOW_W-1:0] window_tail;

  // Entry fields side by side
  wire [CLS_WINDOW-1:0] entry_valid;
  wire [CLS_WINDOW*FLOW_W-1:0] entry_flow;
  wire [CLS_WINDOW*START_W-1:0] entry_start;
  wire [CLS_WINDOW*RANK_W-1:0] entry_rank;
  wire [CLS_WINDOW*RANK_W-1:0] entry_high;
  wire [CLS_WINDOW*RANK_W-1:0] entry_low;
  wire [CLS_WINDOW-1:0] entry_before_s4;
  wire [CLS_WINDOW-1:0] entry_after_s4;
  wire [CLS_WINDOW-1:0] entry_previous_s4;
  wire [CLS_WINDOW-1:0] entry_next_s4;

  // Fifth cycle
  reg police_late_s4;
  reg police_slot_s4;
  reg police_query_s4;
  reg police_scrub_s4;
  reg [FLOW_W-1:0] police_index_s4;

  // Sixth cycle
  reg police_query_s5;
  reg [FLOW_W-1:0] police_index_s5;
  reg [START_W-1:0] police_stamp_low_s5;
  reg [RANK_W-1:0] police_stamp_s5;
  reg police_late_s5;
  reg [CLS_WINDOW-1:0] police_before_s5;
  reg [CLS_WINDOW-1:0] police_after_s5;
  reg [CLS_WINDOW-1:0] police_previous_s5;
  reg [CLS_WINDOW-1:0] police_next_s5;
  reg police_summary_valid_s5;
  reg police_summary_fresh_s5;
  reg police_before_summary_s5;
  reg [RANK_W-1:0] police_summary_base_s5;
  reg [RANK_W-1:0] police_summary_high_s5;
  reg [FE_GAP_W-1:0] police_gap_s5;
  reg [FE_BURST_W-1:0] police_extra_s5;
  reg police_clear_s5;
  reg [FLOW_W-1:0] police_scrub_index_s5;
  reg police_release_s5;
  reg [CLS_WINDOW_W-1:0] police_release_entry_s5;
  reg [FLOW_W-1:0] police_release_flow_s5;
  reg [START_W-1:0] police_release_age_s5;
  reg [RANK_W-1:0] police_release_rank_s5;
  reg [RANK_W-1:0] police_release_high_s5;
  reg [RANK_W-1:0] police_now_s5;

  // Seventh cycle
  reg police_query_s6;
  reg [FLOW_W-1:0] police_index_s6;
  reg [START_W-1:0] police_stamp_low_s6;
  reg police_stale_s6;
  reg [CLS_WINDOW-1:0] police_before_s6;
  reg [CLS_WINDOW-1:0] police_after_s6;
  reg [CLS_WINDOW-1:0] police_previous_s6;
  reg [CLS_WINDOW-1:0] police_next_s6;
  reg police_has_previous_s6;
  reg police_has_next_s6;
  reg [START_W-1:0] police_previous_start_s6;
  reg [START_W-1:0] police_next_start_s6;
  reg [RANK_W-1:0] police_base_s6;
  reg police_base_less_gap_s6;
  reg [RANK_W-1:0] police_correction_s6;
  reg police_has_upper_s6;
  reg [RANK_W-1:0] police_upper_s6;
  reg [RANK_W-1:0] police_next_low_less_s6;
  reg [FE_GAP_W-1:0] police_gap_s6;
  reg [TAU_HALF_W-1:0] police_tau_low_s6;
  reg [TAU_HALF_W-1:0] police_tau_high_s6;
  reg police_clear_s6;
  reg [FLOW_W-1:0] police_scrub_index_s6;
  reg police_release_s6;
  reg [CLS_WINDOW_W-1:0] police_release_entry_s6;
  reg [FLOW_W-1:0] police_release_flow_s6;
  reg police_release_replace_s6;
  reg police_release_keep_high_s6;
  reg police_release_take_high_s6;
  reg [RANK_W-1:0] police_release_start_s6;
  reg [RANK_W-1:0] police_release_rank_s6;
  reg [RANK_W-1:0] police_summary_start_s6;
  reg [RANK_W-1:0] police_summary_rank_s6;
  reg [RANK_W-1:0] police_excess_fresh_s6;
  reg [RANK_W-1:0] police_excess_joined_s6;
  reg [RANK_W-1:0] police_excess_kept_s6;
  reg [RANK_W-1:0] police_excess_raised_s6;

  // Eighth cycle
  reg police_insert_s7;
  reg [FLOW_W-1:0] police_index_s7;
  reg [START_W-1:0] police_stamp_low_s7;
  reg [CLS_WINDOW-1:0] police_before_s7;
  reg [CLS_WINDOW-1:0] police_after_s7;
  reg [CLS_WINDOW-1:0] police_previous_s7;
  reg [CLS_WINDOW-1:0] police_next_s7;
  reg police_has_previous_s7;
  reg police_has_next_s7;
  reg [START_W-1:0] police_previous_start_s7;
  reg [START_W-1:0] police_next_start_s7;
  reg [FE_GAP_W-1:0] police_gap_s7;
  reg [RANK_W-1:0] police_rank_s7;
  reg [RANK_W-1:0] police_high_s7;
  reg [RANK_W-1:0] police_high_gap_s7;
  reg [RANK_W-1:0] police_low_s7;


  // Summary RAM, read by a lookup or scrub in the fourth cycle and by a
  // release in the fifth, written by a release or scrub in the seventh
  wire [PS_W-1:0] police_release_word_s6;
  wire police_release_commit_s6;
  wire police_release_want_s4;
  wire [FLOW_W-1:0] police_head_flow_s4;

  always @(*) begin
    summary_en = 1'b0;
    summary_we = 1'b0;
    summary_address = police_index_s3;
    summary_write_data = {PS_W{1'b0}};
    if (sweep_en) begin
      summary_en = sweep_address < FLOWS;
      summary_we = 1'b1;
      summary_address = sweep_address[FLOW_W-1:0];
    end else if (police_release_commit_s6) begin
      summary_en = 1'b1;
      summary_we = 1'b1;
      summary_address = police_release_flow_s6;
      summary_write_data = police_release_word_s6;
    end else if (police_clear_s6) begin
      summary_en = 1'b1;
      summary_we = 1'b1;
      summary_address = police_scrub_index_s6;
    end else if (police_release_want_s4) begin
      summary_en = 1'b1;
      summary_address = police_head_flow_s4;
    end else begin
      summary_en = police_query_s3 || police_scrub_s3;
    end
  end

  als_ram_sp #(
      .DEPTH (FLOWS),
      .WIDTH (PS_W),
      .ADDR_W(FLOW_W)
  ) u_summary (
      .clk  (clk),
      .en   (summary_en),
      .we   (summary_we),
      .addr (summary_address),
      .wdata(summary_write_data),
      .rdata(summary_read_data)
  );

  // Lateness in the fourth cycle, against the local time registered in the
  // third. A policed frame is at most three integration cycles old, far
  // below 2^42 ns, so 43 bits of the difference are enough.
  wire [RANK_W-1:0] police_lateness_s3 = sum4(
      police_now_ns[RANK_W-1:0], ~police_stamp_ns_s3[RANK_W-1:0], RANK_ONE, {RANK_W{1'b0}}
  );

  // Fifth cycle: place of every entry against the lookup
  wire [START_W-1:0] police_stamp_low_s4 = police_stamp_ns_s4[START_W-1:0];
  wire [RANK_W-1:0] police_stamp_s4 = police_stamp_ns_s4[RANK_W-1:0];
  wire [RANK_W-1:0] police_now_s4 = police_now_ns[RANK_W-1:0];

  assign window_tail = window_head + window_count[CLS_WINDOW_W-1:0];

  genvar e;
  generate
    for (e = 0; e < CLS_WINDOW; e = e + 1) begin : g_entry
      als_cls_police_entry u_entry (
          .clk                        (clk),
          .rst_n                      (rst_n),
          .entry_index_s4             (police_index_s4),
          .entry_stamp_low_s4         (police_stamp_low_s4),
          .entry_release_s6           (police_release_commit_s6 && police_release_entry_s6 == e),
          .entry_fill_s7              (police_insert_s7 && window_tail == e),
          .entry_later_s7             (police_insert_s7 && police_after_s7[e]),
          .entry_earlier_s7           (police_insert_s7 && police_before_s7[e]),
          .entry_after_s7             (police_after_s7[e]),
          .entry_link_previous_s7     (police_previous_s7[e]),
          .entry_link_next_s7         (police_next_s7[e]),
          .entry_stamp_low_s7         (police_stamp_low_s7),
          .entry_new_flow_s7          (police_index_s7),
          .entry_new_previous_valid_s7(police_has_previous_s7),
          .entry_new_previous_s7      (police_previous_start_s7),
          .entry_new_next_valid_s7    (police_has_next_s7),
          .entry_new_next_s7          (police_next_start_s7),
          .entry_new_rank_s7          (police_rank_s7),
          .entry_new_high_s7          (police_high_s7),
          .entry_new_high_gap_s7      (police_high_gap_s7),
          .entry_new_low_s7           (police_low_s7),
          .entry_gap_s7               (police_gap_s7),
          .entry_valid                (entry_valid[e]),
          .entry_flow                 (entry_flow[e*FLOW_W+:FLOW_W]),
          .entry_start                (entry_start[e*START_W+:START_W]),
          .entry_rank                 (entry_rank[e*RANK_W+:RANK_W]),
          .entry_high                 (entry_high[e*RANK_W+:RANK_W]),
          .entry_low                  (entry_low[e*RANK_W+:RANK_W]),
          .entry_before_s4            (entry_before_s4[e]),
          .entry_after_s4             (entry_after_s4[e]),
          .entry_previous_s4          (entry_previous_s4[e]),
          .entry_next_s4              (entry_next_s4[e])
      );
    end
  endgenerate

  // Release of the entry looked up first
  assign police_head_flow_s4 = entry_flow[window_head*FLOW_W+:FLOW_W];
  wire [START_W-1:0] police_head_start_s4 = entry_start[window_head*START_W+:START_W];
  wire [RANK_W-1:0] police_head_rank_s4 = entry_rank[window_head*RANK_W+:RANK_W];
  wire [RANK_W-1:0] police_head_high_s4 = entry_high[window_head*RANK_W+:RANK_W];
  wire [START_W-1:0] police_head_age_s4 = police_now_s4[START_W-1:0] - police_head_start_s4;
  wire police_head_old_s4 = police_head_age_s4[START_W-1:CLS_LATE_BIT] !=
      {(START_W - CLS_LATE_BIT) {1'b0}};
  assign police_release_want_s4 = police_slot_s4 && entry_valid[window_head] &&
      (window_count >= WINDOW_RELEASE || police_head_old_s4);

  // Summary fields of the fourth cycle's read
  wire police_summary_valid_s4 = summary_read_data[PS_VALID_BIT];
  wire [RANK_W-1:0] police_summary_start_s4 = summary_read_data[PS_START_LSB+:RANK_W];
  wire [RANK_W-1:0] police_summary_rank_s4 = summary_read_data[PS_RANK_LSB+:RANK_W];
  wire [RANK_W-1:0] police_summary_excess_s4 = {
    {(RANK_W - PS_EXCESS_W) {1'b0}}, summary_read_data[PS_EXCESS_LSB+:PS_EXCESS_W]
  };
  wire [RANK_W-1:0] police_scrub_age_s4 = sum4(
      police_now_s4, ~police_summary_start_s4, RANK_ONE, {RANK_W{1'b0}}
  );
  wire [RANK_W-1:0] police_summary_age_s4 = sum4(
      police_stamp_s4, ~police_summary_start_s4, RANK_ONE, {RANK_W{1'b0}}
  );

  // Sixth cycle: neighbours, the summary and the tolerance
  reg [START_W-1:0] police_previous_start_s5;
  reg [RANK_W-1:0] police_previous_rank_s5;
  reg [RANK_W-1:0] police_previous_high_s5;
  reg [START_W-1:0] police_next_start_s5;
  reg [RANK_W-1:0] police_next_rank_s5;
  reg [RANK_W-1:0] police_next_low_s5;
  integer k;
  always @(*) begin
    police_previous_start_s5 = {START_W{1'b0}};
    police_previous_rank_s5 = {RANK_W{1'b0}};
    police_previous_high_s5 = {RANK_W{1'b0}};
    police_next_start_s5 = {START_W{1'b0}};
    police_next_rank_s5 = {RANK_W{1'b0}};
    police_next_low_s5 = {RANK_W{1'b0}};
    for (k = 0; k < CLS_WINDOW; k = k + 1) begin
      police_previous_start_s5 = police_previous_start_s5 |
          (entry_start[k*START_W+:START_W] & {START_W{police_previous_s5[k]}});
      police_previous_rank_s5 = police_previous_rank_s5 |
          (entry_rank[k*RANK_W+:RANK_W] & {RANK_W{police_previous_s5[k]}});
      police_previous_high_s5 = police_previous_high_s5 |
          (entry_high[k*RANK_W+:RANK_W] & {RANK_W{police_previous_s5[k]}});
      police_next_start_s5 = police_next_start_s5 |
          (entry_start[k*START_W+:START_W] & {START_W{police_next_s5[k]}});
      police_next_rank_s5 = police_next_rank_s5 |
          (entry_rank[k*RANK_W+:RANK_W] & {RANK_W{police_next_s5[k]}});
      police_next_low_s5 = police_next_low_s5 |
          (entry_low[k*RANK_W+:RANK_W] & {RANK_W{police_next_s5[k]}});
    end
  end

  wire police_has_previous_s5 = |police_previous_s5;
  wire police_has_next_s5 = |police_next_s5;
  wire [START_W-1:0] police_previous_delta_s5 = police_stamp_low_s5 - police_previous_start_s5;
  wire [START_W-1:0] police_next_delta_s5 = police_stamp_low_s5 - police_next_start_s5;
  wire [RANK_W-1:0] police_gap_wide_s5 = {{(RANK_W - FE_GAP_W) {1'b0}}, police_gap_s5};

  // The rank of the new frame before the gap that the frames before it add
  reg [RANK_W-1:0] police_base_s5;
  always @(*) begin
    if (police_has_previous_s5) begin
      police_base_s5 = add_short(police_previous_rank_s5, police_previous_delta_s5, 1'b0);
    end else if (police_summary_valid_s5) begin
      police_base_s5 = police_summary_base_s5;
    end else if (police_has_next_s5) begin
      police_base_s5 = add_short(police_next_rank_s5, police_next_delta_s5, 1'b1);
    end else begin
      police_base_s5 = police_stamp_s5;
    end
  end

  // Release: the summary read in the fifth cycle arrives here. A scrub
  // clear in the same slot goes first, and the entry waits for the next.
  wire police_fold_valid_s5 = summary_read_data[PS_VALID_BIT];
  wire [RANK_W-1:0] police_fold_start_s5 = summary_read_data[PS_START_LSB+:RANK_W];
  wire [RANK_W-1:0] police_fold_rank_s5 = summary_read_data[PS_RANK_LSB+:RANK_W];
  wire [RANK_W-1:0] police_fold_excess_s5 = {
    {(RANK_W - PS_EXCESS_W) {1'b0}}, summary_read_data[PS_EXCESS_LSB+:PS_EXCESS_W]
  };
  wire [RANK_W-1:0] police_release_age_wide_s5 = {
    {(RANK_W - START_W) {1'b0}}, police_release_age_s5
  };
  wire [RANK_W-1:0] police_fold_age_s5 = sum4(
      police_now_s5, ~police_fold_start_s5, RANK_ONE, {RANK_W{1'b0}}
  );
  wire [RANK_W-1:0] police_fold_order_s5 = sum4(
      police_now_s5, ~police_release_age_wide_s5, ~police_fold_start_s5, RANK_TWO
  );
  wire [RANK_W-1:0] police_fold_high_over_s5 = sum4(
      police_fold_rank_s5,
      police_fold_excess_s5,
      ~police_release_high_s5,
      {
        {(RANK_W - 1) {1'b0}}, 1'b1
      }
  );
  wire police_fold_fresh_s5 = police_fold_valid_s5 &&
      police_fold_age_s5[RANK_W-1:PS_AGE_BIT] == {(RANK_W - PS_AGE_BIT) {1'b0}};
  wire unused_bits = &{
    1'b0,
    police_scrub_age_s4[PS_AGE_BIT-1:0],
    police_fold_age_s5[PS_AGE_BIT-1:0],
    police_stamp_ns_s4[NS_W-1:RANK_W],
    police_stamp_ns_s3[NS_W-1:RANK_W],
    police_now_ns[NS_W-1:RANK_W],
    police_lateness_s3[CLS_LATE_BIT-1:0]
  };

  // Seventh cycle: verdict
  wire [RANK_W-1:0] police_gap_wide_s6 = {{(RANK_W - FE_GAP_W) {1'b0}}, police_gap_s6};
  wire [RANK_W-1:0] police_tau_low_s6_wide = {{(RANK_W - TAU_HALF_W) {1'b0}}, police_tau_low_s6};
  wire [RANK_W-1:0] police_tau_high_s6_wide = {
    {(RANK_W - TAU_HALF_W - 16) {1'b0}}, police_tau_high_s6, 16'd0
  };
  wire [RANK_W-1:0] police_rank_s6 = sum4(
      police_base_s6, ~police_correction_s6, RANK_ONE, {RANK_W{1'b0}}
  );

  // u + tau >= U-
  wire [RANK_W-1:0] police_fit_s6 = sum6(
      police_base_s6,
      ~police_correction_s6,
      police_tau_low_s6_wide,
      police_tau_high_s6_wide,
      ~police_upper_s6,
      RANK_TWO
  );
  // u + G <= U+ + tau and U- + G <= U+ + tau, with U+ - G formed before
  wire [RANK_W-1:0] police_room_rank_s6 = sum6(
      police_next_low_less_s6,
      police_correction_s6,
      police_tau_low_s6_wide,
      police_tau_high_s6_wide,
      ~police_base_s6,
      RANK_ONE
  );
  wire [RANK_W-1:0] police_room_upper_s6 = sum6(
      police_next_low_less_s6,
      police_tau_low_s6_wide,
      police_tau_high_s6_wide,
      ~police_upper_s6,
      RANK_ONE,
      {RANK_W{1'b0}}
  );
  // New bounds: high = max(U-, u), low = min(u, U+ - G)
  wire [RANK_W-1:0] police_over_upper_s6 = sum4(
      police_base_s6, ~police_correction_s6, ~police_upper_s6, RANK_TWO
  );
  wire [RANK_W-1:0] police_under_next_s6 = sum4(
      police_next_low_less_s6, police_correction_s6, ~police_base_s6, RANK_ONE
  );
  wire police_rank_high_s6 = !police_has_upper_s6 || !police_over_upper_s6[RANK_W-1];
  wire police_rank_low_s6 = !police_has_next_s6 || !police_under_next_s6[RANK_W-1];
  wire [RANK_W-1:0] police_rank_gap_s6 = police_base_less_gap_s6 ? police_base_s6 : prefix_sum(
      police_base_s6, police_gap_wide_s6
  );
  wire [RANK_W-1:0] police_upper_gap_s6 = prefix_sum(police_upper_s6, police_gap_wide_s6);

  wire police_fits_s6 = !police_has_upper_s6 || !police_fit_s6[RANK_W-1];
  wire police_room_s6 = !police_has_next_s6 ||
      (!police_room_rank_s6[RANK_W-1] && (!police_has_upper_s6 || !police_room_upper_s6[RANK_W-1]));
  wire police_full_s6 = window_count == WINDOW_FULL && !police_release_commit_s6;
  wire police_gap_zero_s6 = police_gap_s6 == {FE_GAP_W{1'b0}};
  wire police_stale_all_s6 = police_stale_s6 || police_full_s6;
  wire police_pass_s6 = police_gap_zero_s6 || (!police_stale_all_s6 && police_fits_s6 &&
      police_room_s6);

  // Release word: the released frame becomes the summary's latest frame
  // when it started after it or the summary is stale
  assign police_release_commit_s6 = police_release_s6 && !police_clear_s6 &&
      !(police_query_s6 && police_after_s6[police_release_entry_s6]);
  wire [RANK_W-1:0] police_release_excess_s6 = police_release_replace_s6 ?
      (police_release_keep_high_s6 ? police_excess_joined_s6 : police_excess_fresh_s6) :
      (police_release_take_high_s6 ? police_excess_raised_s6 : police_excess_kept_s6);
  wire police_excess_over_s6 = police_release_excess_s6[RANK_W-1:PS_EXCESS_W] !=
      {(RANK_W - PS_EXCESS_W) {1'b0}};
  wire [PS_EXCESS_W-1:0] police_release_excess_cut_s6 = police_excess_over_s6 ?
      {PS_EXCESS_W{1'b1}} : police_release_excess_s6[PS_EXCESS_W-1:0];
  assign police_release_word_s6 = {
    police_release_excess_cut_s6,
    police_release_replace_s6 ? police_release_rank_s6 : police_summary_rank_s6,
    police_release_replace_s6 ? police_release_start_s6 : police_summary_start_s6,
    1'b1
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_head  <= {CLS_WINDOW_W{1'b0}};
      window_count <= {CLS_WINDOW_COUNT_W{1'b0}};
    end else begin
      if (police_release_commit_s6) begin
        window_head <= window_head + 1'b1;
      end
      case ({
        police_insert_s7, police_release_commit_s6
      })
        2'b10:   window_count <= window_count + 1'b1;
        2'b01:   window_count <= window_count - 1'b1;
        default: window_count <= window_count;
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      police_late_s4 <= 1'b0;
      police_slot_s4 <= 1'b0;
      police_query_s4 <= 1'b0;
      police_scrub_s4 <= 1'b0;
      police_index_s4 <= {FLOW_W{1'b0}};
      police_query_s5 <= 1'b0;
      police_index_s5 <= {FLOW_W{1'b0}};
      police_stamp_low_s5 <= {START_W{1'b0}};
      police_stamp_s5 <= {RANK_W{1'b0}};
      police_late_s5 <= 1'b0;
      police_before_s5 <= {CLS_WINDOW{1'b0}};
      police_after_s5 <= {CLS_WINDOW{1'b0}};
      police_previous_s5 <= {CLS_WINDOW{1'b0}};
      police_next_s5 <= {CLS_WINDOW{1'b0}};
      police_summary_valid_s5 <= 1'b0;
      police_summary_fresh_s5 <= 1'b0;
      police_before_summary_s5 <= 1'b0;
      police_summary_base_s5 <= {RANK_W{1'b0}};
      police_summary_high_s5 <= {RANK_W{1'b0}};
      police_gap_s5 <= {FE_GAP_W{1'b0}};
      police_extra_s5 <= {FE_BURST_W{1'b0}};
      police_clear_s5 <= 1'b0;
      police_scrub_index_s5 <= {FLOW_W{1'b0}};
      police_release_s5 <= 1'b0;
      police_release_entry_s5 <= {CLS_WINDOW_W{1'b0}};
      police_release_flow_s5 <= {FLOW_W{1'b0}};
      police_release_age_s5 <= {START_W{1'b0}};
      police_release_rank_s5 <= {RANK_W{1'b0}};
      police_release_high_s5 <= {RANK_W{1'b0}};
      police_now_s5 <= {RANK_W{1'b0}};
      police_query_s6 <= 1'b0;
      police_index_s6 <= {FLOW_W{1'b0}};
      police_stamp_low_s6 <= {START_W{1'b0}};
      police_stale_s6 <= 1'b0;
      police_before_s6 <= {CLS_WINDOW{1'b0}};
      police_after_s6 <= {CLS_WINDOW{1'b0}};
      police_previous_s6 <= {CLS_WINDOW{1'b0}};
      police_next_s6 <= {CLS_WINDOW{1'b0}};
      police_has_previous_s6 <= 1'b0;
      police_has_next_s6 <= 1'b0;
      police_previous_start_s6 <= {START_W{1'b0}};
      police_next_start_s6 <= {START_W{1'b0}};
      police_base_s6 <= {RANK_W{1'b0}};
      police_base_less_gap_s6 <= 1'b0;
      police_correction_s6 <= {RANK_W{1'b0}};
      police_has_upper_s6 <= 1'b0;
      police_upper_s6 <= {RANK_W{1'b0}};
      police_next_low_less_s6 <= {RANK_W{1'b0}};
      police_gap_s6 <= {FE_GAP_W{1'b0}};
      police_tau_low_s6 <= {TAU_HALF_W{1'b0}};
      police_tau_high_s6 <= {TAU_HALF_W{1'b0}};
      police_clear_s6 <= 1'b0;
      police_scrub_index_s6 <= {FLOW_W{1'b0}};
      police_release_s6 <= 1'b0;
      police_release_entry_s6 <= {CLS_WINDOW_W{1'b0}};
      police_release_flow_s6 <= {FLOW_W{1'b0}};
      police_release_replace_s6 <= 1'b0;
      police_release_keep_high_s6 <= 1'b0;
      police_release_take_high_s6 <= 1'b0;
      police_release_start_s6 <= {RANK_W{1'b0}};
      police_release_rank_s6 <= {RANK_W{1'b0}};
      police_summary_start_s6 <= {RANK_W{1'b0}};
      police_summary_rank_s6 <= {RANK_W{1'b0}};
      police_excess_fresh_s6 <= {RANK_W{1'b0}};
      police_excess_joined_s6 <= {RANK_W{1'b0}};
      police_excess_kept_s6 <= {RANK_W{1'b0}};
      police_excess_raised_s6 <= {RANK_W{1'b0}};
      police_conform_s7 <= 1'b0;
      police_insert_s7 <= 1'b0;
      police_index_s7 <= {FLOW_W{1'b0}};
      police_stamp_low_s7 <= {START_W{1'b0}};
      police_before_s7 <= {CLS_WINDOW{1'b0}};
      police_after_s7 <= {CLS_WINDOW{1'b0}};
      police_previous_s7 <= {CLS_WINDOW{1'b0}};
      police_next_s7 <= {CLS_WINDOW{1'b0}};
      police_has_previous_s7 <= 1'b0;
      police_has_next_s7 <= 1'b0;
      police_previous_start_s7 <= {START_W{1'b0}};
      police_next_start_s7 <= {START_W{1'b0}};
      police_gap_s7 <= {FE_GAP_W{1'b0}};
      police_rank_s7 <= {RANK_W{1'b0}};
      police_high_s7 <= {RANK_W{1'b0}};
      police_high_gap_s7 <= {RANK_W{1'b0}};
      police_low_s7 <= {RANK_W{1'b0}};
    end else begin
      // Fifth cycle
      police_late_s4 <= !police_lateness_s3[RANK_W-1] &&
          police_lateness_s3[RANK_W-2:CLS_LATE_BIT] != {(RANK_W - 1 - CLS_LATE_BIT) {1'b0}};
      police_slot_s4 <= police_slot_s3 && !sweep_en;
      police_query_s4 <= police_query_s3 && !sweep_en;
      police_scrub_s4 <= police_scrub_s3 && !sweep_en;
      police_index_s4 <= police_index_s3;

      // Sixth cycle
      police_query_s5 <= police_query_s4;
      police_index_s5 <= police_index_s4;
      police_stamp_low_s5 <= police_stamp_low_s4;
      police_stamp_s5 <= police_stamp_s4;
      police_late_s5 <= police_late_s4;
      police_before_s5 <= entry_before_s4;
      police_after_s5 <= entry_after_s4;
      police_previous_s5 <= entry_previous_s4;
      police_next_s5 <= entry_next_s4;
      police_summary_valid_s5 <= police_query_s4 && police_summary_valid_s4;
      police_summary_fresh_s5 <= police_query_s4 && police_summary_valid_s4 &&
          police_summary_age_s4[RANK_W-1:PS_AGE_BIT] == {(RANK_W - PS_AGE_BIT) {1'b0}};
      police_before_summary_s5 <= police_query_s4 && police_summary_valid_s4 &&
          police_summary_age_s4[RANK_W-1];
      police_summary_base_s5 <= sum4(
          police_summary_rank_s4, police_stamp_s4, ~police_summary_start_s4, RANK_ONE
      );
      police_summary_high_s5 <= prefix_sum(police_summary_rank_s4, police_summary_excess_s4);
      police_gap_s5 <= police_gap_s4;
      police_extra_s5 <= (police_burst_s4 == {FE_BURST_W{1'b0}}) ? {FE_BURST_W{1'b0}} :
          police_burst_s4 - 1'b1;
      police_clear_s5 <= police_scrub_s4 && police_summary_valid_s4 &&
          police_scrub_age_s4[RANK_W-1:PS_AGE_BIT] != {(RANK_W - PS_AGE_BIT) {1'b0}};
      police_scrub_index_s5 <= police_index_s4;
      police_release_s5 <= police_release_want_s4;
      police_release_entry_s5 <= window_head;
      police_release_flow_s5 <= police_head_flow_s4;
      police_release_age_s5 <= police_head_age_s4;
      police_release_rank_s5 <= police_head_rank_s4;
      police_release_high_s5 <= police_head_high_s4;
      police_now_s5 <= police_now_s4;

      // Seventh cycle
      police_query_s6 <= police_query_s5;
      police_index_s6 <= police_index_s5;
      police_stamp_low_s6 <= police_stamp_low_s5;
      police_stale_s6 <= police_late_s5 || police_before_summary_s5;
      police_before_s6 <= police_before_s5;
      police_after_s6 <= police_after_s5;
      police_previous_s6 <= police_previous_s5;
      police_next_s6 <= police_next_s5;
      police_has_previous_s6 <= police_has_previous_s5;
      police_has_next_s6 <= police_has_next_s5;
      police_previous_start_s6 <= police_previous_start_s5;
      police_next_start_s6 <= police_next_start_s5;
      police_base_s6 <= police_base_s5;
      police_base_less_gap_s6 <= police_has_previous_s5 || police_summary_valid_s5;
      police_correction_s6 <= (police_has_previous_s5 || police_summary_valid_s5) ?
          police_gap_wide_s5 : {RANK_W{1'b0}};
      police_has_upper_s6 <= police_has_previous_s5 || police_summary_fresh_s5;
      police_upper_s6 <= police_has_previous_s5 ? police_previous_high_s5 : police_summary_high_s5;
      police_next_low_less_s6 <= sum4(
          police_next_low_s5, ~police_gap_wide_s5, RANK_ONE, {RANK_W{1'b0}}
      );
      police_gap_s6 <= police_gap_s5;
      police_tau_low_s6 <= {16'd0, police_extra_s5} * {8'd0, police_gap_s5[15:0]};
      police_tau_high_s6 <= {16'd0, police_extra_s5} * {8'd0, police_gap_s5[31:16]};
      police_clear_s6 <= police_clear_s5;
      police_scrub_index_s6 <= police_scrub_index_s5;
      police_release_s6 <= police_release_s5;
      police_release_entry_s6 <= police_release_entry_s5;
      police_release_flow_s6 <= police_release_flow_s5;
      police_release_replace_s6 <= !police_fold_fresh_s5 || !police_fold_order_s5[RANK_W-1];
      police_release_keep_high_s6 <= police_fold_fresh_s5 && !police_fold_high_over_s5[RANK_W-1];
      police_release_take_high_s6 <= police_fold_high_over_s5[RANK_W-1];
      police_release_start_s6 <= sum4(
          police_now_s5, ~police_release_age_wide_s5, RANK_ONE, {RANK_W{1'b0}}
      );
      police_release_rank_s6 <= police_release_rank_s5;
      police_summary_start_s6 <= police_fold_start_s5;
      police_summary_rank_s6 <= police_fold_rank_s5;
      police_excess_fresh_s6 <= sum4(
          police_release_high_s5, ~police_release_rank_s5, RANK_ONE, {RANK_W{1'b0}}
      );
      police_excess_joined_s6 <= sum4(
          police_fold_rank_s5, police_fold_excess_s5, ~police_release_rank_s5, RANK_ONE
      );
      police_excess_kept_s6 <= police_fold_excess_s5;
      police_excess_raised_s6 <= sum4(
          police_release_high_s5, ~police_fold_rank_s5, RANK_ONE, {RANK_W{1'b0}}
      );

      // Eighth cycle
      police_conform_s7 <= !police_query_s6 || police_pass_s6;
      police_insert_s7 <= police_query_s6 && !police_stale_all_s6 && police_pass_s6;
      police_index_s7 <= police_index_s6;
      police_stamp_low_s7 <= police_stamp_low_s6;
      police_before_s7 <= police_before_s6;
      police_after_s7 <= police_after_s6;
      police_previous_s7 <= police_previous_s6;
      police_next_s7 <= police_next_s6;
      police_has_previous_s7 <= police_has_previous_s6;
      police_has_next_s7 <= police_has_next_s6;
      police_previous_start_s7 <= police_previous_start_s6;
      police_next_start_s7 <= police_next_start_s6;
      police_gap_s7 <= police_gap_s6;
      police_rank_s7 <= police_rank_s6;
      police_high_s7 <= police_rank_high_s6 ? police_rank_s6 : police_upper_s6;
      police_high_gap_s7 <= police_rank_high_s6 ? police_rank_gap_s6 : police_upper_gap_s6;
      police_low_s7 <= police_rank_low_s6 ? police_rank_s6 : police_next_low_less_s6;
    end
  end

endmodule
