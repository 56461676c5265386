// Slot arbiter of the lookup engine: 10G requests, then a scrub step that
// is due, then requests of frames that have ended, then a table command,
// then the other requests, then the idle scrub. Requests share one
// round-robin pointer.
module als_cls_arbiter (
    clk,
    rst_n,
    arbiter_open,
    arbiter_valid,
    arbiter_ended,
    arbiter_command,
    arbiter_scrub,
    arbiter_scrub_due,
    arbiter_grant,
    arbiter_port,
    arbiter_take_command,
    arbiter_take_scrub
);

  `include "als_params.vh"

  input wire clk;
  input wire rst_n;
  input wire arbiter_open;
  input wire [PORT_MASK_W-1:0] arbiter_valid;
  input wire [PORT_MASK_W-1:0] arbiter_ended;
  input wire arbiter_command;
  input wire arbiter_scrub;
  input wire arbiter_scrub_due;
  output wire [PORT_MASK_W-1:0] arbiter_grant;
  output wire [PORT_W-1:0] arbiter_port;
  output wire arbiter_take_command;
  output wire arbiter_take_scrub;

  localparam [PORT_MASK_W-1:0] FAST_PORTS = {
    {(PORT_MASK_W - NET_PORTS) {1'b0}}, {XGMII_PORTS{1'b1}}, {GMII_PORTS{1'b0}}
  };

  reg [PORT_W-1:0] arbiter_last;

  wire [PORT_MASK_W-1:0] level_fast;
  wire [PORT_MASK_W-1:0] level_ended;
  wire [PORT_MASK_W-1:0] level_rest;
  wire [PORT_W-1:0] pick_fast;
  wire [PORT_W-1:0] pick_ended;
  wire [PORT_W-1:0] pick_rest;
  wire take_port;
  wire scrub_first;

  // First requester after the last granted port
  function [PORT_W-1:0] round_robin_pick;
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
      round_robin_pick = {PORT_W{1'b0}};
      for (port = PORT_MASK_W - 1; port >= 0; port = port - 1) begin
        if (pool[port]) begin
          round_robin_pick = port[PORT_W-1:0];
        end
      end
    end
  endfunction

  assign level_fast = arbiter_valid & FAST_PORTS;
  assign level_ended = arbiter_valid & arbiter_ended & ~FAST_PORTS;
  assign level_rest = arbiter_valid & ~arbiter_ended & ~FAST_PORTS;
  assign pick_fast = round_robin_pick(level_fast, arbiter_last);
  assign pick_ended = round_robin_pick(level_ended, arbiter_last);
  assign pick_rest = round_robin_pick(level_rest, arbiter_last);

  // A due scrub step yields to 10G requests only. Each port has one lookup
  // outstanding, so a 10G port never takes two slots of any three, and the
  // step waits at most two slots.
  assign scrub_first = arbiter_scrub && arbiter_scrub_due && !(|level_fast);

  assign arbiter_port = (|level_fast) ? pick_fast : (|level_ended) ? pick_ended : pick_rest;
  assign take_port = arbiter_open && ((|level_fast) || (!scrub_first && ((|level_ended) ||
      (!arbiter_command && (|level_rest)))));
  assign arbiter_grant = take_port ? ({{(PORT_MASK_W - 1) {1'b0}}, 1'b1} << arbiter_port) :
      {PORT_MASK_W{1'b0}};
  assign arbiter_take_command = arbiter_open && arbiter_command && !(|level_fast) && !(|level_ended) && !scrub_first;
  assign arbiter_take_scrub = arbiter_open && (scrub_first || (arbiter_scrub && !arbiter_command && !(|arbiter_valid)));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arbiter_last <= PORT_MASK_W - 1;
    end else if (take_port) begin
      arbiter_last <= arbiter_port;
    end
  end

endmodule
