// Flow configuration of the lookup engine. A lookup of a flow reads its
// entry in the fourth cycle of its slot, checks a TT frame's receive window
// and hands an RC frame's gap and burst to the policer.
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
    flow_slot_s3,
    flow_index_s3,
    flow_bank_s3,
    flow_stamp_ns_s3,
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
  input wire flow_slot_s3;
  input wire [FLOW_W-1:0] flow_index_s3;
  input wire flow_bank_s3;
  input wire [NS_W-1:0] flow_stamp_ns_s3;
  input wire [NS_W-1:0] flow_stamp_ns_s4;
  input wire [6:0] flow_cycle_s4;
  input wire [31:0] flow_delta_s4;
  input wire flow_far_s4;
  input wire [31:0] flow_cycle_length;
  input wire [NS_W-1:0] flow_now_ns;
  output reg [FE_W-1:0] flow_entry_s7;
  output wire flow_inside_s7;
  output wire flow_conform_s7;

  // Offset bits up to 32 and above; higher product bits only flag a big one
  localparam OFFSET_W = 35;

  // RAM port
  reg config_en;
  reg config_we;
  reg [FLOW_ADDR_W-1:0] config_address;
  reg [FE_W-1:0] config_write_data;
  wire [FE_W-1:0] config_read_data;

  // Stage registers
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

  wire [FE_PERIOD_LOG2_W-1:0] window_log2_s4;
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

  // Policer
  als_cls_police u_police (
      .clk               (clk),
      .rst_n             (rst_n),
      .sweep_en          (sweep_en),
      .sweep_address     (sweep_address),
      .police_slot_s3    (flow_slot_s3),
      .police_query_s3   (flow_police_s3),
      .police_scrub_s3   (flow_scrub_s3),
      .police_index_s3   (flow_index_s3),
      .police_stamp_ns_s3(flow_stamp_ns_s3),
      .police_stamp_ns_s4(flow_stamp_ns_s4),
      .police_now_ns     (flow_now_ns),
      .police_gap_s4     (config_read_data[FE_GAP_LSB+:FE_GAP_W]),
      .police_burst_s4   (config_read_data[FE_BURST_LSB+:FE_BURST_W]),
      .police_conform_s7 (flow_conform_s7)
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

  // Fifth cycle: period phase
  assign window_log2_s4 = config_read_data[FE_PERIOD_LOG2_LSB+:FE_PERIOD_LOG2_W];
  wire [6:0] window_phase_s4 = flow_cycle_s4 & ~(7'h7f << window_log2_s4);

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
    end else begin
      flow_read_s4 <= flow_read_s3 && !sweep_en;

      // Fifth cycle
      flow_read_s5 <= flow_read_s4;
      window_phase_s5 <= window_phase_s4;
      window_delta_s5 <= flow_delta_s4;
      window_far_s5 <= flow_far_s4;

      // Sixth cycle
      flow_read_s6 <= flow_read_s5;
      window_part_0_s6 <= {16'd0, window_phase_s5[3:0]} * {4'd0, flow_cycle_length[15:0]};
      window_part_1_s6 <= {16'd0, window_phase_s5[3:0]} * {4'd0, flow_cycle_length[31:16]};
      window_part_2_s6 <= {16'd0, window_phase_s5[6:4]} * {3'd0, flow_cycle_length[15:0]};
      window_part_3_s6 <= {16'd0, window_phase_s5[6:4]} * {3'd0, flow_cycle_length[31:16]};
      window_delta_s6 <= window_delta_s5;
      window_far_s6 <= window_far_s5;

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
    end
  end

endmodule
