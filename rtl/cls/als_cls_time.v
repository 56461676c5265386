// Arrival cycle, schedule bank and offset in the integration cycle of a
// lookup. A free-running snapshot turns the time base into the local start
// times of the current integration cycle and the ones before it, so each
// request compares its stamp with every start in parallel split
// subtractions and takes the latest start that is not after it. A stamp
// before the oldest start is flagged old.
module als_cls_time (
    clk,
    rst_n,
    tb_grid_offset,
    tb_cycle_start,
    tb_cycle_num,
    tb_grid_length,
    schedule_bank_active,
    schedule_bank_switch_cycle,
    time_take,
    time_stamp_s1,
    time_bank_s3,
    time_old_s3,
    time_cycle_s4,
    time_delta_s4,
    time_far_s4,
    time_cycle_length
);

  `include "als_params.vh"
  `include "als_cls_tables.vh"

  input wire clk;
  input wire rst_n;
  input wire [TIME_W-1:0] tb_grid_offset;
  input wire [TIME_W-1:0] tb_cycle_start;
  input wire [ICYCLE_W-1:0] tb_cycle_num;
  input wire [31:0] tb_grid_length;
  input wire schedule_bank_active;
  input wire [ICYCLE_W-1:0] schedule_bank_switch_cycle;
  input wire time_take;
  input wire [TIME_W-1:0] time_stamp_s1;
  output reg time_bank_s3;
  output reg time_old_s3;
  output reg [CYCLE_TAG_W-1:0] time_cycle_s4;
  output reg [31:0] time_delta_s4;
  output reg time_far_s4;
  output wire [31:0] time_cycle_length;

  localparam STARTS = CLS_ARRIVAL_CYCLES;

  integer k;

  // Input registers. The offset of start k is the grid's offset plus k
  // cycle lengths, so that local start k is the cycle start minus it. Its
  // lower word is added here and its upper word in the next stage, because
  // the full add after the input delay misses the clock.
  reg [31:0] snapshot_offset_high_p1;
  reg [32:0] snapshot_offset_low_p1[0:STARTS-1];
  reg [TIME_W-1:0] snapshot_start_p1;
  reg [ICYCLE_W-1:0] snapshot_number_p1;
  reg [31:0] snapshot_length_p1;
  reg snapshot_active_p1;
  reg [ICYCLE_W-1:0] snapshot_switch_p1;

  // Cycle lengths back to the oldest start, ns. The grid's length changes
  // in the same cycle as its offset and start, so the lengths are taken
  // from the input alongside the offset and not from the register behind
  // it. The low half of the triple is a three-term add into the offset.
  reg [33:0] cycle_length_triple;
  reg [33:0] snapshot_length_back_p1[0:STARTS-1];
  reg [15:0] length_back_low[0:STARTS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_length_triple <= 34'd0;
    end else begin
      cycle_length_triple <= {2'b00, tb_grid_length} + {1'b0, tb_grid_length, 1'b0};
    end
  end

  always @* begin
    snapshot_length_back_p1[0] = 34'd0;
    snapshot_length_back_p1[1] = {2'b00, snapshot_length_p1};
    snapshot_length_back_p1[2] = {1'b0, snapshot_length_p1, 1'b0};
    snapshot_length_back_p1[3] = cycle_length_triple;
    length_back_low[0] = 16'd0;
    length_back_low[1] = tb_grid_length[15:0];
    length_back_low[2] = {tb_grid_length[14:0], 1'b0};
    length_back_low[3] = tb_grid_length[15:0] + {tb_grid_length[14:0], 1'b0};
  end

  // Local cycle starts, low halves, and the bank distance
  reg [32:0] snapshot_local_start_low_p2[0:STARTS-1];
  reg [31:0] snapshot_offset_high_p2[0:STARTS-1];
  reg [31:0] snapshot_start_high_p2;
  reg [CYCLE_TAG_W-1:0] snapshot_number_p2;
  reg [ICYCLE_W-1:0] snapshot_distance_p2;
  reg snapshot_active_p2;

  // Snapshot ready for a request
  reg [TIME_W-1:0] snapshot_local_start_p3[0:STARTS-1];
  reg [CYCLE_TAG_W-1:0] snapshot_number_p3[0:STARTS-1];
  reg snapshot_bank_p3[0:STARTS-1];

  // Request stages
  reg [TIME_W-1:0] time_local_start_s1[0:STARTS-1];
  reg [CYCLE_TAG_W-1:0] time_number_s1[0:STARTS-1];
  reg time_bank_s1[0:STARTS-1];

  reg [32:16] time_difference_low_s2[0:STARTS-1];
  reg [31:0] time_difference_upper_s2[0:STARTS-1];
  reg [CYCLE_TAG_W-1:0] time_number_s2[0:STARTS-1];
  reg time_bank_s2[0:STARTS-1];

  // Offsets from every start, the upper bits of the current one, and the
  // start taken. An earlier start is taken only when the frame lies before
  // the one after it, so its offset is below one cycle length.
  reg [31:0] time_delta_s3[0:STARTS-1];
  reg [15:0] time_delta_top_s3;
  reg [STARTS-1:0] time_take_s3;
  reg [STARTS-1:0] time_after_s2;
  reg [STARTS-1:0] time_take_s2;
  reg [31:0] time_delta_taken_s3;
  reg [CYCLE_TAG_W-1:0] time_cycle_s3;

  reg [32:0] time_difference_low_s1[0:STARTS-1];
  reg [31:0] time_difference_upper_s1[0:STARTS-1];
  reg [31:0] time_difference_high_s2[0:STARTS-1];
  reg [STARTS*16-1:0] time_fraction_s1;

  function in_lookahead;
    input [ICYCLE_W-1:0] distance;
    begin
      in_lookahead = (distance != {ICYCLE_W{1'b0}}) && (distance <= CLS_BANK_LOOKAHEAD);
    end
  endfunction

  // Time base snapshot
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snapshot_offset_high_p1 <= 32'd0;
      snapshot_start_p1 <= {TIME_W{1'b0}};
      snapshot_number_p1 <= {ICYCLE_W{1'b0}};
      snapshot_length_p1 <= 32'd0;
      snapshot_active_p1 <= 1'b0;
      snapshot_switch_p1 <= {ICYCLE_W{1'b0}};
      snapshot_start_high_p2 <= 32'd0;
      snapshot_number_p2 <= {CYCLE_TAG_W{1'b0}};
      snapshot_distance_p2 <= {ICYCLE_W{1'b0}};
      snapshot_active_p2 <= 1'b0;
      for (k = 0; k < STARTS; k = k + 1) begin
        snapshot_offset_low_p1[k] <= 33'd0;
        snapshot_local_start_low_p2[k] <= 33'd0;
        snapshot_offset_high_p2[k] <= 32'd0;
        snapshot_local_start_p3[k] <= {TIME_W{1'b0}};
        snapshot_number_p3[k] <= {CYCLE_TAG_W{1'b0}};
        snapshot_bank_p3[k] <= 1'b0;
      end
    end else begin
      snapshot_offset_high_p1 <= tb_grid_offset[63:32];
      snapshot_start_p1 <= tb_cycle_start;
      snapshot_number_p1 <= tb_cycle_num;
      snapshot_length_p1 <= tb_grid_length;
      snapshot_active_p1 <= schedule_bank_active;
      snapshot_switch_p1 <= schedule_bank_switch_cycle;
      for (k = 0; k < STARTS; k = k + 1) begin
        snapshot_offset_low_p1[k] <= {
          {1'b0, tb_grid_offset[31:16]} + {1'b0, length_back_low[k]}, tb_grid_offset[15:0]
        };
      end

      snapshot_start_high_p2 <= snapshot_start_p1[63:32];
      snapshot_number_p2 <= snapshot_number_p1[CYCLE_TAG_W-1:0];
      snapshot_distance_p2 <= snapshot_switch_p1 - snapshot_number_p1;
      snapshot_active_p2 <= snapshot_active_p1;
      for (k = 0; k < STARTS; k = k + 1) begin
        snapshot_local_start_low_p2[k] <= {1'b0, snapshot_start_p1[31:0]} - {1'b0, snapshot_offset_low_p1[k][31:0]};
        snapshot_offset_high_p2[k] <= snapshot_offset_high_p1 + {14'd0, snapshot_length_back_p1[k][33:16]} +
            {31'd0, snapshot_offset_low_p1[k][32]};
      end

      for (k = 0; k < STARTS; k = k + 1) begin
        snapshot_local_start_p3[k] <= {
          snapshot_start_high_p2 - snapshot_offset_high_p2[k] - {31'd0, snapshot_local_start_low_p2[k][32]},
          snapshot_local_start_low_p2[k][31:0]
        };
        snapshot_number_p3[k] <= snapshot_number_p2 - k[CYCLE_TAG_W-1:0];
        snapshot_bank_p3[k] <= snapshot_active_p2 ^ in_lookahead(
            snapshot_distance_p2 + k[ICYCLE_W-1:0]
        );
      end
    end
  end


  // Length of the grid in force, for the policer
  assign time_cycle_length = snapshot_length_p1;

  // Request: offset from every local cycle start
  always @* begin
    for (k = 0; k < STARTS; k = k + 1) begin
      time_difference_low_s1[k] = {1'b0, time_stamp_s1[31:0]} - {1'b0, time_local_start_s1[k][31:0]};
      time_fraction_s1[k*16+:16] = time_difference_low_s1[k][15:0];
      time_difference_upper_s1[k] = time_stamp_s1[63:32] - time_local_start_s1[k][63:32];
      time_difference_high_s2[k] = time_difference_upper_s2[k] - {31'd0, time_difference_low_s2[k][32]};
    end
  end

  // The latest start not after the stamp is taken; an old stamp takes the
  // oldest start. The sign of each difference is read from its upper word
  // and the borrow of the lower one, which is quicker than the subtraction
  // and keeps the choice within the cycle.
  always @* begin
    for (k = 0; k < STARTS; k = k + 1) begin
      time_after_s2[k] = (time_difference_low_s2[k][32] && time_difference_upper_s2[k][30:0] == 31'd0) ?
          time_difference_upper_s2[k][31] : !time_difference_upper_s2[k][31];
    end
    time_take_s2 = {STARTS{1'b0}};
    for (k = STARTS - 1; k >= 0; k = k - 1) begin
      if (time_after_s2[k] || k == STARTS - 1) begin
        time_take_s2 = {STARTS{1'b0}};
        time_take_s2[k] = 1'b1;
      end
    end
    time_delta_taken_s3 = 32'd0;
    for (k = 0; k < STARTS; k = k + 1) begin
      time_delta_taken_s3 = time_delta_taken_s3 | (time_take_s3[k] ? time_delta_s3[k] : 32'd0);
    end
  end

  // The fraction of the low difference is needed only for its borrow
  wire unused_ok = &{1'b0, time_fraction_s1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_delta_top_s3 <= 16'd0;
      time_take_s3 <= {STARTS{1'b0}};
      time_cycle_s3 <= {CYCLE_TAG_W{1'b0}};
      time_bank_s3 <= 1'b0;
      time_old_s3 <= 1'b0;
      time_cycle_s4 <= {CYCLE_TAG_W{1'b0}};
      time_delta_s4 <= 32'd0;
      time_far_s4 <= 1'b0;
      for (k = 0; k < STARTS; k = k + 1) begin
        time_local_start_s1[k] <= {TIME_W{1'b0}};
        time_number_s1[k] <= {CYCLE_TAG_W{1'b0}};
        time_bank_s1[k] <= 1'b0;
        time_difference_low_s2[k] <= 17'd0;
        time_difference_upper_s2[k] <= 32'd0;
        time_number_s2[k] <= {CYCLE_TAG_W{1'b0}};
        time_bank_s2[k] <= 1'b0;
        time_delta_s3[k] <= 32'd0;
      end
    end else begin
      for (k = 0; k < STARTS; k = k + 1) begin
        if (time_take) begin
          time_local_start_s1[k] <= snapshot_local_start_p3[k];
          time_number_s1[k] <= snapshot_number_p3[k];
          time_bank_s1[k] <= snapshot_bank_p3[k];
        end

        time_difference_low_s2[k] <= time_difference_low_s1[k][32:16];
        time_difference_upper_s2[k] <= time_difference_upper_s1[k];
        time_number_s2[k] <= time_number_s1[k];
        time_bank_s2[k] <= time_bank_s1[k];
      end

      for (k = 0; k < STARTS; k = k + 1) begin
        time_delta_s3[k] <= {time_difference_high_s2[k][15:0], time_difference_low_s2[k][31:16]};
      end
      time_delta_top_s3 <= time_difference_high_s2[0][31:16];
      time_take_s3 <= time_take_s2;
      time_old_s3 <= time_after_s2 == {STARTS{1'b0}};
      for (k = STARTS - 1; k >= 0; k = k - 1) begin
        if (time_take_s2[k]) begin
          time_cycle_s3 <= time_number_s2[k];
          time_bank_s3  <= time_bank_s2[k];
        end
      end

      time_cycle_s4 <= time_cycle_s3;
      time_delta_s4 <= time_delta_taken_s3;
      time_far_s4   <= time_take_s3[0] && time_delta_top_s3 != 16'd0;
    end
  end

endmodule
