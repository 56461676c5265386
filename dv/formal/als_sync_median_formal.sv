// Formal harness of the synchronization median
module als_sync_median_formal #(
    parameter VALUE_W = 6
) (
    input wire clk,
    input wire median_clear,
    input wire median_insert,
    input wire [VALUE_W-1:0] median_value,
    input wire median_take
);

  // Reset in the first cycle only
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  wire rst_n = started;

  wire median_valid;
  wire [VALUE_W-1:0] median_result;
  wire [4:0] median_count;

  als_sync_median #(
      .VALUE_W(VALUE_W)
  ) u_median (
      .clk          (clk),
      .rst_n        (rst_n),
      .median_clear (median_clear),
      .median_insert(median_insert),
      .median_value (median_value),
      .median_take  (median_take),
      .median_valid (median_valid),
      .median_result(median_result),
      .median_count (median_count)
  );

  // Probe value, chosen freely once. The property is checked when the
  // result equals it, so it holds for every result.
  reg [VALUE_W-1:0] probe;
  always @(posedge clk) probe <= probe;

  // Ghost counts of the values since the last clear, saturating
  reg [5:0] seen_count;
  reg [5:0] seen_below;
  reg [5:0] seen_above;
  wire [5:0] base_count = median_clear ? 6'd0 : seen_count;
  wire [5:0] base_below = median_clear ? 6'd0 : seen_below;
  wire [5:0] base_above = median_clear ? 6'd0 : seen_above;

  function [5:0] bump;
    input [5:0] value;
    input add;
    begin
      bump = (add && value != 6'd63) ? value + 6'd1 : value;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      seen_count <= 6'd0;
      seen_below <= 6'd0;
      seen_above <= 6'd0;
    end else begin
      seen_count <= bump(base_count, median_insert);
      seen_below <= bump(base_below, median_insert && $signed(median_value) <= $signed(probe));
      seen_above <= bump(base_above, median_insert && $signed(median_value) >= $signed(probe));
    end
  end

  // Values dropped at each end for k values
  function [5:0] dropped;
    input [5:0] k;
    begin
      dropped = k <= 6'd2 ? 6'd0 : k <= 6'd4 ? 6'd1 : 6'd2;
    end
  endfunction

  // Snapshots at the take, before this cycle's clear or insert, carried
  // for the two cycles of the result
  reg [1:0] taken;
  reg [5:0] taken_count[0:1];
  reg [5:0] taken_below[0:1];
  reg [5:0] taken_above[0:1];
  always @(posedge clk) begin
    if (!rst_n) begin
      taken <= 2'b00;
      taken_count[0] <= 6'd0;
      taken_below[0] <= 6'd0;
      taken_above[0] <= 6'd0;
      taken_count[1] <= 6'd0;
      taken_below[1] <= 6'd0;
      taken_above[1] <= 6'd0;
    end else begin
      taken <= {taken[0], median_take};
      taken_count[0] <= seen_count;
      taken_below[0] <= seen_below;
      taken_above[0] <= seen_above;
      taken_count[1] <= taken_count[0];
      taken_below[1] <= taken_below[0];
      taken_above[1] <= taken_above[0];
    end
  end

  // The control side takes the median at a window close, when no frame is
  // in its pipeline, so no take or insert follows in the next cycle. The
  // second cycle of the sum reads the kept values again, so an insert there
  // would change the result.
  always @(*) begin
    if (rst_n) begin
      assume (!(median_take && taken[0]));
      assume (!(median_insert && (median_take || taken[0])));
    end
  end

  // Induction strengthening on the unit's own registers: the kept values
  // are sorted, agree with the ghost counts about the probe, and the i-th
  // smallest is no larger than the j-th largest while i + j < k
  wire [4:0] kept_count = u_median.count;
  wire [VALUE_W-1:0] kept_smallest[0:2];
  wire [VALUE_W-1:0] kept_largest[0:2];
  assign kept_smallest[0] = u_median.smallest[0];
  assign kept_smallest[1] = u_median.smallest[1];
  assign kept_smallest[2] = u_median.smallest[2];
  assign kept_largest[0] = u_median.largest[0];
  assign kept_largest[1] = u_median.largest[1];
  assign kept_largest[2] = u_median.largest[2];
  integer i;
  integer j;

  always @(posedge clk) begin
    if (rst_n) begin
      assert (kept_count == (seen_count > 6'd16 ? 5'd16 : seen_count[4:0]));
      assert (seen_below <= seen_count && seen_above <= seen_count);
      for (i = 0; i < 3; i = i + 1) begin
        for (j = 0; j < 3; j = j + 1) begin
          if (i + j < kept_count) begin
            assert ($signed(kept_smallest[i]) <= $signed(kept_largest[j]));
          end
        end
        if (i > 0 && i < kept_count) begin
          assert ($signed(kept_smallest[i-1]) <= $signed(kept_smallest[i]));
          assert ($signed(kept_largest[i-1]) >= $signed(kept_largest[i]));
        end
        if (i < kept_count) begin
          assert (($signed(kept_smallest[i]) <= $signed(probe)) == (seen_below > i));
          assert (($signed(kept_largest[i]) >= $signed(probe)) == (seen_above > i));
        end
      end
    end
  end

  // Median between the (f+1)-th smallest and the (f+1)-th largest value
  always @(posedge clk) begin
    if (rst_n) begin
      assert (median_valid == taken[1]);
      if (taken[1]) begin
        assert (median_count == (taken_count[1] > 6'd16 ? 5'd16 : taken_count[1][4:0]));
      end
      if (taken[1] && taken_count[1] != 6'd0 && median_result == probe) begin
        assert (taken_below[1] >= dropped(taken_count[1]) + 6'd1);
        assert (taken_above[1] >= dropped(taken_count[1]) + 6'd1);
      end
    end
  end

  // Reach a result of one, three, five and sixteen values
  always @(posedge clk) begin
    if (rst_n) begin
      cover (median_valid && median_count == 5'd1);
      cover (median_valid && median_count == 5'd3);
      cover (median_valid && median_count == 5'd5);
      cover (median_valid && median_count == 5'd16);
    end
  end

endmodule
