// Slot arbiter of the lookup engine: 10G requests, then requests of frames
// that have ended, then a table command, then the other requests, then
// the policer scrub. Requests share one round-robin pointer.
module als_cls_arb (
    clk,
    rst_n,
    arb_open,
    arb_valid,
    arb_ended,
    arb_cmd,
    arb_scrub,
    arb_grant,
    arb_port,
    arb_take_cmd,
    arb_take_scrub
);

  `include "als_params.vh"

  input wire clk;
  input wire rst_n;
  input wire arb_open;
  input wire [PORT_MASK_W-1:0] arb_valid;
  input wire [PORT_MASK_W-1:0] arb_ended;
  input wire arb_cmd;
  input wire arb_scrub;
  output wire [PORT_MASK_W-1:0] arb_grant;
  output wire [PORT_W-1:0] arb_port;
  output wire arb_take_cmd;
  output wire arb_take_scrub;

  localparam [PORT_MASK_W-1:0] FAST_PORTS = {
    {(PORT_MASK_W - NET_PORTS) {1'b0}}, {XGMII_PORTS{1'b1}}, {GMII_PORTS{1'b0}}
  };

  reg [PORT_W-1:0] arb_last;

  wire [PORT_MASK_W-1:0] level_fast;
  wire [PORT_MASK_W-1:0] level_ended;
  wire [PORT_MASK_W-1:0] level_rest;
  wire [PORT_W-1:0] pick_fast;
  wire [PORT_W-1:0] pick_ended;
  wire [PORT_W-1:0] pick_rest;
  wire take_port;

  // First requester after the last granted port
  function [PORT_W-1:0] rr_pick;
    input [PORT_MASK_W-1:0] request;
    input [PORT_W-1:0] last;
    integer port;
    reg [PORT_MASK_W-1:0] after;
    reg [PORT_MASK_W-1:0] pool;
    begin
      for (port = 0; port < PORT_MASK_W; port = port + 1) begin
        after[port] = request[port] && (port > {{(32 - PORT_W) {1'b0}}, last});
      end
      pool = (|after) ? after : request;
      rr_pick = {PORT_W{1'b0}};
      for (port = PORT_MASK_W - 1; port >= 0; port = port - 1) begin
        if (pool[port]) begin
          rr_pick = port[PORT_W-1:0];
        end
      end
    end
  endfunction

  assign level_fast = arb_valid & FAST_PORTS;
  assign level_ended = arb_valid & arb_ended & ~FAST_PORTS;
  assign level_rest = arb_valid & ~arb_ended & ~FAST_PORTS;
  assign pick_fast = rr_pick(level_fast, arb_last);
  assign pick_ended = rr_pick(level_ended, arb_last);
  assign pick_rest = rr_pick(level_rest, arb_last);

  assign arb_port = (|level_fast) ? pick_fast : (|level_ended) ? pick_ended : pick_rest;
  assign take_port = arb_open && ((|level_fast) || (|level_ended) || (!arb_cmd && (|level_rest)));
  assign arb_grant = take_port ? ({{(PORT_MASK_W - 1) {1'b0}}, 1'b1} << arb_port) :
      {PORT_MASK_W{1'b0}};
  assign arb_take_cmd = arb_open && arb_cmd && !(|level_fast) && !(|level_ended);
  assign arb_take_scrub = arb_open && arb_scrub && !arb_cmd && !(|arb_valid);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_last <= PORT_MASK_W - 1;
    end else if (take_port) begin
      arb_last <= arb_port;
    end
  end

endmodule
