// Relay queue of 32 places in arrival order. A relayed PCF stays in its
// slot until its permanence point, and a relay that has not started by then
// is dropped, so a place needs no data of its own: each slot keeps a live
// bit and the place of its relay. The head place belongs to the slot whose
// live place matches it, or to nobody when that relay has died. A release
// kills its slot's relay and reports it late; a dead place leaves the head
// without a frame, one per cycle. A head whose slot is less than the relay
// lead before its point is read out at once, whether the builder is free
// or not, and reported late instead of being built.
module als_sync_relay (
    clk,
    rst_n,
    cfg_en,
    push,
    push_slot,
    full,
    kill_valid,
    kill_slot,
    kill_live,
    slot_held,
    slot_reached,
    slot_near,
    start_ready,
    read_valid,
    read_slot,
    read_late,
    read_grant
);

  `include "als_params.vh"
  `include "als_sync.vh"

  input wire clk;
  input wire rst_n;
  input wire cfg_en;
  input wire push;
  input wire [SYNC_SLOT_W-1:0] push_slot;
  output wire full;
  input wire kill_valid;
  input wire [SYNC_SLOT_W-1:0] kill_slot;
  output wire kill_live;
  input wire [SYNC_SLOTS-1:0] slot_held;
  input wire [SYNC_SLOTS-1:0] slot_reached;
  // less than the relay lead before the point
  input wire [SYNC_SLOTS-1:0] slot_near;
  input wire start_ready;
  output wire read_valid;
  output reg [SYNC_SLOT_W-1:0] read_slot;
  output wire read_late;
  input wire read_grant;

  reg [SYNC_RELAY_POINTER_W-1:0] head;
  reg [SYNC_RELAY_POINTER_W-1:0] tail;
  reg [SYNC_RELAY_POINTER_W:0] count;
  reg [SYNC_SLOTS-1:0] relay_live;
  reg [SYNC_RELAY_POINTER_W-1:0] relay_place[0:SYNC_SLOTS-1];

  wire empty = count == {(SYNC_RELAY_POINTER_W + 1) {1'b0}};
  assign full = count[SYNC_RELAY_POINTER_W];

  // Owner of the head place
  reg [SYNC_SLOTS-1:0] head_match;
  integer s;
  always @(*) begin
    read_slot = {SYNC_SLOT_W{1'b0}};
    for (s = SYNC_SLOTS - 1; s >= 0; s = s - 1) begin
      head_match[s] = relay_live[s] && relay_place[s] == head;
      if (head_match[s]) begin
        read_slot = s[SYNC_SLOT_W-1:0];
      end
    end
  end

  wire [(1<<SYNC_SLOT_W)-1:0] held_any = {{((1 << SYNC_SLOT_W) - SYNC_SLOTS) {1'b0}}, slot_held};
  wire [(1<<SYNC_SLOT_W)-1:0] reached_any = {
    {((1 << SYNC_SLOT_W) - SYNC_SLOTS) {1'b0}}, slot_reached
  };
  wire [(1<<SYNC_SLOT_W)-1:0] near_any = {{((1 << SYNC_SLOT_W) - SYNC_SLOTS) {1'b0}}, slot_near};
  wire head_live = head_match != {SYNC_SLOTS{1'b0}};
  assign read_late = near_any[read_slot];
  assign read_valid = !empty && head_live && held_any[read_slot] &&
      ((start_ready && !reached_any[read_slot]) || read_late);
  wire pop = !empty && (!head_live || read_grant);

  wire [SYNC_SLOTS-1:0] one_slot = {{(SYNC_SLOTS - 1) {1'b0}}, 1'b1};
  wire [SYNC_SLOTS-1:0] push_bit = push ? (one_slot << push_slot) : {SYNC_SLOTS{1'b0}};
  wire [SYNC_SLOTS-1:0] kill_bit = kill_valid ? (one_slot << kill_slot) : {SYNC_SLOTS{1'b0}};
  wire [SYNC_SLOTS-1:0] start_bit = read_grant ? (one_slot << read_slot) : {SYNC_SLOTS{1'b0}};
  assign kill_live = (kill_bit & relay_live) != {SYNC_SLOTS{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      relay_live <= {SYNC_SLOTS{1'b0}};
      head <= {SYNC_RELAY_POINTER_W{1'b0}};
      tail <= {SYNC_RELAY_POINTER_W{1'b0}};
      count <= {(SYNC_RELAY_POINTER_W + 1) {1'b0}};
    end else if (!cfg_en) begin
      relay_live <= {SYNC_SLOTS{1'b0}};
      head <= {SYNC_RELAY_POINTER_W{1'b0}};
      tail <= {SYNC_RELAY_POINTER_W{1'b0}};
      count <= {(SYNC_RELAY_POINTER_W + 1) {1'b0}};
    end else begin
      relay_live <= (relay_live & ~kill_bit & ~start_bit) | push_bit;
      head <= head + {{(SYNC_RELAY_POINTER_W - 1) {1'b0}}, pop};
      tail <= tail + {{(SYNC_RELAY_POINTER_W - 1) {1'b0}}, push};
      count <= count + {{SYNC_RELAY_POINTER_W{1'b0}}, push} - {{SYNC_RELAY_POINTER_W{1'b0}}, pop};
    end
  end

  genvar gs;
  generate
    for (gs = 0; gs < SYNC_SLOTS; gs = gs + 1) begin : g_place
      always @(posedge clk) begin
        if (push && push_slot == gs) begin
          relay_place[gs] <= tail;
        end
      end
    end
  endgenerate

endmodule
