// Arrival cycle, schedule bank and offset in the integration cycle of a
// lookup. A free-running snapshot turns the time base into local time at
// the cycle start, so each request needs only one split subtraction.
module als_cls_time (
    clk,
    rst_n,
    tb_offset,
    tb_cycle_start,
    tb_cycle_num,
    cfg_icycle_len,
    sc_bank_active,
    sc_bank_switch_cycle,
    time_take,
    time_stamp_s1,
    time_now_ns,
    time_bank_s3,
    time_cycle_s4,
    time_delta_s4,
    time_far_s4,
    time_cycle_length
);

  `include "als_params.vh"
  `include "als_cls_tables.vh"

  input wire clk;
  input wire rst_n;
  input wire [TIME_W-1:0] tb_offset;
  input wire [TIME_W-1:0] tb_cycle_start;
  input wire [ICYCLE_W-1:0] tb_cycle_num;
  input wire [31:0] cfg_icycle_len;
  input wire sc_bank_active;
  input wire [ICYCLE_W-1:0] sc_bank_switch_cycle;
  input wire time_take;
  input wire [TIME_W-1:0] time_stamp_s1;
  output wire [NS_W-1:0] time_now_ns;
  output reg time_bank_s3;
  output reg [CYCLE_TAG_W-1:0] time_cycle_s4;
  output reg [31:0] time_delta_s4;
  output reg time_far_s4;
  output wire [31:0] time_cycle_length;

  // Input registers
  reg [TIME_W-1:0] snapshot_offset_p1;
  reg [TIME_W-1:0] snapshot_start_p1;
  reg [ICYCLE_W-1:0] snapshot_number_p1;
  reg [31:0] snapshot_length_p1;
  reg snapshot_active_p1;
  reg [ICYCLE_W-1:0] snapshot_switch_p1;

  // Local cycle start, low half, and bank distances
  reg [32:0] snapshot_local_cycle_start_low_p2;
  reg [31:0] snapshot_start_high_p2;
  reg [31:0] snapshot_offset_high_p2;
  reg [CYCLE_TAG_W-1:0] snapshot_number_p2;
  reg [CYCLE_TAG_W-1:0] snapshot_number_previous_p2;
  reg [ICYCLE_W-1:0] snapshot_distance_p2;
  reg [ICYCLE_W-1:0] snapshot_distance_previous_p2;
  reg snapshot_active_p2;

  // Snapshot ready for a request
  reg [TIME_W-1:0] snapshot_local_cycle_start_p3;
  reg [CYCLE_TAG_W-1:0] snapshot_number_p3;
  reg [CYCLE_TAG_W-1:0] snapshot_number_previous_p3;
  reg snapshot_bank_p3;
  reg snapshot_bank_previous_p3;

  // Request stages
  reg [TIME_W-1:0] time_local_cycle_start_s1;
  reg [CYCLE_TAG_W-1:0] time_number_s1;
  reg [CYCLE_TAG_W-1:0] time_number_previous_s1;
  reg time_bank_current_s1;
  reg time_bank_previous_s1;

  reg [32:16] time_difference_low_s2;
  reg [31:0] time_stamp_high_s2;
  reg [31:0] time_local_cycle_start_high_s2;
  reg [CYCLE_TAG_W-1:0] time_number_s2;
  reg [CYCLE_TAG_W-1:0] time_number_previous_s2;
  reg time_bank_current_s2;
  reg time_bank_previous_s2;

  reg [63:16] time_difference_s3;
  reg time_negative_s3;
  reg [CYCLE_TAG_W-1:0] time_cycle_s3;

  wire [32:0] time_difference_low_s1;
  wire [31:0] time_difference_high_s2;
  wire [32:0] time_wrap_sum_s3;
  wire [15:0] time_wrap_high_s3;

  function in_lookahead;
    input [ICYCLE_W-1:0] distance;
    begin
      in_lookahead = (distance != {ICYCLE_W{1'b0}}) && (distance <= CLS_BANK_LOOKAHEAD);
    end
  endfunction

  // Time base snapshot
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snapshot_offset_p1 <= {TIME_W{1'b0}};
      snapshot_start_p1 <= {TIME_W{1'b0}};
      snapshot_number_p1 <= {ICYCLE_W{1'b0}};
      snapshot_length_p1 <= 32'd0;
      snapshot_active_p1 <= 1'b0;
      snapshot_switch_p1 <= {ICYCLE_W{1'b0}};
      snapshot_local_cycle_start_low_p2 <= 33'd0;
      snapshot_start_high_p2 <= 32'd0;
      snapshot_offset_high_p2 <= 32'd0;
      snapshot_number_p2 <= {CYCLE_TAG_W{1'b0}};
      snapshot_number_previous_p2 <= {CYCLE_TAG_W{1'b0}};
      snapshot_distance_p2 <= {ICYCLE_W{1'b0}};
      snapshot_distance_previous_p2 <= {ICYCLE_W{1'b0}};
      snapshot_active_p2 <= 1'b0;
      snapshot_local_cycle_start_p3 <= {TIME_W{1'b0}};
      snapshot_number_p3 <= {CYCLE_TAG_W{1'b0}};
      snapshot_number_previous_p3 <= {CYCLE_TAG_W{1'b0}};
      snapshot_bank_p3 <= 1'b0;
      snapshot_bank_previous_p3 <= 1'b0;
    end else begin
      snapshot_offset_p1 <= tb_offset;
      snapshot_start_p1 <= tb_cycle_start;
      snapshot_number_p1 <= tb_cycle_num;
      snapshot_length_p1 <= cfg_icycle_len;
      snapshot_active_p1 <= sc_bank_active;
      snapshot_switch_p1 <= sc_bank_switch_cycle;

      snapshot_local_cycle_start_low_p2 <= {1'b0, snapshot_start_p1[31:0]} - {1'b0, snapshot_offset_p1[31:0]};
      snapshot_start_high_p2 <= snapshot_start_p1[63:32];
      snapshot_offset_high_p2 <= snapshot_offset_p1[63:32];
      snapshot_number_p2 <= snapshot_number_p1[CYCLE_TAG_W-1:0];
      snapshot_number_previous_p2 <= snapshot_number_p1[CYCLE_TAG_W-1:0] - 1'b1;
      snapshot_distance_p2 <= snapshot_switch_p1 - snapshot_number_p1;
      snapshot_distance_previous_p2 <= snapshot_switch_p1 - snapshot_number_p1 + 1'b1;
      snapshot_active_p2 <= snapshot_active_p1;

      snapshot_local_cycle_start_p3 <= {
        snapshot_start_high_p2 - snapshot_offset_high_p2 - {31'd0, snapshot_local_cycle_start_low_p2[32]},
        snapshot_local_cycle_start_low_p2[31:0]
      };
      snapshot_number_p3 <= snapshot_number_p2;
      snapshot_number_previous_p3 <= snapshot_number_previous_p2;
      snapshot_bank_p3 <= snapshot_active_p2 ^ in_lookahead(snapshot_distance_p2);
      snapshot_bank_previous_p3 <= snapshot_active_p2 ^ in_lookahead(snapshot_distance_previous_p2);
    end
  end

  assign time_now_ns = snapshot_local_cycle_start_p3[TIME_W-1:FRAC_W];

  // The cycle length is configuration, read where it is used
  assign time_cycle_length = snapshot_length_p1;

  // Request: offset from the local cycle start
  assign time_difference_low_s1 = {1'b0, time_stamp_s1[31:0]} - {1'b0, time_local_cycle_start_s1[31:0]};
  assign time_difference_high_s2 = time_stamp_high_s2 - time_local_cycle_start_high_s2 - {31'd0, time_difference_low_s2[32]};

  // The fraction of the low difference is needed only for its borrow
  wire unused_ok = &{1'b0, time_difference_low_s1[15:0]};

  // Previous cycle: add one cycle length to the ns part
  assign time_wrap_sum_s3  = {1'b0, time_difference_s3[47:16]} + {1'b0, snapshot_length_p1};
  assign time_wrap_high_s3 = time_difference_s3[63:48] + {15'd0, time_wrap_sum_s3[32]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_local_cycle_start_s1 <= {TIME_W{1'b0}};
      time_number_s1 <= {CYCLE_TAG_W{1'b0}};
      time_number_previous_s1 <= {CYCLE_TAG_W{1'b0}};
      time_bank_current_s1 <= 1'b0;
      time_bank_previous_s1 <= 1'b0;
      time_difference_low_s2 <= 17'd0;
      time_stamp_high_s2 <= 32'd0;
      time_local_cycle_start_high_s2 <= 32'd0;
      time_number_s2 <= {CYCLE_TAG_W{1'b0}};
      time_number_previous_s2 <= {CYCLE_TAG_W{1'b0}};
      time_bank_current_s2 <= 1'b0;
      time_bank_previous_s2 <= 1'b0;
      time_difference_s3 <= 48'd0;
      time_negative_s3 <= 1'b0;
      time_cycle_s3 <= {CYCLE_TAG_W{1'b0}};
      time_bank_s3 <= 1'b0;
      time_cycle_s4 <= {CYCLE_TAG_W{1'b0}};
      time_delta_s4 <= 32'd0;
      time_far_s4 <= 1'b0;
    end else begin
      if (time_take) begin
        time_local_cycle_start_s1 <= snapshot_local_cycle_start_p3;
        time_number_s1 <= snapshot_number_p3;
        time_number_previous_s1 <= snapshot_number_previous_p3;
        time_bank_current_s1 <= snapshot_bank_p3;
        time_bank_previous_s1 <= snapshot_bank_previous_p3;
      end

      time_difference_low_s2 <= time_difference_low_s1[32:16];
      time_stamp_high_s2 <= time_stamp_s1[63:32];
      time_local_cycle_start_high_s2 <= time_local_cycle_start_s1[63:32];
      time_number_s2 <= time_number_s1;
      time_number_previous_s2 <= time_number_previous_s1;
      time_bank_current_s2 <= time_bank_current_s1;
      time_bank_previous_s2 <= time_bank_previous_s1;

      time_difference_s3 <= {time_difference_high_s2, time_difference_low_s2[31:16]};
      time_negative_s3 <= time_difference_high_s2[31];
      time_cycle_s3 <= time_difference_high_s2[31] ? time_number_previous_s2 : time_number_s2;
      time_bank_s3 <= time_difference_high_s2[31] ? time_bank_previous_s2 : time_bank_current_s2;

      time_cycle_s4 <= time_cycle_s3;
      if (time_negative_s3) begin
        time_delta_s4 <= time_wrap_sum_s3[31:0];
        time_far_s4   <= time_wrap_high_s3 != 16'd0;
      end else begin
        time_delta_s4 <= time_difference_s3[47:16];
        time_far_s4   <= time_difference_s3[63:48] != 16'd0;
      end
    end
  end

endmodule
