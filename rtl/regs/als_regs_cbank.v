// One counter bank: a round-robin pick among the event inputs, a 1R1W
// counter RAM and a read-modify-write pipeline that takes one operation
// per cycle. The two writes still in flight are forwarded into the adder,
// so back-to-back events on one counter are all counted. After reset the
// bank writes zero to every entry; table accesses only use cycles that no
// event wants, so they never delay an event.
module als_regs_cbank #(
    parameter INPUTS = 3,
    parameter FIRST_INPUTS = 0,
    parameter DEPTH = 1024,
    parameter ADDR_W = 10,
    parameter COUNT_W = 32,
    parameter SUM_W = 48,
    parameter HAS_SUM = 0,
    parameter VALUE_W = 16
) (
    input  wire                      clk,
    input  wire                      rst_n,
    // events
    input  wire [        INPUTS-1:0] ev_valid,
    input  wire [ INPUTS*ADDR_W-1:0] ev_addr,
    input  wire [INPUTS*VALUE_W-1:0] ev_value,
    output reg  [        INPUTS-1:0] ev_grant,
    // table access; request and write data stay stable until host_rvalid
    input  wire                      host_valid,
    input  wire                      host_write,
    input  wire [        ADDR_W-1:0] host_addr,
    input  wire [       COUNT_W-1:0] host_wcount,
    input  wire [         SUM_W-1:0] host_wsum,
    output wire                      host_ack,
    output reg                       host_rvalid,
    output wire [       COUNT_W-1:0] host_rcount,
    output wire [         SUM_W-1:0] host_rsum,
    output wire                      clear_done
);

  localparam WORD_W = (HAS_SUM != 0) ? COUNT_W + SUM_W : COUNT_W;
  localparam SEL_W = 6;
  localparam integer LAST_ADDR_NUM = DEPTH - 1;
  localparam [ADDR_W-1:0] LAST_ADDR = LAST_ADDR_NUM[ADDR_W-1:0];
  localparam integer LAST_INPUT_NUM = INPUTS - 1;
  localparam [SEL_W-1:0] LAST_INPUT = LAST_INPUT_NUM[SEL_W-1:0];
  localparam OP_INC = 2'd0;
  localparam OP_READ = 2'd1;
  localparam OP_WRITE = 2'd2;
  localparam OP_CLEAR = 2'd3;

  integer               k;
  reg     [  SEL_W-1:0] arb_ptr;
  reg     [  SEL_W-1:0] arb_pick;
  reg                   arb_found;

  reg                   clear_busy;
  reg     [ ADDR_W-1:0] clear_addr;

  reg                   op_valid_s0;
  reg     [        1:0] op_kind_s0;
  reg     [ ADDR_W-1:0] op_addr_s0;
  reg     [VALUE_W-1:0] op_value_s0;

  reg                   op_valid_s1;
  reg     [        1:0] op_kind_s1;
  reg     [ ADDR_W-1:0] op_addr_s1;
  reg     [VALUE_W-1:0] op_value_s1;
  reg                   fwd2_s1;
  reg                   fwd3_s1;

  reg                   wr_valid_s2;
  reg     [ ADDR_W-1:0] wr_addr_s2;
  reg     [ WORD_W-1:0] wr_word_s2;
  reg     [ WORD_W-1:0] wr_word_s3;
  reg     [ WORD_W-1:0] host_word;

  wire    [ WORD_W-1:0] ram_rdata;
  reg     [ WORD_W-1:0] old_word_s1;
  reg     [ WORD_W-1:0] new_word_s1;
  wire    [ WORD_W-1:0] host_wword;

  // Round robin over the event inputs: the lowest request at or above the
  // pointer, else the lowest request. The first FIRST_INPUTS inputs go
  // ahead of the others, so a stream that may report in every cycle never
  // waits for one that reports rarely.
  localparam [INPUTS:0] FIRST_SPAN = ~({(INPUTS + 1) {1'b1}} << FIRST_INPUTS);
  localparam [INPUTS-1:0] FIRST_MASK = FIRST_SPAN[INPUTS-1:0];
  reg [INPUTS-1:0] arb_request;
  reg [INPUTS-1:0] arb_upper;

  always @(*) begin
    arb_request = ((ev_valid & FIRST_MASK) != {INPUTS{1'b0}}) ? (ev_valid & FIRST_MASK) : ev_valid;
    arb_upper = arb_request & ~(({{(INPUTS - 1) {1'b0}}, 1'b1} << arb_ptr) - 1'b1);
    arb_found = (arb_request != {INPUTS{1'b0}}) && !clear_busy;
    arb_pick = {SEL_W{1'b0}};
    for (k = INPUTS - 1; k >= 0; k = k - 1) begin
      if (arb_request[k]) begin
        arb_pick = k[SEL_W-1:0];
      end
    end
    if (arb_upper != {INPUTS{1'b0}}) begin
      for (k = INPUTS - 1; k >= 0; k = k - 1) begin
        if (arb_upper[k]) begin
          arb_pick = k[SEL_W-1:0];
        end
      end
    end
    for (k = 0; k < INPUTS; k = k + 1) begin
      ev_grant[k] = arb_found && (arb_pick == k[SEL_W-1:0]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_ptr <= {SEL_W{1'b0}};
    end else if (arb_found) begin
      arb_ptr <= (arb_pick == LAST_INPUT) ? {SEL_W{1'b0}} : arb_pick + 1'b1;
    end
  end

  // Operation of this cycle: clear sweep, then events, then table access
  assign host_ack = host_valid & ~clear_busy & ~arb_found;

  always @(*) begin
    op_valid_s0 = 1'b0;
    op_kind_s0  = OP_INC;
    op_addr_s0  = ev_addr[arb_pick*ADDR_W+:ADDR_W];
    op_value_s0 = ev_value[arb_pick*VALUE_W+:VALUE_W];
    if (clear_busy) begin
      op_valid_s0 = 1'b1;
      op_kind_s0  = OP_CLEAR;
      op_addr_s0  = clear_addr;
    end else if (arb_found) begin
      op_valid_s0 = 1'b1;
    end else if (host_valid) begin
      op_valid_s0 = 1'b1;
      op_kind_s0  = host_write ? OP_WRITE : OP_READ;
      op_addr_s0  = host_addr;
    end
  end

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

  // Read stage; forwarding matches are taken one cycle early for timing
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_s1 <= 1'b0;
      op_kind_s1  <= OP_INC;
      fwd2_s1     <= 1'b0;
      fwd3_s1     <= 1'b0;
    end else begin
      op_valid_s1 <= op_valid_s0;
      op_kind_s1  <= op_kind_s0;
      fwd2_s1     <= op_valid_s1 && (op_kind_s1 != OP_READ) && (op_addr_s1 == op_addr_s0);
      fwd3_s1     <= wr_valid_s2 && (wr_addr_s2 == op_addr_s0);
    end
  end

  always @(posedge clk) begin
    op_addr_s1  <= op_addr_s0;
    op_value_s1 <= op_value_s0;
  end

  als_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (WORD_W),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk    (clk),
      .rd_en  (op_valid_s0 && (op_kind_s0 != OP_CLEAR)),
      .rd_addr(op_addr_s0),
      .rd_data(ram_rdata),
      .wr_en  (wr_valid_s2),
      .wr_addr(wr_addr_s2),
      .wr_data(wr_word_s2)
  );

  // Update stage
  generate
    if (HAS_SUM != 0) begin : g_sum
      assign host_wword = {host_wsum, host_wcount};
      always @(*) begin
        new_word_s1 = {
          old_word_s1[WORD_W-1:COUNT_W] + {{(SUM_W - VALUE_W) {1'b0}}, op_value_s1},
          old_word_s1[COUNT_W-1:0] + 1'b1
        };
      end
      assign host_rsum = host_word[WORD_W-1:COUNT_W];
    end else begin : g_count
      assign host_wword = host_wcount;
      always @(*) begin
        new_word_s1 = old_word_s1 + 1'b1;
      end
      assign host_rsum = {SUM_W{1'b0}};

      // A count-only bank keeps no sum, so the sum inputs are not read
      wire unused_ok = &{1'b0, host_wsum, op_value_s1};
    end
  endgenerate

  assign host_rcount = host_word[COUNT_W-1:0];

  always @(*) begin
    if (fwd2_s1) begin
      old_word_s1 = wr_word_s2;
    end else if (fwd3_s1) begin
      old_word_s1 = wr_word_s3;
    end else begin
      old_word_s1 = ram_rdata;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_s2 <= 1'b0;
      host_rvalid <= 1'b0;
    end else begin
      wr_valid_s2 <= op_valid_s1 && (op_kind_s1 != OP_READ);
      host_rvalid <= op_valid_s1 && ((op_kind_s1 == OP_READ) || (op_kind_s1 == OP_WRITE));
    end
  end

  always @(posedge clk) begin
    wr_addr_s2 <= op_addr_s1;
    case (op_kind_s1)
      OP_WRITE: wr_word_s2 <= host_wword;
      OP_CLEAR: wr_word_s2 <= {WORD_W{1'b0}};
      default:  wr_word_s2 <= new_word_s1;
    endcase
    wr_word_s3 <= wr_word_s2;
    if (op_valid_s1 && (op_kind_s1 == OP_READ)) begin
      host_word <= old_word_s1;
    end
  end

endmodule
