// Transmit MAC wire rules: error only inside a frame, bounded and padded
// frame length and the gap. On XGMII a frame starts in lane 0 or lane 4, every
// gap is 9 bytes or more, and a frame that the MAC started as soon as its gap
// ended has a gap of at most 15 bytes and keeps the deficit count at 0 to 3.
`include "als_checker_arm.svh"

module als_mac_tx_checker #(
    parameter int LANES = 1
) (
    input logic clk,
    input logic rst_n,
    input logic active,
    input logic error,
    input logic [63:0] txd,
    input logic [7:0] txc,
    input logic on_time
);

  `ALS_ARM(clk, rst_n)

  error_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) error |-> active);

  if (LANES == 1) begin : g_gmii
    int   gap;
    int   length;
    logic cut;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        gap    <= 100;
        length <= 0;
        cut    <= 1'b0;
      end else if (active) begin
        gap    <= 0;
        length <= length + 1;
        cut    <= cut | error;
      end else begin
        gap    <= gap + 1;
        length <= 0;
        cut    <= 1'b0;
      end
    end

    // 64 bytes and the preamble
    frame_bounded :
    assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) length <= 1536 + 8);
    frame_padded :
    assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) !active && $past(
        active
    ) |-> cut || length >= 72);
    gap_kept :
    assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) active && !$past(
        active
    ) |-> gap >= 12);
  end else begin : g_xgmii
    // Lanes of this word: the first start and the first end character
    localparam int NONE = 8;
    localparam int GAP_UNKNOWN = 1000;
    logic [7:0] start_mask;
    logic [7:0] end_mask;
    int         start_lane;
    int         end_lane;

    always_comb begin
      start_lane = NONE;
      end_lane   = NONE;
      for (int lane = 7; lane >= 0; lane--) begin
        start_mask[lane] = txc[lane] && txd[8*lane+:8] == 8'hFB;
        end_mask[lane]   = txc[lane] && (txd[8*lane+:8] == 8'hFD || txd[8*lane+:8] == 8'hFE);
        if (start_mask[lane]) start_lane = lane;
        if (end_mask[lane]) end_lane = lane;
      end
    end

    // Bytes after the last end character up to this word, bytes of the open
    // frame before this word, and the deficit of the current run
    logic       in_frame;
    int         gap_count;
    int         frame_bytes;
    int         deficit;
    logic [1:0] on_time_delay;
    logic       ends;
    logic       starts;
    int         gap;

    // The MAC decides a start two edges before its word is on the pins
    assign ends = in_frame && end_lane != NONE;
    assign starts = start_lane != NONE && (!in_frame || end_lane < start_lane);
    assign gap = (ends && end_lane < start_lane) ? start_lane - end_lane : gap_count + start_lane + 1;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_frame      <= 1'b0;
        gap_count     <= GAP_UNKNOWN;
        frame_bytes   <= 0;
        deficit       <= 0;
        on_time_delay <= 2'b00;
      end else begin
        on_time_delay <= {on_time_delay[0], on_time};
        if (ends) begin
          in_frame  <= 1'b0;
          gap_count <= 7 - end_lane;
        end else if (in_frame) begin
          frame_bytes <= frame_bytes + 8;
        end else if (gap_count < GAP_UNKNOWN) begin
          gap_count <= gap_count + 8;
        end
        if (starts) begin
          in_frame    <= 1'b1;
          frame_bytes <= 8 - start_lane;
          deficit     <= on_time_delay[1] ? deficit + 12 - gap : 0;
        end
      end
    end

    start_lane_kept :
    assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) (start_mask & 8'hEE) == 8'h00);
    gap_at_least_9 :
    assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) starts && gap_count < GAP_UNKNOWN |-> gap >= 9);
    gap_at_most_15 :
    assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) starts && on_time_delay[1] |-> gap <= 15);
    deficit_kept :
    assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) starts && on_time_delay[1] |->
        deficit + 12 - gap >= 0 && deficit + 12 - gap <= 3);
    frame_bounded :
    assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) ends |-> frame_bytes + end_lane <= 1536 + 8);
    frame_padded :
    assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) ends && txd[8*end_lane+:8] == 8'hFD |->
        frame_bytes + end_lane >= 72);
  end

endmodule

bind als_mac_tx_1g als_mac_tx_checker #(
    .LANES(1)
) u_mac_tx_checker (
    .clk   (clk),
    .rst_n (rst_n),
    .active (gmii_tx_en),
    .error  (gmii_tx_er),
    .txd    (64'd0),
    .txc    (8'd0),
    .on_time(1'b0)
);

bind als_mac_tx_10g als_mac_tx_checker #(
    .LANES(8)
) u_mac_tx_checker (
    .clk(clk),
    .rst_n(rst_n),
    .active(xgmii_txc != 8'hFF || xgmii_txd != {8{8'h07}}),
    .error (|(xgmii_txc & {
      xgmii_txd[63:56] == 8'hFE,
      xgmii_txd[55:48] == 8'hFE,
      xgmii_txd[47:40] == 8'hFE,
      xgmii_txd[39:32] == 8'hFE,
      xgmii_txd[31:24] == 8'hFE,
      xgmii_txd[23:16] == 8'hFE,
      xgmii_txd[15:8] == 8'hFE,
      xgmii_txd[7:0] == 8'hFE
    })),
    .txd(xgmii_txd),
    .txc(xgmii_txc),
    .on_time(start & start_on_time)
);
