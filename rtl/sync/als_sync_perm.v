// Permanence slots. Each sender slot keeps the whole ns of its permanence
// point as a key in flops and the rest of the PCF in the slot RAM. Every
// cycle each held key is compared with local time; slots that fall due are
// released one per cycle in slot order, a batch at a time, and their RAM
// row goes to the control side. The slot RAM's read port also serves the
// relay builder and TBL_SYNC reads. The control side's deviations go to a
// RAM of their own, read only by TBL_SYNC.
module als_sync_perm (
    clk,
    rst_n,
    cfg_en,
    release_hold,
    now_ns,
    accept_valid,
    accept_slot,
    accept_row,
    key_valid,
    key_slot,
    key_value,
    return_slots,
    slot_held,
    return_lost,
    slot_reached,
    slot_near,
    seen_in,
    release_valid,
    release_slot,
    release_port,
    permanent_valid,
    permanent_slot,
    permanent_type,
    permanent_icycle,
    permanent_membership,
    permanent_point,
    relay_read_valid,
    relay_read_slot,
    relay_read_grant,
    relay_row_valid,
    relay_row,
    relay_point,
    relay_row_slot,
    diagnostic_valid,
    diagnostic_slot,
    diagnostic_deviation,
    diagnostic_in_window,
    table_req_valid,
    table_req_target,
    table_req_op,
    table_req_addr,
    table_done,
    table_status,
    table_rdata,
    init_done
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_sync.vh"

  input wire clk;
  input wire rst_n;
  input wire cfg_en;
  // the control side is taking a time line and looks at no frame
  input wire release_hold;
  input wire [NS_W-1:0] now_ns;
  input wire accept_valid;
  input wire [SYNC_SLOT_W-1:0] accept_slot;
  input wire [SYNC_ROW_W-1:0] accept_row;
  input wire key_valid;
  input wire [SYNC_SLOT_W-1:0] key_slot;
  input wire [SYNC_KEY_W-1:0] key_value;
  // released PCFs that the control side could not look at during a load
  input wire [SYNC_SLOTS-1:0] return_slots;
  output reg [SYNC_SLOTS-1:0] slot_held;
  output wire [1:0] return_lost;
  output wire [SYNC_SLOTS-1:0] slot_reached;
  output wire [SYNC_SLOTS-1:0] slot_near;
  input wire [SYNC_MASTERS-1:0] seen_in;
  output reg release_valid;
  output reg [SYNC_SLOT_W-1:0] release_slot;
  output wire [PORT_W-1:0] release_port;
  output wire permanent_valid;
  output wire [SYNC_SLOT_W-1:0] permanent_slot;
  output wire [PCF_TYPE_W-1:0] permanent_type;
  output wire [ICYCLE_W-1:0] permanent_icycle;
  output wire [SYNC_MASTERS-1:0] permanent_membership;
  output wire [TIME_W-1:0] permanent_point;
  input wire relay_read_valid;
  input wire [SYNC_SLOT_W-1:0] relay_read_slot;
  output wire relay_read_grant;
  output reg relay_row_valid;
  output wire [SYNC_ROW_W-1:0] relay_row;
  output wire [TIME_W-1:0] relay_point;
  output wire [SYNC_SLOT_W-1:0] relay_row_slot;
  input wire diagnostic_valid;
  input wire [SYNC_SLOT_W-1:0] diagnostic_slot;
  input wire [SYNC_DEV_W-1:0] diagnostic_deviation;
  input wire diagnostic_in_window;
  input wire table_req_valid;
  input wire [TBL_TARGET_W-1:0] table_req_target;
  input wire [TBL_OP_W-1:0] table_req_op;
  input wire [TBL_ADDR_W-1:0] table_req_addr;
  output wire table_done;
  output wire [TBL_STATUS_W-1:0] table_status;
  output wire [TBL_DATA_W-1:0] table_rdata;
  output wire init_done;


  // Lowest set bit of a slot vector
  function [SYNC_SLOT_W-1:0] lowest;
    input [SYNC_SLOTS-1:0] slots;
    integer i;
    begin
      lowest = {SYNC_SLOT_W{1'b0}};
      for (i = SYNC_SLOTS - 1; i >= 0; i = i - 1) begin
        if (slots[i]) begin
          lowest = i[SYNC_SLOT_W-1:0];
        end
      end
    end
  endfunction

  // Slot RAM
  reg ram_write_enable;
  reg [SYNC_RAM_ADDR_W-1:0] ram_write_address;
  reg [SYNC_ROW_W-1:0] ram_write_data;
  reg ram_read_enable;
  reg [SYNC_RAM_ADDR_W-1:0] ram_read_address;
  wire [SYNC_ROW_W-1:0] ram_read_data;

  als_ram_1r1w #(
      .DEPTH (SYNC_RAM_DEPTH),
      .WIDTH (SYNC_ROW_W),
      .ADDR_W(SYNC_RAM_ADDR_W)
  ) u_ram (
      .clk    (clk),
      .rd_en  (ram_read_enable),
      .rd_addr(ram_read_address),
      .rd_data(ram_read_data),
      .wr_en  (ram_write_enable),
      .wr_addr(ram_write_address),
      .wr_data(ram_write_data)
  );

  // Clear after reset
  reg [SYNC_RAM_ADDR_W:0] init_count;
  assign init_done = init_count[SYNC_RAM_ADDR_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_count <= {(SYNC_RAM_ADDR_W + 1) {1'b0}};
    end else if (!init_done) begin
      init_count <= init_count + 1'b1;
    end
  end

  // The fraction always comes from the filter: only the rows of held slots
  // use it, so the clear may fill it with anything, and the adder result
  // needs no mux.
  always @(*) begin
    ram_write_enable = !init_done || accept_valid;
    ram_write_address = init_done ? {1'b0, accept_slot} : init_count[SYNC_RAM_ADDR_W-1:0];
    ram_write_data = accept_row;
    if (!init_done) begin
      ram_write_data[SYNC_ROW_FRAC_LSB-1:0] = {SYNC_ROW_FRAC_LSB{1'b0}};
    end
  end

  // Keys. A slot is reached once local time has passed the whole ns of its
  // point, so it is never released before its point; a point without a
  // fraction is held up to 1 ns longer than needed, which saves a flag per
  // slot.
  reg [SYNC_KEY_W-1:0] key_q[0:SYNC_SLOTS-1];
  wire [SYNC_SLOTS-1:0] key_reached;
  wire [SYNC_SLOTS-1:0] key_near;
  localparam [SYNC_KEY_W-1:0] RELAY_LEAD = SYNC_RELAY_LEAD_NS;

  genvar gs;
  generate
    for (gs = 0; gs < SYNC_SLOTS; gs = gs + 1) begin : g_key
      wire [SYNC_KEY_W-1:0] key_age = now_ns[SYNC_KEY_W-1:0] + ~key_q[gs];
      wire [SYNC_KEY_W-1:0] key_lead_age = now_ns[SYNC_KEY_W-1:0] + ~key_q[gs] + RELAY_LEAD;
      assign key_reached[gs] = !key_age[SYNC_KEY_W-1];
      assign key_near[gs] = !key_lead_age[SYNC_KEY_W-1];
      always @(posedge clk) begin
        if (key_valid && key_slot == gs) begin
          key_q[gs] <= key_value;
        end
      end
    end
  endgenerate

  // Keys by a 5-bit slot number; numbers past the last slot read zero
  wire [SYNC_KEY_W-1:0] key_any[0:(1<<SYNC_SLOT_W)-1];
  generate
    for (gs = 0; gs < (1 << SYNC_SLOT_W); gs = gs + 1) begin : g_key_any
      if (gs < SYNC_SLOTS) begin : g_slot
        assign key_any[gs] = key_q[gs];
      end else begin : g_none
        assign key_any[gs] = {SYNC_KEY_W{1'b0}};
      end
    end
  endgenerate

  // Bits of a point above its key: local time's, moved by one when the key
  // and local time lie on two sides of a 2^25 ns boundary
  function [SYNC_POINT_HI_W-1:0] point_high;
    input [NS_W-1:0] now;
    input [SYNC_KEY_W-1:0] key;
    reg [SYNC_KEY_W-1:0] ahead;
    begin
      ahead = key - now[SYNC_KEY_W-1:0];
      if (!ahead[SYNC_KEY_W-1] && key < now[SYNC_KEY_W-1:0]) begin
        point_high = now[NS_W-1:SYNC_KEY_W] + 1'b1;
      end else if (ahead[SYNC_KEY_W-1] && key > now[SYNC_KEY_W-1:0]) begin
        point_high = now[NS_W-1:SYNC_KEY_W] - 1'b1;
      end else begin
        point_high = now[NS_W-1:SYNC_KEY_W];
      end
    end
  endfunction

  wire [FRAC_W-1:0] row_fraction = ram_read_data[SYNC_ROW_FRAC_LSB+:FRAC_W];

  // Release: a batch is the set of due slots taken when the last batch has
  // gone, so slots that fall due later wait behind it
  reg [SYNC_SLOTS-1:0] due_q;
  reg [SYNC_SLOTS-1:0] near_q;
  reg [SYNC_SLOTS-1:0] batch_q;
  wire [SYNC_SLOTS-1:0] release_set = (batch_q != {SYNC_SLOTS{1'b0}}) ? batch_q : (due_q & slot_held);
  wire release_go = !release_hold && release_set != {SYNC_SLOTS{1'b0}};
  wire [SYNC_SLOT_W-1:0] release_pick = lowest(release_set);
  wire [SYNC_SLOTS-1:0] one_slot = {{(SYNC_SLOTS - 1) {1'b0}}, 1'b1};
  wire [SYNC_SLOTS-1:0] release_bit = release_go ? (one_slot << release_pick) : {SYNC_SLOTS{1'b0}};
  wire [SYNC_SLOTS-1:0] accept_bit = accept_valid ? (one_slot << accept_slot) : {SYNC_SLOTS{1'b0}};
  // A slot is held from the cycle after its PCF is accepted, and its key is
  // written a cycle later still, so its compare of that cycle is ignored
  wire [SYNC_SLOTS-1:0] key_bit = key_valid ? (one_slot << key_slot) : {SYNC_SLOTS{1'b0}};
  // and for two cycles the relay counts it as reached, so that it starts no
  // relay then. The relay takes the near flags (less than the relay lead
  // before the point), a cycle old, to keep local time off the read port's
  // address.
  reg key_valid_q;
  reg [SYNC_SLOT_W-1:0] key_slot_q;
  wire [SYNC_SLOTS-1:0] key_bit_q = key_valid_q ? (one_slot << key_slot_q) : {SYNC_SLOTS{1'b0}};
  assign slot_reached = near_q | key_bit | key_bit_q;
  assign slot_near = near_q;

  // A released PCF that comes back from the control side finds its slot
  // taken when a second PCF of its sender was accepted meanwhile; it is
  // dropped and counted as a duplicate
  wire [SYNC_SLOTS-1:0] return_clash = return_slots & (slot_held | accept_bit);
  assign return_lost = {1'b0, |return_clash} + {1'b0, (return_clash & (return_clash - 1'b1)) != {SYNC_SLOTS{1'b0}}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_valid_q <= 1'b0;
      key_slot_q  <= {SYNC_SLOT_W{1'b0}};
    end else begin
      key_valid_q <= key_valid;
      key_slot_q  <= key_slot;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_held <= {SYNC_SLOTS{1'b0}};
      due_q <= {SYNC_SLOTS{1'b0}};
      near_q <= {SYNC_SLOTS{1'b0}};
      batch_q <= {SYNC_SLOTS{1'b0}};
      release_valid <= 1'b0;
      release_slot <= {SYNC_SLOT_W{1'b0}};
    end else if (!cfg_en) begin
      slot_held <= {SYNC_SLOTS{1'b0}};
      due_q <= {SYNC_SLOTS{1'b0}};
      near_q <= {SYNC_SLOTS{1'b0}};
      batch_q <= {SYNC_SLOTS{1'b0}};
      release_valid <= 1'b0;
    end else begin
      slot_held <= (slot_held & ~release_bit) | accept_bit | return_slots;
      due_q <= slot_held & key_reached & ~key_bit;
      near_q <= slot_held & key_near & ~key_bit;
      batch_q <= release_set & ~release_bit;
      release_valid <= release_go;
      if (release_go) begin
        release_slot <= release_pick;
      end
    end
  end

  assign permanent_valid = release_valid;
  assign permanent_slot = release_slot;
  assign permanent_type = {
    {(PCF_TYPE_W - SYNC_ROW_TYPE_W) {1'b0}}, ram_read_data[SYNC_ROW_TYPE_LSB+:SYNC_ROW_TYPE_W]
  };
  assign permanent_icycle = ram_read_data[SYNC_ROW_ICYCLE_LSB+:ICYCLE_W];
  assign permanent_membership = ram_read_data[SYNC_ROW_MEMBERSHIP_LSB+:SYNC_MASTERS];
  assign permanent_point = {
    point_high(now_ns, key_any[release_slot]), key_any[release_slot], row_fraction
  };
  assign release_port = ram_read_data[SYNC_ROW_PORT_LSB+:PORT_W];

  // Table reads: the slot row and the deviation in one cycle, when the slot
  // RAM's read port is free, answered in the next
  localparam TABLE_IDLE = 2'd0;
  localparam TABLE_READ = 2'd1;
  localparam TABLE_ANSWER = 2'd2;

  reg [1:0] table_state;
  reg [SYNC_SLOT_W-1:0] table_slot;
  reg table_error;

  // Deviations, with their window flag, written as they come and cleared
  // after reset like the slot RAM
  localparam DEVIATION_ROW_W = SYNC_DEV_W + 1;
  reg deviation_read_enable;
  wire [DEVIATION_ROW_W-1:0] deviation_read_data;

  als_ram_1r1w #(
      .DEPTH (SYNC_DEV_RAM_DEPTH),
      .WIDTH (DEVIATION_ROW_W),
      .ADDR_W(SYNC_DEV_RAM_ADDR_W)
  ) u_deviation_ram (
      .clk(clk),
      .rd_en(deviation_read_enable),
      .rd_addr({{(SYNC_DEV_RAM_ADDR_W - SYNC_SLOT_W) {1'b0}}, table_slot}),
      .rd_data(deviation_read_data),
      .wr_en(!init_done || diagnostic_valid),
      .wr_addr(init_done ? {{(SYNC_DEV_RAM_ADDR_W - SYNC_SLOT_W) {1'b0}}, diagnostic_slot} :
                           {{(SYNC_DEV_RAM_ADDR_W - SYNC_RAM_ADDR_W) {1'b0}},
                            init_count[SYNC_RAM_ADDR_W-1:0]}),
      .wr_data(init_done ? {diagnostic_in_window, diagnostic_deviation} : {DEVIATION_ROW_W{1'b0}})
  );

  wire table_mine = table_req_valid && table_req_target == TBL_SYNC;
  wire table_good = table_req_op == TBL_OP_READ && table_req_addr < SYNC_SLOTS;
  wire table_read = table_state == TABLE_READ && !release_go && !relay_read_valid;

  // The answer leaves in the cycle after the reads, while both RAM outputs
  // still hold them
  assign table_done = table_error || table_state == TABLE_ANSWER;
  assign table_status = table_error ? TBL_ERROR : TBL_OK;

  assign relay_read_grant = relay_read_valid && !release_go;

  always @(*) begin
    ram_read_enable = 1'b1;
    ram_read_address = {1'b0, release_pick};
    deviation_read_enable = 1'b0;
    if (release_go) begin
      ram_read_enable = 1'b1;
    end else if (relay_read_valid) begin
      ram_read_address = {1'b0, relay_read_slot};
    end else if (table_read) begin
      ram_read_address = {1'b0, table_slot};
      deviation_read_enable = 1'b1;
    end else begin
      ram_read_enable = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_state <= TABLE_IDLE;
      table_slot <= {SYNC_SLOT_W{1'b0}};
      table_error <= 1'b0;
      relay_row_valid <= 1'b0;
    end else begin
      table_error <= 1'b0;
      relay_row_valid <= relay_read_grant;
      case (table_state)
        TABLE_IDLE: begin
          if (table_mine && table_good) begin
            table_state <= TABLE_READ;
            table_slot  <= table_req_addr[SYNC_SLOT_W-1:0];
          end else if (table_mine) begin
            table_error <= 1'b1;
          end
        end
        TABLE_READ: begin
          if (table_read) begin
            table_state <= TABLE_ANSWER;
          end
        end
        default: table_state <= TABLE_IDLE;
      endcase
    end
  end

  // In schedule: the control side's last check for a master, the window
  // flag of the last deviation for the compression master
  wire [(1<<SYNC_SLOT_W)-1:0] held_any = {{((1 << SYNC_SLOT_W) - SYNC_SLOTS) {1'b0}}, slot_held};
  wire [(1<<SYNC_SLOT_W)-1:0] schedule_any = {
    {((1 << SYNC_SLOT_W) - SYNC_SLOTS) {1'b0}}, deviation_read_data[SYNC_DEV_W], seen_in
  };

  assign table_rdata[31:0] = deviation_read_data[SYNC_DEV_W-1:0];
  assign table_rdata[63:32] = ram_read_data[SYNC_ROW_ICYCLE_LSB+:ICYCLE_W];
  assign table_rdata[67:64] = {2'b00, ram_read_data[SYNC_ROW_TYPE_LSB+:SYNC_ROW_TYPE_W]};
  assign table_rdata[71:68] = ram_read_data[SYNC_ROW_PORT_LSB+:PORT_W];
  assign table_rdata[72] = schedule_any[table_slot];
  assign table_rdata[73] = held_any[table_slot];
  assign table_rdata[95:74] = 22'd0;
  assign table_rdata[111:96] = ram_read_data[SYNC_ROW_MEMBERSHIP_LSB+:SYNC_MASTERS];
  assign table_rdata[127:112] = 16'd0;

  reg [SYNC_SLOT_W-1:0] relay_slot_q;
  always @(posedge clk) begin
    if (relay_read_grant) begin
      relay_slot_q <= relay_read_slot;
    end
  end

  assign relay_row = ram_read_data;
  assign relay_row_slot = relay_slot_q;
  assign relay_point = {
    point_high(now_ns, key_any[relay_slot_q]), key_any[relay_slot_q], row_fraction
  };

endmodule
