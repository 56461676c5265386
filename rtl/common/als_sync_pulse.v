// Pulse synchronizer through a toggle. Source pulses must be at least
// three destination cycles apart, or some are merged.
module als_sync_pulse (
    input  wire src_clk,
    input  wire src_rst_n,
    input  wire src_pulse,
    input  wire dst_clk,
    input  wire dst_rst_n,
    output wire dst_pulse
);

  reg  pulse_toggle;
  wire pulse_toggle_sync;
  reg  pulse_toggle_seen;

  always @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      pulse_toggle <= 1'b0;
    end else if (src_pulse) begin
      pulse_toggle <= ~pulse_toggle;
    end
  end

  als_sync_bit u_sync (
      .clk  (dst_clk),
      .rst_n(dst_rst_n),
      .d    (pulse_toggle),
      .q    (pulse_toggle_sync)
  );

  always @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      pulse_toggle_seen <= 1'b0;
    end else begin
      pulse_toggle_seen <= pulse_toggle_sync;
    end
  end

  assign dst_pulse = pulse_toggle_sync ^ pulse_toggle_seen;

endmodule
