// Clock gate: latch on the low phase, so the enable may change any time
// while the clock is high. The physical build maps it to the library's
// integrated clock gate.
module als_clk_gate (
    input  wire clk,
    input  wire en,
    input  wire test_en,
    output wire gclk
);

  reg gate_en_latched;

  always @(clk or en or test_en) begin
    if (!clk) begin
      gate_en_latched = en | test_en;
    end
  end

  assign gclk = clk & gate_en_latched;

endmodule
