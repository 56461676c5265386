// Flow configuration and policer state of the lookup engine. A lookup of a
// flow reads both in the fourth cycle of its slot, checks the receive
// window and polices by theoretical arrival time, and writes the policer
// state back three cycles after the read, before the next slot can read it.
module als_cls_flow (
    clk,
    rst_n,
    sweep_en,
    sweep_addr,
    flow_cmd_s2,
    flow_cmd_s3,
    cmd_op,
    cmd_addr,
    cmd_wdata,
    flow_status,
    flow_rdata,
    flow_read_s3,
    flow_police_s3,
    flow_scrub_s3,
    flow_index_s3,
    flow_bank_s3,
    flow_ts_ns_s4,
    flow_cycle_s4,
    flow_dns_s4,
    flow_far_s4,
    flow_len_s4,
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
  input wire [CLS_SWEEP_W-1:0] sweep_addr;
  input wire flow_cmd_s2;
  input wire flow_cmd_s3;
  input wire [TBL_OP_W-1:0] cmd_op;
  input wire [TBL_ADDR_W-1:0] cmd_addr;
  input wire [FE_W-1:0] cmd_wdata;
  output reg [TBL_STATUS_W-1:0] flow_status;
  output reg [TBL_DATA_W-1:0] flow_rdata;
  input wire flow_read_s3;
  input wire flow_police_s3;
  input wire flow_scrub_s3;
  input wire [FLOW_W-1:0] flow_index_s3;
  input wire flow_bank_s3;
  input wire [NS_W-1:0] flow_ts_ns_s4;
  input wire [6:0] flow_cycle_s4;
  input wire [31:0] flow_dns_s4;
  input wire flow_far_s4;
  input wire [31:0] flow_len_s4;
  input wire [NS_W-1:0] flow_now_ns;
  output reg [FE_W-1:0] flow_entry_s7;
  output reg flow_inside_s7;
  output reg flow_conform_s7;

  localparam OFFSET_W = 40;
  localparam TAU_W = FE_GAP_W + FE_BURST_W;
  localparam EXCESS_LO_W = 24;

  // RAM ports
  reg config_en;
  reg config_we;
  reg [FLOW_ADDR_W-1:0] config_addr;
  reg [FE_W-1:0] config_wdata;
  wire [FE_W-1:0] config_rdata;
  reg police_en;
  reg police_we;
  reg [FLOW_W-1:0] police_addr;
  reg [PS_W-1:0] police_wdata;
  wire [PS_W-1:0] police_rdata;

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
  reg [FE_W-1:0] flow_entry_s5;
  reg [FE_W-1:0] flow_entry_s6;

  // Window
  reg [35:0] window_part_lo_s5;
  reg [34:0] window_part_hi_s5;
  reg [31:0] window_dns_s5;
  reg window_far_s5;
  reg [OFFSET_W-1:0] window_offset_s6;
  reg window_far_s6;

  // Policer
  reg [EXCESS_LO_W:0] police_excess_lo_s5;
  reg [NS_W-EXCESS_LO_W-1:0] police_excess_hi_s5;
  reg [NS_W-EXCESS_LO_W-1:0] police_excess_hi_borrow_s5;
  reg [NS_W-1:0] police_age_s5;
  reg [FE_BURST_W-1:0] police_extra_s5;
  reg [FE_GAP_W-1:0] police_gap_s5;
  reg [NS_W-1:0] police_tat_s5;
  reg [NS_W-1:0] police_ts_s5;
  reg police_valid_s5;
  reg police_conform_s6;
  reg police_clear_s6;
  reg [NS_W-1:0] police_base_s6;

  wire [FE_PERIOD_LOG2_W-1:0] window_log2_s4;
  wire [6:0] window_phase_s4;
  wire [FE_BURST_W-1:0] police_burst_s4;
  wire [FE_BURST_W-1:0] police_extra_s4;
  wire police_conform_s5;
  wire [FE_WIN_W-1:0] window_start_s6;
  wire [FE_WIN_W-1:0] window_end_s6;
  wire [FE_WIN_W-1:0] window_low_s6;
  wire window_after_start_s6;
  wire window_before_end_s6;
  wire window_inside_s6;
  wire flow_addr_ok;

  assign flow_addr_ok = cmd_addr < FLOW_ENTRIES;

  // Flow configuration RAM
  always @(*) begin
    config_en = 1'b0;
    config_we = 1'b0;
    config_addr = {flow_bank_s3, flow_index_s3};
    config_wdata = cmd_wdata;
    if (sweep_en) begin
      config_en = 1'b1;
      config_we = 1'b1;
      config_addr = sweep_addr[FLOW_ADDR_W-1:0];
      config_wdata = {FE_W{1'b0}};
    end else if (flow_cmd_s2 && cmd_op == TBL_OP_READ && flow_addr_ok) begin
      config_en   = 1'b1;
      config_addr = cmd_addr[FLOW_ADDR_W-1:0];
    end else if (flow_cmd_s3 && cmd_op == TBL_OP_WRITE && flow_addr_ok) begin
      config_en   = 1'b1;
      config_we   = 1'b1;
      config_addr = cmd_addr[FLOW_ADDR_W-1:0];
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
      .addr (config_addr),
      .wdata(config_wdata),
      .rdata(config_rdata)
  );

  // Policer state RAM, written three cycles after its read
  always @(*) begin
    police_en = 1'b0;
    police_we = 1'b0;
    police_addr = flow_index_s3;
    police_wdata = {
      1'b1, police_base_s6 + {{(NS_W - FE_GAP_W) {1'b0}}, flow_entry_s6[FE_GAP_LSB+:FE_GAP_W]}
    };
    if (sweep_en) begin
      police_en = sweep_addr < FLOWS;
      police_we = 1'b1;
      police_addr = sweep_addr[FLOW_W-1:0];
      police_wdata = {PS_W{1'b0}};
    end else if (flow_police_s6 && police_conform_s6) begin
      police_en   = 1'b1;
      police_we   = 1'b1;
      police_addr = flow_index_s6;
    end else if (flow_scrub_s6 && police_clear_s6) begin
      police_en = 1'b1;
      police_we = 1'b1;
      police_addr = flow_index_s6;
      police_wdata = {PS_W{1'b0}};
    end else if (flow_police_s3 || flow_scrub_s3) begin
      police_en = 1'b1;
    end
  end

  als_ram_sp #(
      .DEPTH (FLOWS),
      .WIDTH (PS_W),
      .ADDR_W(FLOW_W)
  ) u_police (
      .clk  (clk),
      .en   (police_en),
      .we   (police_we),
      .addr (police_addr),
      .wdata(police_wdata),
      .rdata(police_rdata)
  );

  // Command response
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flow_status <= TBL_OK;
      flow_rdata  <= {TBL_DATA_W{1'b0}};
    end else if (flow_cmd_s3) begin
      flow_status <= TBL_OK;
      flow_rdata  <= {TBL_DATA_W{1'b0}};
      if (!flow_addr_ok || (cmd_op != TBL_OP_READ && cmd_op != TBL_OP_WRITE)) begin
        flow_status <= TBL_ERROR;
      end else if (cmd_op == TBL_OP_READ) begin
        flow_rdata[FE_W-1:0] <= config_rdata;
      end
    end
  end

  // Fifth cycle: period phase and tolerance
  assign window_log2_s4 = config_rdata[FE_PERIOD_LOG2_LSB+:FE_PERIOD_LOG2_W];
  assign window_phase_s4 = flow_cycle_s4 & ~(7'h7f << window_log2_s4);
  assign police_burst_s4 = config_rdata[FE_BURST_LSB+:FE_BURST_W];
  assign police_extra_s4 = (police_burst_s4 == {FE_BURST_W{1'b0}}) ? {FE_BURST_W{1'b0}} :
      police_burst_s4 - 1'b1;

  // Sixth cycle: conformance
  // The excess is subtracted in two halves off the RAM read mux, and the
  // upper half is picked here by the borrow of the lower one. The tolerance
  // is multiplied here from registered configuration, and the window
  // product is taken in two parts, for the same reason.
  wire [NS_W-1:0] police_excess_s5 = {
    police_excess_lo_s5[EXCESS_LO_W] ? police_excess_hi_borrow_s5 : police_excess_hi_s5,
    police_excess_lo_s5[EXCESS_LO_W-1:0]
  };
  wire [TAU_W-1:0] police_tau_s5 = police_extra_s5 * police_gap_s5;
  assign police_conform_s5 = !police_valid_s5 || police_excess_s5[NS_W-1] ||
      (police_excess_s5[NS_W-2:TAU_W] == {(NS_W - 1 - TAU_W) {1'b0}} &&
       police_excess_s5[TAU_W-1:0] <= police_tau_s5);

  // Seventh cycle: window compare
  assign window_start_s6 = flow_entry_s6[FE_WIN_START_LSB+:FE_WIN_W];
  assign window_end_s6 = flow_entry_s6[FE_WIN_END_LSB+:FE_WIN_W];
  assign window_low_s6 = window_offset_s6[FE_WIN_W-1:0];
  assign window_after_start_s6 = window_low_s6 >= window_start_s6;
  assign window_before_end_s6 = window_low_s6 <= window_end_s6;
  assign window_inside_s6 = !window_far_s6 &&
      window_offset_s6[OFFSET_W-1:FE_WIN_W] == {(OFFSET_W - FE_WIN_W) {1'b0}} &&
      ((window_start_s6 <= window_end_s6) ? (window_after_start_s6 && window_before_end_s6) :
                                            (window_after_start_s6 || window_before_end_s6));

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
      flow_entry_s5 <= {FE_W{1'b0}};
      flow_entry_s6 <= {FE_W{1'b0}};
      flow_entry_s7 <= {FE_W{1'b0}};
      window_part_lo_s5 <= 36'd0;
      window_part_hi_s5 <= 35'd0;
      window_dns_s5 <= 32'd0;
      window_far_s5 <= 1'b0;
      window_offset_s6 <= {OFFSET_W{1'b0}};
      window_far_s6 <= 1'b0;
      flow_inside_s7 <= 1'b0;
      police_excess_lo_s5 <= {(EXCESS_LO_W + 1) {1'b0}};
      police_excess_hi_s5 <= {(NS_W - EXCESS_LO_W) {1'b0}};
      police_excess_hi_borrow_s5 <= {(NS_W - EXCESS_LO_W) {1'b0}};
      police_age_s5 <= {NS_W{1'b0}};
      police_extra_s5 <= {FE_BURST_W{1'b0}};
      police_gap_s5 <= {FE_GAP_W{1'b0}};
      police_tat_s5 <= {NS_W{1'b0}};
      police_ts_s5 <= {NS_W{1'b0}};
      police_valid_s5 <= 1'b0;
      police_conform_s6 <= 1'b0;
      police_clear_s6 <= 1'b0;
      police_base_s6 <= {NS_W{1'b0}};
      flow_conform_s7 <= 1'b0;
    end else begin
      flow_read_s4   <= flow_read_s3 && !sweep_en;
      flow_police_s4 <= flow_police_s3 && !sweep_en;
      flow_scrub_s4  <= flow_scrub_s3 && !sweep_en;
      flow_police_s5 <= flow_police_s4;
      flow_scrub_s5  <= flow_scrub_s4;
      flow_police_s6 <= flow_police_s5;
      flow_scrub_s6  <= flow_scrub_s5;
      flow_index_s4  <= flow_index_s3;
      flow_index_s5  <= flow_index_s4;
      flow_index_s6  <= flow_index_s5;

      // Fifth cycle
      if (flow_read_s4) begin
        flow_entry_s5 <= config_rdata;
      end
      window_part_lo_s5 <= window_phase_s4[3:0] * flow_len_s4;
      window_part_hi_s5 <= window_phase_s4[6:4] * flow_len_s4;
      window_dns_s5 <= flow_dns_s4;
      window_far_s5 <= flow_far_s4;
      police_excess_lo_s5 <= {1'b0, police_rdata[PS_TAT_LSB+:EXCESS_LO_W]} -
          {1'b0, flow_ts_ns_s4[EXCESS_LO_W-1:0]};
      police_excess_hi_s5 <= police_rdata[PS_TAT_LSB+EXCESS_LO_W+:NS_W-EXCESS_LO_W] -
          flow_ts_ns_s4[NS_W-1:EXCESS_LO_W];
      police_excess_hi_borrow_s5 <= police_rdata[PS_TAT_LSB+EXCESS_LO_W+:NS_W-EXCESS_LO_W] +
          ~flow_ts_ns_s4[NS_W-1:EXCESS_LO_W];
      police_age_s5 <= flow_now_ns - police_rdata[PS_TAT_LSB+:NS_W];
      police_extra_s5 <= police_extra_s4;
      police_gap_s5 <= config_rdata[FE_GAP_LSB+:FE_GAP_W];
      police_tat_s5 <= police_rdata[PS_TAT_LSB+:NS_W];
      police_ts_s5 <= flow_ts_ns_s4;
      police_valid_s5 <= police_rdata[PS_VALID_BIT];

      // Sixth cycle
      flow_entry_s6 <= flow_entry_s5;
      window_offset_s6 <= {8'd0, window_dns_s5} + {4'd0, window_part_lo_s5} +
          {1'b0, window_part_hi_s5, 4'd0};
      window_far_s6 <= window_far_s5;
      police_conform_s6 <= police_conform_s5;
      police_clear_s6 <= police_valid_s5 && (police_age_s5[NS_W-1] ^ police_age_s5[PS_AGE_BIT]);
      police_base_s6 <= (police_valid_s5 && !police_excess_s5[NS_W-1]) ? police_tat_s5 :
          police_ts_s5;

      // Seventh cycle
      flow_entry_s7 <= flow_entry_s6;
      flow_inside_s7 <= window_inside_s6;
      flow_conform_s7 <= police_conform_s6;
    end
  end

endmodule
