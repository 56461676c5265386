// One counter bank: a round-robin pick among the event inputs, a 1R1W
// counter RAM and a read-modify-write pipeline that takes one operation
// per cycle. The two writes still in flight are forwarded into the adder,
// so back-to-back events on one counter are all counted. A word holds one
// wide counter (count, and sum when HAS_SUM is set) or two 32-bit counters.
// With COUNT_VALUE set, an event adds its value to a wide count.
//
// With READ_COPY set, a second RAM takes every write and serves host reads
// on its own read port, so a bank fed in every cycle still answers a read
// at once. Without it a host access takes the next cycle ahead of events,
// which the inputs absorb because they leave cycles free.
module als_regs_counter_bank #(
    parameter INPUTS = 1,
    parameter DEPTH = 512,
    parameter ADDR_W = 9,
    parameter WORD_W = 64,
    parameter HAS_SUM = 0,
    parameter COUNT_VALUE = 0,
    parameter READ_COPY = 0,
    parameter COUNT_W = 48,
    parameter SUM_W = 48,
    parameter VALUE_W = 16
) (
    input  wire                      clk,
    input  wire                      rst_n,
    // events
    input  wire [        INPUTS-1:0] event_valid,
    input  wire [ INPUTS*ADDR_W-1:0] event_addr,
    input  wire [      INPUTS*2-1:0] event_field,
    input  wire [INPUTS*VALUE_W-1:0] event_value,
    output reg  [        INPUTS-1:0] event_grant,
    // table access; the request stays stable until host_ack, and the
    // write values until the write has passed the pipeline
    input  wire                      host_valid,
    input  wire                      host_write,
    input  wire [        ADDR_W-1:0] host_addr,
    input  wire [               1:0] host_field,
    input  wire [       COUNT_W-1:0] host_write_count,
    input  wire [         SUM_W-1:0] host_write_sum,
    output wire                      host_ack,
    output reg                       host_read_valid,
    output reg  [       COUNT_W-1:0] host_read_count,
    output reg  [         SUM_W-1:0] host_read_sum,
    output wire                      clear_done
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_events.vh"
  `include "als_regmap.vh"

  localparam SELECT_W = 6;
  localparam NARROW_W = 32;
  localparam integer LAST_ADDR_NUM = DEPTH - 1;
  localparam [ADDR_W-1:0] LAST_ADDR = LAST_ADDR_NUM[ADDR_W-1:0];
  localparam integer LAST_INPUT_NUM = INPUTS - 1;
  localparam [SELECT_W-1:0] LAST_INPUT = LAST_INPUT_NUM[SELECT_W-1:0];
  localparam OP_INCREMENT = 2'd0;
  localparam OP_WRITE = 2'd1;
  localparam OP_CLEAR = 2'd2;

  integer k;

  // Round robin over the event inputs: the lowest request at or above the
  // pointer, else the lowest request
  reg [SELECT_W-1:0] arbiter_pointer;
  reg [SELECT_W-1:0] arbiter_pick;
  reg [INPUTS-1:0] arbiter_upper;
  reg arbiter_found;
  reg clear_busy;
  reg [ADDR_W-1:0] clear_addr;

  // A host access of a bank without a read copy goes first; with a read
  // copy only a write needs the pipeline, and it waits for a free cycle
  wire host_takes_pipe = host_valid && !clear_busy && (READ_COPY == 0);
  wire host_write_free = host_valid && host_write && !clear_busy && (READ_COPY != 0) &&
      (event_valid == {INPUTS{1'b0}});
  wire host_read_copy = host_valid && !host_write && !clear_busy && (READ_COPY != 0);

  always @(*) begin
    arbiter_upper = event_valid & ~(({{(INPUTS - 1) {1'b0}}, 1'b1} << arbiter_pointer) - 1'b1);
    arbiter_found = (event_valid != {INPUTS{1'b0}}) && !clear_busy && !host_takes_pipe;
    arbiter_pick  = {SELECT_W{1'b0}};
    for (k = INPUTS - 1; k >= 0; k = k - 1) begin
      if (event_valid[k]) begin
        arbiter_pick = k[SELECT_W-1:0];
      end
    end
    if (arbiter_upper != {INPUTS{1'b0}}) begin
      for (k = INPUTS - 1; k >= 0; k = k - 1) begin
        if (arbiter_upper[k]) begin
          arbiter_pick = k[SELECT_W-1:0];
        end
      end
    end
    for (k = 0; k < INPUTS; k = k + 1) begin
      event_grant[k] = arbiter_found && (arbiter_pick == k[SELECT_W-1:0]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arbiter_pointer <= {SELECT_W{1'b0}};
    end else if (arbiter_found) begin
      arbiter_pointer <= (arbiter_pick == LAST_INPUT) ? {SELECT_W{1'b0}} : arbiter_pick + 1'b1;
    end
  end

  assign host_ack = host_takes_pipe || host_write_free || host_read_copy;

  // Clear sweep after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_busy <= 1'b1;
      clear_addr <= {ADDR_W{1'b0}};
    end else if (clear_busy) begin
      clear_addr <= clear_addr + 1'b1;
      if (clear_addr == LAST_ADDR) begin
        clear_busy <= 1'b0;
      end
    end
  end

  assign clear_done = ~clear_busy;

  // Operation picked in this cycle, registered before the RAM read because
  // the read address fans out to every macro of the bank
  reg pick_valid;
  reg [1:0] pick_kind;
  reg pick_read;
  reg [ADDR_W-1:0] pick_addr;
  reg [1:0] pick_field;
  reg [VALUE_W-1:0] pick_value;
  wire host_pipe = host_takes_pipe || host_write_free;

  always @(*) begin
    pick_valid = 1'b0;
    pick_kind  = OP_INCREMENT;
    pick_read  = 1'b0;
    pick_addr  = {ADDR_W{1'b0}};
    pick_field = CNT_FIELD_WIDE;
    pick_value = {VALUE_W{1'b0}};
    for (k = 0; k < INPUTS; k = k + 1) begin
      if (arbiter_pick == k[SELECT_W-1:0]) begin
        pick_addr  = event_addr[k*ADDR_W+:ADDR_W];
        pick_field = event_field[k*2+:2];
        pick_value = event_value[k*VALUE_W+:VALUE_W];
      end
    end
    if (clear_busy) begin
      pick_valid = 1'b1;
      pick_kind  = OP_CLEAR;
      pick_addr  = clear_addr;
    end else if (host_pipe) begin
      pick_valid = host_write;
      pick_kind  = OP_WRITE;
      pick_read  = !host_write;
      pick_addr  = host_addr;
      pick_field = host_field;
    end else if (arbiter_found) begin
      pick_valid = 1'b1;
    end
  end

  reg op_valid_s0;
  reg [1:0] op_kind_s0;
  reg op_read_s0;
  reg [ADDR_W-1:0] op_addr_s0;
  reg [1:0] op_field_s0;
  reg [VALUE_W-1:0] op_value_s0;
  reg host_copy_s0;
  reg [ADDR_W-1:0] host_addr_s0;
  reg [1:0] host_field_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_s0  <= 1'b0;
      op_kind_s0   <= OP_INCREMENT;
      op_read_s0   <= 1'b0;
      host_copy_s0 <= 1'b0;
    end else begin
      op_valid_s0  <= pick_valid;
      op_kind_s0   <= pick_kind;
      op_read_s0   <= pick_read;
      host_copy_s0 <= host_read_copy;
    end
  end

  always @(posedge clk) begin
    op_addr_s0  <= pick_addr;
    op_field_s0 <= pick_field;
    op_value_s0 <= pick_value;
    if (host_ack) begin
      host_addr_s0  <= host_addr;
      host_field_s0 <= host_field;
    end
  end

  // Read stage; forwarding matches are taken one cycle early for timing
  reg op_valid_s1;
  reg [1:0] op_kind_s1;
  reg [ADDR_W-1:0] op_addr_s1;
  reg [1:0] op_field_s1;
  reg [VALUE_W-1:0] op_value_s1;
  reg forward_s2_s1;
  reg forward_s3_s1;
  reg host_read_s1;
  reg host_forward_s2_s1;
  reg host_forward_s3_s1;
  reg [1:0] host_field_s1;
  reg write_valid_s2;
  reg [ADDR_W-1:0] write_addr_s2;
  reg [WORD_W-1:0] write_word_s2;
  reg [WORD_W-1:0] write_word_s3;
  wire host_read_s0 = op_read_s0 || host_copy_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_s1 <= 1'b0;
      op_kind_s1 <= OP_INCREMENT;
      forward_s2_s1 <= 1'b0;
      forward_s3_s1 <= 1'b0;
      host_read_s1 <= 1'b0;
      host_forward_s2_s1 <= 1'b0;
      host_forward_s3_s1 <= 1'b0;
    end else begin
      op_valid_s1 <= op_valid_s0;
      op_kind_s1 <= op_kind_s0;
      forward_s2_s1 <= op_valid_s1 && (op_addr_s1 == op_addr_s0);
      forward_s3_s1 <= write_valid_s2 && (write_addr_s2 == op_addr_s0) &&
          !(op_valid_s1 && (op_addr_s1 == op_addr_s0));
      host_read_s1 <= host_read_s0;
      host_forward_s2_s1 <= op_valid_s1 && (op_addr_s1 == host_addr_s0);
      host_forward_s3_s1 <= write_valid_s2 && (write_addr_s2 == host_addr_s0) &&
          !(op_valid_s1 && (op_addr_s1 == host_addr_s0));
    end
  end

  always @(posedge clk) begin
    op_addr_s1 <= op_addr_s0;
    op_field_s1 <= op_field_s0;
    op_value_s1 <= op_value_s0;
    host_field_s1 <= host_field_s0;
  end

  // Counter RAM and its read copy, in regions of up to 512 words. Each
  // region has its own write enable, so its delayed write address is a
  // register of its own and no address net drives every macro of a large
  // bank. A last region under 128 words is padded to 128 so that it maps
  // to a macro.
  localparam REGION_ADDR_W = 9;
  localparam REGION_DEPTH = 1 << REGION_ADDR_W;
  localparam REGIONS = (DEPTH + REGION_DEPTH - 1) / REGION_DEPTH;
  localparam REGION_SELECT_W = (ADDR_W > REGION_ADDR_W) ? ADDR_W - REGION_ADDR_W : 1;
  localparam LAST_REGION_WORDS = DEPTH - (REGIONS - 1) * REGION_DEPTH;
  localparam MIN_REGION_DEPTH = 128;
  localparam WIDE_W = ((ADDR_W > REGION_ADDR_W) ? ADDR_W : REGION_ADDR_W) + REGION_SELECT_W;

  wire [WORD_W-1:0] ram_rdata;
  wire [WORD_W-1:0] host_ram_rdata;
  wire [REGIONS*WORD_W-1:0] region_rdata;
  wire [REGIONS*WORD_W-1:0] region_host_rdata;
  wire [WIDE_W-1:0] op_addr_wide_s0 = {{(WIDE_W - ADDR_W) {1'b0}}, op_addr_s0};
  wire [WIDE_W-1:0] host_addr_wide_s0 = {{(WIDE_W - ADDR_W) {1'b0}}, host_addr_s0};
  wire [WIDE_W-1:0] write_addr_wide_s2 = {{(WIDE_W - ADDR_W) {1'b0}}, write_addr_s2};
  wire [REGION_SELECT_W-1:0] op_region_s0 = op_addr_wide_s0[REGION_ADDR_W+:REGION_SELECT_W];
  wire [REGION_SELECT_W-1:0] host_region_s0 = host_addr_wide_s0[REGION_ADDR_W+:REGION_SELECT_W];
  wire [REGION_SELECT_W-1:0] write_region_s2 = write_addr_wide_s2[REGION_ADDR_W+:REGION_SELECT_W];
  reg [REGION_SELECT_W-1:0] op_region_s1;
  reg [REGION_SELECT_W-1:0] host_region_s1;

  always @(posedge clk) begin
    if (op_valid_s0 || op_read_s0) begin
      op_region_s1 <= op_region_s0;
    end
    if (host_copy_s0) begin
      host_region_s1 <= host_region_s0;
    end
  end

  genvar r;
  generate
    for (r = 0; r < REGIONS; r = r + 1) begin : g_region
      localparam [REGION_SELECT_W-1:0] REGION = r;
      localparam WORDS = (r < REGIONS - 1) ? REGION_DEPTH : LAST_REGION_WORDS;
      localparam RAM_DEPTH = (WORDS < MIN_REGION_DEPTH) ? MIN_REGION_DEPTH : WORDS;
      localparam RAM_ADDR_W = (RAM_DEPTH > 256) ? 9 : (RAM_DEPTH > 128) ? 8 : 7;
      wire [WIDE_W-1:0] op_ram_addr = op_addr_wide_s0;
      wire [WIDE_W-1:0] host_ram_addr = host_addr_wide_s0;
      wire [WIDE_W-1:0] write_ram_addr = write_addr_wide_s2;
      wire write_here = write_valid_s2 && (write_region_s2 == REGION);

      als_ram_1r1w #(
          .DEPTH (RAM_DEPTH),
          .WIDTH (WORD_W),
          .ADDR_W(RAM_ADDR_W)
      ) u_ram (
          .clk    (clk),
          .rd_en  ((op_valid_s0 || op_read_s0) && (op_region_s0 == REGION)),
          .rd_addr(op_ram_addr[RAM_ADDR_W-1:0]),
          .rd_data(region_rdata[r*WORD_W+:WORD_W]),
          .wr_en  (write_here),
          .wr_addr(write_ram_addr[RAM_ADDR_W-1:0]),
          .wr_data(write_word_s2)
      );

      if (READ_COPY != 0) begin : g_copy
        als_ram_1r1w #(
            .DEPTH (RAM_DEPTH),
            .WIDTH (WORD_W),
            .ADDR_W(RAM_ADDR_W)
        ) u_read_ram (
            .clk    (clk),
            .rd_en  (host_copy_s0 && (host_region_s0 == REGION)),
            .rd_addr(host_ram_addr[RAM_ADDR_W-1:0]),
            .rd_data(region_host_rdata[r*WORD_W+:WORD_W]),
            .wr_en  (write_here),
            .wr_addr(write_ram_addr[RAM_ADDR_W-1:0]),
            .wr_data(write_word_s2)
        );
      end else begin : g_no_copy
        assign region_host_rdata[r*WORD_W+:WORD_W] = region_rdata[r*WORD_W+:WORD_W];
      end

      // Address bits above a region are decoded by the region select
      wire unused_addr = &{1'b0, op_ram_addr, host_ram_addr, write_ram_addr};
    end
  endgenerate

  // Region read data; a bank of one region needs no select
  wire [WORD_W-1:0] region_word;
  wire [WORD_W-1:0] region_host_word;

  generate
    if (REGIONS == 1) begin : g_one_region
      assign region_word = region_rdata;
      assign region_host_word = region_host_rdata;

      // The region select of a single region is always zero
      wire unused_region = &{1'b0, op_region_s1, host_region_s1};
    end else begin : g_regions
      reg [WORD_W-1:0] region_pick;
      reg [WORD_W-1:0] region_host_pick;

      always @(*) begin
        region_pick = {WORD_W{1'b0}};
        region_host_pick = {WORD_W{1'b0}};
        for (k = 0; k < REGIONS; k = k + 1) begin
          if (op_region_s1 == k[REGION_SELECT_W-1:0]) begin
            region_pick = region_rdata[k*WORD_W+:WORD_W];
          end
          if (host_region_s1 == k[REGION_SELECT_W-1:0]) begin
            region_host_pick = region_host_rdata[k*WORD_W+:WORD_W];
          end
        end
      end

      assign region_word = region_pick;
      assign region_host_word = region_host_pick;
    end
  endgenerate

  assign ram_rdata = region_word;
  assign host_ram_rdata = (READ_COPY != 0) ? region_host_word : region_word;

  // Update stage. The new word is formed from each of the three sources of
  // the old word and picked afterwards, so the forwarding select, which
  // fans out across the word, runs beside the adders instead of before.
  reg  [WORD_W-1:0] new_word_s1;
  reg  [WORD_W-1:0] host_word_s1;
  wire [ SUM_W-1:0] host_sum_s1;
  wire [WORD_W-1:0] next_from_ram_s1;
  wire [WORD_W-1:0] next_from_s2_s1;
  wire [WORD_W-1:0] next_from_s3_s1;
  wire              write_s1 = (op_kind_s1 == OP_WRITE);

  als_regs_counter_update #(
      .WORD_W     (WORD_W),
      .HAS_SUM    (HAS_SUM),
      .COUNT_VALUE(COUNT_VALUE),
      .COUNT_W    (COUNT_W),
      .SUM_W      (SUM_W),
      .VALUE_W    (VALUE_W)
  ) u_update_ram (
      .old_word   (ram_rdata),
      .write      (write_s1),
      .field      (op_field_s1),
      .value      (op_value_s1),
      .write_count(host_write_count),
      .write_sum  (host_write_sum),
      .new_word   (next_from_ram_s1)
  );

  als_regs_counter_update #(
      .WORD_W     (WORD_W),
      .HAS_SUM    (HAS_SUM),
      .COUNT_VALUE(COUNT_VALUE),
      .COUNT_W    (COUNT_W),
      .SUM_W      (SUM_W),
      .VALUE_W    (VALUE_W)
  ) u_update_s2 (
      .old_word   (write_word_s2),
      .write      (write_s1),
      .field      (op_field_s1),
      .value      (op_value_s1),
      .write_count(host_write_count),
      .write_sum  (host_write_sum),
      .new_word   (next_from_s2_s1)
  );

  als_regs_counter_update #(
      .WORD_W     (WORD_W),
      .HAS_SUM    (HAS_SUM),
      .COUNT_VALUE(COUNT_VALUE),
      .COUNT_W    (COUNT_W),
      .SUM_W      (SUM_W),
      .VALUE_W    (VALUE_W)
  ) u_update_s3 (
      .old_word   (write_word_s3),
      .write      (write_s1),
      .field      (op_field_s1),
      .value      (op_value_s1),
      .write_count(host_write_count),
      .write_sum  (host_write_sum),
      .new_word   (next_from_s3_s1)
  );

  // Forwarding selects are one-hot when registered, so the muxes are flat
  always @(*) begin
    new_word_s1 = ({WORD_W{forward_s2_s1}} & next_from_s2_s1) |
        ({WORD_W{forward_s3_s1}} & next_from_s3_s1) |
        ({WORD_W{!forward_s2_s1 && !forward_s3_s1}} & next_from_ram_s1);
    host_word_s1 = ({WORD_W{host_forward_s2_s1}} & write_word_s2) |
        ({WORD_W{host_forward_s3_s1}} & write_word_s3) |
        ({WORD_W{!host_forward_s2_s1 && !host_forward_s3_s1}} & host_ram_rdata);
  end

  generate
    if (HAS_SUM != 0) begin : g_sum
      assign host_sum_s1 = host_word_s1[COUNT_W+:SUM_W];
    end else begin : g_count
      assign host_sum_s1 = {SUM_W{1'b0}};

      // A count-only bank keeps no sum above the count
      wire unused_ok = &{1'b0, host_word_s1[WORD_W-1:COUNT_W]};
    end
  endgenerate

  // Host read result, one cycle after the access
  always @(*) begin
    host_read_valid = host_read_s1;
    host_read_sum   = {SUM_W{1'b0}};
    case (host_field_s1)
      CNT_FIELD_LOW: host_read_count = {{(COUNT_W - NARROW_W) {1'b0}}, host_word_s1[NARROW_W-1:0]};
      CNT_FIELD_HIGH:
      host_read_count = {{(COUNT_W - NARROW_W) {1'b0}}, host_word_s1[2*NARROW_W-1:NARROW_W]};
      default: begin
        host_read_count = host_word_s1[COUNT_W-1:0];
        host_read_sum   = host_sum_s1;
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_s2 <= 1'b0;
    end else begin
      write_valid_s2 <= op_valid_s1;
    end
  end

  always @(posedge clk) begin
    write_addr_s2 <= op_addr_s1;
    write_word_s2 <= (op_kind_s1 == OP_CLEAR) ? {WORD_W{1'b0}} : new_word_s1;
    write_word_s3 <= write_word_s2;
  end

endmodule
