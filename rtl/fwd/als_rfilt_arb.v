// Commit request arbiter: PCF and TT requests ahead of the rest, round
// robin inside each group from the port after the last grant.
module als_rfilt_arb (
    clk,
    rst_n,
    req,
    req_hi,
    enable,
    grant,
    grant_port
);

  `include "als_params.vh"

  input wire clk;
  input wire rst_n;
  input wire [ALL_PORTS-1:0] req;
  input wire [ALL_PORTS-1:0] req_hi;
  input wire enable;
  output reg [ALL_PORTS-1:0] grant;
  output reg [PORT_W-1:0] grant_port;

  reg [PORT_W-1:0] arb_last;

  // group and rotation
  wire [ALL_PORTS-1:0] arb_hi = req & req_hi;
  wire [ALL_PORTS-1:0] arb_group = (|arb_hi) ? arb_hi : req;
  reg [ALL_PORTS-1:0] arb_after;
  reg [ALL_PORTS-1:0] arb_pick;
  integer i;

  always @(*) begin
    for (i = 0; i < ALL_PORTS; i = i + 1) begin
      arb_after[i] = arb_group[i] & (i > arb_last);
    end
    arb_pick = (|arb_after) ? arb_after : arb_group;
    grant = {ALL_PORTS{1'b0}};
    grant_port = {PORT_W{1'b0}};
    for (i = ALL_PORTS - 1; i >= 0; i = i - 1) begin
      if (arb_pick[i]) begin
        grant = {ALL_PORTS{1'b0}};
        grant[i] = enable;
        grant_port = i[PORT_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_last <= ALL_PORTS[PORT_W-1:0] - 1'b1;
    end else if (enable & (|req)) begin
      arb_last <= grant_port;
    end
  end

endmodule
