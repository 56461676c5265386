// Offset and rate correction of the synchronization unit. A regular step
// is minus the median and goes out at once; with the rate correction on,
// the same median moves the rate adjustment once the time base has had
// time to refuse the step. A time line load gives the offset that puts a
// line point (in local time) at its scheduled place in cycle num, with the
// cycle start num * L, which a shift-and-add multiplier works out in 32
// cycles; loads are rare, so one 33-bit adder serves the whole sequence.
module als_sync_corr (
    clk,
    rst_n,
    cfg_corr_en,
    cfg_rate_en,
    cfg_rate_shift,
    cfg_icycle_len,
    rate_limit,
    rate_clear,
    refused,
    step_valid,
    step_median,
    line_valid,
    line_number,
    line_point,
    line_sched,
    correction_busy,
    sync_corr_valid,
    sync_corr_offset,
    sync_load_valid,
    sync_load_offset,
    sync_load_start,
    sync_rate_adj,
    last_correction
);

  `include "als_params.vh"
  `include "als_sync.vh"

  localparam PRODUCT_W = 2 * ICYCLE_W;
  localparam SHIFTED_W = SYNC_DEV_W + 1 + 24;
  localparam RATE_SUM_W = 34;
  localparam [3:0] SEQUENCE_IDLE = 4'd0;
  localparam [3:0] SEQUENCE_LINE_HIGH = 4'd1;
  localparam [3:0] SEQUENCE_MULTIPLY = 4'd2;
  localparam [3:0] SEQUENCE_SUM_LOW = 4'd3;
  localparam [3:0] SEQUENCE_SUM_HIGH = 4'd4;
  localparam [3:0] SEQUENCE_RATE_WAIT = 4'd5;
  localparam [3:0] SEQUENCE_RATE_SHIFT = 4'd6;
  localparam [3:0] SEQUENCE_RATE_SUM = 4'd7;
  localparam [3:0] SEQUENCE_RATE_CLIP = 4'd8;
  // the time base refuses a request two or three cycles after it
  localparam [5:0] REFUSE_WAIT = 6'd4;

  input wire clk;
  input wire rst_n;
  input wire cfg_corr_en;
  input wire cfg_rate_en;
  input wire [SYNC_RATE_SHIFT_W-1:0] cfg_rate_shift;
  input wire [31:0] cfg_icycle_len;
  input wire [RATE_W-SYNC_RATE_LIMIT_SHIFT-1:0] rate_limit;
  input wire rate_clear;
  input wire refused;
  input wire step_valid;
  input wire [SYNC_DEV_W-1:0] step_median;
  input wire line_valid;
  input wire [ICYCLE_W-1:0] line_number;
  input wire [TIME_W-1:0] line_point;
  input wire [SYNC_RELATIVE_W-1:0] line_sched;
  output wire correction_busy;
  output reg sync_corr_valid;
  output wire [TIME_W-1:0] sync_corr_offset;
  output reg sync_load_valid;
  output wire [TIME_W-1:0] sync_load_offset;
  output wire [TIME_W-1:0] sync_load_start;
  output wire [RATE_W-1:0] sync_rate_adj;
  output reg [31:0] last_correction;

  // 32-bit add with a carry in, as two carry-select halves, so that the
  // state decode in front of the step register leaves room for the add
  function [31:0] add32;
    input [31:0] a;
    input [31:0] b;
    input carry_in;
    reg [16:0] low;
    reg [15:0] high0;
    reg [15:0] high1;
    begin
      low   = {1'b0, a[15:0]} + {1'b0, b[15:0]} + {16'd0, carry_in};
      high0 = a[31:16] + b[31:16];
      high1 = a[31:16] + b[31:16] + 16'd1;
      add32 = {low[16] ? high1[15:0] : high0[15:0], low[15:0]};
    end
  endfunction

  reg [3:0] sequence_state;
  reg [5:0] iteration;
  reg [TIME_W-1:0] step;
  reg [PRODUCT_W-1:0] product;
  reg carry;
  reg [RATE_SUM_W-1:0] rate_adjust;

  assign correction_busy = sequence_state != SEQUENCE_IDLE;
  assign sync_corr_offset = step;
  assign sync_load_offset = step;
  assign sync_load_start = {product[NS_W-1:0], {FRAC_W{1'b0}}};
  assign sync_rate_adj = {{(RATE_W - RATE_SUM_W) {rate_adjust[RATE_SUM_W-1]}}, rate_adjust};

  // Regular step: minus the median, 2^-8 ns to 48.16
  // the carry out of ~m + 1 is set only for m = 0
  wire [31:0] median_inverted = add32(~step_median, 32'd0, 1'b1);
  wire [SYNC_DEV_W:0] median_negated = {
    ~step_median[SYNC_DEV_W-1] ^ (step_median == 32'd0), median_inverted
  };
  wire [TIME_W-1:0] regular_step = {
    {(TIME_W - SYNC_DEV_W - 9) {median_negated[SYNC_DEV_W]}}, median_negated, 8'd0
  };
  wire step_over = product[SYNC_DEV_W] != product[SYNC_DEV_W-1];

  // Load, first half: sched - point. The point is valid in the request
  // cycle only, so its upper half waits in the product register.
  wire [TIME_W-1:0] schedule_wide = {
    {(TIME_W - SYNC_RELATIVE_W) {line_sched[SYNC_RELATIVE_W-1]}}, line_sched
  };
  wire [32:0] line_low = {1'b0, schedule_wide[31:0]} - {1'b0, line_point[31:0]};

  // Shift-and-add multiply, then (num * L) << 16 plus the first half. The
  // multiply's sum is added in two halves, the upper one for either carry,
  // and the halves are kept as nets of their own, because whole-top
  // synthesis built the whole sum as one chain behind the multiplier bit.
  wire [31:0] multiply_addend = product[0] ? cfg_icycle_len : 32'd0;
  (* keep *)
  wire [16:0] multiply_low = {1'b0, product[47:32]} + {1'b0, multiply_addend[15:0]};
  (* keep *)
  wire [16:0] multiply_high_plain = {1'b0, product[63:48]} + {1'b0, multiply_addend[31:16]};
  (* keep *)
  wire [16:0] multiply_high_carried = {1'b0, product[63:48]} + {1'b0, multiply_addend[31:16]} + 17'd1;
  wire [32:0] multiply_sum = {
    multiply_low[16] ? multiply_high_carried : multiply_high_plain, multiply_low[15:0]
  };
  wire [32:0] sum_low = {1'b0, product[15:0], 16'd0} + {1'b0, step[31:0]};
  wire [31:0] sum_high = add32(product[47:16], step[63:32], carry);
  wire [31:0] line_high = add32(schedule_wide[63:32], ~product[PRODUCT_W-1:32], !carry);


  // Rate: (-m * 2^24) >>> shift, saturated to the sum width, plus the
  // adjustment, then clipped to TB_RATE >> 12
  wire [SHIFTED_W-1:0] rate_term = {product[SYNC_DEV_W:0], 24'd0};
  wire [SHIFTED_W-1:0] rate_shifted = $signed(rate_term) >>> cfg_rate_shift;
  wire rate_fits = &rate_shifted[SHIFTED_W-1:RATE_SUM_W-2] || ~|rate_shifted[SHIFTED_W-1:RATE_SUM_W-2];
  wire [RATE_SUM_W-1:0] rate_bounded = rate_fits ? {rate_shifted[RATE_SUM_W-1:0]} :
      {rate_shifted[SHIFTED_W-1], rate_shifted[SHIFTED_W-1], {(RATE_SUM_W - 2) {~rate_shifted[SHIFTED_W-1]}}};
  wire [RATE_SUM_W-1:0] limit = {
    {(RATE_SUM_W - RATE_W + SYNC_RATE_LIMIT_SHIFT) {1'b0}}, rate_limit
  };
  wire [RATE_SUM_W-1:0] rate_sum = product[RATE_SUM_W-1:0];
  wire rate_above = $signed(rate_sum) > $signed(limit);
  wire rate_below = $signed(rate_sum) < -$signed(limit);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sequence_state  <= SEQUENCE_IDLE;
      sync_load_valid <= 1'b0;
      iteration       <= 6'd0;
      step            <= {TIME_W{1'b0}};
      product         <= {PRODUCT_W{1'b0}};
      carry           <= 1'b0;
      rate_adjust     <= {RATE_SUM_W{1'b0}};
      sync_corr_valid <= 1'b0;
      last_correction <= 32'd0;
    end else begin
      sync_corr_valid <= 1'b0;
      sync_load_valid <= 1'b0;
      case (sequence_state)
        SEQUENCE_IDLE: begin
          if (line_valid && cfg_corr_en) begin
            // Line step first half
            step[31:0] <= line_low[31:0];
            carry <= line_low[32];
            product <= {line_point[63:32], line_number};
            sequence_state <= SEQUENCE_LINE_HIGH;
          end else if (step_valid && cfg_corr_en) begin
            step <= regular_step;
            sync_corr_valid <= 1'b1;
            product <= {
              {(PRODUCT_W - SYNC_DEV_W - 1) {median_negated[SYNC_DEV_W]}}, median_negated
            };
            iteration <= 6'd0;
            sequence_state <= SEQUENCE_RATE_WAIT;
          end
        end

        SEQUENCE_LINE_HIGH: begin
          step[63:32] <= line_high;
          product[PRODUCT_W-1:32] <= {ICYCLE_W{1'b0}};
          iteration <= 6'd0;
          sequence_state <= SEQUENCE_MULTIPLY;
        end

        SEQUENCE_MULTIPLY: begin
          product   <= {multiply_sum, product[31:1]};
          iteration <= iteration + 1'b1;
          if (iteration == 6'd31) begin
            sequence_state <= SEQUENCE_SUM_LOW;
          end
        end

        SEQUENCE_SUM_LOW: begin
          step[31:0] <= sum_low[31:0];
          carry <= sum_low[32];
          sequence_state <= SEQUENCE_SUM_HIGH;
        end

        SEQUENCE_SUM_HIGH: begin
          step[63:32] <= sum_high;
          sync_load_valid <= 1'b1;
          sequence_state <= SEQUENCE_IDLE;
        end

        // A refused step shows in neither SYNC_LAST_CORR nor the rate
        SEQUENCE_RATE_WAIT: begin
          iteration <= iteration + 1'b1;
          if (refused) begin
            sequence_state <= SEQUENCE_IDLE;
          end else if (iteration == REFUSE_WAIT) begin
            last_correction <= step_over ? 32'h7fff_ffff : product[31:0];
            sequence_state  <= cfg_rate_en ? SEQUENCE_RATE_SHIFT : SEQUENCE_IDLE;
          end
        end

        SEQUENCE_RATE_SHIFT: begin
          product[RATE_SUM_W-1:0] <= rate_bounded;
          sequence_state <= SEQUENCE_RATE_SUM;
        end

        SEQUENCE_RATE_SUM: begin
          product[RATE_SUM_W-1:0] <= product[RATE_SUM_W-1:0] + rate_adjust;
          sequence_state <= SEQUENCE_RATE_CLIP;
        end

        default: begin
          if (rate_above) begin
            rate_adjust <= limit;
          end else if (rate_below) begin
            rate_adjust <= -limit;
          end else begin
            rate_adjust <= rate_sum;
          end
          sequence_state <= SEQUENCE_IDLE;
        end
      endcase

      if (rate_clear) begin
        rate_adjust <= {RATE_SUM_W{1'b0}};
        if (sequence_state == SEQUENCE_RATE_WAIT || sequence_state == SEQUENCE_RATE_SHIFT || sequence_state == SEQUENCE_RATE_SUM ||
            sequence_state == SEQUENCE_RATE_CLIP) begin
          sequence_state <= SEQUENCE_IDLE;
        end
      end
    end
  end

endmodule
