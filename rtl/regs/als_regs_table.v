// Table command: the shadow registers TBL_DATA, TBL_ADDR and TBL_CMD, the
// request on the table bus or to the counter engine, and the end of the
// command with the owner's status and read data, or a time-out. A counter
// command with an operation other than READ or WRITE never reaches the
// engine and ends in the next cycle with TBL_ERROR.
module als_regs_table (
    clk,
    rst_n,
    wr_apply,
    wr_addr,
    wr_data,
    wr_strb,
    table_start,
    table_req_valid,
    table_req_target,
    table_req_op,
    table_req_addr,
    table_req_wdata,
    table_cls_done,
    table_cls_status,
    table_cls_rdata,
    table_fwd_done,
    table_fwd_status,
    table_fwd_rdata,
    table_timing_done,
    table_timing_status,
    table_timing_rdata,
    table_sync_done,
    table_sync_status,
    table_sync_rdata,
    counter_valid,
    counter_done,
    counter_status,
    counter_rdata,
    table_busy,
    table_done_flag,
    table_timeout,
    table_result,
    table_end
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_events.vh"
  `include "als_regmap.vh"

  input wire clk;
  input wire rst_n;
  input wire wr_apply;
  input wire [AXIL_ADDR_W-1:0] wr_addr;
  input wire [AXIL_DATA_W-1:0] wr_data;
  input wire [3:0] wr_strb;
  input wire table_start;
  output reg table_req_valid;
  output reg [TBL_TARGET_W-1:0] table_req_target;
  output reg [TBL_OP_W-1:0] table_req_op;
  output reg [TBL_ADDR_W-1:0] table_req_addr;
  output reg [TBL_DATA_W-1:0] table_req_wdata;
  input wire table_cls_done;
  input wire [TBL_STATUS_W-1:0] table_cls_status;
  input wire [TBL_DATA_W-1:0] table_cls_rdata;
  input wire table_fwd_done;
  input wire [TBL_STATUS_W-1:0] table_fwd_status;
  input wire [TBL_DATA_W-1:0] table_fwd_rdata;
  input wire table_timing_done;
  input wire [TBL_STATUS_W-1:0] table_timing_status;
  input wire [TBL_DATA_W-1:0] table_timing_rdata;
  input wire table_sync_done;
  input wire [TBL_STATUS_W-1:0] table_sync_status;
  input wire [TBL_DATA_W-1:0] table_sync_rdata;
  output reg counter_valid;
  input wire counter_done;
  input wire [TBL_STATUS_W-1:0] counter_status;
  input wire [TBL_DATA_W-1:0] counter_rdata;
  output reg table_busy;
  output reg table_done_flag;
  output reg table_timeout;
  output reg [TBL_STATUS_W-1:0] table_result;
  output wire table_end;

  localparam TBL_WORDS = TBL_DATA_W / AXIL_DATA_W;

  integer i;

  function [AXIL_ADDR_W-1:0] slot_addr;
    input [AXIL_ADDR_W-1:0] base;
    input [AXIL_ADDR_W-3:0] index;
    begin
      slot_addr = base + {index, 2'b00};
    end
  endfunction

  wire [31:0] wr_mask = {{8{wr_strb[3]}}, {8{wr_strb[2]}}, {8{wr_strb[1]}}, {8{wr_strb[0]}}};
  reg table_wait_bus;
  reg [TBL_TIMEOUT_W-1:0] table_timer;
  reg counter_refused;

  // Table command
  wire bus_done = table_cls_done | table_fwd_done | table_timing_done | table_sync_done;
  reg [TBL_STATUS_W-1:0] bus_status;
  reg [TBL_DATA_W-1:0] bus_rdata;

  always @(*) begin
    if (table_cls_done) begin
      bus_status = table_cls_status;
      bus_rdata  = table_cls_rdata;
    end else if (table_fwd_done) begin
      bus_status = table_fwd_status;
      bus_rdata  = table_fwd_rdata;
    end else if (table_sync_done) begin
      bus_status = table_sync_status;
      bus_rdata  = table_sync_rdata;
    end else begin
      bus_status = table_timing_status;
      bus_rdata  = table_timing_rdata;
    end
  end

  wire table_bus_end = table_wait_bus && (bus_done || (table_timer == TBL_TIMEOUT_CYCLES - 1));
  wire table_cnt_end = table_busy && !table_wait_bus && (counter_done || counter_refused);
  assign table_end = table_bus_end || table_cnt_end;
  wire [TBL_STATUS_W-1:0] counter_end_status = counter_refused ? TBL_ERROR : counter_status;
  wire [TBL_STATUS_W-1:0] table_end_status = table_cnt_end ? counter_end_status :
      bus_done ? bus_status : TBL_ERROR;
  wire [TBL_DATA_W-1:0] table_end_rdata = table_cnt_end ? counter_rdata : bus_rdata;

  // A refused counter command is never a read, so it loads nothing
  wire counter_loads = table_cnt_end && (table_req_op == TBL_OP_READ);
  wire bus_loads = ((table_req_op == TBL_OP_READ) || (table_req_op == TBL_OP_SEARCH)) && bus_done;
  wire table_end_loads = table_cnt_end ? counter_loads : bus_loads;

  wire [TBL_TARGET_W-1:0] go_target = wr_strb[0] ? wr_data[TBL_CMD_TARGET_LSB+:TBL_TARGET_W] :
      table_req_target;
  wire [TBL_OP_W-1:0] go_op = wr_strb[0] ? wr_data[TBL_CMD_OP_LSB+:TBL_OP_W] : table_req_op;
  wire go_counter = table_start && (go_target == TBL_COUNTER);
  wire go_counter_op = (go_op == TBL_OP_READ) || (go_op == TBL_OP_WRITE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_req_valid  <= 1'b0;
      table_req_target <= {TBL_TARGET_W{1'b0}};
      table_req_op     <= {TBL_OP_W{1'b0}};
      table_req_addr   <= {TBL_ADDR_W{1'b0}};
      table_req_wdata  <= {TBL_DATA_W{1'b0}};
      table_busy       <= 1'b0;
      table_done_flag  <= 1'b0;
      table_timeout    <= 1'b0;
      table_result     <= TBL_OK;
      table_wait_bus   <= 1'b0;
      table_timer      <= {TBL_TIMEOUT_W{1'b0}};
      counter_valid    <= 1'b0;
      counter_refused  <= 1'b0;
    end else begin
      table_req_valid <= table_start && (go_target != TBL_COUNTER);
      counter_valid   <= go_counter && go_counter_op;
      counter_refused <= go_counter && !go_counter_op;
      if (wr_apply) begin
        for (i = 0; i < TBL_WORDS; i = i + 1) begin
          if (wr_addr == slot_addr(REG_TBL_DATA_BASE, i[AXIL_ADDR_W-3:0])) begin
            table_req_wdata[i*32+:32] <= (table_req_wdata[i*32+:32] & ~wr_mask[31:0]) | (wr_data[31:0] & wr_mask[31:0]);
          end
        end
        if (wr_addr == REG_TBL_ADDR) begin
          table_req_addr <= (table_req_addr & ~wr_mask[TBL_ADDR_W-1:0]) | (wr_data[TBL_ADDR_W-1:0] & wr_mask[TBL_ADDR_W-1:0]);
        end
        if ((wr_addr == REG_TBL_CMD) && wr_strb[0]) begin
          table_req_target <= wr_data[TBL_CMD_TARGET_LSB+:TBL_TARGET_W];
          table_req_op     <= wr_data[TBL_CMD_OP_LSB+:TBL_OP_W];
        end
      end
      if (table_start) begin
        table_busy      <= 1'b1;
        table_done_flag <= 1'b0;
        table_timeout   <= 1'b0;
        table_wait_bus  <= (go_target != TBL_COUNTER);
        table_timer     <= {TBL_TIMEOUT_W{1'b0}};
      end else if (table_end) begin
        table_busy      <= 1'b0;
        table_done_flag <= 1'b1;
        table_wait_bus  <= 1'b0;
        table_result    <= table_end_status;
        table_timeout   <= table_bus_end && !bus_done;
        if (table_end_loads) begin
          table_req_wdata <= table_end_rdata;
        end
      end else if (table_wait_bus) begin
        table_timer <= table_timer + 1'b1;
      end
    end
  end

endmodule
