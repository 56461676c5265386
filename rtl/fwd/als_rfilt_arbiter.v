// Commit request arbiter: PCF and TT requests ahead of the rest, round
// robin inside each group from the port after the last grant.
module als_rfilt_arbiter (
    clk,
    rst_n,
    request,
    request_high,
    enable,
    grant,
    grant_port
);

  `include "als_params.vh"

  input wire clk;
  input wire rst_n;
  input wire [ALL_PORTS-1:0] request;
  input wire [ALL_PORTS-1:0] request_high;
  input wire enable;
  output reg [ALL_PORTS-1:0] grant;
  output reg [PORT_W-1:0] grant_port;

  reg [PORT_W-1:0] last_port;

  // group and rotation
  wire [ALL_PORTS-1:0] high_requests = request & request_high;
  wire [ALL_PORTS-1:0] group = (|high_requests) ? high_requests : request;
  reg [ALL_PORTS-1:0] after_last;
  reg [ALL_PORTS-1:0] pick;
  integer i;

  always @(*) begin
    for (i = 0; i < ALL_PORTS; i = i + 1) begin
      after_last[i] = group[i] & (i > last_port);
    end
    pick = (|after_last) ? after_last : group;
    grant = {ALL_PORTS{1'b0}};
    grant_port = {PORT_W{1'b0}};
    for (i = ALL_PORTS - 1; i >= 0; i = i - 1) begin
      if (pick[i]) begin
        grant = {ALL_PORTS{1'b0}};
        grant[i] = enable;
        grant_port = i[PORT_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_port <= ALL_PORTS[PORT_W-1:0] - 1'b1;
    end else if (enable & (|request)) begin
      last_port <= grant_port;
    end
  end

endmodule
