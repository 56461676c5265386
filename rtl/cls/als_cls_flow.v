// Flow configuration and policer state of the lookup engine. A lookup of a
// flow reads both in the fourth cycle of its slot and checks the receive
// window. An RC frame is policed in its start-order place among the flow's
// two latest passed frames, and the state is written back three cycles
// after the read, before the next slot can read it.
module als_cls_flow (
    clk,
    rst_n,
    sweep_en,
    sweep_address,
    flow_command_s2,
    flow_command_s3,
    command_operation,
    command_address,
    command_write_data,
    flow_status,
    flow_read_data,
    flow_read_s3,
    flow_police_s3,
    flow_scrub_s3,
    flow_index_s3,
    flow_bank_s3,
    flow_stamp_ns_s4,
    flow_cycle_s4,
    flow_delta_s4,
    flow_far_s4,
    flow_cycle_length,
    flow_now_ns,
    flow_entry_s7,
    flow_inside_s7,
    flow_conform_s7
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_cls_tables.vh"

  input wire clk;
  input wire rst_n;
  input wire sweep_en;
  input wire [CLS_SWEEP_W-1:0] sweep_address;
  input wire flow_command_s2;
  input wire flow_command_s3;
  input wire [TBL_OP_W-1:0] command_operation;
  input wire [TBL_ADDR_W-1:0] command_address;
  input wire [FE_W-1:0] command_write_data;
  output reg [TBL_STATUS_W-1:0] flow_status;
  output reg [TBL_DATA_W-1:0] flow_read_data;
  input wire flow_read_s3;
  input wire flow_police_s3;
  input wire flow_scrub_s3;
  input wire [FLOW_W-1:0] flow_index_s3;
  input wire flow_bank_s3;
  input wire [NS_W-1:0] flow_stamp_ns_s4;
  input wire [6:0] flow_cycle_s4;
  input wire [31:0] flow_delta_s4;
  input wire flow_far_s4;
  input wire [31:0] flow_cycle_length;
  input wire [NS_W-1:0] flow_now_ns;
  output reg [FE_W-1:0] flow_entry_s7;
  output wire flow_inside_s7;
  output reg flow_conform_s7;

  // Offset bits up to 32 and above; higher product bits only flag a big one
  localparam OFFSET_W = 35;
  localparam TAU_W = FE_GAP_W + FE_BURST_W;
  // A difference off the RAM is formed as a low part with its borrow and a
  // high part both without and with a borrow from below
  localparam LOW_W = 24;
  localparam HIGH_W = NS_W - LOW_W;
  localparam PARTS_W = 2 * HIGH_W + LOW_W + 1;

  // RAM ports
  reg config_en;
  reg config_we;
  reg [FLOW_ADDR_W-1:0] config_address;
  reg [FE_W-1:0] config_write_data;
  wire [FE_W-1:0] config_read_data;
  reg latest_en;
  reg latest_we;
  reg [PS_W-1:0] latest_write_data;
  wire [PS_W-1:0] latest_read_data;
  reg previous_en;
  reg previous_we;
  reg [PS_W-1:0] previous_write_data;
  wire [PS_W-1:0] previous_read_data;
  reg [FLOW_W-1:0] police_address;

  // Stage registers
  reg flow_police_s4;
  reg flow_scrub_s4;
  reg flow_police_s5;
  reg flow_scrub_s5;
  reg flow_police_s6;
  reg flow_scrub_s6;
  reg [FLOW_W-1:0] flow_index_s4;
  reg [FLOW_W-1:0] flow_index_s5;
  reg [FLOW_W-1:0] flow_index_s6;
  reg flow_read_s4;
  reg flow_read_s5;
  reg flow_read_s6;

  // Window
  reg [6:0] window_phase_s5;
  reg [31:0] window_delta_s5;
  reg window_far_s5;
  reg [19:0] window_part_0_s6;
  reg [19:0] window_part_1_s6;
  reg [18:0] window_part_2_s6;
  reg [18:0] window_part_3_s6;
  reg [31:0] window_delta_s6;
  reg window_far_s6;
  reg [OFFSET_W-1:0] window_offset_s7;
  reg window_big_s7;
  reg window_far_s7;

  // Policer
  reg [PARTS_W-1:0] police_excess_parts_s5;
  reg [PARTS_W-1:0] police_previous_excess_parts_s5;
  reg [PARTS_W-1:0] police_lead_parts_s5;
  reg [PARTS_W-1:0] police_slack_parts_s5;
  reg police_since_previous_borrow_s5;
  reg police_since_previous_sign_s5;
  reg police_since_previous_sign_borrow_s5;
  reg [NS_W-1:0] police_age_s5;
  reg [FE_BURST_W-1:0] police_extra_s5;
  reg [FE_GAP_W-1:0] police_gap_s5;
  reg [FE_GAP_W-1:0] police_step_s5;
  reg [FE_GAP_W-1:0] police_sum_step_s5;
  reg [NS_W-1:0] police_stamp_s5;
  reg [NS_W-1:0] police_tat_s5;
  reg [NS_W-1:0] police_start_s5;
  reg [NS_W-1:0] police_previous_tat_s5;
  reg [NS_W-1:0] police_previous_start_s5;
  reg police_valid_s5;
  reg police_kept_s5;
  reg police_valid_s6;
  reg police_gap_zero_s6;
  reg police_behind_s6;
  reg police_before_previous_s6;
  reg police_kept_s6;
  reg [NS_W-1:0] police_tolerated_s6;
  reg [NS_W-1:0] police_previous_tat_s6;
  reg [NS_W-1:0] police_previous_start_s6;
  reg [FE_BURST_W+15:0] police_tau_low_s6;
  reg [FE_BURST_W+15:0] police_tau_high_s6;
  reg police_from_stamp_s6;
  reg police_room_stamp_s6;
  reg [NS_W-1:0] police_overrun_s6;
  reg police_after_latest_s6;
  reg police_lead_covers_s6;
  reg police_clear_s6;
  reg [NS_W-1:0] police_stamp_s6;
  reg [NS_W-1:0] police_tat_s6;
  reg [NS_W-1:0] police_start_s6;
  reg [NS_W-1:0] police_stamp_gap_s6;
  reg [NS_W-1:0] police_stamp_two_gaps_s6;
  reg [NS_W-1:0] police_tat_gap_s6;
  reg [NS_W-1:0] police_start_gap_s6;
  reg [NS_W-1:0] police_previous_gap_s6;
  reg [NS_W-1:0] police_previous_two_gaps_s6;

  wire [FE_PERIOD_LOG2_W-1:0] window_log2_s4;
  wire [FE_BURST_W-1:0] police_burst_s4;
  wire [FE_BURST_W-1:0] police_extra_s4;
  wire police_slack_covers_s6;
  wire police_insert_s6;
  wire police_fits_s6;
  wire police_room_tat_s6;
  wire [TAU_W-1:0] police_tau_s6;
  wire police_conform_s6;
  wire police_update_s6;
  wire [PS_W-1:0] police_latest_word_s6;
  wire [PS_W-1:0] police_previous_word_s6;
  wire police_write_s6;
  wire [FE_WIN_W-1:0] window_start_s7;
  wire [FE_WIN_W-1:0] window_end_s7;
  wire [FE_WIN_W-1:0] window_low_s7;
  wire window_after_start_s7;
  wire window_before_end_s7;
  wire flow_address_ok;

  assign flow_address_ok = command_address < FLOW_ENTRIES;

  // Flow configuration RAM
  always @(*) begin
    config_en = 1'b0;
    config_we = 1'b0;
    config_address = {flow_bank_s3, flow_index_s3};
    config_write_data = command_write_data;
    if (sweep_en) begin
      config_en = 1'b1;
      config_we = 1'b1;
      config_address = sweep_address[FLOW_ADDR_W-1:0];
      config_write_data = {FE_W{1'b0}};
    end else if (flow_command_s2 && command_operation == TBL_OP_READ && flow_address_ok) begin
      config_en = 1'b1;
      config_address = command_address[FLOW_ADDR_W-1:0];
    end else if (flow_command_s3 && command_operation == TBL_OP_WRITE && flow_address_ok) begin
      config_en = 1'b1;
      config_we = 1'b1;
      config_address = command_address[FLOW_ADDR_W-1:0];
    end else if (flow_read_s3) begin
      config_en = 1'b1;
    end
  end

  als_ram_sp #(
      .DEPTH (FLOW_ENTRIES),
      .WIDTH (FE_W),
      .ADDR_W(FLOW_ADDR_W)
  ) u_config (
      .clk  (clk),
      .en   (config_en),
      .we   (config_we),
      .addr (config_address),
      .wdata(config_write_data),
      .rdata(config_read_data)
  );

  // Policer state RAMs, written three cycles after their read
  // Every policed lookup writes both words, the old ones when the state
  // does not change, so that the verdict drives only write data and not
  // the RAM enables. The scrub reads and clears the latest word only. A
  // cleared word is not valid, so the previous word is never read for it,
  // and the next frame of the flow writes both.
  always @(*) begin
    latest_en = 1'b0;
    latest_we = 1'b0;
    previous_en = 1'b0;
    previous_we = 1'b0;
    police_address = flow_index_s3;
    latest_write_data = police_update_s6 ? police_latest_word_s6 :
        {police_start_s6, police_valid_s6, police_tat_s6};
    previous_write_data = police_update_s6 ? police_previous_word_s6 :
        {police_previous_start_s6, police_kept_s6, police_previous_tat_s6};
    if (sweep_en) begin
      latest_en = sweep_address < FLOWS;
      latest_we = 1'b1;
      previous_en = sweep_address < FLOWS;
      previous_we = 1'b1;
      police_address = sweep_address[FLOW_W-1:0];
      latest_write_data = {PS_W{1'b0}};
      previous_write_data = {PS_W{1'b0}};
    end else if (police_write_s6) begin
      latest_en = 1'b1;
      latest_we = 1'b1;
      previous_en = 1'b1;
      previous_we = 1'b1;
      police_address = flow_index_s6;
    end else if (flow_scrub_s6 && police_clear_s6) begin
      latest_en = 1'b1;
      latest_we = 1'b1;
      police_address = flow_index_s6;
      latest_write_data = {PS_W{1'b0}};
    end else begin
      latest_en   = flow_police_s3 || flow_scrub_s3;
      previous_en = flow_police_s3;
    end
  end

  als_ram_sp #(
      .DEPTH (FLOWS),
      .WIDTH (PS_W),
      .ADDR_W(FLOW_W)
  ) u_police_latest (
      .clk  (clk),
      .en   (latest_en),
      .we   (latest_we),
      .addr (police_address),
      .wdata(latest_write_data),
      .rdata(latest_read_data)
  );

  als_ram_sp #(
      .DEPTH (FLOWS),
      .WIDTH (PS_W),
      .ADDR_W(FLOW_W)
  ) u_police_previous (
      .clk  (clk),
      .en   (previous_en),
      .we   (previous_we),
      .addr (police_address),
      .wdata(previous_write_data),
      .rdata(previous_read_data)
  );

  // Command response
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flow_status <= TBL_OK;
      flow_read_data <= {TBL_DATA_W{1'b0}};
    end else if (flow_command_s3) begin
      flow_status <= TBL_OK;
      flow_read_data <= {TBL_DATA_W{1'b0}};
      if (!flow_address_ok || (command_operation != TBL_OP_READ && command_operation != TBL_OP_WRITE)) begin
        flow_status <= TBL_ERROR;
      end else if (command_operation == TBL_OP_READ) begin
        flow_read_data[FE_W-1:0] <= config_read_data;
      end
    end
  end

  // Fifth cycle: period phase and tolerance
  assign window_log2_s4 = config_read_data[FE_PERIOD_LOG2_LSB+:FE_PERIOD_LOG2_W];
  wire [6:0] window_phase_s4 = flow_cycle_s4 & ~(7'h7f << window_log2_s4);
  assign police_burst_s4 = config_read_data[FE_BURST_LSB+:FE_BURST_W];
  assign police_extra_s4 = (police_burst_s4 == {FE_BURST_W{1'b0}}) ? {FE_BURST_W{1'b0}} :
      police_burst_s4 - 1'b1;

  // Difference parts
  function [PARTS_W-1:0] split_difference;
    input [NS_W-1:0] minuend;
    input [NS_W-1:0] subtrahend;
    begin
      split_difference = {
        minuend[NS_W-1:LOW_W] + ~subtrahend[NS_W-1:LOW_W],
        minuend[NS_W-1:LOW_W] - subtrahend[NS_W-1:LOW_W],
        {1'b0, minuend[LOW_W-1:0]} - {1'b0, subtrahend[LOW_W-1:0]}
      };
    end
  endfunction

  function [NS_W-1:0] join_difference;
    input [PARTS_W-1:0] parts;
    begin
      join_difference = {
        parts[LOW_W] ? parts[PARTS_W-1-:HIGH_W] : parts[LOW_W+1+:HIGH_W], parts[LOW_W-1:0]
      };
    end
  endfunction

  // Sums of a time and a gap or two, each with its upper part formed both
  // without and with the carry from below. The parts are kept as nets of
  // their own, because whole-top synthesis otherwise joins them into one
  // sum with a carry chain of the full width. Sums: 0 stamp + gap, 1 stamp
  // + two gaps, 2 TAT + gap, 3 start + gap, 4 previous TAT + gap, 5
  // previous TAT + two gaps.
  localparam POLICE_GAP_SUMS = 6;
  wire [POLICE_GAP_SUMS*NS_W-1:0] police_gap_base_s5 = {
    police_previous_tat_s5,
    police_previous_tat_s5,
    police_start_s5,
    police_tat_s5,
    police_stamp_s5,
    police_stamp_s5
  };
  wire [POLICE_GAP_SUMS*(FE_GAP_W+1)-1:0] police_gap_step_s5 = {
    {police_sum_step_s5, 1'b0},
    {1'b0, police_sum_step_s5},
    {1'b0, police_sum_step_s5},
    {1'b0, police_sum_step_s5},
    {police_sum_step_s5, 1'b0},
    {1'b0, police_sum_step_s5}
  };
  wire [POLICE_GAP_SUMS*NS_W-1:0] police_gap_sum_s5;
  genvar gi;
  generate
    for (gi = 0; gi < POLICE_GAP_SUMS; gi = gi + 1) begin : g_gap_sum
      wire [NS_W-1:0] base = police_gap_base_s5[gi*NS_W+:NS_W];
      wire [FE_GAP_W:0] step = police_gap_step_s5[gi*(FE_GAP_W+1)+:FE_GAP_W+1];
      (* keep *)
      wire [LOW_W:0] low = {1'b0, base[LOW_W-1:0]} + {1'b0, step[LOW_W-1:0]};
      (* keep *)
      wire [HIGH_W-1:0] high = base[NS_W-1:LOW_W] + {
        {(NS_W - FE_GAP_W - 1) {1'b0}}, step[FE_GAP_W:LOW_W]
      };
      (* keep *)
      wire [HIGH_W-1:0] high_carry = base[NS_W-1:LOW_W] + {
        {(NS_W - FE_GAP_W - 1) {1'b0}}, step[FE_GAP_W:LOW_W]
      } + 1'b1;
      assign police_gap_sum_s5[gi*NS_W+:NS_W] = {low[LOW_W] ? high_carry : high, low[LOW_W-1:0]};
    end
  endgenerate

  // A difference of times is within the tolerance when negative or no more
  function within_tolerance;
    input [NS_W-1:0] difference;
    input [TAU_W-1:0] tau;
    begin
      within_tolerance = difference[NS_W-1] ||
          (difference[NS_W-2:TAU_W] == {(NS_W - 1 - TAU_W) {1'b0}} && difference[TAU_W-1:0] <= tau);
    end
  endfunction

  // Fifth cycle: differences off the RAM read
  wire [NS_W-1:0] police_tat_s4 = latest_read_data[PS_TAT_LSB+:NS_W];
  wire [NS_W-1:0] police_start_s4 = latest_read_data[PS_START_LSB+:NS_W];
  wire [NS_W-1:0] police_previous_tat_s4 = previous_read_data[PS_TAT_LSB+:NS_W];
  wire [NS_W-1:0] police_previous_start_s4 = previous_read_data[PS_START_LSB+:NS_W];
  wire [LOW_W:0] police_since_previous_low_s4 = {1'b0, flow_stamp_ns_s4[LOW_W-1:0]} -
      {1'b0, police_previous_start_s4[LOW_W-1:0]};
  wire [HIGH_W-1:0] police_since_previous_high_s4 = flow_stamp_ns_s4[NS_W-1:LOW_W] -
      police_previous_start_s4[NS_W-1:LOW_W];
  wire [HIGH_W-1:0] police_since_previous_high_borrow_s4 = flow_stamp_ns_s4[NS_W-1:LOW_W] +
      ~police_previous_start_s4[NS_W-1:LOW_W];

  // Sixth cycle: compares and the candidate times
  // Times compare modulo 2^48, so a difference is negative when its top bit
  // is set. The tolerance product is formed here in two halves from
  // registered configuration.
  wire [NS_W-1:0] police_excess_s5 = join_difference(police_excess_parts_s5);
  wire [NS_W-1:0] police_previous_excess_s5 = join_difference(police_previous_excess_parts_s5);
  wire [NS_W-1:0] police_lead_s5 = join_difference(police_lead_parts_s5);
  // T0 + G - S1, with its upper part picked by the borrow below and the
  // carry of the gap's low part, so that no add follows the join
  wire [LOW_W:0] police_overrun_low_s5 = {1'b0, police_slack_parts_s5[LOW_W-1:0]} +
      {1'b0, police_sum_step_s5[LOW_W-1:0]};
  wire [HIGH_W-1:0] police_step_high_s5 = {
    {(HIGH_W - FE_GAP_W + LOW_W) {1'b0}}, police_sum_step_s5[FE_GAP_W-1:LOW_W]
  };
  wire [HIGH_W-1:0] police_overrun_same_s5 = police_slack_parts_s5[LOW_W+1+:HIGH_W] +
      police_step_high_s5;
  wire [HIGH_W-1:0] police_overrun_carry_s5 = police_slack_parts_s5[LOW_W+1+:HIGH_W] +
      police_step_high_s5 + 1'b1;
  wire [HIGH_W-1:0] police_overrun_borrow_s5 = police_slack_parts_s5[PARTS_W-1-:HIGH_W] +
      police_step_high_s5;
  wire [NS_W-1:0] police_overrun_s5 = {
    (police_slack_parts_s5[LOW_W] == police_overrun_low_s5[LOW_W]) ? police_overrun_same_s5 :
        police_overrun_low_s5[LOW_W] ? police_overrun_carry_s5 : police_overrun_borrow_s5,
    police_overrun_low_s5[LOW_W-1:0]
  };

  // t before S1, t before S0
  wire police_behind_s5 = police_lead_s5 != {NS_W{1'b0}} &&
      (!police_lead_s5[NS_W-1] || police_lead_s5[NS_W-2:0] == {(NS_W - 1) {1'b0}});
  wire police_before_previous_s5 = police_kept_s5 && (police_since_previous_borrow_s5 ?
      police_since_previous_sign_borrow_s5 : police_since_previous_sign_s5);

  // The new T0 counts from t when t is not before T0 or no S0 is kept. From
  // t, S1 + tau >= t + G holds for any burst above 1, because the tolerance
  // is then a gap or more, and needs S1 - t >= G otherwise.
  wire police_from_stamp_s5 = !police_kept_s5 || police_previous_excess_s5[NS_W-1] ||
      police_previous_excess_s5 == {NS_W{1'b0}};
  wire police_lead_covers_s5 = police_lead_s5[NS_W-1:FE_GAP_W] != {(NS_W - FE_GAP_W) {1'b0}} ||
      police_lead_s5[FE_GAP_W-1:0] >= police_step_s5;

  // T1 - t for a frame at or after S1, T0 - t for a late one
  wire [NS_W-1:0] police_tolerated_s5 = police_behind_s5 ? police_previous_excess_s5 :
      police_excess_s5;

  // Seventh cycle: verdict and write
  // A late frame goes in as S0, and S1 stays with a new T1. Any other frame
  // that passes becomes S1 and moves the old S1 down to S0. With G = 0
  // every frame passes, and one before S0 leaves the state alone.
  // The product halves are summed and compared here, because product and
  // compare do not fit in one cycle.
  assign police_slack_covers_s6 = police_overrun_s6[NS_W-1] || police_overrun_s6 == {NS_W{1'b0}};
  assign police_insert_s6 = police_valid_s6 && police_behind_s6;
  assign police_latest_word_s6 = {
    police_insert_s6 ? police_start_s6 : police_stamp_s6,
    1'b1,
    police_insert_s6 ? (police_from_stamp_s6 ?
        (police_lead_covers_s6 ? police_start_gap_s6 : police_stamp_two_gaps_s6) :
        (police_slack_covers_s6 ? police_start_gap_s6 : police_previous_two_gaps_s6)) :
        (police_valid_s6 && !police_after_latest_s6 ? police_tat_gap_s6 : police_stamp_gap_s6)
  };
  assign police_previous_word_s6 = {
    police_insert_s6 ? police_stamp_s6 : police_start_s6,
    police_valid_s6,
    police_insert_s6 ? (police_from_stamp_s6 ? police_stamp_gap_s6 : police_previous_gap_s6) :
        police_tat_s6
  };
  assign police_tau_s6 = {16'd0, police_tau_low_s6} + {police_tau_high_s6, 16'd0};
  assign police_fits_s6 = within_tolerance(police_tolerated_s6, police_tau_s6);
  assign police_room_tat_s6 = within_tolerance(police_overrun_s6, police_tau_s6);
  assign police_conform_s6 = !police_valid_s6 || police_gap_zero_s6 ||
      (police_behind_s6 ? (!police_before_previous_s6 && (!police_kept_s6 || police_fits_s6) &&
      (police_from_stamp_s6 ? police_room_stamp_s6 : police_room_tat_s6)) : police_fits_s6);
  assign police_update_s6 = police_conform_s6 && !(police_insert_s6 && police_before_previous_s6);
  assign police_write_s6 = flow_police_s6;

  // Eighth cycle: window compare, in the cycle of the verdict
  assign window_start_s7 = flow_entry_s7[FE_WIN_START_LSB+:FE_WIN_W];
  assign window_end_s7 = flow_entry_s7[FE_WIN_END_LSB+:FE_WIN_W];
  assign window_low_s7 = window_offset_s7[FE_WIN_W-1:0];
  assign window_after_start_s7 = window_low_s7 >= window_start_s7;
  assign window_before_end_s7 = window_low_s7 <= window_end_s7;
  assign flow_inside_s7 = !window_far_s7 && !window_big_s7 &&
      window_offset_s7[OFFSET_W-1:FE_WIN_W] == {(OFFSET_W - FE_WIN_W) {1'b0}} &&
      ((window_start_s7 <= window_end_s7) ? (window_after_start_s7 && window_before_end_s7) :
                                            (window_after_start_s7 || window_before_end_s7));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flow_read_s4 <= 1'b0;
      flow_police_s4 <= 1'b0;
      flow_scrub_s4 <= 1'b0;
      flow_police_s5 <= 1'b0;
      flow_scrub_s5 <= 1'b0;
      flow_police_s6 <= 1'b0;
      flow_scrub_s6 <= 1'b0;
      flow_index_s4 <= {FLOW_W{1'b0}};
      flow_index_s5 <= {FLOW_W{1'b0}};
      flow_index_s6 <= {FLOW_W{1'b0}};
      flow_read_s5 <= 1'b0;
      flow_read_s6 <= 1'b0;
      flow_entry_s7 <= {FE_W{1'b0}};
      window_phase_s5 <= 7'd0;
      window_delta_s5 <= 32'd0;
      window_far_s5 <= 1'b0;
      window_part_0_s6 <= 20'd0;
      window_part_1_s6 <= 20'd0;
      window_part_2_s6 <= 19'd0;
      window_part_3_s6 <= 19'd0;
      window_delta_s6 <= 32'd0;
      window_far_s6 <= 1'b0;
      window_offset_s7 <= {OFFSET_W{1'b0}};
      window_big_s7 <= 1'b0;
      window_far_s7 <= 1'b0;
      police_excess_parts_s5 <= {PARTS_W{1'b0}};
      police_previous_excess_parts_s5 <= {PARTS_W{1'b0}};
      police_lead_parts_s5 <= {PARTS_W{1'b0}};
      police_slack_parts_s5 <= {PARTS_W{1'b0}};
      police_since_previous_borrow_s5 <= 1'b0;
      police_since_previous_sign_s5 <= 1'b0;
      police_since_previous_sign_borrow_s5 <= 1'b0;
      police_age_s5 <= {NS_W{1'b0}};
      police_extra_s5 <= {FE_BURST_W{1'b0}};
      police_gap_s5 <= {FE_GAP_W{1'b0}};
      police_step_s5 <= {FE_GAP_W{1'b0}};
      police_sum_step_s5 <= {FE_GAP_W{1'b0}};
      police_stamp_s5 <= {NS_W{1'b0}};
      police_tat_s5 <= {NS_W{1'b0}};
      police_start_s5 <= {NS_W{1'b0}};
      police_previous_tat_s5 <= {NS_W{1'b0}};
      police_previous_start_s5 <= {NS_W{1'b0}};
      police_valid_s5 <= 1'b0;
      police_kept_s5 <= 1'b0;
      police_valid_s6 <= 1'b0;
      police_gap_zero_s6 <= 1'b0;
      police_behind_s6 <= 1'b0;
      police_before_previous_s6 <= 1'b0;
      police_kept_s6 <= 1'b0;
      police_tolerated_s6 <= {NS_W{1'b0}};
      police_previous_tat_s6 <= {NS_W{1'b0}};
      police_previous_start_s6 <= {NS_W{1'b0}};
      police_tau_low_s6 <= {(FE_BURST_W + 16) {1'b0}};
      police_tau_high_s6 <= {(FE_BURST_W + 16) {1'b0}};
      police_from_stamp_s6 <= 1'b0;
      police_room_stamp_s6 <= 1'b0;
      police_overrun_s6 <= {NS_W{1'b0}};
      police_after_latest_s6 <= 1'b0;
      police_lead_covers_s6 <= 1'b0;
      police_clear_s6 <= 1'b0;
      police_stamp_s6 <= {NS_W{1'b0}};
      police_tat_s6 <= {NS_W{1'b0}};
      police_start_s6 <= {NS_W{1'b0}};
      police_stamp_gap_s6 <= {NS_W{1'b0}};
      police_stamp_two_gaps_s6 <= {NS_W{1'b0}};
      police_tat_gap_s6 <= {NS_W{1'b0}};
      police_start_gap_s6 <= {NS_W{1'b0}};
      police_previous_gap_s6 <= {NS_W{1'b0}};
      police_previous_two_gaps_s6 <= {NS_W{1'b0}};
      flow_conform_s7 <= 1'b0;
    end else begin
      flow_read_s4 <= flow_read_s3 && !sweep_en;
      flow_police_s4 <= flow_police_s3 && !sweep_en;
      flow_scrub_s4 <= flow_scrub_s3 && !sweep_en;
      flow_police_s5 <= flow_police_s4;
      flow_scrub_s5 <= flow_scrub_s4;
      flow_police_s6 <= flow_police_s5;
      flow_scrub_s6 <= flow_scrub_s5;
      flow_index_s4 <= flow_index_s3;
      flow_index_s5 <= flow_index_s4;
      flow_index_s6 <= flow_index_s5;

      // Fifth cycle
      flow_read_s5 <= flow_read_s4;
      window_phase_s5 <= window_phase_s4;
      window_delta_s5 <= flow_delta_s4;
      window_far_s5 <= flow_far_s4;
      police_excess_parts_s5 <= split_difference(police_tat_s4, flow_stamp_ns_s4);
      police_previous_excess_parts_s5 <= split_difference(police_previous_tat_s4, flow_stamp_ns_s4);
      police_lead_parts_s5 <= split_difference(police_start_s4, flow_stamp_ns_s4);
      police_slack_parts_s5 <= split_difference(police_previous_tat_s4, police_start_s4);
      police_since_previous_borrow_s5 <= police_since_previous_low_s4[LOW_W];
      police_since_previous_sign_s5 <= police_since_previous_high_s4[HIGH_W-1];
      police_since_previous_sign_borrow_s5 <= police_since_previous_high_borrow_s4[HIGH_W-1];
      police_age_s5 <= flow_now_ns - police_tat_s4;
      police_extra_s5 <= police_extra_s4;
      police_gap_s5 <= config_read_data[FE_GAP_LSB+:FE_GAP_W];
      // Two more copies of the gap, one for the compares and one for the
      // sums, are loaded on different reads so that synthesis keeps them
      // apart and each input has a light load.
      if (flow_police_s4) begin
        police_step_s5 <= config_read_data[FE_GAP_LSB+:FE_GAP_W];
      end
      if (flow_read_s4) begin
        police_sum_step_s5 <= config_read_data[FE_GAP_LSB+:FE_GAP_W];
      end
      police_stamp_s5 <= flow_stamp_ns_s4;
      police_tat_s5 <= police_tat_s4;
      police_start_s5 <= police_start_s4;
      police_previous_tat_s5 <= police_previous_tat_s4;
      police_previous_start_s5 <= police_previous_start_s4;
      police_valid_s5 <= latest_read_data[PS_VALID_BIT];
      police_kept_s5 <= previous_read_data[PS_VALID_BIT];

      // Sixth cycle
      flow_read_s6 <= flow_read_s5;
      window_part_0_s6 <= {16'd0, window_phase_s5[3:0]} * {4'd0, flow_cycle_length[15:0]};
      window_part_1_s6 <= {16'd0, window_phase_s5[3:0]} * {4'd0, flow_cycle_length[31:16]};
      window_part_2_s6 <= {16'd0, window_phase_s5[6:4]} * {3'd0, flow_cycle_length[15:0]};
      window_part_3_s6 <= {16'd0, window_phase_s5[6:4]} * {3'd0, flow_cycle_length[31:16]};
      window_delta_s6 <= window_delta_s5;
      window_far_s6 <= window_far_s5;
      police_valid_s6 <= police_valid_s5;
      police_gap_zero_s6 <= police_step_s5 == {FE_GAP_W{1'b0}};
      police_behind_s6 <= police_behind_s5;
      police_before_previous_s6 <= police_before_previous_s5;
      police_kept_s6 <= police_kept_s5;
      police_tolerated_s6 <= police_tolerated_s5;
      police_previous_tat_s6 <= police_previous_tat_s5;
      police_previous_start_s6 <= police_previous_start_s5;
      police_tau_low_s6 <= {16'd0, police_extra_s5} * {8'd0, police_gap_s5[15:0]};
      police_tau_high_s6 <= {16'd0, police_extra_s5} * {8'd0, police_gap_s5[31:16]};
      police_from_stamp_s6 <= police_from_stamp_s5;
      police_room_stamp_s6 <= police_extra_s5 != {FE_BURST_W{1'b0}} || police_lead_covers_s5;
      police_overrun_s6 <= police_overrun_s5;
      police_after_latest_s6 <= police_excess_s5[NS_W-1];
      police_lead_covers_s6 <= police_lead_covers_s5;
      police_clear_s6 <= police_valid_s5 && (police_age_s5[NS_W-1] ^ police_age_s5[PS_AGE_BIT]);
      police_stamp_s6 <= police_stamp_s5;
      police_tat_s6 <= police_tat_s5;
      police_start_s6 <= police_start_s5;
      police_stamp_gap_s6 <= police_gap_sum_s5[0*NS_W+:NS_W];
      police_stamp_two_gaps_s6 <= police_gap_sum_s5[1*NS_W+:NS_W];
      police_tat_gap_s6 <= police_gap_sum_s5[2*NS_W+:NS_W];
      police_start_gap_s6 <= police_gap_sum_s5[3*NS_W+:NS_W];
      police_previous_gap_s6 <= police_gap_sum_s5[4*NS_W+:NS_W];
      police_previous_two_gaps_s6 <= police_gap_sum_s5[5*NS_W+:NS_W];

      // Seventh cycle
      // The RAM holds its read data until the next read, and no slot reads
      // the flow table before this one's sixth cycle, so the entry is not
      // copied through the stages.
      if (flow_read_s6) begin
        flow_entry_s7 <= config_read_data;
      end
      window_offset_s7 <= {3'd0, window_delta_s6} + {15'd0, window_part_0_s6} +
          {3'd0, window_part_1_s6[15:0], 16'd0} + {12'd0, window_part_2_s6, 4'd0} +
          {3'd0, window_part_3_s6[11:0], 20'd0};
      window_big_s7 <= window_part_1_s6[19:16] != 4'd0 || window_part_3_s6[18:12] != 7'd0;
      window_far_s7 <= window_far_s6;
      flow_conform_s7 <= police_conform_s6;
    end
  end

endmodule
