// Table command: the shadow registers TBL_DATA, TBL_ADDR and TBL_CMD, the
// request on the table bus or to the counter engine, and the end of the
// command with the owner's status and read data, or a time-out.
module als_regs_table (
    clk,
    rst_n,
    wr_apply,
    wr_addr,
    wr_data,
    wr_strb,
    tbl_start,
    tbl_req_valid,
    tbl_req_target,
    tbl_req_op,
    tbl_req_addr,
    tbl_req_wdata,
    tbl_cls_done,
    tbl_cls_status,
    tbl_cls_rdata,
    tbl_fwd_done,
    tbl_fwd_status,
    tbl_fwd_rdata,
    tbl_tim_done,
    tbl_tim_status,
    tbl_tim_rdata,
    tbl_sync_done,
    tbl_sync_status,
    tbl_sync_rdata,
    counter_valid,
    counter_done,
    counter_status,
    counter_rdata,
    tbl_busy,
    tbl_done_flag,
    tbl_timeout,
    tbl_result,
    tbl_end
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
  input wire tbl_start;
  output reg tbl_req_valid;
  output reg [TBL_TARGET_W-1:0] tbl_req_target;
  output reg [TBL_OP_W-1:0] tbl_req_op;
  output reg [TBL_ADDR_W-1:0] tbl_req_addr;
  output reg [TBL_DATA_W-1:0] tbl_req_wdata;
  input wire tbl_cls_done;
  input wire [TBL_STATUS_W-1:0] tbl_cls_status;
  input wire [TBL_DATA_W-1:0] tbl_cls_rdata;
  input wire tbl_fwd_done;
  input wire [TBL_STATUS_W-1:0] tbl_fwd_status;
  input wire [TBL_DATA_W-1:0] tbl_fwd_rdata;
  input wire tbl_tim_done;
  input wire [TBL_STATUS_W-1:0] tbl_tim_status;
  input wire [TBL_DATA_W-1:0] tbl_tim_rdata;
  input wire tbl_sync_done;
  input wire [TBL_STATUS_W-1:0] tbl_sync_status;
  input wire [TBL_DATA_W-1:0] tbl_sync_rdata;
  output reg counter_valid;
  input wire counter_done;
  input wire [TBL_STATUS_W-1:0] counter_status;
  input wire [TBL_DATA_W-1:0] counter_rdata;
  output reg tbl_busy;
  output reg tbl_done_flag;
  output reg tbl_timeout;
  output reg [TBL_STATUS_W-1:0] tbl_result;
  output wire tbl_end;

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
  reg tbl_wait_bus;
  reg [TBL_TIMEOUT_W-1:0] tbl_timer;

  // Table command
  wire bus_done = tbl_cls_done | tbl_fwd_done | tbl_tim_done | tbl_sync_done;
  reg [TBL_STATUS_W-1:0] bus_status;
  reg [TBL_DATA_W-1:0] bus_rdata;

  always @(*) begin
    if (tbl_cls_done) begin
      bus_status = tbl_cls_status;
      bus_rdata  = tbl_cls_rdata;
    end else if (tbl_fwd_done) begin
      bus_status = tbl_fwd_status;
      bus_rdata  = tbl_fwd_rdata;
    end else if (tbl_sync_done) begin
      bus_status = tbl_sync_status;
      bus_rdata  = tbl_sync_rdata;
    end else begin
      bus_status = tbl_tim_status;
      bus_rdata  = tbl_tim_rdata;
    end
  end

  wire tbl_bus_end = tbl_wait_bus && (bus_done || (tbl_timer == TBL_TIMEOUT_CYCLES - 1));
  wire tbl_cnt_end = tbl_busy && !tbl_wait_bus && counter_done;
  assign tbl_end = tbl_bus_end || tbl_cnt_end;
  wire [TBL_STATUS_W-1:0] tbl_end_status = tbl_cnt_end ? counter_status :
      bus_done ? bus_status : TBL_ERROR;
  wire [TBL_DATA_W-1:0] tbl_end_rdata = tbl_cnt_end ? counter_rdata : bus_rdata;
  wire tbl_end_loads = ((tbl_req_op == TBL_OP_READ) || (tbl_req_op == TBL_OP_SEARCH)) &&
      (tbl_cnt_end || bus_done);
  wire [TBL_TARGET_W-1:0] go_target = wr_strb[0] ? wr_data[TBL_CMD_TARGET_LSB+:TBL_TARGET_W] :
      tbl_req_target;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_req_valid  <= 1'b0;
      tbl_req_target <= {TBL_TARGET_W{1'b0}};
      tbl_req_op     <= {TBL_OP_W{1'b0}};
      tbl_req_addr   <= {TBL_ADDR_W{1'b0}};
      tbl_req_wdata  <= {TBL_DATA_W{1'b0}};
      tbl_busy       <= 1'b0;
      tbl_done_flag  <= 1'b0;
      tbl_timeout    <= 1'b0;
      tbl_result     <= TBL_OK;
      tbl_wait_bus   <= 1'b0;
      tbl_timer      <= {TBL_TIMEOUT_W{1'b0}};
      counter_valid  <= 1'b0;
    end else begin
      tbl_req_valid <= tbl_start && (go_target != TBL_COUNTER);
      counter_valid <= tbl_start && (go_target == TBL_COUNTER);
      if (wr_apply) begin
        for (i = 0; i < TBL_WORDS; i = i + 1) begin
          if (wr_addr == slot_addr(REG_TBL_DATA_BASE, i[AXIL_ADDR_W-3:0])) begin
            tbl_req_wdata[i*32+:32] <= (tbl_req_wdata[i*32+:32] & ~wr_mask[31:0]) | (wr_data[31:0] & wr_mask[31:0]);
          end
        end
        if (wr_addr == REG_TBL_ADDR) begin
          tbl_req_addr <= (tbl_req_addr & ~wr_mask[TBL_ADDR_W-1:0]) | (wr_data[TBL_ADDR_W-1:0] & wr_mask[TBL_ADDR_W-1:0]);
        end
        if ((wr_addr == REG_TBL_CMD) && wr_strb[0]) begin
          tbl_req_target <= wr_data[TBL_CMD_TARGET_LSB+:TBL_TARGET_W];
          tbl_req_op     <= wr_data[TBL_CMD_OP_LSB+:TBL_OP_W];
        end
      end
      if (tbl_start) begin
        tbl_busy      <= 1'b1;
        tbl_done_flag <= 1'b0;
        tbl_timeout   <= 1'b0;
        tbl_wait_bus  <= (go_target != TBL_COUNTER);
        tbl_timer     <= {TBL_TIMEOUT_W{1'b0}};
      end else if (tbl_end) begin
        tbl_busy      <= 1'b0;
        tbl_done_flag <= 1'b1;
        tbl_wait_bus  <= 1'b0;
        tbl_result    <= tbl_end_status;
        tbl_timeout   <= tbl_bus_end && !bus_done;
        if (tbl_end_loads) begin
          tbl_req_wdata <= tbl_end_rdata;
        end
      end else if (tbl_wait_bus) begin
        tbl_timer <= tbl_timer + 1'b1;
      end
    end
  end

endmodule
