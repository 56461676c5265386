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
    time_ts_s1,
    time_now_ns,
    time_bank_s3,
    time_cycle_s4,
    time_dns_s4,
    time_far_s4,
    time_len_s4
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
  input wire [TIME_W-1:0] time_ts_s1;
  output wire [NS_W-1:0] time_now_ns;
  output reg time_bank_s3;
  output reg [CYCLE_TAG_W-1:0] time_cycle_s4;
  output reg [31:0] time_dns_s4;
  output reg time_far_s4;
  output reg [31:0] time_len_s4;

  // Input registers
  reg [TIME_W-1:0] snap_offset_p1;
  reg [TIME_W-1:0] snap_start_p1;
  reg [ICYCLE_W-1:0] snap_num_p1;
  reg [31:0] snap_len_p1;
  reg snap_active_p1;
  reg [ICYCLE_W-1:0] snap_switch_p1;

  // Local cycle start, low half, and bank distances
  reg [32:0] snap_lcs_lo_p2;
  reg [31:0] snap_start_hi_p2;
  reg [31:0] snap_offset_hi_p2;
  reg [CYCLE_TAG_W-1:0] snap_num_p2;
  reg [CYCLE_TAG_W-1:0] snap_num_prev_p2;
  reg [ICYCLE_W-1:0] snap_dist_p2;
  reg [ICYCLE_W-1:0] snap_dist_prev_p2;
  reg snap_active_p2;
  reg [31:0] snap_len_p2;

  // Snapshot ready for a request
  reg [TIME_W-1:0] snap_lcs_p3;
  reg [CYCLE_TAG_W-1:0] snap_num_p3;
  reg [CYCLE_TAG_W-1:0] snap_num_prev_p3;
  reg snap_bank_p3;
  reg snap_bank_prev_p3;
  reg [31:0] snap_len_p3;

  // Request stages
  reg [TIME_W-1:0] time_lcs_s1;
  reg [CYCLE_TAG_W-1:0] time_num_s1;
  reg [CYCLE_TAG_W-1:0] time_num_prev_s1;
  reg time_bank_cur_s1;
  reg time_bank_prev_s1;
  reg [31:0] time_len_s1;

  reg [32:16] time_diff_lo_s2;
  reg [31:0] time_ts_hi_s2;
  reg [31:0] time_lcs_hi_s2;
  reg [CYCLE_TAG_W-1:0] time_num_s2;
  reg [CYCLE_TAG_W-1:0] time_num_prev_s2;
  reg time_bank_cur_s2;
  reg time_bank_prev_s2;
  reg [31:0] time_len_s2;

  reg [63:16] time_diff_s3;
  reg time_neg_s3;
  reg [31:0] time_len_s3;
  reg [CYCLE_TAG_W-1:0] time_cycle_s3;

  wire [32:0] time_diff_lo_s1;
  wire [31:0] time_diff_hi_s2;
  wire [32:0] time_wrap_sum_s3;
  wire [15:0] time_wrap_hi_s3;

  function in_lookahead;
    input [ICYCLE_W-1:0] distance;
    begin
      in_lookahead = (distance != {ICYCLE_W{1'b0}}) && (distance <= CLS_BANK_LOOKAHEAD);
    end
  endfunction

  // Time base snapshot
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_offset_p1 <= {TIME_W{1'b0}};
      snap_start_p1 <= {TIME_W{1'b0}};
      snap_num_p1 <= {ICYCLE_W{1'b0}};
      snap_len_p1 <= 32'd0;
      snap_active_p1 <= 1'b0;
      snap_switch_p1 <= {ICYCLE_W{1'b0}};
      snap_lcs_lo_p2 <= 33'd0;
      snap_start_hi_p2 <= 32'd0;
      snap_offset_hi_p2 <= 32'd0;
      snap_num_p2 <= {CYCLE_TAG_W{1'b0}};
      snap_num_prev_p2 <= {CYCLE_TAG_W{1'b0}};
      snap_dist_p2 <= {ICYCLE_W{1'b0}};
      snap_dist_prev_p2 <= {ICYCLE_W{1'b0}};
      snap_active_p2 <= 1'b0;
      snap_len_p2 <= 32'd0;
      snap_lcs_p3 <= {TIME_W{1'b0}};
      snap_num_p3 <= {CYCLE_TAG_W{1'b0}};
      snap_num_prev_p3 <= {CYCLE_TAG_W{1'b0}};
      snap_bank_p3 <= 1'b0;
      snap_bank_prev_p3 <= 1'b0;
      snap_len_p3 <= 32'd0;
    end else begin
      snap_offset_p1 <= tb_offset;
      snap_start_p1 <= tb_cycle_start;
      snap_num_p1 <= tb_cycle_num;
      snap_len_p1 <= cfg_icycle_len;
      snap_active_p1 <= sc_bank_active;
      snap_switch_p1 <= sc_bank_switch_cycle;

      snap_lcs_lo_p2 <= {1'b0, snap_start_p1[31:0]} - {1'b0, snap_offset_p1[31:0]};
      snap_start_hi_p2 <= snap_start_p1[63:32];
      snap_offset_hi_p2 <= snap_offset_p1[63:32];
      snap_num_p2 <= snap_num_p1[CYCLE_TAG_W-1:0];
      snap_num_prev_p2 <= snap_num_p1[CYCLE_TAG_W-1:0] - 1'b1;
      snap_dist_p2 <= snap_switch_p1 - snap_num_p1;
      snap_dist_prev_p2 <= snap_switch_p1 - snap_num_p1 + 1'b1;
      snap_active_p2 <= snap_active_p1;
      snap_len_p2 <= snap_len_p1;

      snap_lcs_p3 <= {
        snap_start_hi_p2 - snap_offset_hi_p2 - {31'd0, snap_lcs_lo_p2[32]}, snap_lcs_lo_p2[31:0]
      };
      snap_num_p3 <= snap_num_p2;
      snap_num_prev_p3 <= snap_num_prev_p2;
      snap_bank_p3 <= snap_active_p2 ^ in_lookahead(snap_dist_p2);
      snap_bank_prev_p3 <= snap_active_p2 ^ in_lookahead(snap_dist_prev_p2);
      snap_len_p3 <= snap_len_p2;
    end
  end

  assign time_now_ns = snap_lcs_p3[TIME_W-1:FRAC_W];

  // Request: offset from the local cycle start
  assign time_diff_lo_s1 = {1'b0, time_ts_s1[31:0]} - {1'b0, time_lcs_s1[31:0]};
  assign time_diff_hi_s2 = time_ts_hi_s2 - time_lcs_hi_s2 - {31'd0, time_diff_lo_s2[32]};

  // The fraction of the low difference is needed only for its borrow
  wire unused_ok = &{1'b0, time_diff_lo_s1[15:0]};

  // Previous cycle: add one cycle length to the ns part
  assign time_wrap_sum_s3 = {1'b0, time_diff_s3[47:16]} + {1'b0, time_len_s3};
  assign time_wrap_hi_s3  = time_diff_s3[63:48] + {15'd0, time_wrap_sum_s3[32]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_lcs_s1 <= {TIME_W{1'b0}};
      time_num_s1 <= {CYCLE_TAG_W{1'b0}};
      time_num_prev_s1 <= {CYCLE_TAG_W{1'b0}};
      time_bank_cur_s1 <= 1'b0;
      time_bank_prev_s1 <= 1'b0;
      time_len_s1 <= 32'd0;
      time_diff_lo_s2 <= 17'd0;
      time_ts_hi_s2 <= 32'd0;
      time_lcs_hi_s2 <= 32'd0;
      time_num_s2 <= {CYCLE_TAG_W{1'b0}};
      time_num_prev_s2 <= {CYCLE_TAG_W{1'b0}};
      time_bank_cur_s2 <= 1'b0;
      time_bank_prev_s2 <= 1'b0;
      time_len_s2 <= 32'd0;
      time_diff_s3 <= 48'd0;
      time_neg_s3 <= 1'b0;
      time_len_s3 <= 32'd0;
      time_cycle_s3 <= {CYCLE_TAG_W{1'b0}};
      time_bank_s3 <= 1'b0;
      time_cycle_s4 <= {CYCLE_TAG_W{1'b0}};
      time_dns_s4 <= 32'd0;
      time_far_s4 <= 1'b0;
      time_len_s4 <= 32'd0;
    end else begin
      if (time_take) begin
        time_lcs_s1 <= snap_lcs_p3;
        time_num_s1 <= snap_num_p3;
        time_num_prev_s1 <= snap_num_prev_p3;
        time_bank_cur_s1 <= snap_bank_p3;
        time_bank_prev_s1 <= snap_bank_prev_p3;
        time_len_s1 <= snap_len_p3;
      end

      time_diff_lo_s2 <= time_diff_lo_s1[32:16];
      time_ts_hi_s2 <= time_ts_s1[63:32];
      time_lcs_hi_s2 <= time_lcs_s1[63:32];
      time_num_s2 <= time_num_s1;
      time_num_prev_s2 <= time_num_prev_s1;
      time_bank_cur_s2 <= time_bank_cur_s1;
      time_bank_prev_s2 <= time_bank_prev_s1;
      time_len_s2 <= time_len_s1;

      time_diff_s3 <= {time_diff_hi_s2, time_diff_lo_s2[31:16]};
      time_neg_s3 <= time_diff_hi_s2[31];
      time_cycle_s3 <= time_diff_hi_s2[31] ? time_num_prev_s2 : time_num_s2;
      time_bank_s3 <= time_diff_hi_s2[31] ? time_bank_prev_s2 : time_bank_cur_s2;
      time_len_s3 <= time_len_s2;

      time_cycle_s4 <= time_cycle_s3;
      time_len_s4 <= time_len_s3;
      if (time_neg_s3) begin
        time_dns_s4 <= time_wrap_sum_s3[31:0];
        time_far_s4 <= time_wrap_hi_s3 != 16'd0;
      end else begin
        time_dns_s4 <= time_diff_s3[47:16];
        time_far_s4 <= time_diff_s3[63:48] != 16'd0;
      end
    end
  end

endmodule
