// Receive packer beat order, start accounting and start delay, and the
// XGMII starts that reach the packer
`include "als_checker_arm.svh"

module als_mac_rx_checker #(
    parameter int START_DELAY = 21
) (
    input logic        clk,
    input logic        rst_n,
    input logic        sof,
    input logic        eof,
    input logic        push,
    input logic [ 1:0] abandon,
    input logic        drop_pulse,
    input logic        wr_valid,
    input logic        wr_ready,
    input logic [71:0] wr_data,
    input logic        wr_flush
);

  // A start is owed a header or a drop within a few cycles: the late
  // header takes one and up to three drops of one cycle go out one a cycle
  localparam int OWED_MAX = 4;
  localparam int SETTLE_CYCLES = 4;

  `ALS_ARM(clk, rst_n)

  logic in_frame;
  logic end_written;
  logic mac_frame;
  int   cycles_out_of_reset;
  int   owed;
  int   quiet_cycles;
  wire  is_header = wr_data[67];
  wire  is_eof = wr_data[68];
  wire  header_written = wr_valid && is_header;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame <= 1'b0;
    end else if (wr_flush) begin
      in_frame <= 1'b0;
    end else if (wr_valid && is_header) begin
      in_frame <= 1'b1;
    end else if (wr_valid && is_eof) begin
      in_frame <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_written <= 1'b0;
    end else begin
      end_written <= wr_valid && is_eof;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles_out_of_reset <= 0;
    end else if (cycles_out_of_reset < START_DELAY) begin
      cycles_out_of_reset <= cycles_out_of_reset + 1;
    end
  end

  // MAC frame as the packer is told it: a start with push and eof ends in
  // its own cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_frame <= 1'b0;
    end else if (sof) begin
      mac_frame <= !(eof && push);
    end else if (eof) begin
      mac_frame <= 1'b0;
    end
  end

  // Starts and abandoned starts against headers and drop pulses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed <= 0;
      quiet_cycles <= 0;
    end else begin
      owed <= owed + int'(sof) + int'(abandon) - int'(header_written) - int'(drop_pulse);
      quiet_cycles <= (sof || abandon != 0) ? 0 : quiet_cycles + 1;
    end
  end

  header_after_start_delay :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
    wr_valid && is_header |-> cycles_out_of_reset >= START_DELAY);
  write_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) wr_valid |-> wr_ready);
  header_outside_frame :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) wr_valid && is_header |-> !in_frame);
  data_inside_frame :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) wr_valid && !is_header |-> in_frame);
  // a header a cycle late only behind the end beat of the frame before
  header_at_start_or_after_end :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
    wr_valid && is_header && !sof |-> end_written);
  // a start inside a frame ends it in the same cycle
  start_inside_frame_ends_it :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
    sof && mac_frame |-> eof && !push);
  // no start lost without a count
  start_header_or_drop :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
    owed >= 0 && owed <= OWED_MAX);
  start_settles :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
    quiet_cycles >= SETTLE_CYCLES |-> owed == 0);

endmodule

// Every XGMII start character in lane 0 or lane 4 reaches the packer as a
// start or an abandoned start, in its own word (lane 0) or the next one
// (lane 4)
module als_mac_rx_10g_checker (
    input logic        clk,
    input logic        rst_n,
    input logic [63:0] rxd,
    input logic [ 7:0] rxc,
    input logic        sof,
    input logic [ 1:0] abandon
);

  localparam logic [7:0] XGMII_START = 8'hFB;

  `ALS_ARM(clk, rst_n)

  wire start_lane0 = rxc[0] && rxd[7:0] == XGMII_START;
  wire start_lane4 = rxc[4] && rxd[39:32] == XGMII_START;

  lane0_start_seen :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) start_lane0 |-> sof || abandon != 0);
  lane4_start_seen :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) start_lane4 |=> sof || abandon != 0);

endmodule

bind als_mac_rx_pack als_mac_rx_checker #(
    .START_DELAY(RX_START_DELAY)
) u_mac_rx_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .sof       (sof),
    .eof       (eof),
    .push      (push),
    .abandon   (abandon_count),
    .drop_pulse(drop_pulse),
    .wr_valid  (wr_valid),
    .wr_ready  (wr_ready),
    .wr_data   (wr_data),
    .wr_flush  (wr_flush)
);

bind als_mac_rx_10g als_mac_rx_10g_checker u_mac_rx_10g_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .rxd    (rxd_s1),
    .rxc    (rxc_s1),
    .sof    (sof),
    .abandon(abandon)
);
