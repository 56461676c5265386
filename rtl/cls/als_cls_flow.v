// Flow configuration and policer state of the lookup engine. A lookup of a
// flow reads both in the fourth cycle of its slot, checks the receive
// window and polices by theoretical arrival time, and writes the policer
// state back three cycles after the read, before the next slot can read it.
// The state also keeps the start of the flow's latest conforming frame, so
// a frame looked up after a later-started one is judged by its distance
// from that start and leaves the state alone.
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
  localparam EXCESS_LOW_W = 24;
  localparam EXCESS_MID_W = 12;
  localparam EXCESS_TOP_LSB = EXCESS_LOW_W + EXCESS_MID_W;
  localparam EXCESS_TOP_W = NS_W - EXCESS_TOP_LSB;

  // RAM ports
  reg config_en;
  reg config_we;
  reg [FLOW_ADDR_W-1:0] config_address;
  reg [FE_W-1:0] config_write_data;
  wire [FE_W-1:0] config_read_data;
  reg police_en;
  reg police_we;
  reg [FLOW_W-1:0] police_address;
  reg [PS_W-1:0] police_write_data;
  wire [PS_W-1:0] police_read_data;
  reg start_en;
  reg start_we;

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
  reg [EXCESS_LOW_W:0] police_excess_low_s5;
  reg [EXCESS_MID_W:0] police_excess_mid_s5;
  reg [EXCESS_MID_W:0] police_excess_mid_borrow_s5;
  reg [EXCESS_TOP_W-1:0] police_excess_top_s5;
  reg [EXCESS_TOP_W-1:0] police_excess_top_borrow_s5;
  reg [NS_W-1:0] police_age_s5;
  reg [FE_BURST_W-1:0] police_extra_s5;
  reg [FE_GAP_W-1:0] police_gap_s5;
  reg [NS_W-1:0] police_tat_s5;
  reg [NS_W-1:0] police_stamp_s5;
  reg police_valid_s5;
  reg [EXCESS_LOW_W:0] police_lead_low_s5;
  reg [NS_W-EXCESS_LOW_W-1:0] police_lead_high_s5;
  reg [NS_W-EXCESS_LOW_W-1:0] police_lead_high_borrow_s5;
  reg police_conform_s6;
  reg police_behind_s6;
  reg [NS_W-1:0] police_stamp_s6;
  reg police_clear_s6;
  reg [EXCESS_LOW_W:0] police_tat_gap_low_s6;
  reg [EXCESS_LOW_W:0] police_stamp_gap_low_s6;
  reg police_from_tat_s6;
  reg [NS_W-EXCESS_LOW_W-1:0] police_base_high_s6;
  wire [EXCESS_LOW_W:0] police_next_low_s6;
  wire [NS_W-EXCESS_LOW_W-1:0] police_next_high_s6;

  wire [FE_PERIOD_LOG2_W-1:0] window_log2_s4;
  wire [FE_BURST_W-1:0] police_burst_s4;
  wire [FE_BURST_W-1:0] police_extra_s4;
  wire police_behind_s5;
  wire police_lead_ok_s5;
  wire police_pass_s5;
  wire police_excess_small_s5;
  wire police_conform_s5;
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

  // Policer state RAM, written three cycles after its read
  always @(*) begin
    police_en = 1'b0;
    police_we = 1'b0;
    police_address = flow_index_s3;
    police_write_data = {
      police_stamp_s6, 1'b1, police_next_high_s6, police_next_low_s6[EXCESS_LOW_W-1:0]
    };
    if (sweep_en) begin
      police_en = sweep_address < FLOWS;
      police_we = 1'b1;
      police_address = sweep_address[FLOW_W-1:0];
      police_write_data = {PS_W{1'b0}};
    end else if (police_write_s6) begin
      police_en = 1'b1;
      police_we = 1'b1;
      police_address = flow_index_s6;
    end else if (flow_scrub_s6 && police_clear_s6) begin
      police_en = 1'b1;
      police_we = 1'b1;
      police_address = flow_index_s6;
      police_write_data = {PS_W{1'b0}};
    end else if (flow_police_s3 || flow_scrub_s3) begin
      police_en = 1'b1;
    end
  end

  // Only lookups and the sweep use the start, because a state that the
  // scrub clears is not valid and its start is never read.
  always @(*) begin
    start_en = 1'b0;
    start_we = 1'b0;
    if (sweep_en) begin
      start_en = sweep_address < FLOWS;
      start_we = 1'b1;
    end else if (police_write_s6) begin
      start_en = 1'b1;
      start_we = 1'b1;
    end else if (flow_police_s3) begin
      start_en = 1'b1;
    end
  end

  // The start is kept in a RAM of its own, so the bank select of each RAM's
  // read mux drives no more bits than the TAT word alone and the TAT
  // subtractions after it keep their timing.
  als_ram_sp #(
      .DEPTH (FLOWS),
      .WIDTH (PS_TAT_WORD_W),
      .ADDR_W(FLOW_W)
  ) u_police (
      .clk  (clk),
      .en   (police_en),
      .we   (police_we),
      .addr (police_address),
      .wdata(police_write_data[PS_TAT_WORD_W-1:0]),
      .rdata(police_read_data[PS_TAT_WORD_W-1:0])
  );

  als_ram_sp #(
      .DEPTH (FLOWS),
      .WIDTH (NS_W),
      .ADDR_W(FLOW_W)
  ) u_police_start (
      .clk  (clk),
      .en   (start_en),
      .we   (start_we),
      .addr (police_address),
      .wdata(police_write_data[PS_START_LSB+:NS_W]),
      .rdata(police_read_data[PS_START_LSB+:NS_W])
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

  // Sixth cycle: conformance
  // The excess is subtracted in three parts off the RAM read mux, and each
  // upper part is picked here by the borrow of the one below. The tolerance
  // is multiplied here from registered configuration, and the window
  // product from the registered phase, in four parts that are summed with
  // the offset, for the same reason.
  wire [EXCESS_MID_W:0] police_excess_mid_pick_s5 = police_excess_low_s5[EXCESS_LOW_W] ?
      police_excess_mid_borrow_s5 : police_excess_mid_s5;
  wire [NS_W-1:0] police_excess_s5 = {
    police_excess_mid_pick_s5[EXCESS_MID_W] ? police_excess_top_borrow_s5 : police_excess_top_s5,
    police_excess_mid_pick_s5[EXCESS_MID_W-1:0],
    police_excess_low_s5[EXCESS_LOW_W-1:0]
  };

  // The new TAT is the later of TAT and t, plus the gap. The lower half is
  // added here for both, and the write cycle picks one and adds the upper
  // half with its carry.
  wire police_from_tat_s5 = police_valid_s5 && !police_excess_s5[NS_W-1];
  wire [EXCESS_LOW_W:0] police_tat_gap_low_s5 = {1'b0, police_tat_s5[EXCESS_LOW_W-1:0]} +
      {1'b0, police_gap_s5[EXCESS_LOW_W-1:0]};
  wire [EXCESS_LOW_W:0] police_stamp_gap_low_s5 = {1'b0, police_stamp_s5[EXCESS_LOW_W-1:0]} +
      {1'b0, police_gap_s5[EXCESS_LOW_W-1:0]};
  assign police_next_low_s6 = police_from_tat_s6 ? police_tat_gap_low_s6 : police_stamp_gap_low_s6;
  assign police_next_high_s6 = police_base_high_s6 + {
    {(NS_W - FE_GAP_W) {1'b0}}, config_read_data[FE_GAP_LSB+EXCESS_LOW_W+:FE_GAP_W-EXCESS_LOW_W]
  } + {{(NS_W - EXCESS_LOW_W - 1) {1'b0}}, police_next_low_s6[EXCESS_LOW_W]};

  // A frame that started before the stored start S (lead S - t from 1 to
  // 2^47) conforms when it lies at least the gap before S, and its state is
  // not written. Both cases enter the verdict through early terms, so the
  // tolerance compare, the longest path of this cycle, still ends in one
  // AND-OR gate.
  wire [NS_W-1:0] police_lead_s5 = {
    police_lead_low_s5[EXCESS_LOW_W] ? police_lead_high_borrow_s5 : police_lead_high_s5,
    police_lead_low_s5[EXCESS_LOW_W-1:0]
  };
  assign police_behind_s5 = police_valid_s5 && police_lead_s5 != {NS_W{1'b0}} &&
      (!police_lead_s5[NS_W-1] || police_lead_s5[NS_W-2:0] == {(NS_W - 1) {1'b0}});
  assign police_lead_ok_s5 = police_lead_s5[NS_W-1:FE_GAP_W] != {(NS_W - FE_GAP_W) {1'b0}} ||
      police_lead_s5[FE_GAP_W-1:0] >= police_gap_s5;
  assign police_pass_s5 = police_behind_s5 ? police_lead_ok_s5 : police_excess_s5[NS_W-1];
  assign police_excess_small_s5 = !police_behind_s5 &&
      police_excess_s5[NS_W-2:TAU_W] == {(NS_W - 1 - TAU_W) {1'b0}};
  wire [TAU_W-1:0] police_tau_s5 = police_extra_s5 * police_gap_s5;
  assign police_conform_s5 = !police_valid_s5 || police_pass_s5 ||
      (police_excess_small_s5 && police_excess_s5[TAU_W-1:0] <= police_tau_s5);
  assign police_write_s6 = flow_police_s6 && police_conform_s6 && !police_behind_s6;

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
      police_excess_low_s5 <= {(EXCESS_LOW_W + 1) {1'b0}};
      police_excess_mid_s5 <= {(EXCESS_MID_W + 1) {1'b0}};
      police_excess_mid_borrow_s5 <= {(EXCESS_MID_W + 1) {1'b0}};
      police_excess_top_s5 <= {EXCESS_TOP_W{1'b0}};
      police_excess_top_borrow_s5 <= {EXCESS_TOP_W{1'b0}};
      police_age_s5 <= {NS_W{1'b0}};
      police_extra_s5 <= {FE_BURST_W{1'b0}};
      police_gap_s5 <= {FE_GAP_W{1'b0}};
      police_tat_s5 <= {NS_W{1'b0}};
      police_stamp_s5 <= {NS_W{1'b0}};
      police_valid_s5 <= 1'b0;
      police_lead_low_s5 <= {(EXCESS_LOW_W + 1) {1'b0}};
      police_lead_high_s5 <= {(NS_W - EXCESS_LOW_W) {1'b0}};
      police_lead_high_borrow_s5 <= {(NS_W - EXCESS_LOW_W) {1'b0}};
      police_conform_s6 <= 1'b0;
      police_behind_s6 <= 1'b0;
      police_stamp_s6 <= {NS_W{1'b0}};
      police_clear_s6 <= 1'b0;
      police_tat_gap_low_s6 <= {(EXCESS_LOW_W + 1) {1'b0}};
      police_stamp_gap_low_s6 <= {(EXCESS_LOW_W + 1) {1'b0}};
      police_from_tat_s6 <= 1'b0;
      police_base_high_s6 <= {(NS_W - EXCESS_LOW_W) {1'b0}};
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
      police_excess_low_s5 <= {1'b0, police_read_data[PS_TAT_LSB+:EXCESS_LOW_W]} -
          {1'b0, flow_stamp_ns_s4[EXCESS_LOW_W-1:0]};
      // bit EXCESS_MID_W of either middle part is its borrow out
      police_excess_mid_s5 <= {1'b0, police_read_data[PS_TAT_LSB+EXCESS_LOW_W+:EXCESS_MID_W]} -
          {1'b0, flow_stamp_ns_s4[EXCESS_LOW_W+:EXCESS_MID_W]};
      police_excess_mid_borrow_s5 <= {1'b0, police_read_data[PS_TAT_LSB+EXCESS_LOW_W+:EXCESS_MID_W]} +
          {1'b1, ~flow_stamp_ns_s4[EXCESS_LOW_W+:EXCESS_MID_W]};
      police_excess_top_s5 <= police_read_data[PS_TAT_LSB+EXCESS_TOP_LSB+:EXCESS_TOP_W] -
          flow_stamp_ns_s4[EXCESS_TOP_LSB+:EXCESS_TOP_W];
      police_excess_top_borrow_s5 <= police_read_data[PS_TAT_LSB+EXCESS_TOP_LSB+:EXCESS_TOP_W] +
          ~flow_stamp_ns_s4[EXCESS_TOP_LSB+:EXCESS_TOP_W];
      police_age_s5 <= flow_now_ns - police_read_data[PS_TAT_LSB+:NS_W];
      police_extra_s5 <= police_extra_s4;
      police_gap_s5 <= config_read_data[FE_GAP_LSB+:FE_GAP_W];
      police_tat_s5 <= police_read_data[PS_TAT_LSB+:NS_W];
      police_stamp_s5 <= flow_stamp_ns_s4;
      police_valid_s5 <= police_read_data[PS_VALID_BIT];
      police_lead_low_s5 <= {1'b0, police_read_data[PS_START_LSB+:EXCESS_LOW_W]} -
          {1'b0, flow_stamp_ns_s4[EXCESS_LOW_W-1:0]};
      police_lead_high_s5 <= police_read_data[PS_START_LSB+EXCESS_LOW_W+:NS_W-EXCESS_LOW_W] -
          flow_stamp_ns_s4[NS_W-1:EXCESS_LOW_W];
      police_lead_high_borrow_s5 <= police_read_data[PS_START_LSB+EXCESS_LOW_W+:NS_W-EXCESS_LOW_W] +
          ~flow_stamp_ns_s4[NS_W-1:EXCESS_LOW_W];

      // Sixth cycle
      flow_read_s6 <= flow_read_s5;
      window_part_0_s6 <= {16'd0, window_phase_s5[3:0]} * {4'd0, flow_cycle_length[15:0]};
      window_part_1_s6 <= {16'd0, window_phase_s5[3:0]} * {4'd0, flow_cycle_length[31:16]};
      window_part_2_s6 <= {16'd0, window_phase_s5[6:4]} * {3'd0, flow_cycle_length[15:0]};
      window_part_3_s6 <= {16'd0, window_phase_s5[6:4]} * {3'd0, flow_cycle_length[31:16]};
      window_delta_s6 <= window_delta_s5;
      window_far_s6 <= window_far_s5;
      police_conform_s6 <= police_conform_s5;
      police_behind_s6 <= police_behind_s5;
      police_stamp_s6 <= police_stamp_s5;
      police_clear_s6 <= police_valid_s5 && (police_age_s5[NS_W-1] ^ police_age_s5[PS_AGE_BIT]);
      police_tat_gap_low_s6 <= police_tat_gap_low_s5;
      police_stamp_gap_low_s6 <= police_stamp_gap_low_s5;
      police_from_tat_s6 <= police_from_tat_s5;
      police_base_high_s6 <= police_from_tat_s5 ? police_tat_s5[NS_W-1:EXCESS_LOW_W] :
          police_stamp_s5[NS_W-1:EXCESS_LOW_W];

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
