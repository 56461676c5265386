// Table access of the counter engine. A counter number names every bank
// that holds the counter; the banks are visited one per cycle, lowest
// first, and their read results are added in a pipeline. A write sets the
// first bank and clears the others. Reads never wait, so a read ends
// within CNT_READ_BOUND cycles. A flow counter is the sum of its banks
// modulo 2^32, so its read is cut to 32 bits after the add.
module als_regs_counter_access (
    clk,
    rst_n,
    command_valid,
    command_write,
    command_number,
    command_wdata,
    command_done,
    command_status,
    command_rdata,
    host_valid,
    host_write,
    host_addr,
    host_field,
    host_write_count,
    host_write_sum,
    host_ack,
    host_read_valid,
    host_read_count,
    host_read_sum
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_events.vh"
  `include "als_regmap.vh"

  input wire clk;
  input wire rst_n;
  input wire command_valid;
  input wire command_write;
  input wire [TBL_ADDR_W-1:0] command_number;
  input wire [TBL_DATA_W-1:0] command_wdata;
  output reg command_done;
  output reg [TBL_STATUS_W-1:0] command_status;
  output reg [TBL_DATA_W-1:0] command_rdata;
  output wire [CNT_BANKS-1:0] host_valid;
  output reg host_write;
  output wire [CNT_BANKS*CNT_PLACE_ADDR_W-1:0] host_addr;
  output wire [CNT_BANKS*2-1:0] host_field;
  output wire [CNT_BANKS*CNT_COUNT_W-1:0] host_write_count;
  output wire [CNT_BANKS*CNT_SUM_W-1:0] host_write_sum;
  input wire [CNT_BANKS-1:0] host_ack;
  input wire [CNT_BANKS-1:0] host_read_valid;
  input wire [CNT_BANKS*CNT_COUNT_W-1:0] host_read_count;
  input wire [CNT_BANKS*CNT_SUM_W-1:0] host_read_sum;

  localparam PLACE_W = CNT_PLACE_ADDR_W + 3;
  localparam STATE_IDLE = 2'd0;
  localparam STATE_VISIT = 2'd1;
  localparam STATE_DRAIN = 2'd2;
  localparam STATE_DONE = 2'd3;
  // Cycles from the last bank taken to the last result added, less one
  localparam [2:0] DRAIN_LAST = 3'd4;
  localparam HALF_W = CNT_COUNT_W / 2;

  genvar b;
  integer i;

  // Places of the counter in every bank, registered because they fan out to
  // every macro of a bank. The number is written before GO and is stable
  // while the command runs, so the registers hold its places by the first
  // bank visit.
  wire [CEV_CODE_W-1:0] number_code = command_number[CEV_INDEX_W+:CEV_CODE_W];
  wire [CEV_INDEX_W-1:0] number_index = command_number[CEV_INDEX_W-1:0];
  wire number_in_range = !command_number[TBL_ADDR_W-1];
  wire [CNT_BANKS-1:0] held;
  wire [CNT_BANKS-1:0] held_narrow;
  wire [CNT_COUNT_W-1:0] write_count = command_wdata[CNT_COUNT_W-1:0];
  wire [CNT_SUM_W-1:0] write_sum = command_wdata[CNT_RDATA_SUM_LSB+:CNT_SUM_W];

  // Padding bits of the counter word are not read
  wire unused_wdata = &{
    1'b0,
    command_wdata[TBL_DATA_W-1:CNT_RDATA_SUM_LSB+CNT_SUM_W],
    command_wdata[CNT_RDATA_SUM_LSB-1:CNT_COUNT_W]
  };

  reg [CNT_BANKS-1:0] first_bank;

  generate
    for (b = 0; b < CNT_BANKS; b = b + 1) begin : g_place
      localparam [CNT_BANK_W-1:0] BANK = b;
      wire [PLACE_W-1:0] place = cnt_place(BANK, number_code, number_index);
      reg  [PLACE_W-1:0] place_registered;

      always @(posedge clk) begin
        place_registered <= place;
      end

      assign held[b] = number_in_range && place_registered[PLACE_W-1];
      assign held_narrow[b] = held[b] && (place_registered[CNT_PLACE_ADDR_W+:2] != CNT_FIELD_WIDE);
      assign host_addr[b*CNT_PLACE_ADDR_W+:CNT_PLACE_ADDR_W] = place_registered[CNT_PLACE_ADDR_W-1:0];
      assign host_field[b*2+:2] = place_registered[CNT_PLACE_ADDR_W+:2];
      assign host_write_count[b*CNT_COUNT_W+:CNT_COUNT_W] = first_bank[b] ? write_count :
          {CNT_COUNT_W{1'b0}};
      assign host_write_sum[b*CNT_SUM_W+:CNT_SUM_W] = first_bank[b] ? write_sum : {CNT_SUM_W{1'b0}};
    end
  endgenerate

  // Visit the banks one at a time
  reg [1:0] state;
  reg [CNT_BANKS-1:0] pending;
  reg any_held;
  reg narrow;
  reg [2:0] drain_count;
  reg [CNT_BANKS-1:0] current;
  wire [CNT_BANKS-1:0] pending_next = pending & ~current;

  assign host_valid = current & {CNT_BANKS{state == STATE_VISIT}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state          <= STATE_IDLE;
      pending        <= {CNT_BANKS{1'b0}};
      current        <= {CNT_BANKS{1'b0}};
      first_bank     <= {CNT_BANKS{1'b0}};
      any_held       <= 1'b0;
      narrow         <= 1'b0;
      host_write     <= 1'b0;
      drain_count    <= 3'd0;
      command_done   <= 1'b0;
      command_status <= TBL_OK;
    end else begin
      command_done <= 1'b0;
      case (state)
        STATE_IDLE: begin
          if (command_valid) begin
            pending    <= held;
            current    <= held & (~held + 1'b1);
            first_bank <= held & (~held + 1'b1);
            any_held   <= (held != {CNT_BANKS{1'b0}});
            narrow     <= (held_narrow != {CNT_BANKS{1'b0}});
            host_write <= command_write;
            state      <= STATE_VISIT;
          end
        end
        STATE_VISIT: begin
          if ((current & host_ack) == current) begin
            pending <= pending_next;
            current <= pending_next & (~pending_next + 1'b1);
            if (pending_next == {CNT_BANKS{1'b0}}) begin
              state <= STATE_DRAIN;
              drain_count <= 3'd0;
            end
          end
        end
        STATE_DRAIN: begin
          drain_count <= drain_count + 3'd1;
          if (drain_count == DRAIN_LAST) begin
            state <= STATE_DONE;
          end
        end
        default: begin
          command_done   <= 1'b1;
          command_status <= any_held ? TBL_OK : TBL_ERROR;
          state          <= STATE_IDLE;
        end
      endcase
    end
  end

  // Read results: one bank answers per cycle, so they are merged by OR,
  // registered, then added low half first and high half with its carry in
  // the next cycle
  reg [CNT_COUNT_W-1:0] merge_count;
  reg [CNT_SUM_W-1:0] merge_sum;
  reg return_valid;
  reg [CNT_COUNT_W-1:0] return_count;
  reg [CNT_SUM_W-1:0] return_sum;
  reg high_valid;
  reg [HALF_W-1:0] high_count;
  reg [HALF_W-1:0] high_sum;
  reg count_carry;
  reg sum_carry;
  reg [CNT_COUNT_W-1:0] total_count;
  reg [CNT_SUM_W-1:0] total_sum;
  wire [HALF_W:0] low_count_next = {1'b0, total_count[HALF_W-1:0]} + {1'b0, return_count[HALF_W-1:0]};
  wire [HALF_W:0] low_sum_next = {1'b0, total_sum[HALF_W-1:0]} + {1'b0, return_sum[HALF_W-1:0]};

  always @(*) begin
    merge_count = {CNT_COUNT_W{1'b0}};
    merge_sum   = {CNT_SUM_W{1'b0}};
    for (i = 0; i < CNT_BANKS; i = i + 1) begin
      merge_count = merge_count | ({CNT_COUNT_W{host_read_valid[i]}} & host_read_count[i*CNT_COUNT_W+:CNT_COUNT_W]);
      merge_sum = merge_sum | ({CNT_SUM_W{host_read_valid[i]}} & host_read_sum[i*CNT_SUM_W+:CNT_SUM_W]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_valid <= 1'b0;
      high_valid   <= 1'b0;
    end else begin
      return_valid <= |host_read_valid;
      high_valid   <= return_valid;
    end
  end

  always @(posedge clk) begin
    return_count <= merge_count;
    return_sum   <= merge_sum;
    high_count   <= return_count[CNT_COUNT_W-1:HALF_W];
    high_sum     <= return_sum[CNT_SUM_W-1:HALF_W];
    count_carry  <= return_valid && low_count_next[HALF_W];
    sum_carry    <= return_valid && low_sum_next[HALF_W];
    if (state == STATE_IDLE) begin
      total_count <= {CNT_COUNT_W{1'b0}};
      total_sum   <= {CNT_SUM_W{1'b0}};
    end else begin
      if (return_valid) begin
        total_count[HALF_W-1:0] <= low_count_next[HALF_W-1:0];
        total_sum[HALF_W-1:0]   <= low_sum_next[HALF_W-1:0];
      end
      if (high_valid) begin
        total_count[CNT_COUNT_W-1:HALF_W] <= total_count[CNT_COUNT_W-1:HALF_W] + high_count +
            {{(HALF_W - 1) {1'b0}}, count_carry};
        total_sum[CNT_SUM_W-1:HALF_W] <= total_sum[CNT_SUM_W-1:HALF_W] + high_sum +
            {{(HALF_W - 1) {1'b0}}, sum_carry};
      end
    end
    // A number that no bank holds visits nothing and reads zero
    if (state == STATE_DONE) begin
      command_rdata <= {
        {(TBL_DATA_W - CNT_RDATA_SUM_LSB - CNT_SUM_W) {1'b0}},
        total_sum,
        {(CNT_RDATA_SUM_LSB - CNT_COUNT_W) {1'b0}},
        narrow ? {{(CNT_COUNT_W - CNT_FLOW_COUNT_W) {1'b0}}, total_count[CNT_FLOW_COUNT_W-1:0]} :
            total_count
      };
    end
  end

endmodule
